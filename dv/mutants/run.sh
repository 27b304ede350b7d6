#!/usr/bin/env bash
set -euo pipefail
set -f
root=$PWD out=build/mutants list=dv/tests/tests.list

# one job, a mutant or the clean copy (base:TEST)
one() {
  local table=$1 job=$2 dir test file line old new found name flist top seed
  dir=$out/${job/:/-}
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  ln -s "$root/tools" "$dir/tools"
  ln -s "$root/scripts" "$dir/scripts"
  if [[ $job == base:* ]]; then
    test=${job#base:}
  else
    mapfile -t row < <(awk -F'\t' -v id="$job" '$1 == id { for (i = 1; i <= 9; i++) print $i; exit }' "$table")
    file=${row[2]} line=${row[3]} old=${row[5]} new=${row[6]} test=${row[7]}
    [[ -f $dir/$file ]] || { echo "line gone (no file $file)" >"$dir/outcome"; return; }
    found=$(OLD=$old awk -v n="$line" '
      function trim(s) { gsub(/\t/, " ", s); gsub(/^ +| +$/, "", s); return s }
      trim($0) == trim(ENVIRON["OLD"]) { hit[++k] = FNR; if (FNR == n) exact = 1 }
      END { print exact ? n : (k == 1 ? hit[1] : 0) }' "$dir/$file")
    [[ $found -ne 0 ]] || { echo "line gone" >"$dir/outcome"; return; }
    cp "$dir/$file" "$dir/clean.sv"
    NEW=$new awk -v n="$found" 'FNR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
      "$dir/clean.sv" >"$dir/$file"
    [[ $(diff "$dir/clean.sv" "$dir/$file" | grep -c '^>') -eq 1 ]] || { echo "line gone (no change)" >"$dir/outcome"; return; }
    [[ $found -eq $line ]] || echo "$found" >"$dir/moved"
  fi

  # the test, with its rtl/ paths sent to the copy
  read -r name flist top seed extra < <(awk -v t="$test" '{ sub(/#.*/, "") } $1 == t' "$list") || true
  [[ -n ${name:-} ]] || { echo "no test $test" >"$dir/outcome"; return; }
  scripts/flist.sh "$flist" | while read -r -a words; do
    for i in "${!words[@]}"; do
      w=${words[i]} pre=
      [[ $w == +incdir+* ]] && pre=+incdir+ w=${w#+incdir+}
      if [[ $w == /* ]]; then
        w=$(realpath -m "$w")
        [[ $w == "$root/rtl" || $w == "$root"/rtl/* ]] && w=$root/$dir/rtl${w#"$root"/rtl}
      fi
      words[i]=$pre$w
    done
    echo "${words[*]}"
  done >"$dir/files.f"
  if grep -q "$root/rtl" <(tr ' ' '\n' <"$dir/files.f" | grep -v "^$root/$dir/"); then
    echo "not run: file list still reaches rtl/" >"$dir/outcome"
    return
  fi
  local args=()
  for w in ${extra:-}; do
    [[ $w == *.c || $w == *.cc || $w == *.cpp ]] && [[ $w != /* ]] && w=$root/$w
    args+=("$w")
  done
  (cd "$dir" && "$root/$SIM_TEST" "$name files.f $top $seed ${args[*]}")

  # outcome
  local log=$dir/build/test/$name/sim.log result
  result=$(cat "$dir/build/test/$name/result" 2>/dev/null || echo FAIL)
  if [[ $job == base:* ]]; then
    [[ $result == PASS ]] && echo pass || echo fail
  elif [[ $result == PASS ]]; then
    echo survived
  elif grep -Eq "$MUTANT_LOG_TIMEOUT" "$log"; then
    echo timeout
  elif grep -Eq "$MUTANT_LOG_NO_BUILD" "$log"; then
    echo no build
  else
    echo killed
  fi >"$dir/outcome"
}

if [[ ${1:-} == --one ]]; then
  one "$2" "$3"
  exit 0
fi

usage() {
  echo "usage: $0 [-t TABLE] [-u] (-a | -l UNITS.list | UNIT...)" >&2
  exit 2
}
table=dv/mutants/mutants.tsv update=0 all=0 units=()
while getopts t:l:ua opt; do
  case $opt in
    t) table=$OPTARG ;;
    l) mapfile -t -O "${#units[@]}" units < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$OPTARG" | tr -s ' \t' '\n\n') ;;
    u) update=1 ;;
    a) all=1 ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
units+=("$@")
[[ $all -eq 1 || ${#units[@]} -gt 0 ]] || { echo "mutants: no unit to run" >&2; exit 1; }
[[ -f $table ]] || { echo "mutants: missing table $table" >&2; exit 1; }
for var in SIM_TEST MUTANT_LOG_NO_BUILD MUTANT_LOG_TIMEOUT; do
  [[ -n ${!var:-} ]] || { echo "mutants: $var is not set (run it by make mutants)" >&2; exit 1; }
done
export SIM SIM_FLAGS SIM_TEST MUTANT_LOG_NO_BUILD MUTANT_LOG_TIMEOUT TEST_TIMEOUT

# table checks
rows=$(awk -F'\t' '!/^#/ && $1 != "id"' "$table")
bad=$(awk -F'\t' 'NF != 9 || $1 !~ /^[A-Za-z0-9_][A-Za-z0-9_-]*$/ || $8 !~ /^[A-Za-z0-9_][A-Za-z0-9_.-]*$/ || $4 !~ /^[0-9]+$/ || $5 !~ /^(control|data)$/ || $6 == "" || $7 == "" || $8 == "" ||
  ($9 != "" && $9 !~ /^(killed|survived)$/ && $9 !~ /^(waived|removed|equivalent): *[^ ]/)' <<<"$rows")
[[ -z $bad ]] || { echo "mutants: malformed row in $table: $bad" >&2; exit 1; }
dup=$(cut -f1 <<<"$rows" | sort | uniq -d)
[[ -z $dup ]] || { echo "mutants: id used twice in $table: $dup" >&2; exit 1; }
waived=$(awk -F'\t' '$9 ~ /^waived/' <<<"$rows" | wc -l)
[[ $waived -le 2 ]] || { echo "mutants: $waived rows waived in $table, at most 2 allowed" >&2; exit 1; }
if [[ $all -eq 0 ]]; then
  for unit in "${units[@]}"; do
    awk -F'\t' -v u="$unit" '$2 == u { found = 1 } END { exit !found }' <<<"$rows" ||
      { echo "mutants: unit $unit has no row in $table" >&2; exit 1; }
  done
  rows=$(awk -F'\t' 'BEGIN { for (i = 1; i < ARGC; i++) want[ARGV[i]]; ARGC = 1 } $2 in want' "${units[@]}" <<<"$rows")
fi
rows=$(awk -F'\t' '$9 !~ /^removed/' <<<"$rows")
[[ -n $rows ]] || { echo "mutants: no row to run" >&2; exit 1; }

# runs
mkdir -p "$out"
{
  cut -f8 <<<"$rows" | sort -u | sed 's/^/base:/'
  cut -f1 <<<"$rows"
} | xargs -d '\n' -n 1 -P "${JOBS:-$(nproc)}" "$0" --one "$table" || true

# report
killed=0 survived=0 nobuild=0 waived=0 equivalent=0 timeout=0 gone=0 other=0
declare -A result
while IFS=$'\t' read -r id unit file line kind old new test status; do
  outcome=$(cat "$out/$id/outcome" 2>/dev/null || echo "not run")
  [[ $(cat "$out/base-$test/outcome" 2>/dev/null) == pass ]] || outcome="not run: test $test fails without the fault"
  result[$id]=$outcome note=
  [[ -f $out/$id/moved ]] && note=" (line now $(cat "$out/$id/moved"))"
  case $outcome in
    killed)
      killed=$((killed + 1))
      [[ $status == waived* ]] && note="$note (drop the waiver)"
      [[ $status == equivalent* ]] && note="$note (recheck the equivalence proof)" ;;
    survived)
      if [[ $status == waived* ]]; then
        waived=$((waived + 1)) result[$id]=$status note=" ($status)"
      elif [[ $status == equivalent* ]]; then
        equivalent=$((equivalent + 1)) result[$id]=$status outcome=$status
      else
        survived=$((survived + 1))
      fi ;;
    "no build"*) nobuild=$((nobuild + 1)) ;;
    timeout) timeout=$((timeout + 1)) ;;
    "line gone"*) gone=$((gone + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
  printf '%-6s %-10s %-7s %s:%s %s%s\n' "$id" "$unit" "$kind" "$file" "$line" "$outcome" "$note"
done <<<"$rows"

# status
awk -F'\t' -v OFS='\t' 'FILENAME == ARGV[1] { split($0, kv, "\t"); r[kv[1]] = kv[2]; next }
  !/^#/ && $1 in r { $9 = r[$1] } 1' \
  <(for id in "${!result[@]}"; do printf '%s\t%s\n' "$id" "${result[$id]}"; done) "$table" >"$out/results.tsv"
if [[ $update -eq 1 ]]; then
  awk -F'\t' -v OFS='\t' 'FILENAME == ARGV[1] { split($0, kv, "\t"); r[kv[1]] = kv[2]; next }
    !/^#/ && ($1 in r) && $9 !~ /^(waived|removed|equivalent)/ {
      if (r[$1] == "killed" || r[$1] == "survived") $9 = r[$1]
      else if (r[$1] ~ /^no build/) $9 = "removed: does not build"
      else if (r[$1] ~ /^line gone/) $9 = "removed: line gone"
    } 1' <(for id in "${!result[@]}"; do printf '%s\t%s\n' "$id" "${result[$id]}"; done) "$table" >"$out/table.new"
  mv "$out/table.new" "$table"
fi

echo "$killed killed, $survived survived, $nobuild no-build, $waived waived, $equivalent equivalent, $timeout timeout, $gone line gone, $other not run"
[[ $survived -eq 0 && $nobuild -eq 0 && $timeout -eq 0 && $gone -eq 0 && $other -eq 0 ]]
