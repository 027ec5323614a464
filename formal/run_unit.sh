#!/usr/bin/env bash
set -u
harness=$1
model=$2
task=$3
dir=$4
limit=$5
memory_kb=$6
options=${7:-}
name=formal_${model}_$task
job=${model}_$task
depth=$(sed -n "s/^$job: depth \([0-9]*\)$/\1/p" formal/units.sby)
mode=$(sed -n "s/^$task: mode \([a-z]*\)$/\1/p" formal/units.sby)
if [ -z "$mode" ] || { [ "$mode" != prove ] && [ -z "$depth" ]; }; then
  echo "TEST $name FAIL no mode or depth for task $job in formal/units.sby"
  exit 1
fi

start=$(date +%s)
cpu_start=$(awk '{print $14 + $15 + $16 + $17}' /proc/$$/stat)
if ! (ulimit -v "$memory_kb" && nice -n 5 yosys -q -l "$dir/${model}_model.log" \
  -p "read_slang $options --top msl_${harness}_formal -f $dir/${harness}_files.f; prep -top msl_${harness}_formal; \
      memory_map; opt -fast; async2sync; write_rtlil $dir/${model}_model.il") >/dev/null 2>&1; then
  echo "TEST $name FAIL harness does not elaborate, see $dir/${model}_model.log"
  exit 1
fi

rm -rf "$dir/$job"
(ulimit -v "$memory_kb" && cd "$dir" && nice -n 5 timeout -k 30 "$limit" sby -f -d "$job" units.sby "$job") \
  >"$dir/$job.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
ticks=$(getconf CLK_TCK)
cpu=$(awk -v t="$ticks" -v s="$cpu_start" '{printf "%d", ($14 + $15 + $16 + $17 - s) / t}' /proc/$$/stat)
tail -n 12 "$dir/$job.log"

# Anything but a finished proof fails: a counterexample, an error, a time-out or an unknown result
reached=$(grep -o -E "Checking (assertions|cover reachability) in step [0-9]*" "$dir/$job.log" | tail -n 1 | grep -o "[0-9]*$")
if [ $status -eq 124 ] || grep -q -E "DONE \(TIMEOUT|Reached TIMEOUT" "$dir/$job.log"; then
  echo "TEST $name FAIL time-out after $seconds s (step ${reached:-none})"
  exit 1
fi
if [ $status -eq 0 ] && grep -q "DONE (PASS" "$dir/$job.log"; then
  if [ "$mode" = prove ]; then
    engine=$(sed -n "s/^$task: \(.*\)$/\1/p" formal/units.sby | grep -v "^mode")
    if [ "$engine" = "abc pdr" ]; then how="abc pdr"; else how="$engine, induction of length $depth"; fi
    echo "TEST $name PASS every property holds in every reachable state ($how), $seconds s wall, $cpu s CPU"
  elif [ "$mode" = cover ]; then
    steps=$(sed -n 's/.*Reached cover statement in step \([0-9]*\) at [^:]*: \(.*\)$/\2 at \1/p' "$dir/$job.log" \
      | sort -u | paste -sd, - | sed 's/,/, /g')
    echo "TEST $name PASS every cover reached within $depth cycles of reset ($steps), $seconds s wall, $cpu s CPU"
  else
    echo "TEST $name PASS no counterexample within $depth cycles of reset, $seconds s wall, $cpu s CPU"
  fi
  exit 0
fi
reason=$(grep -m1 -E "failed assertion|Assert failed|DONE \(|ERROR" "$dir/$job.log" | sed 's/^SBY [0-9:]* //')
echo "TEST $name FAIL ${reason:-sby exit status $status} ($seconds s)"
exit 1
