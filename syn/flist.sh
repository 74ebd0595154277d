#!/usr/bin/env bash
# Prints the source files of .f lists as absolute paths, following -F entries.
set -euo pipefail

expand() {
  local list dir line
  list="$(realpath "$1")"
  dir="$(dirname "$list")"
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "#"* | +incdir+*) ;;
      "-F "*) expand "$dir/${line#-F }" ;;
      *)
        if [ ! -f "$dir/$line" ]; then
          echo "missing source: $dir/$line" >&2
          exit 1
        fi
        echo "$dir/$line"
        ;;
    esac
  done < "$list"
}

for list in "$@"; do
  expand "$list"
done
