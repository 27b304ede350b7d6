#!/usr/bin/env bash
set -euo pipefail
list=dv/tests/tests.list
known=dv/tests/known_failing_verilator.list
skipped=dv/tests/no_verilator.list
root=$PWD
jobs=${JOBS:-$(nproc)}
minimum=${COV_MIN:-90}

# BUILD ONE TESTBENCH
# A bench is a file list and top. Its C sources are those of all its test lines, and the files
# of LIST_coverage.f beside its file list (cover points, waivers) are compiled in. Verilator
# skips its own step when no source changed, and its make rebuilds only what did. The C++ is
# split into many files and functions so that the compile runs in parallel and no single
# function dominates it. Each step's wall and CPU time go to TIMES in the bench folder. The C++
# is compiled at COV_OPT, or at the level that COV_OPT_BENCHES gives the bench (BENCH=LEVEL).
build() {
  local bench=$1 flist=$2 top=$3 dir cover runtime copy opt=${COV_OPT:--O0} pair
  local TIMEFORMAT
  shift 3
  for pair in ${COV_OPT_BENCHES:-}; do
    [[ ${pair%%=*} != "$bench" ]] || opt=${pair#*=}
  done
  dir=${COV_BENCH_DIR:-$out/bench}/$bench
  mkdir -p "$dir"
  cover=${flist%.f}_coverage.f
  {
    scripts/flist.sh "$flist"
    [[ ! -f $cover ]] || scripts/flist.sh "$cover"
  } >"$dir/files.f"
  echo FAIL >"$dir/result"
  TIMEFORMAT="verilate %R s wall, %U s user, %S s sys, load $(cut -d' ' -f1 /proc/loadavg)"
  { time verilator --main --exe --timing --assert --coverage-line --coverage-user -Wno-lint -Wno-style \
    --verilate-jobs 1 --output-split "${COV_SPLIT:-20000}" \
    --output-split-cfuncs "${COV_SPLIT_CFUNCS:-2000}" --top-module "$top" -Mdir "$dir/obj" -o sim \
    "$root/dv/coverage.vlt" -f "$dir/files.f" "${@/#/$root/}" >"$dir/build.log" 2>&1; } 2>"$dir/times" ||
    return 0
  # make does not see a change of level, so the objects of another level are removed
  if [[ $(cat "$dir/opt" 2>/dev/null) != "$opt" ]]; then
    rm -f "$dir"/obj/*.o "$dir"/obj/*.gch "$dir/obj/sim"
    echo "$opt" >"$dir/opt"
  fi
  # Verilator's runtime is compiled with the same options for every bench, so its objects are
  # compiled once and copied into the other benches. The copies are newer than the bench's
  # makefile, on which make makes them depend.
  runtime=${COV_BENCH_DIR:-$out/bench}/.runtime
  if [[ -d $runtime ]]; then cp "$runtime"/verilated* "$dir/obj/"; fi
  # The test sequence of a top-level bench ends up in one coroutine of several megabytes, which
  # no split can cut. gcc's optimizer time grows steeply with function size and the sequence
  # runs seldom, so a C++ file over COV_BIG_FILE bytes is compiled as the slow files are, with
  # no optimization and their precompiled header.
  find "$dir/obj" -name "V$top*.cpp" -size +"${COV_BIG_FILE:-4000000}"c -printf '%f\n' |
    sed 's/\.cpp$/.o/' | while read -r object; do
      echo "$object: override OPT_FAST = \$(OPT_SLOW)"
      echo "$object: override VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
      echo "$object: \$(VK_PCH_H).slow.gch"
    done >"$dir/obj/big_files.mk"
  TIMEFORMAT="compile %R s wall, %U s user, %S s sys, load $(cut -d' ' -f1 /proc/loadavg), OPT_FAST $opt"
  { time make -C "$dir/obj" -f "V$top.mk" -f big_files.mk -j "${COV_BUILD_JOBS:-$jobs}" \
    OPT_FAST="$opt" >>"$dir/build.log" 2>&1; } 2>>"$dir/times" || return 0
  if [[ ! -d $runtime ]]; then
    copy=$(mktemp -d "$runtime.XXXXXX")
    cp -p "$dir"/obj/verilated*.o "$dir"/obj/verilated*.d "$copy/"
    mv -T "$copy" "$runtime" 2>/dev/null || rm -rf "$copy"
  fi
  echo PASS >"$dir/result"
}

# RUN ONE TEST
# Plusargs go through as they are. The random start word is rewritten by the COV_SIM_OPTIONS sed
# script, and a word left over that Verilator cannot take fails the test rather than running it
# in another form.
one() {
  local name=$1 flist=$2 top=$3 seed=$4 dir=$out/tests/$1 word words args=() start rc file
  local benches=${COV_BENCH_DIR:-$out/bench} sim
  shift 4
  sim=$benches/$top/obj/sim
  rm -rf "$dir" && mkdir -p "$dir"
  echo FAIL >"$dir/result"
  if [[ $(cat "$benches/$top/result" 2>/dev/null) != PASS ]]; then
    echo "coverage: $name: $flist with top $top did not build ($benches/$top/build.log)" >"$dir/sim.log"
    return
  fi
  read -r -a words <<<"$(sed -E "${COV_SIM_OPTIONS:-}" <<<"$*")"
  for word in "${words[@]}"; do
    case $word in
      *.c | *.cc | *.cpp) ;;
      +*) args+=("$word") ;;
      *)
        echo "coverage: $name: $word has no Verilator form" >"$dir/sim.log"
        return
        ;;
    esac
  done
  start=$(date +%s)
  TIMEFORMAT='%U %S'
  # the inner group keeps the time report out of the log
  { time { (
    echo "test $name: seed $seed ${args[*]}"
    cd "$dir" && timeout "${TEST_TIMEOUT:-900}" "$sim" +verilator+seed+"$seed" "${args[@]}"
  ) >"$dir/sim.log" 2>&1; }; } 2>"$dir/cpu" && rc=0 || rc=$?
  [[ $rc -ne 124 ]] || echo "timeout after ${TEST_TIMEOUT:-900} s" >>"$dir/sim.log"
  echo $(($(date +%s) - start)) >"$dir/seconds"

  # the same independent checks as in the simulator's runs
  for file in "$dir"/llr_dump_*.txt; do
    [[ -e $file ]] || continue
    "${PYTHON:-python3}" dv/tests/check_llr_scipy.py "$file" >>"$dir/sim.log" 2>&1 || rc=1
  done
  for word in "${args[@]}"; do
    [[ $word == +nco_dump=* ]] || continue
    file=$dir/${word#+nco_dump=}
    if [[ -s $file ]]; then
      "${PYTHON:-python3}" dv/tests/check_nco_spurs.py "$file" >>"$dir/sim.log" 2>&1 || rc=1
    else
      echo "coverage: no spur dump $file" >>"$dir/sim.log" && rc=1
    fi
  done
  [[ $rc -ne 0 || ! -f $dir/coverage.dat ]] || echo PASS >"$dir/result"
}

case ${1:-} in
  --build)
    out=$2
    shift 2
    build "$@"
    exit 0
    ;;
  --one)
    out=$2
    read -r -a line <<<"$3"
    one "${line[@]}"
    exit 0
    ;;
esac
# With --report, the runs already in OUT_DIR are summed up again without a build or run. With
# --build-tops, only the benches of the named tops are built, as the full run builds them.
report=0 build_tops=0
[[ ${1:-} != --report ]] || { report=1 && shift; }
[[ ${1:-} != --build-tops ]] || { build_tops=1 && shift; }
[[ $# -ge 1 ]] || { echo "usage: $0 [--report | --build-tops] OUT_DIR [TEST... | TOP...]  (run it by make coverage)" >&2; exit 2; }
out=$1
shift
mkdir -p "$out"
out=$(realpath "$out")
bench_dir=$(realpath -m "${COV_BENCH_DIR:-$out/bench}")
export COV_BENCH_DIR=$bench_dir
for f in "$list" "$known" "$skipped"; do
  [[ -f $f ]] || { echo "coverage: missing $f" >&2; exit 1; }
done

# TEST LINES
strip() { sed -e 's/#.*//' -e 's/[[:space:]]\+$//' -e '/^[[:space:]]*$/d' "$1"; }
tests=$(strip "$list")
if [[ $build_tops -eq 1 ]]; then
  tops=("$@")
  set --
fi
if [[ $# -gt 0 ]]; then
  tests=$(awk 'BEGIN { for (i = 1; i < ARGC; i++) want[ARGV[i]] = i; ARGC = 1 } $1 in want { print want[$1], $0 }' \
    "$@" <<<"$tests" | sort -n | cut -d' ' -f2-)
  missing=$(comm -23 <(printf '%s\n' "$@" | sort -u) <(awk '{ print $1 }' <<<"$tests" | sort -u))
  [[ -z $missing ]] || { echo "coverage: no test named $missing in $list" >&2; exit 1; }
fi

# Tests and benches that Verilator does not run are named with their reason.
not_run=$(strip "$skipped")
while read -r name reason; do
  [[ -n $name ]] || continue
  hits=$(awk -v n="$name" '$1 == n || $3 == n { print $1 }' <<<"$tests" | xargs)
  [[ -z $hits ]] || echo "not run in Verilator: $name ($hits): $reason"
done <<<"$not_run"
tests=$(awk 'NR == FNR { skip[$1]; next } !($1 in skip) && !($3 in skip)' <(echo "$not_run") - <<<"$tests")
[[ -n $tests ]] || { echo "coverage: no test left to run" >&2; exit 1; }
benches=$(awk '{ for (i = 5; i <= NF; i++) if ($i ~ /\.(c|cc|cpp)$/ && !(($3, $i) in seen)) {
    seen[$3, $i]; c[$3] = c[$3] " " $i }
  if (!($3 in list)) { list[$3] = $2; order[++n] = $3 } }
  END { for (k = 1; k <= n; k++) print order[k], list[order[k]], order[k] c[order[k]] }' <<<"$tests")
twice=$(awk '{ print $2 }' <<<"$benches" | sort | uniq -d)
[[ -z $twice ]] || { echo "coverage: file list with two tops: $twice" >&2; exit 1; }
twice=$(awk '{ print $3, $2 }' <<<"$tests" | sort -u | awk '{ print $1 }' | uniq -d)
[[ -z $twice ]] || { echo "coverage: top with two file lists: $twice" >&2; exit 1; }

if [[ $build_tops -eq 1 ]]; then
  benches=$(awk 'BEGIN { for (i = 1; i < ARGC; i++) want[ARGV[i]]; ARGC = 1 } $1 in want' "${tops[@]}" <<<"$benches")
  [[ $(wc -l <<<"$benches") -eq ${#tops[@]} ]] || { echo "coverage: not every top of ${tops[*]} is in $list" >&2; exit 1; }
  mkdir -p "$bench_dir"
  xargs -d '\n' -n 1 -P "$jobs" bash -c '"$0" --build "$1" $2' "$0" "$out" <<<"$benches"
  status=0
  while read -r bench _; do
    [[ $(cat "$bench_dir/$bench/result") == PASS ]] || { echo "BUILD FAILED $bench ($bench_dir/$bench/build.log)"; status=1; }
  done <<<"$benches"
  exit $status
fi

# BUILD AND RUN
built=0 ran=0
if [[ $report -eq 0 ]]; then
  rm -rf "$out/tests" "$out/merged" "$out/coverage.dat" "$out/annotated" && mkdir -p "$out/tests" "$bench_dir"
  start=$(date +%s)
  xargs -d '\n' -n 1 -P "$jobs" bash -c '"$0" --build "$1" $2' "$0" "$out" <<<"$benches"
  built=$(($(date +%s) - start))
  while read -r bench _; do
    [[ $(cat "$bench_dir/$bench/result") == PASS ]] || echo "BUILD FAILED $bench ($bench_dir/$bench/build.log)"
  done <<<"$benches"
  xargs -d '\n' -n 1 -P "$jobs" "$0" --one "$out" <<<"$tests"
  ran=$(($(date +%s) - start - built))
fi

# RESULTS
pass=0 fail=0 kfail=0 hard=0
declare -A data known_only
while read -r name _ top _; do
  dir=$out/tests/$name
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known")
  if [[ $(cat "$dir/result" 2>/dev/null) == PASS ]]; then
    pass=$((pass + 1))
    data[$top]+=" $dir/coverage.dat"
    printf 'PASS %-26s %5s s%s\n' "$name" "$(cat "$dir/seconds")" \
      "${reason:+ (listed as known failing in Verilator: remove it from $known)}"
  elif [[ -n $reason ]]; then
    fail=$((fail + 1)) kfail=$((kfail + 1)) known_only[$top]=1
    echo "KNOWN-FAIL $name: $reason"
  else
    fail=$((fail + 1)) hard=$((hard + 1))
    echo "FAIL $name ($dir/sim.log)"
  fi
done <<<"$tests"
run_cpu=$(awk '{ s += $1 + $2 } END { printf "%.0f", s }' "$out"/tests/*/cpu 2>/dev/null)
echo "coverage: $pass passed, $fail failed ($kfail known), builds $built s and runs $ran s on $jobs jobs," \
  "runs ${run_cpu:-0} CPU s"
while read -r bench _; do
  if [[ -f $bench_dir/$bench/times ]]; then sed "s/^/coverage: $bench /" "$bench_dir/$bench/times"; fi
done <<<"$benches"
status=0
[[ $hard -eq 0 ]] || status=1

# MERGE
# Each bench is merged on its own for its cover points, then all of them for lines and branches.
mkdir -p "$out/merged"
benches_data=()
while read -r bench _; do
  if [[ -z ${data[$bench]:-} ]]; then
    echo "coverage: no passing test of $bench"
    [[ -n ${known_only[$bench]:-} ]] || status=1
    continue
  fi
  # shellcheck disable=SC2086
  verilator_coverage --write "$out/merged/$bench.dat" ${data[$bench]}
  benches_data+=("$out/merged/$bench.dat")
done <<<"$benches"
[[ ${#benches_data[@]} -gt 0 ]] || exit 1
verilator_coverage --write "$out/coverage.dat" "${benches_data[@]}"
verilator_coverage --annotate "$out/annotated" "$out/coverage.dat" >"$out/annotate.log"

# LINES AND BRANCHES
# A point is a source location, so instances, parameter sets and benches that reach it are
# counted once. Files of each build come from its file list.
for build in iq adc; do
  scripts/flist.sh rtl/zq_$build.f | sed -n "s#^$root/rtl/#$build #p"
done >"$out/builds.txt"
awk -v root="$root/rtl/" -v minimum="$minimum" -v summary="$out/summary.txt" '
  function fail(message) { print "coverage: " message > "/dev/stderr"; bad = 1 }
  function pct(h, t) { return t ? sprintf("%5.1f%%", 100 * h / t) : "     -" }
  function row(name, lh, lt, bh, bt) {
    printf "%-28s %s %5d/%-5d %s %5d/%-5d\n", name, pct(lh, lt), lh, lt, pct(bh, bt), bh, bt >> summary
  }
  function check(name, lh, lt, bh, bt) {
    if (!lt || !bt) fail(name ": no line or branch point")
    else if (100 * lh < minimum * lt || 100 * bh < minimum * bt)
      fail(sprintf("%s below %d%% (lines %s, branches %s)", name, minimum, pct(lh, lt), pct(bh, bt)))
  }
  FILENAME != "-" { builds[$1, $2]; next }
  /^# SystemC::Coverage-3$/ { next }
  !/^C .*\047 [0-9]+$/ { fail("unparsed line " FNR ": " $0); next }
  {
    count = $NF + 0
    text = $0; sub(/^C \047/, "", text); sub(/\047 [0-9]+$/, "", text)
    n = split(text, fields, "\001"); delete v
    for (i = 2; i <= n; i++) { k = index(fields[i], "\002"); v[substr(fields[i], 1, k - 1)] = substr(fields[i], k + 1) }
    if (!("f" in v) || !("t" in v) || !("l" in v)) { fail("unparsed line " FNR ": " text); next }
    if (v["t"] != "line" && v["t"] != "branch") next
    if (index(v["f"], root) != 1 || index(v["f"], root "macros/") == 1) next
    name = substr(v["f"], length(root) + 1)
    key = name SUBSEP v["t"] SUBSEP v["l"] SUBSEP v["n"] SUBSEP v["o"]
    if (!(key in seen)) { seen[key]; total[name, v["t"]]++; files[name] }
    if (count > 0 && !(key in reached)) { reached[key]; hit[name, v["t"]]++ }
  }
  END {
    printf "%-28s %18s %18s\n", "file", "line", "branch" > summary
    close(summary)
    for (f in files) {
      printf "%-28s %s %5d/%-5d %s %5d/%-5d\n", f, pct(hit[f, "line"], total[f, "line"]), hit[f, "line"],
        total[f, "line"], pct(hit[f, "branch"], total[f, "branch"]), hit[f, "branch"], total[f, "branch"] | "sort >> " summary
      for (b in builds) {
        split(b, part, SUBSEP)
        if (part[2] != f) continue
        bl[part[1]] += hit[f, "line"]; tl[part[1]] += total[f, "line"]
        bb[part[1]] += hit[f, "branch"]; tb[part[1]] += total[f, "branch"]
      }
      al += hit[f, "line"]; at += total[f, "line"]; ab += hit[f, "branch"]; abt += total[f, "branch"]
    }
    for (b in builds) {
      split(b, part, SUBSEP)
      if (!(part[2] in files) && !(part[2] in listed)) {
        listed[part[2]]
        printf "%-28s %18s %18s\n", part[2], "no point", "no point" | "sort >> " summary
      }
    }
    close("sort >> " summary)
    row("IQ build (rtl/zq_iq.f)", bl["iq"], tl["iq"], bb["iq"], tb["iq"])
    row("ADC build (rtl/zq_adc.f)", bl["adc"], tl["adc"], bb["adc"], tb["adc"])
    row("rtl/ total", al, at, ab, abt)
    # A build none of whose own files has a point was not run, whatever its shared files show.
    # The IQ top holds no procedural code, so the files of one build only are taken.
    for (b in builds) {
      split(b, part, SUBSEP)
      other = part[1] == "iq" ? "adc" : "iq"
      if (!((other, part[2]) in builds) && part[2] in files) own[part[1]] = 1
    }
    if (!own["iq"]) fail("IQ build: none of its own files has a point")
    if (!own["adc"]) fail("ADC build: none of its own files has a point")
    check("IQ build", bl["iq"], tl["iq"], bb["iq"], tb["iq"])
    check("ADC build", bl["adc"], tl["adc"], bb["adc"], tb["adc"])
    check("rtl/", al, at, ab, abt)
    exit bad
  }' "$out/builds.txt" - <"$out/coverage.dat" || status=1
cat "$out/summary.txt"
echo "annotated sources in $out/annotated (lines marked %00 are not covered)"

# COVER POINTS
# Every covergroup bin and cover property of a bench's cover files must be reached by its
# passing tests. A bench with cover files and no point in its data fails too.
: >"$out/cover.txt"
while read -r bench flist _; do
  grep -qs '\.sv$' "${flist%.f}_coverage.f" || continue
  [[ -f $out/merged/$bench.dat ]] || { echo "coverage: no data for the cover points of $bench"; status=1; continue; }
  awk -v bench="$bench" -v report="$out/cover.txt" '
    /^C / && (/\001t\002covergroup\001/ || /\001t\002user\001/) {
      text = $0; sub(/^C \047/, "", text); sub(/\047 [0-9]+$/, "", text)
      name = text; sub(/.*\001h\002/, "", name); sub(/\001.*/, "", name)
      if (text ~ /\001t\002user\001/) { sub(/.*\./, "", name) }
      points++
      printf "%-8s %-60s %8d\n", bench, name, $NF > report
      if ($NF + 0 == 0) { print "coverage: cover point of " bench " not reached: " name; missed++ }
    }
    END {
      if (!points) { print "coverage: no cover point in the data of " bench; exit 1 }
      printf "%s: %d cover points, %d reached\n", bench, points, points - missed
      exit missed > 0
    }' "$out/merged/$bench.dat" || status=1
done <<<"$benches"
echo "cover points and their counts in $out/cover.txt"
exit $status
