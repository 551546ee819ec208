#!/bin/sh
# Usage: ooe_summary.sh BUILD_DIR UNIT...
# A unit without a complete timing report fails the summary.
build=$1
shift
status=0
budget=50000
printf '%-16s %10s %8s %12s %12s %s\n' unit cells flops area_um2 slack_ps budget
for unit in "$@"; do
  report=$build/$unit/sta.rpt
  stat=$build/$unit/reports/asap7/$unit/base/synth_stat.txt
  cells=$(awk '$1 == "cells" { print $2 }' "$report" 2>/dev/null)
  slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$report" 2>/dev/null)
  area=$(awk '/Chip area for module/ { printf "%.1f", $NF }' "$stat" 2>/dev/null)
  flops=$(awk '$3 ~ /^DFF/ { sum += $1 } END { print sum + 0 }' "$stat" 2>/dev/null)
  if [ -z "$cells" ] || [ -z "$slack" ]; then
    printf '%-16s %10s %8s %12s %12s %s\n' "$unit" - - - "NO REPORT" -
    status=1
  else
    if [ "$cells" -le "$budget" ]; then fit=met; else fit=over; fi
    printf '%-16s %10s %8s %12s %12s %s\n' "$unit" "$cells" "$flops" "$area" "$slack" "$fit"
    awk '/^Startpoint/ { n++; if (n == 1) start = $2 } n == 1 && /^Endpoint/ { end = $2 }
      n == 1 && /\/(Y|CON|SN|QN|Q) / { stages++ }
      n == 1 && /data arrival time/ && !arrival { arrival = $1 }
      END { printf "%16s worst path %s to %s, %d stages, arrival %s ps\n", "", start, end, stages, arrival }' "$report"
  fi
done
exit $status
