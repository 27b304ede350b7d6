#!/usr/bin/env bash
# usage: dv/tests/accuracy_report.sh LIST MIN_RECORDS   after the list's runs, from the repo root
set -euo pipefail
list=${1:?test list}
least=${2:?records per run}
status=0
printf '%-24s %6s %9s %9s %7s %7s %6s\n' test result records "<15 nat" share worst misses
while read -r name _; do
  log=build/test/$name/sim.log
  result=$(cat "build/test/$name/result" 2>/dev/null || echo FAIL)
  line=$(grep '^accuracy: ' "$log" 2>/dev/null | tail -1 || true)
  if [[ -z $line ]]; then
    echo "$name: no accuracy summary in $log"
    status=1
    continue
  fi
  read -r shots checked misses worst beyond < <(sed -E \
    's/^accuracy: ([0-9]+) shots, ([0-9]+) checked, ([0-9]+) misses .*worst ([0-9.]+) LSB within 64 sigma, ([0-9.]+) LSB beyond.*/\1 \2 \3 \4 \5/' <<<"$line")
  if [[ ! $shots =~ ^[0-9]+$ || ! $beyond =~ ^[0-9.]+$ ]]; then
    echo "$name: unparsed summary: $line"
    status=1
    continue
  fi
  awk -v n="$name" -v r="$result" -v s="$shots" -v c="$checked" -v m="$misses" -v w="$worst" -v b="$beyond" \
    'BEGIN { printf "%-24s %6s %9d %9d %6.1f%% %7.4f %6d\n", n, r, s, c, s ? 100 * c / s : 0, (w > b ? w : b), m }'
  [[ $result == PASS && $misses -eq 0 ]] || status=1
  if (( shots < least )); then
    echo "$name: $shots classified records, $least needed"
    status=1
  fi
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list")
exit $status
