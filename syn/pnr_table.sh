#!/usr/bin/env bash
# One table row per partition from its sign-off summary. A partition without a
# summary, or a summary without every field, is a failure.
# Usage: pnr_table.sh PNR_BUILD_DIR PART...
set -u
dir=$1
shift
fields=(cells area_um2 setup_ws_WC setup_tns_WC hold_ws_WC hold_tns_WC setup_ws_BC setup_tns_BC
  hold_ws_BC hold_tns_BC drc_violations unrouted_nets)
status=0
printf '| %s ' partition "${fields[@]}" result
printf '|\n'
for part in "$@"; do
  summary=$dir/$part/reports/asap7/ldw_$part/base/pnr_summary.txt
  row="| $part "
  if [ ! -f "$summary" ]; then
    echo "$row| no summary, not laid out |"
    status=1
    continue
  fi
  for field in "${fields[@]}"; do
    value=$(awk -v key="$field" '$1 == key { print $2 }' "$summary")
    if [ -z "$value" ]; then
      value=missing
      status=1
    fi
    row+="| $value "
  done
  result=$(tail -n 1 "$summary")
  case $result in
    PASS) ;;
    *) status=1 ;;
  esac
  echo "$row| $result |"
done
exit $status
