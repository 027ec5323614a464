#!/usr/bin/env bash
# Long top-level runs: the four-engine build takes every listed test, and the
# scaling test runs again on a one-engine build to give the ratio, and on the
# four-engine build beside RSA_PUBLIC jobs at the head of four more queues.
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

# signs beside long jobs, in a folder of its own so the signature file stays
if [ "${TOP_SCALING_MIXED:-1}" = 0 ]; then
  exit 0
fi
mixed="$top/mixed"
mkdir -p "$mixed"
rm -f "$mixed/top_scaling_signatures.txt"
timeout "${TOP_TB_TIMEOUT:-900}" "$top/obj/msl_tb_top" +TEST=scaling +SCALING_LONG=2 +SEED="$seed" \
  +OUT="$mixed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  ${TOP_TB_COVERAGE_DIR:+"+verilator+coverage+file+$TOP_TB_COVERAGE_DIR/$(basename "$top")_scaling_mixed.dat"} \
  >"$top/logs/scaling_mixed.log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  echo "TEST top_scaling_mixed FAIL time-out"
elif [ $status -ne 0 ]; then
  echo "TEST top_scaling_mixed FAIL exit status $status"
elif ! grep -q '^TEST top_scaling ' "$top/logs/scaling_mixed.log"; then
  echo "TEST top_scaling_mixed FAIL no verdict printed"
fi
grep -E '^(TEST|MEASURE)' "$top/logs/scaling_mixed.log" | sed 's/^TEST top_scaling /TEST top_scaling_mixed /'
grep -E '^ERROR' "$top/logs/scaling_mixed.log" | head -5
python3 dv/scripts/check_signatures.py --name top_scaling_mixed_python_verify "$mixed/top_scaling_signatures.txt"
