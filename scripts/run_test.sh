#!/usr/bin/env bash
# Run one check and keep its log. With --exit-status the exit status is the verdict,
# otherwise the command must print its own TEST lines and a crash or a run without them fails.
set -u

# Peak resident memory of the largest process of a check, in kB, beside its times
peak=()
if [ -x /usr/bin/time ]; then
  peak=(/usr/bin/time -q -f %M -o)
fi

# A shared build, timed beside the logs without a verdict of its own
if [ "${1:-}" = "--time" ]; then
  mkdir -p "${BUILD:-build}/logs"
  [ ${#peak[@]} -eq 0 ] || peak+=("${BUILD:-build}/logs/$2.rss")
  TIMEFORMAT="%R %U %S"
  { time ${peak[@]+"${peak[@]}"} "${@:3}" 2>&3; } 3>&2 2>"${BUILD:-build}/logs/$2.time"
  exit
fi

by_status=0
if [ "${1:-}" = "--exit-status" ]; then
  by_status=1
  shift
fi
name=$1
shift
log_dir=${BUILD:-build}/logs
mkdir -p "$log_dir"
log="$log_dir/$name.log"
# Wall, user and system seconds of the check beside its log
[ ${#peak[@]} -eq 0 ] || peak+=("$log_dir/$name.rss")
TIMEFORMAT="%R %U %S"
{ time ${peak[@]+"${peak[@]}"} "$@" >"$log" 2>&1; } 2>"$log_dir/$name.time"
status=$?
if [ $by_status -eq 1 ]; then
  if [ $status -eq 0 ]; then
    echo "TEST $name PASS" >>"$log"
  else
    echo "TEST $name FAIL exit status $status" >>"$log"
  fi
elif [ $status -ne 0 ]; then
  echo "TEST $name FAIL exit status $status" >>"$log"
elif ! grep -q '^TEST ' "$log"; then
  echo "TEST $name FAIL no verdict printed" >>"$log"
fi
grep '^TEST ' "$log"
exit 0
