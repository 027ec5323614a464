#!/usr/bin/env bash
# Build the msl_dma testbench and run every case in its own process
set -u
build=$1
shift
seed=${SEED:-1}
mkdir -p "$build"
# The model is built without optimization: the cases run in seconds and the build dominates.
# The runtime library keeps -O1, so its objects come from ccache when another bench built them.
# The DFG pass is off to keep the C++ of unchanged modules the same after a one-line change.
# OPT_SLOW repeats the -fno-inline that -O0 implies. Otherwise both precompiled headers have
# the same command, ccache keeps one of them for both, and since GCC writes a different
# header each time, the objects of the other half miss the cache in a mutant copy.
verilator --cc --exe --main --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -fno-dfg \
  --x-assign unique --x-initial unique -j "${JOBS:-4}" \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
  -Mdir "$build/obj" -o Vtb_dma --top-module tb_dma -Irtl/pkg ${DMA_COVERAGE:-} \
  -f rtl/common.f -f rtl/lib/lib_chk.f -f rtl/host/dma.f -f rtl/host/dma_chk.f \
  dv/unit/dma/dma_axi_if.sv dv/unit/dma/dma_tb_pkg.sv dv/unit/dma/tb_dma.sv &&
  dv/unit/dispatch/build_bench.sh "$build/obj" Vtb_dma "${JOBS:-4}" OPT_FAST=-O0 "OPT_SLOW=-O0 -fno-inline" \
    OPT_GLOBAL=-O1 ||
  { echo "TEST dma_build FAIL testbench did not compile"; exit 1; }
for name in "$@"; do
  out=$("$build/obj/Vtb_dma" +case="$name" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    ${DMA_COVERAGE:+"+verilator+coverage+file+$DMA_COVERAGE_DIR/test-dma-$name.dat"} 2>&1)
  status=$?
  echo "$out" | grep -v '^TEST '
  verdict=$(echo "$out" | grep "^TEST dma_$name " || true)
  if [ $status -ne 0 ] || [ -z "$verdict" ]; then
    echo "TEST dma_$name FAIL exit status $status without a verdict or with an assertion"
  else
    echo "$verdict"
  fi
done
