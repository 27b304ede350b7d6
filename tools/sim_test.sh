#!/usr/bin/env bash
set -uo pipefail
set -f
set -- $1
name=$1 list=$2 top=$3 seed=$4
shift 4
root=$PWD dir=build/test/$name
rm -rf "$dir" && mkdir -p "$dir"
extra=()
for w in "$@"; do
  case $w in
    /*) extra+=("$w") ;;
    *.c | *.cc | *.cpp) extra+=("$root/$w") ;;
    # random start state of a test line, start=random:SEED:MODULE
    start=random:*:*)
      start=${w#start=random:}
      extra+=("--two-state=random:${start%%:*}" --two-state-module "${start#*:}")
      ;;
    *) extra+=("$w") ;;
  esac
done
{
  echo "test $name: $list top $top seed $seed ${extra[*]}"
  scripts/flist.sh "$list" >"$dir/files.f" &&
    cd "$dir" &&
    timeout "${TEST_TIMEOUT:-900}" $SIM sim $SIM_FLAGS -f files.f "${extra[@]}" --top "$top" --seed "$seed"
} >"$root/$dir/sim.log" 2>&1
rc=$?
[[ $rc -eq 124 ]] && echo "timeout after ${TEST_TIMEOUT:-900} s" >>"$root/$dir/sim.log"
[[ $rc -eq 0 ]] && echo PASS >"$root/$dir/result" || echo FAIL >"$root/$dir/result"
