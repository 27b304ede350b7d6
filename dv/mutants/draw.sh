#!/usr/bin/env bash
set -euo pipefail
usage() {
  echo "usage: $0 [-t TABLE] [-T TEST] -s SEED -c N_CONTROL -d N_DATA UNIT rtl/FILE.sv..." >&2
  exit 2
}
table=dv/mutants/mutants.tsv test= seed= control= data=
while getopts t:T:s:c:d: opt; do
  case $opt in
    t) table=$OPTARG ;;
    T) test=$OPTARG ;;
    s) seed=$OPTARG ;;
    c) control=$OPTARG ;;
    d) data=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $# -ge 2 && $seed =~ ^[0-9]+$ && $control =~ ^[0-9]+$ && $data =~ ^[0-9]+$ ]] || usage
unit=$1 test=${test:-$1}
shift
for file in "$@"; do
  [[ $file == rtl/*.sv && -f $file ]] || { echo "draw: $file is not an RTL source under rtl/" >&2; exit 1; }
done
awk -v t="$test" '!/^[[:space:]]*#/ && $1 == t { found = 1 } END { exit !found }' dv/tests/tests.list ||
  echo "draw: warning: no test $test in dv/tests/tests.list yet" >&2

# table
if [[ ! -f $table ]]; then
  mkdir -p "$(dirname "$table")"
  {
    echo "# Deliberate test bugs: each row is a one-line fault that dv/mutants/run.sh plants in a copy of rtl/, never in rtl/ itself."
    printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\n'
  } >"$table"
fi
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT

# candidates
python3 "$(dirname "$0")/faults.py" "$seed" "$@" >"$tmp/lines"
awk -F'\t' '!/^#/ && $1 != "id" { print $3 "\t" $4; print $3 "\t@" $6 }' "$table" >"$tmp/taken"

# draw
: >"$tmp/drawn"
for kind in control data; do
  want=$([[ $kind == control ]] && echo "$control" || echo "$data")
  [[ $want -gt 0 ]] || continue
  awk -F'\t' -v k="$kind" '$3 == k' "$tmp/lines" | shuf --random-source=<(yes "$seed") >"$tmp/order"
  awk -F'\t' -v n="$want" 'FILENAME == ARGV[1] { taken[$0]; next }
    $5 != "" && !(($1 "\t" $2) in taken) && !(($1 "\t@" $4) in taken) && got++ < n' "$tmp/taken" "$tmp/order" >"$tmp/$kind"
  got=$(wc -l <"$tmp/$kind")
  [[ $got -eq $want ]] || { echo "draw: $unit has $got $kind lines with a fault left, $want asked" >&2; exit 1; }
  cat "$tmp/$kind" >>"$tmp/drawn"
done

# append
last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
awk -F'\t' -v OFS='\t' -v n="$last" -v u="$unit" -v t="$test" \
  '{ printf "m%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n", ++n, u, $1, $2, $3, $4, $5, t }' "$tmp/drawn" >>"$table"
echo "draw: $(wc -l <"$tmp/drawn") rows for $unit added to $table"
