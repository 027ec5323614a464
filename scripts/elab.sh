#!/usr/bin/env bash
set -eu
unit=$1
out=$2
mkdir -p "$out"

# READ
# The engine has interface ports, which read_slang cannot black-box, so a build top is read with its
# hierarchy and the engine modules are made black boxes there. The engine is checked on its own.
case $unit in
  engine)
    read="read_slang --no-proc --allow-toplevel-iface-ports --top msl_engine -f rtl/msl_pke.f"
    top=msl_engine
    ;;
  dpu)
    read="read_slang --no-proc --keep-hierarchy --top msl_pke -f rtl/msl_pke.f
blackbox msl_engine\$*"
    top=msl_pke
    ;;
  rot)
    read="read_slang --no-proc --keep-hierarchy --top msl_pke_rot -f rtl/msl_pke_rot.f
blackbox msl_engine\$*"
    top=msl_pke_rot
    ;;
  *)
    echo "elab: no unit $unit"
    exit 1
    ;;
esac

# CHECKS
# The frontend ties every bit of a variable that nothing assigns to x through a buffer, which the
# check pass counts as a driver. Those x bits become \$anyconst cells here, so that they are caught.
cat >"$out/$unit.ys" <<EOF
$read
hierarchy -check -top $top
select -set tied t:\$buf w:* %co1:+[A] %d
setundef -anyconst @tied
select -assert-none t:\$anyconst %co3 w:* %i
proc -noopt
flatten
check -assert -nolatches
EOF
yosys -q -l "$out/$unit.log" -s "$out/$unit.ys"
echo "elab: $unit has no latch, combinational loop, undriven or multiply driven net"
