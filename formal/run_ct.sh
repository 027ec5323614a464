#!/usr/bin/env bash
# Run one task of the constant-time proof and print its verdict. Anything but a
# finished proof (a counterexample, a failed induction step, an error, a time-out or an
# unknown result) is a failure and exits non-zero. The leak task runs on a tree with a
# planted leak and passes only on a counterexample.
set -u
task=$1
dir=$2
limit=$3
memory_kb=$4
name=formal_ct_$task
depth=$(sed -n "s/^$task: depth \([0-9]*\)$/\1/p" formal/ct.sby)
if [ -z "$depth" ]; then
  echo "TEST $name FAIL no depth for task $task in formal/ct.sby"
  exit 1
fi

rm -rf "$dir/ct_$task"
start=$(date +%s)
(ulimit -v "$memory_kb" && cd "$dir" && nice -n 5 timeout -k 30 "$limit" sby -f -d "ct_$task" ct.sby "$task") \
  >"$dir/ct_$task.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
tail -n 20 "$dir/ct_$task.log"

reached=$(grep -o "Checking assertions in step [0-9]*" "$dir/ct_$task.log" | tail -n 1 | grep -o "[0-9]*$")
if [ $status -eq 124 ] || grep -q -E "DONE \(TIMEOUT|Reached TIMEOUT" "$dir/ct_$task.log"; then
  echo "TEST $name FAIL time-out after $seconds s while checking step ${reached:-none} of depth $depth"
  exit 1
fi

if [ "$task" = leak ]; then
  trace=$(find "$dir/ct_$task" -name '*.vcd' | head -n 1)
  if grep -q "DONE (FAIL" "$dir/ct_$task.log" && [ -n "$trace" ]; then
    echo "TEST $name PASS counterexample at step ${reached:-?}, trace $trace, $seconds s"
    exit 0
  fi
  echo "TEST $name FAIL no counterexample to the planted leak within depth $depth ($seconds s)"
  exit 1
fi

if [ $status -eq 0 ] && grep -q "DONE (PASS" "$dir/ct_$task.log"; then
  if grep -q "^$task: mode prove" formal/ct.sby; then
    echo "TEST $name PASS control equal in every cycle, k-induction of length $depth, $seconds s"
  else
    echo "TEST $name PASS control equal for $depth cycles, $seconds s"
  fi
  exit 0
fi
reason=$(grep -m1 -E "failed assertion|Assert failed|DONE \(|ERROR" "$dir/ct_$task.log" | sed 's/^SBY [0-9:]* //')
echo "TEST $name FAIL ${reason:-sby exit status $status} (depth $depth, $seconds s)"
exit 1
