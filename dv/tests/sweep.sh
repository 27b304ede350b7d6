#!/usr/bin/env bash
set -uo pipefail
list=dv/tests/tests.list
out=build/sweep

# ONE RUN
# A run line is "SIMULATOR NAME LIST TOP SEED WORDS...". The simulator runs it
# through SIM_TEST, Verilator through the coverage run's own runner on the
# coverage benches in COV_DIR.
one() {
  local simulator=$1 name=$2 list=$3 top=$4 seed=$5 dir
  shift 5
  if [[ $simulator == verilator ]]; then
    dir=$out/verilator/tests/$name
    COV_BENCH_DIR=$COV_DIR/bench dv/tests/run_coverage.sh --one "$out/verilator" "$name $list $top $seed $*"
  else
    dir=build/test/$name
    "$SIM_TEST" "$name $list $top $seed $*"
  fi
  [[ $(cat "$dir/result" 2>/dev/null) == PASS ]] && return
  first=$(grep -m 1 -E 'error|Error|FATAL|FAIL|timeout|Assertion' "$dir/sim.log" 2>/dev/null)
  printf 'FAIL %s seed %s %s: %s\n' "${name%_s*}" "$seed" "$simulator" "${first:-no log}" \
    >"$dir/sweep_line"
}

if [[ ${1:-} == --one ]]; then
  read -r -a words <<<"$2"
  one "${words[@]}"
  exit 0
fi

seeds=${SWEEP_SEEDS:-40}
first=${SWEEP_FIRST:-1}
simulators=${SWEEP_SIMULATORS:-sim verilator}
[[ -n ${SIM_TEST:-} && -n ${COV_DIR:-} ]] ||
  { echo "sweep: SIM_TEST and COV_DIR are not set (run it by make sweep)" >&2; exit 1; }
mkdir -p "$COV_DIR"
COV_DIR=$(realpath "$COV_DIR")
export SIM_TEST COV_DIR

# RANDOM TESTS
# Each random test setting once, named by its first line; the seed of a random
# start state follows the run's seed.
configs=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list" |
  awk '$1 ~ /^(top_random|adc_random|adc_model_random)/ {
    key = $2 " " $3
    for (i = 5; i <= NF; i++) key = key " " $i
    gsub(/random:[0-9]+/, "random:SEED", key)
    if (!(key in seen)) { seen[key]; print $1 " " key }
  }')
if [[ $# -gt 0 ]]; then
  configs=$(awk 'BEGIN { for (i = 1; i < ARGC; i++) want[ARGV[i]]; ARGC = 1 } $1 in want' "$@" <<<"$configs")
fi
[[ -n $configs ]] || { echo "sweep: no random test in $list${*:+ named $*}" >&2; exit 1; }

runs=()
while read -r name flist top words; do
  for ((seed = first; seed < first + seeds; seed++)); do
    line="$flist $top $seed ${words//random:SEED/random:$seed}"
    [[ $simulators != *sim* ]] || runs+=("sim ${name}_s$seed $line")
    [[ $simulators != *verilator* ]] || runs+=("verilator ${name}_s$seed $line")
  done
done <<<"$configs"

# The simulator half keeps its runs in build/test and leaves OUT to a Verilator half beside it.
[[ $simulators != *verilator* ]] || { rm -rf "$out" && mkdir -p "$out/verilator/tests"; }
start=$(date +%s)

# VERILATOR BENCHES
# The benches are those of the coverage run, so a sweep reuses its build.
if [[ $simulators == *verilator* ]]; then
  # shellcheck disable=SC2046
  dv/tests/run_coverage.sh --build-tops "$COV_DIR" $(awk '{ print $3 }' <<<"$configs" | sort -u) ||
    { echo "sweep: a Verilator bench did not build" >&2; exit 1; }
fi
printf '%s\n' "${runs[@]}" | xargs -d '\n' -n 1 -P "${JOBS:-2}" "$0" --one

# RESULTS
failures=0
for run in "${runs[@]}"; do
  read -r simulator name _ <<<"$run"
  [[ $simulator == verilator ]] && dir=$out/verilator/tests/$name || dir=build/test/$name
  [[ -f $dir/sweep_line ]] || continue
  cat "$dir/sweep_line"
  failures=$((failures + 1))
done
echo "sweep: $(wc -l <<<"$configs") settings, seeds $first to $((first + seeds - 1)), ${#runs[@]} runs," \
  "$failures failed, $(($(date +%s) - start)) s"
[[ $failures -eq 0 ]]
