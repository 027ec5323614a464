#!/usr/bin/env bash
# Long top-level runs: the four-engine build takes every listed test, and the
# scaling test runs again on a one-engine build to give the ratio, and on the
# four-engine build beside RSA jobs on more queues.
set -u
top=$1
single=$2
seed=$3
shift 3
tests=("$@")

dv/tb/run_top.sh "$top" "$seed" "${tests[@]}"
if ! printf '%s\n' "${tests[@]}" | grep -qx scaling; then
  exit 0
fi
TOP_TB_ENGINES=1 TOP_TB_HEADER=0 TOP_TB_PLUSARGS="${TOP_ONE_PLUSARGS:-${TOP_TB_PLUSARGS:-}}" \
  dv/tb/run_top.sh "$single" "$seed" scaling |
  sed 's/^TEST top_\([a-z_]*\)/TEST top_\1_one_engine/'

rate() {
  sed -n "s/^MEASURE P-256 signs per million cycles at NUM_ENGINES=$2: \([0-9.]*\).*/\1/p" "$1/logs/scaling.log" 2>/dev/null | head -1
}
four=$(rate "$top" 4)
one=$(rate "$single" 1)
if [ -z "$four" ] || [ -z "$one" ]; then
  echo "TEST top_scaling_ratio FAIL no throughput figure (4 engines: '${four}', 1 engine: '${one}')"
  exit 0
fi
awk -v four="$four" -v one="$one" 'BEGIN {
  ratio = four / one
  printf "MEASURE P-256 sign throughput, 4 engines over 1: %.3f (%s and %s signs per million cycles)\n", ratio, four, one
  if (ratio >= 3.6) print "TEST top_scaling_ratio PASS"
  else printf "TEST top_scaling_ratio FAIL ratio %.3f below 3.6\n", ratio
}'

# Signs beside long jobs, each run in a folder of its own so its signature
# file stays. RSA_PUBLIC 4096 jobs are rung ahead of the signs on four queues,
# and RSA CRT signs after the first round of sign completions on two queues.
if [ "${TOP_SCALING_MIXED:-1}" = 0 ]; then
  exit 0
fi
mixed_run() {
  local name=$1
  shift
  local dir="$top/$name"
  local log="$top/logs/$name.log"
  local TIMEFORMAT="%R %U %S"
  mkdir -p "$dir"
  rm -f "$dir/top_scaling_signatures.txt"
  { time timeout "${TOP_TB_TIMEOUT:-900}" "$top/obj/msl_tb_top" +TEST=scaling "$@" +SEED="$seed" \
    +OUT="$dir" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    ${TOP_TB_COVERAGE_DIR:+"+verilator+coverage+file+$TOP_TB_COVERAGE_DIR/$(basename "$top")_$name.dat"} \
    >"$log" 2>&1; } 2>"$top/logs/$name.time"
  local status=$?
  if [ $status -eq 124 ]; then
    echo "TEST top_$name FAIL time-out" >>"$log"
  elif [ $status -ne 0 ]; then
    echo "TEST top_$name FAIL exit status $status" >>"$log"
  elif ! grep -q '^TEST top_scaling ' "$log"; then
    echo "TEST top_$name FAIL no verdict printed" >>"$log"
  fi
}
export -f mixed_run
export top seed TOP_TB_COVERAGE_DIR
printf '%s\n' \
  "scaling_mixed +SCALING_LONG=2" \
  "scaling_mixed_sign2048 +SCALING_LONG=2 +SCALING_LONG_KIND=sign2048" \
  "scaling_mixed_sign4096 +SCALING_LONG=1 +SCALING_LONG_KIND=sign4096 +SCALING_PER_QUEUE=4" |
  xargs -P "${JOBS:-1}" -I{} bash -c 'mixed_run {}'
for name in scaling_mixed scaling_mixed_sign2048 scaling_mixed_sign4096; do
  grep -E '^(TEST|MEASURE)' "$top/logs/$name.log" | sed "s/^TEST top_scaling /TEST top_$name /"
  grep -E '^ERROR' "$top/logs/$name.log" | head -5
  python3 dv/scripts/check_signatures.py --name "top_${name}_python_verify" \
    "$top/$name/top_scaling_signatures.txt"
done
