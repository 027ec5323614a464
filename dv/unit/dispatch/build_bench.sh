#!/usr/bin/env bash
set -eu
dir=$1
prefix=$2
jobs=$3
shift 3

# FILE LISTS
# A root file is moved when every function it defines is a coroutine of an initial
# block or a trigger helper. Those hold the bench's tasks rather than the model, and
# cost about 40 % less to compile at -O0.
# Grouped output files include the root files, so nothing is moved from a grouped build.
cd "$dir"
moved=()
for file in "$prefix"___024root__[0-9]*.cpp; do
  [ -e "$file" ] || continue
  grep -q "_vm_classes_" "${prefix}_classes.mk" && break
  others=$(grep -o "^[A-Za-z].* ${prefix}___024root___[A-Za-z0-9_]*(" "$file" \
    | grep -v -E "___(eval_initial__TOP__Vtiming|_VbeforeTrig_)" || true)
  defined=$(grep -c "^[A-Za-z].* ${prefix}___024root___[A-Za-z0-9_]*(" "$file" || true)
  if [ -z "$others" ] && [ "$defined" -gt 0 ]; then
    moved+=("${file%.cpp}")
  fi
done

# Files under 20 kB are compiled together, one unit for each level, because loading the
# precompiled header takes longer than compiling any of them
fast=()
slow=()
small_fast=()
small_slow=()
while read -r name; do
  case " ${moved[*]} " in
    *" $name "*) slow+=("$name") ;;
    *) if [ "$(stat -c %s "$name.cpp")" -lt 20000 ]; then small_fast+=("$name"); else fast+=("$name"); fi ;;
  esac
done < <(sed -n '/^VM_CLASSES_FAST += /,/^$/p' "${prefix}_classes.mk" | sed -n 's/^  \([^ ]*\) \\$/\1/p')
while read -r name; do
  if [ "$(stat -c %s "$name.cpp")" -lt 20000 ]; then small_slow+=("$name"); else slow+=("$name"); fi
done < <(sed -n '/^VM_CLASSES_SLOW += /,/^$/p' "${prefix}_classes.mk" | sed -n 's/^  \([^ ]*\) \\$/\1/p')

if [ ${#small_fast[@]} -gt 0 ]; then
  printf '#include "%s.cpp"\n' "${small_fast[@]}" >"${prefix}__small.cpp"
  fast+=("${prefix}__small")
fi
if [ ${#small_slow[@]} -gt 0 ]; then
  printf '#include "%s.cpp"\n' "${small_slow[@]}" >"${prefix}__small__Slow.cpp"
  slow+=("${prefix}__small__Slow")
fi

# BUILD
echo "${#moved[@]} coroutine files at the slow level: ${moved[*]}"
echo "${#small_fast[@]} and ${#small_slow[@]} small files compiled together"
make -f "$prefix.mk" -j "$jobs" VM_CLASSES_FAST="${fast[*]}" VM_CLASSES_SLOW="${slow[*]}" "$@"
