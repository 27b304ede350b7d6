#!/usr/bin/env bash
set -euo pipefail
[[ $# -ge 1 ]] || { echo "usage: $0 SUMMARY.txt ..." >&2; exit 2; }

columns=(unit cells macros cell_area_um2 macro_area_um2 setup_slack_WC_ps hold_slack_WC_ps
  setup_slack_BC_ps hold_slack_BC_ps drc_violations unrouted_nets equivalence run_time_min stopped_in)

status=0
(
  IFS=$'\t'
  echo "${columns[*]}"
  for summary in "$@"; do
    row=()
    for column in "${columns[@]}"; do
      value=$( [[ -f $summary ]] && awk -v key="$column" '$1 == key { $1 = ""; sub(/^ /, ""); print; exit }' "$summary" )
      row+=("${value:--}")
    done
    echo "${row[*]}"
  done
) | column -t -s $'\t'

# PASS CRITERIA
for summary in "$@"; do
  if [[ ! -f $summary ]]; then
    echo "pnr: no summary $summary" >&2
    status=1
    continue
  fi
  awk -v file="$summary" '
    $1 == "stopped_in" { print "pnr: " file ": flow stopped in " $2; bad = 1 }
    $1 ~ /_slack_/ && ($2 !~ /^-?[0-9.]+$/ || $2 < 0) { print "pnr: " file ": " $1 " " $2; bad = 1 }
    $1 ~ /^(drc_violations|unrouted_nets)$/ && $2 != "0" { print "pnr: " file ": " $1 " " $2; bad = 1 }
    $1 == "equivalence" { proved = ($2 == "proved") }
    /_slack_/ { slacks++ }
    END {
      if (slacks < 4) { print "pnr: " file ": no routed timing"; bad = 1 }
      if (!proved) { print "pnr: " file ": routed netlist not proved equivalent"; bad = 1 }
      exit bad
    }
  ' "$summary" >&2 || status=1
done
exit $status
