#!/usr/bin/env bash
set -euo pipefail
list=dv/tests/tests.list
known=dv/tests/known_failing.list
[[ -f $list ]] || { echo "run_tests: missing $list" >&2; exit 1; }
[[ -n ${SIM_TEST:-} ]] || { echo "run_tests: SIM_TEST is not set (run it by make test)" >&2; exit 1; }

tests=$(sed -e 's/#.*//' -e 's/[[:space:]]\+$//' -e '/^[[:space:]]*$/d' "$list")
[[ -n $tests ]] || { echo "run_tests: no test in $list" >&2; exit 1; }
bad=$(awk 'NF < 4 || $1 !~ /^[A-Za-z0-9_][A-Za-z0-9_.-]*$/ || $4 !~ /^[0-9]+$/' <<<"$tests")
[[ -z $bad ]] || { echo "run_tests: malformed line (NAME LIST.f TOP SEED ..): $bad" >&2; exit 1; }
dup=$(awk '{print $1}' <<<"$tests" | sort | uniq -d)
[[ -z $dup ]] || { echo "run_tests: test named twice: $dup" >&2; exit 1; }
if [[ $# -gt 0 ]]; then
  tests=$(awk 'BEGIN { for (i = 1; i < ARGC; i++) want[ARGV[i]]; ARGC = 1 } $1 in want' "$@" <<<"$tests")
  [[ -n $tests ]] || { echo "run_tests: no test named $*" >&2; exit 1; }
fi

xargs -d '\n' -n 1 -P "${JOBS:-$(nproc)}" "$SIM_TEST" <<<"$tests"

# independent LLR check of every shot dump
while read -r name _; do
  dir=build/test/$name
  for dump in "$dir"/llr_dump_*.txt; do
    [[ -e $dump ]] || continue
    "${PYTHON:-python3}" dv/tests/check_llr_scipy.py "$dump" >>"$dir/sim.log" 2>&1 || echo FAIL >"$dir/result"
  done
done <<<"$tests"

# spur check of every NCO series dump; a test given +nco_dump=FILE must leave FILE, named
# nco_dump_*.txt so that the loop finds it
while read -r name _ _ _ rest; do
  dir=build/test/$name
  for dump in "$dir"/nco_dump_*.txt; do
    [[ -e $dump ]] || continue
    "${PYTHON:-python3}" dv/tests/check_nco_spurs.py "$dump" >>"$dir/sim.log" 2>&1 || echo FAIL >"$dir/result"
  done
  for word in $rest; do
    [[ $word == +nco_dump=* ]] || continue
    file=${word#+nco_dump=}
    if [[ $file != nco_dump_*.txt || ! -s $dir/$file ]]; then
      echo "run_tests: no spur dump $file (a dump named nco_dump_*.txt)" >>"$dir/sim.log"
      echo FAIL >"$dir/result"
    fi
  done
done <<<"$tests"

pass=0 fail=0 kfail=0 hard=0
while read -r name _; do
  result=$(cat "build/test/$name/result" 2>/dev/null || echo FAIL)
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null || true)
  if [[ $result == PASS ]]; then
    pass=$((pass + 1))
    echo "PASS $name${reason:+ (listed as known failing: remove it from $known)}"
  elif [[ -n $reason ]]; then
    fail=$((fail + 1)) kfail=$((kfail + 1))
    echo "KNOWN-FAIL $name: $reason"
  else
    fail=$((fail + 1)) hard=$((hard + 1))
    echo "FAIL $name (build/test/$name/sim.log)"
  fi
done <<<"$tests"
[[ $kfail -eq 0 ]] || echo "$kfail known failing, counted in failed"
echo "$pass passed, $fail failed"
[[ $hard -eq 0 ]]
