#!/usr/bin/env bash
set -euo pipefail
usage="usage: $0 rtl OUT TOP CLOCK NETLIST_DIR FILE_LIST LIB.. | $0 netlist OUT TOP CLOCK GOLDEN.v CANDIDATE.v LIB..
       $0 module OUT MODULE CLOCK NETLIST.v FILE_LIST LIB.."
[[ $# -ge 7 ]] || { echo "$usage" >&2; exit 2; }
kind=$1 out=$2 top=$3 clock=$4
shift 4
threads=${EQ_THREADS:-2}
budget=${EQ_BUDGET:-1800}

# The checker refuses inputs in its working folder, so they go one folder below it.
rm -rf "$out" && mkdir -p "$out/in"

case $kind in
  rtl)
    syn=$1 list=$2
    shift 2
    [[ -f $syn/$top.v && -d $syn/stages ]] || { echo "equiv: no netlist and stages in $syn (run synthesis first)" >&2; exit 1; }
    cp -r "$syn/stages" "$out/in/stages"
    ref_options=()
    for param in ${EQ_PARAMS:-}; do ref_options+=(-G "$param"); done
    for box in ${EQ_BOXES:-}; do ref_options+=(--blackbox "$box"); done
    [[ -z ${EQ_BOXES:-} ]] || ref_options+=(--boxes-by-parameters)

    # Modules kept whole by synthesis are boxes in both designs here and are
    # proved on their own by the module step.
    cp "$syn/$top.v" "$out/in/net.v"
    for kept in ${EQ_KEEP:-}; do
      [[ -z ${EQ_BOXES:-} ]] || { echo "equiv: kept modules and boxes by parameters do not mix" >&2; exit 1; }
      grep -q "^module $kept(" "$out/in/net.v" || { echo "equiv: no kept module $kept in $syn/$top.v" >&2; exit 1; }
      awk -v name="$kept" '$0 ~ "^module " name "\\(" { skip = 1 } !skip { print } skip && /^endmodule/ { skip = 0 }' \
        "$out/in/net.v" > "$out/in/net.tmp" && mv "$out/in/net.tmp" "$out/in/net.v"
      ref_options+=(--blackbox "$kept")
    done
    $EQ_REF --top "$top" $(printf -- '--lib %s ' "$@") "${ref_options[@]}" --findings "$out/in/ref.found" \
      -o "$out/in/ref.v" -f "$list"
    golden_x=free
    grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/in/ref.found" && golden_x=dont_care
    inputs="  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']"
    claim="mode: replace
golden_x: $golden_x
coarse_cells: true
hints: ['in/stages']"
    ;;
  module)
    netlist=$1 list=$2
    shift 2
    grep -q "^module $top(" "$netlist" || { echo "equiv: no module $top in $netlist" >&2; exit 1; }
    awk -v name="$top" '$0 ~ "^module " name "\\(" { keep = 1 } keep { print } keep && /^endmodule/ { keep = 0 }' \
      "$netlist" > "$out/in/net.v"
    ref_options=()
    for param in ${EQ_PARAMS:-}; do ref_options+=(-G "$param"); done
    $EQ_REF --top "$top" $(printf -- '--lib %s ' "$@") "${ref_options[@]}" --findings "$out/in/ref.found" \
      -o "$out/in/ref.v" -f "$list"
    golden_x=free
    grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/in/ref.found" && golden_x=dont_care
    inputs="  - ['in/ref.v']
  - ['in/net.v']"
    claim="mode: replace
golden_x: $golden_x
coarse_cells: true"
    ;;
  netlist)
    golden=$1 candidate=$2
    shift 2
    for file in "$golden" "$candidate"; do
      [[ -f $file ]] || { echo "equiv: no netlist $file" >&2; exit 1; }
    done
    cp "$golden" "$out/in/golden.v"
    cp "$candidate" "$out/in/net.v"
    inputs="  - ['in/golden.v']
  - ['in/net.v']"
    claim="mode: ${EQ_NETLIST_MODE:-replace}"
    if [[ -n ${EQ_HINTS:-} ]]; then
      cp -r "$EQ_HINTS" "$out/in/hints"
      claim+="
hints: ['in/hints']"
    fi
    ;;
  *) echo "$usage" >&2; exit 2 ;;
esac

libs=$(printf "'%s', " "$@")
cat >"$out/job.yaml" <<JOB
input_paths:
$inputs
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
$claim
clock: ['$clock']
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
JOB
cd "$out"
start=$SECONDS
status=0
$EQ_CHECK --config job.yaml || status=$?
echo "equiv: $kind $top exit $status after $((SECONDS - start)) s"
exit $status
