#!/usr/bin/env bash
set -euo pipefail
list=dv/tests/tests.list
root=$PWD

# RUN ONE TEST
# Plusargs go through as they are. Simulator options are rewritten by the
# COV_SIM_OPTIONS sed script, and a word left over that Verilator cannot take
# fails the test rather than running it in another form.
one() {
  local name=$1 seed=$2 dir=$out/tests/$1 word words args=() start rc
  shift 2
  mkdir -p "$dir"
  read -r -a words <<<"$(sed -E "${COV_SIM_OPTIONS:-}" <<<"$*")"
  for word in "${words[@]}"; do
    case $word in
      *.c | *.cc | *.cpp) ;;
      +*) args+=("$word") ;;
      *)
        echo "coverage: $name: $word has no Verilator form" >"$dir/sim.log"
        echo FAIL >"$dir/result"
        return
        ;;
    esac
  done
  start=$(date +%s)
  (
    echo "test $name: seed $seed ${args[*]}"
    cd "$dir" && timeout "${TEST_TIMEOUT:-900}" "$sim" +verilator+seed+"$seed" "${args[@]}"
  ) >"$dir/sim.log" 2>&1 && rc=0 || rc=$?
  [[ $rc -eq 124 ]] && echo "timeout after ${TEST_TIMEOUT:-900} s" >>"$dir/sim.log"
  echo $(($(date +%s) - start)) >"$dir/seconds"

  # same independent LLR check as the simulator runs
  for dump in "$dir"/llr_dump_*.txt; do
    [[ -e $dump ]] || continue
    "${PYTHON:-python3}" dv/tests/check_llr_scipy.py "$dump" >>"$dir/sim.log" 2>&1 || rc=1
  done
  [[ $rc -eq 0 && -f $dir/coverage.dat ]] && echo PASS >"$dir/result" || echo FAIL >"$dir/result"
}

if [[ ${1:-} == --one ]]; then
  sim=$2 out=$3
  read -r -a line <<<"$4"
  one "${line[@]}"
  exit 0
fi
[[ $# -ge 3 ]] || { echo "usage: $0 SIM OUT_DIR TEST...  (run it by make coverage)" >&2; exit 2; }
sim=$(realpath "$1") out=$2
shift 2

# TEST LINES
tests=$(sed -e 's/#.*//' -e 's/[[:space:]]\+$//' -e '/^[[:space:]]*$/d' "$list")
tests=$(awk 'BEGIN { for (i = 1; i < ARGC; i++) want[ARGV[i]]; ARGC = 1 } $1 in want' "$@" <<<"$tests")
missing=$(comm -23 <(printf '%s\n' "$@" | sort -u) <(awk '{ print $1 }' <<<"$tests" | sort -u))
[[ -z $missing ]] || { echo "coverage: no test named $missing in $list" >&2; exit 1; }
bad=$(awk -v f="$COV_F" -v t="$COV_TOP" '$2 != f || $3 != t { print $1 }' <<<"$tests")
[[ -z $bad ]] || { echo "coverage: not a test of $COV_F with top $COV_TOP: $bad" >&2; exit 1; }

rm -rf "$out/tests" "$out/annotated" "$out/coverage.dat" && mkdir -p "$out/tests"
start=$(date +%s)
awk '{ $2 = ""; $3 = ""; print }' <<<"$tests" |
  xargs -d '\n' -n 1 -P "${JOBS:-$(nproc)}" "$0" --one "$sim" "$out"
wall=$(($(date +%s) - start))

# RESULTS
pass=0 fail=0 data=()
while read -r name _; do
  dir=$out/tests/$name
  if [[ $(cat "$dir/result" 2>/dev/null) == PASS ]]; then
    pass=$((pass + 1)) data+=("$dir/coverage.dat")
    printf 'PASS %-26s %5s s\n' "$name" "$(cat "$dir/seconds")"
  else
    fail=$((fail + 1))
    echo "FAIL $name ($dir/sim.log)"
  fi
done <<<"$tests"
echo "$pass passed, $fail failed, $wall s on ${JOBS:-$(nproc)} jobs"
[[ $pass -gt 0 ]] || exit 1

# MERGE AND SUMMARY
# Points in dv/ and in the macro models are already left out by
# dv/coverage.vlt; the filter keeps the summary to rtl/ if that ever changes.
verilator_coverage --write "$out/coverage.dat" "${data[@]}"
verilator_coverage --annotate "$out/annotated" "$out/coverage.dat" >"$out/annotate.log"
awk -v root="$root/rtl/" '
  /^C / {
    file = $0; sub(/.*\001f\002/, "", file); sub(/\001.*/, "", file)
    type = $0; sub(/.*\001t\002/, "", type); sub(/\001.*/, "", type)
    if (index(file, root) != 1 || index(file, root "macros/") == 1) next
    if (type != "line" && type != "branch") next
    name = substr(file, length(root) + 1)
    files[name]; total[name, type]++
    if ($NF + 0 > 0) hit[name, type]++
  }
  END {
    for (f in files)
      print f, hit[f, "line"] + 0, total[f, "line"] + 0, hit[f, "branch"] + 0, total[f, "branch"] + 0
  }' "$out/coverage.dat" | sort | awk '
  function pct(h, t) { return t ? sprintf("%5.1f%%", 100 * h / t) : "     -" }
  function row(f, lh, lt, bh, bt) {
    printf "%-28s %s %5d/%-5d %s %5d/%-5d\n", f, pct(lh, lt), lh, lt, pct(bh, bt), bh, bt
  }
  BEGIN { printf "%-28s %18s %18s\n", "file", "line", "branch" }
  { row($1, $2, $3, $4, $5); lh += $2; lt += $3; bh += $4; bt += $5 }
  END { row("rtl/ total", lh, lt, bh, bt) }' | tee "$out/summary.txt"
echo "annotated sources in $out/annotated (lines marked %00 are not covered)"
[[ $fail -eq 0 ]]
