#!/usr/bin/env bash
# Prints the source files of a .f list as absolute paths, following -F entries.
set -euo pipefail

expand() {
  local list dir line
  list="$(realpath "$1")"
  dir="$(dirname "$list")"
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "#"* | +incdir+*) ;;
      "-F "*) expand "$dir/${line#-F }" ;;
      *) echo "$dir/$line" ;;
    esac
  done < "$list"
}

expand "$1"
