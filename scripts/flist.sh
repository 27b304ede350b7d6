#!/usr/bin/env bash
set -euo pipefail
set -f
abs() { case $1 in /*) echo "$1" ;; *) echo "$2/$1" ;; esac; }
flat() {
  local list=$1 base=$2 tok want=
  [[ -f $list ]] || { echo "flist: missing file list $list" >&2; exit 1; }
  for tok in $(sed -e 's#//.*##' -e 's/#.*//' "$list"); do
    if [[ -n $want ]]; then
      case $want in
        -f) flat "$(abs "$tok" "$PWD")" "$PWD" ;;
        -F) flat "$(abs "$tok" "$base")" "$(dirname "$(abs "$tok" "$base")")" ;;
        *) echo "$want $(abs "$tok" "$base")" ;;
      esac
      want=
      continue
    fi
    case $tok in
      -f | -F | -v | -y | -I) want=$tok ;;
      +incdir+*)
        local d
        for d in $(tr '+' ' ' <<<"${tok#+incdir+}"); do echo "+incdir+$(abs "$d" "$base")"; done ;;
      -I*) echo "+incdir+$(abs "${tok#-I}" "$base")" ;;
      -* | +*) echo "$tok" ;;
      *) abs "$tok" "$base" ;;
    esac
  done
  [[ -z $want ]] || { echo "flist: $want without a value in $list" >&2; exit 1; }
}
[[ $# -eq 1 ]] || { echo "usage: $0 LIST.f  (prints its words, paths made absolute)" >&2; exit 2; }
flat "$1" "$PWD"
