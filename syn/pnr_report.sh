#!/bin/bash
# Prints the sign-off figures of each layout run, with its flow time and peak memory, and fails on a
# missing report or figure, a negative slack, a router DRC violation or an unrouted net.
root=$1
shift
fields="cells area_um2 utilization_pct setup_WC setup_BC hold_WC hold_BC unrouted"

report() {
  local run=$1 reports=$root/$1/reports/asap7/$1/base line value drc
  line=$run
  if [ ! -f $reports/6_signoff.rpt ]; then
    echo "$run: no sign-off report $reports/6_signoff.rpt" >&2
    echo "$line $(echo $fields | sed 's/[^ ]*/-/g') - - -"
    return 1
  fi
  local result=0
  for field in $fields; do
    value=$(awk -v key=$field '$1 == key { print $2 }' $reports/6_signoff.rpt)
    if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "$run: no figure for $field" >&2
      value=-
      result=1
    elif [[ $field == setup_* || $field == hold_* ]] && [[ $value == -* ]]; then
      echo "$run: negative slack $field $value ps" >&2
      result=1
    elif [ $field = unrouted ] && [ $value -ne 0 ]; then
      echo "$run: $value unrouted nets" >&2
      result=1
    fi
    line="$line $value"
  done

  # PORT CLOCK INSERTION
  # Sign-off times each corner with the insertion delay of its own tree at the ports, which the
  # SDC gives only in a layout run.
  for corner in WC BC; do
    value=$(awk -v key=insertion_$corner '$1 == key { print $2, $3 }' $reports/6_signoff.rpt)
    if ! [[ $value =~ ^[1-9][0-9]*\ [1-9][0-9]*$ ]]; then
      echo "$run: sign-off at $corner without the clock insertion of the ports ($value)" >&2
      result=1
    fi
  done

  # DETAILED ROUTE
  if [ -f $reports/5_route_drc.rpt ]; then
    drc=$(grep -c '^violation type' $reports/5_route_drc.rpt)
    if [ $drc -ne 0 ]; then
      echo "$run: $drc router DRC violations" >&2
      result=1
    fi
  else
    echo "$run: no router DRC report $reports/5_route_drc.rpt" >&2
    drc=-
    result=1
  fi
  # FLOW TIME AND MEMORY
  # Every flow step logs its elapsed time and peak memory; the run's figures are their sum and
  # their largest value.
  local usage
  usage=$(cat $root/$run/logs/asap7/$run/base/*.log 2>/dev/null | awk '
    /^Elapsed time: .*Peak memory:/ {
      elapsed = $3; sub(/\[.*/, "", elapsed); n = split(elapsed, part, ":")
      seconds += (n == 3) ? part[1] * 3600 + part[2] * 60 + part[3] : part[1] * 60 + part[2]
      memory = $NF; sub(/KB\./, "", memory); if (memory + 0 > peak) peak = memory + 0
      steps++
    }
    END { if (steps) printf "%.1f %.2f", seconds / 60, peak / 1048576; else print "- -" }')
  if [[ $usage == "- -" ]]; then
    echo "$run: no step logs with elapsed time and peak memory" >&2
    result=1
  fi
  echo "$line $drc $usage"
  return $result
}

if [ $# -eq 0 ]; then
  echo "no layout runs given" >&2
  exit 1
fi
{
  status=0
  echo "run $fields drc flow_min peak_GB"
  for run in "$@"; do
    report $run || status=1
  done
  exit $status
} | column -t
status=${PIPESTATUS[0]}

# PORT BUDGETS
# Each run is checked against its own copy of the SDC.
here=$(cd "$(dirname "$0")" && pwd)
for run in "$@"; do
  sdc=$root/$run/syn/constraint.sdc
  if [ ! -f $sdc ]; then
    echo "$run: no SDC $sdc" >&2
    status=1
  elif ! grep -q '^set port_paths' $sdc; then
    echo "$run: its SDC has no port budget table, so every port kept the half-period budget"
  elif ! tclsh $here/budget_check.tcl $sdc ${run%_*}; then
    status=1
  fi
done
exit $status
