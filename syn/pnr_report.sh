#!/usr/bin/env bash
# make pnr: figures of each finished layout piece from the flow's reports
set -uo pipefail

work=$(realpath -m "${1:?usage: pnr_report.sh WORK_FOLDER PIECE:TOP...}")
shift
corners="WC BC"
failed=0
violations=()

fail() {
  echo "pnr: FAILED, $1"
  failed=1
}

number='-?[0-9]+(\.[0-9]+)?'

printf '%-8s %7s %9s' piece cells area_um2
for corner in $corners; do
  printf ' %14s %14s' "setup_$corner" "hold_$corner"
done
printf ' %7s %8s %4s %9s\n' routed unrouted drc minutes

for entry in "$@"; do
  piece=${entry%%:*}
  top=${entry#*:}
  logs="$work/$piece/logs/asap7/enf/$top"
  corner_report="$work/$piece/reports/asap7/enf/$top/6_corners.rpt"
  route_metrics="$logs/5_2_route.json"
  missing=0
  for file in "$logs/6_report.log" "$corner_report" "$route_metrics"; do
    if [ ! -s "$file" ]; then
      fail "$piece has no $file"
      missing=1
    fi
  done
  [ "$missing" -eq 0 ] || continue

  # every line of the corner report must be one of the known forms
  corner_line="^corner [A-Z]+ setup wns $number tns $number failing [0-9]+ hold wns $number tns $number failing [0-9]+$"
  if grep -v -E "$corner_line|^nets routed [0-9]+ unrouted [0-9]+$|^cells [0-9]+ area $number$" \
    "$corner_report" | grep -q .; then
    fail "$piece has a line in $corner_report that cannot be parsed"
    continue
  fi
  read -r cells area < <(awk '$1 == "cells" { print $2, $4 }' "$corner_report")
  read -r routed unrouted < <(awk '$1 == "nets" { print $3, $5 }' "$corner_report")
  drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$route_metrics" 2>/dev/null)
  # the flow's logs end with the time of their step, which add up to the run time
  minutes=$(cat "$logs"/[1-6]_*.log | awk '
    /^Elapsed time: / {
      time = $3
      sub(/\[.*/, "", time)
      count = split(time, part, ":")
      seconds += count == 3 ? part[1] * 3600 + part[2] * 60 + part[3] : part[1] * 60 + part[2]
      found = 1
    }
    END { if (found) printf "%.0f", seconds / 60 }')
  if [ -z "${cells:-}" ] || [ -z "${routed:-}" ] || ! [[ "$drc" =~ ^[0-9]+$ ]] || [ -z "$minutes" ]; then
    fail "$piece is missing a cell, net, design rule or time figure"
    continue
  fi

  printf '%-8s %7d %9.1f' "$piece" "$cells" "$area"
  for corner in $corners; do
    line=$(grep -E "^corner $corner " "$corner_report")
    if [ "$(grep -c . <<< "$line")" -ne 1 ]; then
      printf '\n'
      fail "$piece has no single line of figures for corner $corner"
      continue 2
    fi
    read -r setup_wns setup_tns setup_failing hold_wns hold_tns hold_failing < <(awk \
      '{ print $5, $7, $9, $12, $14, $16 }' <<< "$line")
    printf ' %6.1f/%7.1f %6.1f/%7.1f' "$setup_wns" "$setup_tns" "$hold_wns" "$hold_tns"
    if [ "$setup_failing" -ne 0 ] || [ "$hold_failing" -ne 0 ]; then
      violations+=("$piece $corner: $setup_failing setup and $hold_failing hold endpoints fail")
    fi
  done
  printf ' %7d %8d %4d %9d\n' "$routed" "$unrouted" "$drc" "$minutes"
  if [ "$unrouted" -ne 0 ] || [ "$drc" -ne 0 ]; then
    violations+=("$piece: $unrouted unrouted nets and $drc design rule violations")
  fi
done

echo "slack columns give wns/tns in ps"
for violation in "${violations[@]}"; do
  fail "$violation"
done
exit "$failed"
