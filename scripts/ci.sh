#!/usr/bin/env bash
# Lint, elaboration, every test target and the active mutants as one make run, then one summary line
set -u
cd "$(dirname "$0")/.."
export BUILD=${BUILD:-build}
# With --list the rules and the make command are printed and nothing is run
list=0
[ "${1:-}" = "--list" ] && list=1
[ $list -eq 1 ] || rm -rf "$BUILD/logs"
mkdir -p "$BUILD/logs"

# Two build jobs per check on four cores or more, otherwise one check per core. The
# top-level build is the critical path and takes every core on eight or more.
cores=$(nproc)
if [ "$cores" -ge 4 ]; then
  jobs=2
  slots=$((cores / 2))
else
  jobs=1
  slots=$cores
fi
# About 4 GB for each check at once, since a large build's compile jobs take 0.5 GB each
# beside Verilator or Yosys
memory_gb=$(awk '/^MemTotal:/ { print int($2 / 1048576) }' /proc/meminfo)
if [ "$slots" -gt $((memory_gb / 4)) ]; then
  slots=$((memory_gb / 4 > 1 ? memory_gb / 4 : 1))
fi
export JOBS=$jobs
export CI_WIDE_JOBS=$((cores >= 8 ? 4 : (cores >= 2 ? 2 : 1)))
export CI_TOP_JOBS=$((cores >= 8 ? cores : CI_WIDE_JOBS))

# Compiler cache for the Verilator builds. A mutant copy differs from its bench in one
# line, so most of its objects come from the cache unless the line changes a header. The
# launcher keys the objects on a checksum of the precompiled header's text, since the .gch
# bytes differ between two compiles.
if command -v ccache >/dev/null; then
  # ccache hashes the locale. With none set, Python sets LC_CTYPE for its children, so the
  # mutant copies built under scripts/mutants.py missed every object of the tree's builds.
  export LC_ALL=C.UTF-8
  export OBJCACHE=$PWD/scripts/objcache.sh
  export CCACHE_PCH_EXTSUM=true
  export CCACHE_DIR=$(realpath -m "$BUILD/ccache")
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=20G
fi

lint=(lint-verilator lint-slang lint-rot lint-format)
tests=$(make --no-print-directory -s print-tests)

# A table that cannot be read leaves a mutants entry without a log, which the summary counts as failed
rules=$BUILD/ci_rules.mk
python3 scripts/mutants.py rules >"$rules" || echo "CI_MUTANT_LOGS := mutants" >"$rules"
mutants=$(sed -n 's/^CI_MUTANT_LOGS := //p' "$rules")
mutants=${mutants:-mutants}
if ! grep -q '^ci-mutant' "$rules"; then
  echo "ci-mutants:" >>"$rules"
  echo "	@scripts/run_test.sh mutants false" >>"$rules"
fi

# Longest first
first=(test-top ci-check-elab-engine ci-check-formal-ct test-rot test-engine-ec test-engine-rsa test-dispatch test-ct-pair
  test-engine-sign test-seq test-dma test-mmul test-qm ci-check-elab-dpu ci-check-elab-rot test-ucode-model-rsa
  test-ucode-model-nist test-engine-x25519 test-mmul-w16 test-regs test-opram test-addsub)
# A name of the list that is no longer a test is left out
ordered=()
for goal in "${first[@]}"; do
  case " $tests " in
    *" $goal "*) ordered+=("$goal") ;;
    *) [[ $goal == ci-check-* ]] && ordered+=("$goal") ;;
  esac
done
for test in $tests; do
  case " ${first[*]} " in
    *" $test "*) ;;
    *) ordered+=("$test") ;;
  esac
done
for check in "${lint[@]}"; do
  ordered+=("ci-check-$check")
done
ordered+=($(sed -n 's/^\(ci-mutant[^:]*\):.*$/\1/p' "$rules"))

# Make starts a goal whose prerequisite is still running only after it has started every
# other goal, which held the top-level run for a quarter of an hour. So goals that share a
# build, and every mutant row with the test of its bench, run in a sub-make of their own
# group. Groups follow the prerequisites in make's database, so a new shared build needs
# no change here.
make --no-print-directory -prq -f Makefile -f "$rules" print-tests >"$BUILD/ci_database.txt" 2>/dev/null
python3 - "$BUILD/ci_database.txt" "$rules" "$cores" "${ordered[@]}" >>"$rules" <<'EOF'
import re
import sys

database, rules, cores, goals = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4:]
# Prerequisites of every target that has a rule; a source file is not a shared build
prerequisites = {}
plain_file = False
for line in open(database, errors="replace"):
    match = re.match(r"^([^\s:#=]+):(?![:=])([^=]*)$", line.rstrip("\n"))
    if match and not plain_file:
        names = match.group(2).replace("|", " ").split()
        prerequisites.setdefault(match.group(1), set()).update(names)
    plain_file = line.startswith("# Not a target:")


def builds(goal, seen):
    for name in prerequisites.get(goal, ()):
        if name not in seen and name in prerequisites:
            seen.add(name)
            builds(name, seen)
    return seen


# Goals that share a build, directly or through another goal, form one group
owner = {goal: goal for goal in goals}


def root(goal):
    while owner[goal] != goal:
        goal = owner[goal]
    return goal


holder = {}
for goal in goals:
    for name in builds(goal, set()):
        if name in owner:
            owner[root(goal)] = root(name)
        elif name in holder:
            owner[root(goal)] = root(holder[name])
        else:
            holder[name] = goal

members = {}
for goal in goals:
    members.setdefault(root(goal), []).append(goal)

schedule = []
for goal in goals:
    group = members[root(goal)]
    if len(group) == 1:
        schedule.append(goal)
    elif group[0] == goal:
        # A group is named after its first test and takes its place
        name = "ci-group-" + re.sub(r"^(test|ci-check)-", "", goal)
        schedule.append(name)
        # The top-level group runs the one-engine build beside the tests of the four-engine
        # build, so it gets slots of its own instead of the shared ones
        slots = f"-j {min(3, cores)} " if "top-bench" in set().union(*(builds(g, set()) for g in group)) else ""
        print(f"{name}:")
        print(f"\t@$(MAKE) --no-print-directory {slots}-f Makefile -f {rules} {' '.join(group)}")
print("CI_SCHEDULE := " + " ".join(schedule))
EOF
schedule=$(sed -n 's/^CI_SCHEDULE := //p' "$rules")
if [ $list -eq 1 ]; then
  cat "$rules"
  echo "make --no-print-directory -k -j $slots -f Makefile -f $rules $schedule"
  exit 0
fi
if [ -n "$schedule" ]; then
  make --no-print-directory -k -j "$slots" -f Makefile -f "$rules" $schedule
fi
# The coverage report merges the files that the tests above left, so it runs after them
make --no-print-directory coverage-report || true
python3 scripts/summary.py "$BUILD" "${lint[@]}" elab-engine elab-dpu elab-rot formal-ct $tests $mutants coverage
