#!/bin/sh
# Usage: ooe_summary.sh BUILD_DIR UNIT...
# A unit without a complete timing report fails the summary. Black boxes are
# read from the unit list beside this script, and their cells are not counted.
build=$1
shift
units_file=$(dirname "$0")/units.txt
status=0
budget=40000
printf '%-16s %10s %8s %7s %12s %12s %-7s %s\n' unit cells flops macros area_um2 slack_ps limit black_boxes
for unit in "$@"; do
  report=$build/$unit/sta.rpt
  stat=$build/$unit/reports/asap7/$unit/base/synth_stat.txt
  boxes=$(awk -v unit="$unit" '$1 == unit && NF >= 5 { print $5 }' "$units_file")
  [ -n "$boxes" ] || boxes=-
  cells=$(awk '$1 == "cells" { print $2 }' "$report" 2>/dev/null)
  slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$report" 2>/dev/null)
  area=$(awk '/Chip area for module/ { printf "%.1f", $NF }' "$stat" 2>/dev/null)
  flops=$(awk '$3 ~ /^DFF/ { sum += $1 } END { print sum + 0 }' "$stat" 2>/dev/null)
  macros=$(awk '$3 ~ /^fake/ { sum += $1 } END { print sum + 0 }' "$stat" 2>/dev/null)
  # The engine's report counts every unit below the top, so its own figures replace the top's.
  if grep -q '^area_um2 ' "$report" 2>/dev/null; then
    area=$(awk '$1 == "area_um2" { print $2 }' "$report")
    flops=$(awk '$1 == "flops" { print $2 }' "$report")
    macros=$(awk '$1 == "macros" { print $2 }' "$report")
  fi
  if [ -z "$cells" ] || [ -z "$slack" ]; then
    printf '%-16s %10s %8s %7s %12s %12s %-7s %s\n' "$unit" - - - - "NO REPORT" - "$boxes"
    status=1
  else
    if [ "$unit" = core ]; then fit=-; elif [ "$cells" -le "$budget" ]; then fit=met; else fit=over; fi
    printf '%-16s %10s %8s %7s %12s %12s %-7s %s\n' "$unit" "$cells" "$flops" "$macros" "$area" "$slack" "$fit" "$boxes"
    awk '/^Startpoint/ { n++; if (n == 1) start = $2 } n == 1 && /^Endpoint/ { end = $2 }
      n == 1 && /\/(Y|CON|SN|QN|Q) / { stages++ }
      n == 1 && /data arrival time/ && !arrival { arrival = $1 }
      END { printf "%16s worst path %s to %s, %d stages, arrival %s ps\n", "", start, end, stages, arrival }' "$report"
  fi
done
exit $status
