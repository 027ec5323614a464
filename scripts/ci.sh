#!/usr/bin/env bash
# Lint, elaboration, every test target and the active mutants as one make run, then one summary line
set -u
cd "$(dirname "$0")/.."
export BUILD=${BUILD:-build}
rm -rf "$BUILD/logs"
mkdir -p "$BUILD/logs"

# Two build jobs per check on four cores or more, otherwise one check per core. The
# largest builds take more jobs.
cores=$(nproc)
if [ "$cores" -ge 4 ]; then
  jobs=2
  slots=$((cores / 2))
else
  jobs=1
  slots=$cores
fi
export JOBS=$jobs
export CI_WIDE_JOBS=$((cores >= 8 ? 4 : (cores >= 2 ? 2 : 1)))

# Compiler cache for the Verilator builds. A mutant copy differs from its bench in one
# line, so most of its objects come from the cache.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$(realpath -m "$BUILD/ccache")
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=20G
fi

# Longest builds first, then the remaining tests, the lint checks and the mutants, each
# mutant after the run of its own bench
lint=(lint-verilator lint-slang lint-rot lint-format)
tests=$(make --no-print-directory -s print-tests)
first=(test-top test-pke-smoke test-rot test-engine-sign test-seq ci-check-elab-dpu ci-check-elab-rot test-mmul test-mmul-w16 test-dispatch test-dma)
rest=()
for test in $tests; do
  case " ${first[*]} " in
    *" $test "*) ;;
    *) rest+=("$test") ;;
  esac
done
# A table that cannot be read leaves a mutants entry without a log, which the summary counts as failed
python3 scripts/mutants.py rules >"$BUILD/mutant_rules.mk" || : >"$BUILD/mutant_rules.mk"
mutants=$(sed -n 's/^CI_MUTANT_LOGS := //p' "$BUILD/mutant_rules.mk")
mutants=${mutants:-mutants}
mutant_goals=$(sed -n 's/^\(ci-mutant[^:]*\): \(.*\)$/\2 \1/p' "$BUILD/mutant_rules.mk" |
  awk 'BEGIN { n = split("test-seq test-mmul test-dispatch test-keystore test-dma test-qm test-regs test-addsub test-opram", order, " ")
               for (i = 1; i <= n; i++) rank[order[i]] = i }
       { print (($1 in rank) ? rank[$1] : 99), $2 }' | sort -n -s -k1,1 | awk '{ print $2 }')
mutant_goals=${mutant_goals:-ci-mutants}
goals=("${first[@]}" "${rest[@]}")
for check in "${lint[@]}"; do
  goals+=("ci-check-$check")
done

make --no-print-directory -k -j "$slots" -f Makefile -f "$BUILD/mutant_rules.mk" "${goals[@]}" $mutant_goals
python3 scripts/summary.py "$BUILD" "${lint[@]}" elab-dpu elab-rot $tests $mutants
