#!/usr/bin/env bash
# Joins the netlists of separately synthesized parts into one netlist of a top.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: stitch.sh OUTPUT TOP NETLIST..." >&2
  exit 1
fi
output="$1"
top="$2"
shift 2

for netlist in "$@"; do
  if [ ! -s "$netlist" ]; then
    echo "missing netlist: $netlist" >&2
    exit 1
  fi
done

# Every module once
modules="$(sed -n 's/^module \([^ (]*\).*/\1/p' "$@" | sort)"
duplicates="$(uniq -d <<< "$modules")"
if [ -n "$duplicates" ]; then
  echo "modules defined by more than one part:" >&2
  echo "$duplicates" >&2
  exit 1
fi
if ! grep -qx -- "$top" <<< "$modules"; then
  echo "no module $top in the parts" >&2
  exit 1
fi

cat "$@" > "$output.tmp"
mv "$output.tmp" "$output"
echo "$output: $(wc -l <<< "$modules") modules from $# parts"
