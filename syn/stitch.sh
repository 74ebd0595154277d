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

# The frontend writes every constant of a black box's body, header constants and
# localparams alike, as parameters of its instances, which the timer cannot read.
# Every part is synthesized at its default size, which is the size at which the
# full block instantiates it, so those lists are dropped for instances of parts,
# and a parameter on any other instance stops the stitch.
# STITCH_ABSTRACTS names parts that enter as timing models instead of netlists.
# STITCH_PARAMS names parameters (module.parameter) that are kept, for a part
# whose sub-modules stay RTL at gate level and need their header parameters.
parts="$(grep -v '^\\' <<< "$modules" | tr '\n' ' ') ${STITCH_ABSTRACTS:-}"
awk -v parts="$parts" -v params="${STITCH_PARAMS:-}" '
  BEGIN {
    n = split(parts, names, " "); for (i = 1; i <= n; i++) part[names[i]] = 1
    n = split(params, names, " "); for (i = 1; i <= n; i++) param[names[i]] = 1
  }
  /^  [A-Za-z_][A-Za-z0-9_$]* #\($/ {
    type = $1
    if (!(type in part)) { print "parameters on an instance of " type > "/dev/stderr"; failed = 1; exit 1 }
    skip = 1
    kept = ""
    next
  }
  skip && /^  \) / {
    sub(/^  \) /, "")
    print "  " type (kept == "" ? "" : " #(" kept ")") " " $0
    skip = 0
    next
  }
  skip {
    name = $1; sub(/^\./, "", name); sub(/\(.*/, "", name)
    if ((type "." name) in param) { value = $1; sub(/,$/, "", value); kept = kept (kept == "" ? "" : ", ") value }
    next
  }
  { print }
  END { if (failed) exit 1 }
' "$@" > "$output.tmp"
mv "$output.tmp" "$output"
echo "$output: $(wc -l <<< "$modules") modules from $# parts"
