#!/bin/sh
# Usage: ooe_flist.sh REPO_ROOT LIST...
set -e
root=$1
shift
for list in "$@"; do
  while read -r entry rest; do
    case $entry in
      ''|'#'*|//*|+incdir+*) ;;
      -f) "$0" "$root" "$rest" ;;
      *) echo "$root/$entry" ;;
    esac
  done < "$root/$list"
done | awk '!seen[$0]++'
