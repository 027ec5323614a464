#!/usr/bin/env bash
set -u

# PRECOMPILED HEADER OUTPUT
output=""
header=0
previous=""
for arg in "$@"; do
  [ "$previous" = "-o" ] && output=$arg
  [ "$previous" = "-x" ] && [[ $arg == *-header ]] && header=1
  previous=$arg
done
if [ $header -eq 0 ] || [[ $output != *.gch ]]; then
  exec ccache "$@"
fi

# A stale checksum beside a new .gch would give objects of another header, so it goes first
rm -f "$output.sum"
ccache "$@" || exit

# CHECKSUM OF THE HEADER
# GCC does not write the same .gch bytes twice, and ccache hashes the .gch into the key of every
# object that includes it. So a copy of the tree whose .gch was compiled again would miss the cache
# on every file. With CCACHE_PCH_EXTSUM set, ccache hashes <header>.gch.sum instead,
# written here from the header's preprocessed text and flags. The text has no line markers, so
# it holds no path of the copy.
flags=()
skip=0
for arg in "$@"; do
  if [ $skip -eq 1 ]; then
    skip=0
    continue
  fi
  case $arg in
    -o | -MF | -MT | -MQ) skip=1 ;;
    -c | -MD | -MMD | -MP) ;;
    *) flags+=("$arg") ;;
  esac
done
# Without the checksum ccache falls back to the .gch bytes, and a mutant copy misses on every
# object, so the build log says so
text=$output.sum.text
if ! { "${flags[@]}" -E -P -o "$text" &&
  { printf '%s\n' "${flags[@]}"; cat "$text"; } | sha256sum | cut -d' ' -f1 >"$output.sum.tmp" &&
  mv "$output.sum.tmp" "$output.sum"; }; then
  echo "objcache.sh: no checksum of $output, its objects are keyed on the .gch bytes" >&2
fi
rm -f "$text" "$output.sum.tmp"
exit 0
