#!/usr/bin/env bash
set -u
out=$1
seed=$2
shift 2
tests=("$@")
verilator=${VERILATOR:-verilator}
jobs=${JOBS:-$(nproc)}
# Wall-clock guard against a hung process only; every test has its own cycle
# watchdog. The longest CI runs, ec_verify and rsa_fault, take about 110
# CPU-seconds each, so the guard allows for a loaded machine.
limit=${TOP_TB_TIMEOUT:-1800}
params=()
if [ -n "${TOP_TB_ENGINES:-}" ]; then
  params=(-GNUM_ENGINES="$TOP_TB_ENGINES")
fi
mkdir -p "$out/logs"

# register header against the specification tables
if [ "${TOP_TB_HEADER:-1}" = 1 ]; then
  if gcc -std=c11 -Wall -Werror -Isw -o "$out/regs_header_check" dv/tb/regs_header_check.c; then
    "$out/regs_header_check" || echo "TEST top_regs_header FAIL check program exit status $?"
  else
    echo "TEST top_regs_header FAIL check program does not build"
  fi
fi

# The build is skipped when a shared one was made before (TOP_TB_BUILD=0), and
# a failed build removes the binary, so no run takes a stale one.
if [ "${TOP_TB_BUILD:-1}" = 1 ]; then
  for list in rtl/msl_pke.f rtl/msl_pke_chk.f; do
    if [ ! -f "$list" ]; then
      rm -f "$out/obj/msl_tb_top"
      echo "TEST top_build FAIL $list is missing"
      exit 1
    fi
  done
  # The build leaves the jobserver of a calling make, which hands it one job at a
  # time while other goals run, and compiles with its own JOBS. Modules are not
  # inlined, which gives two thirds of the C++ of the inlined build. Verilator
  # still orders each engine instance on its own, so the four engines have four
  # copies of the per-cycle code (67 of the 85 MB of C++). Per-cycle code is
  # compiled at -O1, which took about three quarters of the compile time of -O2
  # and simulated no slower when both builds ran the same tests side by side.
  # Functions are split at 3,000 statements instead of 20,000. GCC then took a
  # fifth less time, and the ecdh test ran no slower.
  if ! env -u MAKEFLAGS -u MFLAGS "$verilator" --binary --timing --assert -O2 --inline-mult 1 --output-split-cfuncs 3000 -Wno-fatal -j "$jobs" --x-assign unique --x-initial unique ${TOP_TB_COVERAGE:-} \
      -MAKEFLAGS "OPT_FAST=${TOP_TB_OPT_FAST:--O1} OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lcrypto -Irtl/pkg -Idv/common -Idv/tb --top-module msl_tb_top "${params[@]}" \
      --Mdir "$out/obj" -o msl_tb_top \
      -f rtl/msl_pke.f -f rtl/msl_pke_chk.f dv/common/msl_ossl_pkg.sv dv/common/msl_ossl_dpi.c dv/common/msl_ossl_point.c \
      dv/tb/msl_tb_if.sv dv/tb/msl_tb_pkg.sv dv/tb/msl_tb_top.sv >"$out/build.log" 2>&1; then
    rm -f "$out/obj/msl_tb_top"
    tail -20 "$out/build.log"
    echo "TEST top_build FAIL Verilator build, see $out/build.log"
    exit 1
  fi
fi
if [ ! -x "$out/obj/msl_tb_top" ]; then
  echo "TEST top_build FAIL no testbench binary, see $out/build.log"
  exit 1
fi
if [ "${TOP_TB_RUN:-1}" = 0 ]; then
  exit 0
fi

run_one() {
  local name=$1
  local log="$out/logs/$name.log"
  rm -f "$out/top_${name}_signatures.txt"
  local TIMEFORMAT="%R %U %S"
  { time timeout "$limit" "$out/obj/msl_tb_top" +TEST="$name" +SEED="$seed" +OUT="$out" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" ${TOP_TB_PLUSARGS:-} \
    ${TOP_TB_COVERAGE_DIR:+"+verilator+coverage+file+$TOP_TB_COVERAGE_DIR/$(basename "$out")_$name.dat"} >"$log" 2>&1; } 2>"$out/logs/$name.time"
  local status=$?
  if [ $status -eq 124 ]; then
    echo "TEST top_$name FAIL time-out after $limit s" >>"$log"
  elif [ $status -ne 0 ]; then
    local reason
    reason=$(grep -m1 -E '%Error|%Fatal' "$log" | cut -c1-200)
    echo "TEST top_$name FAIL exit status $status ${reason}" >>"$log"
  elif ! grep -q "^TEST top_$name " "$log"; then
    echo "TEST top_$name FAIL no verdict printed" >>"$log"
  fi
}
export -f run_one
export out seed limit TOP_TB_PLUSARGS TOP_TB_COVERAGE_DIR
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

for name in "${tests[@]}"; do
  grep -E '^(TEST|MEASURE)' "$out/logs/$name.log"
  grep -E '^ERROR' "$out/logs/$name.log" | head -5
done

# every signature of a run is verified again outside the simulator
for name in sign ctime random scaling flr_stages tamper_stages flr_all_vfs rsa_sign rsa_pq rsa_short sign_curves \
  meet_enable_rise meet_key_load; do
  if printf '%s\n' "${tests[@]}" | grep -qx "$name"; then
    python3 dv/scripts/check_signatures.py --name "top_${name}_python_verify" \
      "$out/top_${name}_signatures.txt"
  fi
done
exit 0
