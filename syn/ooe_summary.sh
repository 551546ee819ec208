#!/bin/sh
# Usage: ooe_summary.sh BUILD_DIR UNIT...
# A unit without a complete timing report fails the summary.
build=$1
shift
status=0
printf '%-16s %10s %12s\n' unit cells slack_ps
for unit in "$@"; do
  report=$build/$unit/sta.rpt
  cells=$(awk '$1 == "cells" { print $2 }' "$report" 2>/dev/null)
  slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$report" 2>/dev/null)
  if [ -z "$cells" ] || [ -z "$slack" ]; then
    printf '%-16s %10s %12s\n' "$unit" - "NO REPORT"
    status=1
  else
    printf '%-16s %10s %12s\n' "$unit" "$cells" "$slack"
  fi
done
exit $status
