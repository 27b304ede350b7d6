#!/usr/bin/env bash
set -euo pipefail
out=$1 top=$2 clock=$3 syn=$4 list=$5
shift 5
[[ -f $syn/$top.v && -d $syn/stages ]] || { echo "equiv: no netlist and stages in $syn (run synthesis first)" >&2; exit 1; }
rm -rf "$out" && mkdir -p "$out/in"
cp "$syn/$top.v" "$out/in/net.v"
cp -r "$syn/stages" "$out/in/stages"
$EQ_REF --top "$top" $(printf -- '--lib %s ' "$@") --findings "$out/in/ref.found" -o "$out/in/ref.v" -f "$list"
golden_x=free
grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/in/ref.found" && golden_x=dont_care
libs=$(printf "'%s', " "$@")
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
hints: ['in/stages']
budget_wall_s: ${EQ_BUDGET:-1800}
report_json: report.json
log_file: eqcheck.log
JOB
cd "$out"
$EQ_CHECK --config job.yaml
