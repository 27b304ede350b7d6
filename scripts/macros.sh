#!/usr/bin/env bash
set -euo pipefail
[[ $# -eq 1 ]] || { echo "usage: $0 MACROS.f  (prints name and model file of each macro)" >&2; exit 2; }
words=$("$(dirname "$0")"/flist.sh "$1")
for f in $words; do
  [[ $f == [-+]* ]] && continue
  [[ -f $f ]] || { echo "macros: missing $f" >&2; exit 1; }
  sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$]*\).*/\1/p' "$f" | sed "s|\$| $f|"
done
