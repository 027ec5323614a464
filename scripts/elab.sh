#!/usr/bin/env bash
set -eu
out=${1:-build/elab}
jobs=${2:-$(nproc)}
shift $(($# < 2 ? $# : 2))
targets=("$@")
[ ${#targets[@]} -gt 0 ] || targets=(dpu rot)
builds=(dpu=msl_pke rot=msl_pke_rot)
lists=(rtl/msl_pke.f rtl/msl_pke_rot.f)
mkdir -p "$out"

# SHARED READ AND CHECKS
# The two targets run side by side in CI. The first one to take the lock reads and checks
# both builds, and the other reuses that run when sources, scripts and Yosys are unchanged.
exec 9>"$out.lock"
flock 9
files=$(python3 scripts/elab_report.py files "${lists[@]}")
# shellcheck disable=SC2086
stamp=$({ cat $files scripts/elab.sh scripts/elab_report.py; yosys -V; } | sha256sum | cut -c1-16)
if [ "$(cat "$out/done" 2>/dev/null)" != "$stamp" ]; then
  rm -rf "${out:?}"/*
  echo "$files" >"$out/sources.f"

  # Processes are left for the check parts, so only one copy of each module is lowered
  yosys -q -l "$out/read.log" -p "
    read_slang --no-proc --keep-hierarchy --top msl_pke --top msl_pke_rot -f $out/sources.f
    write_rtlil $out/design.il"
  python3 scripts/elab_report.py plan "$out" "$out/design.il" "$jobs" "${builds[@]}"

  pids=()
  for part in "$out"/part_*.il; do
    index=${part##*_}
    index=${index%.il}
    (
      yosys -q -l "$out/lower_$index.log" -s "$out/lower_$index.ys" >/dev/null
      python3 scripts/elab_report.py slice "$out/lowered_$index.il" "$out/sliced_$index.il"
      yosys -q -l "$out/check_$index.log" -s "$out/check_$index.ys" >/dev/null
    ) &
    pids+=($!)
  done
  status=0
  for pid in "${pids[@]}"; do
    wait "$pid" || status=1
  done
  [ $status -ne 0 ] || echo "$stamp" >"$out/done"
fi
flock -u 9

# VERDICT
status=0
for build in "${targets[@]}"; do
  python3 scripts/elab_report.py report "$out" "$build" || status=1
done
exit $status
