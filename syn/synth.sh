#!/usr/bin/env bash
# make synth: the node and the top through the flow's synthesis, then timing of the linked netlists
set -uo pipefail

work=$(realpath -m "${1:?usage: synth.sh WORK_FOLDER}")
here=$(cd "$(dirname "$0")" && pwd)
flow=${FLOW_HOME:?FLOW_HOME is not set}
export TMPDIR=/tmp
mkdir -p "$work"

run_flow() {
  make -f "$flow/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" SYN_TOP="$1" \
    NUM_CORES="${NUM_CORES:-2}" "$work/results/asap7/enf/$1/1_2_yosys.v" > "$work/flow_$1.log" 2>&1
}

echo "synth: enf_node and enf_top"
run_flow enf_node &
node_job=$!
run_flow enf_top
top_status=$?
wait "$node_job"
node_status=$?
if [ "$node_status" -ne 0 ] || [ "$top_status" -ne 0 ]; then
  tail -n 20 "$work"/flow_enf_*.log
  echo "synth: FAILED in the flow, logs in $work"
  exit 1
fi

# arrays above the flow's limit must reach the register file macros through the ram wrapper,
# and the flow stops on any that would be built from flops
for top in enf_node enf_top; do
  memories=$(python3 "$flow/scripts/mem_dump.py" --max-bits 4096 "$work/results/asap7/enf/$top/mem.json")
  if ! grep -q 'Status: OK' <<< "$memories"; then
    echo "$memories" | tail -n 8
    echo "synth: FAILED, $top infers an array above 4096 bits"
    exit 1
  fi
  echo "memory $top $(sed -n 's/^- Largest single memory instance: //p' <<< "$memories"), $(grep -c 'fakeregfile_128x64 ' "$work/results/asap7/enf/$top/1_2_yosys.v") macros"
done

lib_files=$(make -s -f "$flow/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
clock_period=$(sed -n 's/.*create_clock -name clk -period \([0-9.]*\).*/\1/p' "$here/enf_top.sdc")
port_delay_max=$(sed -n 's/^set port_delay_max //p' "$here/enf_top.sdc")
port_delay_min=$(sed -n 's/^set port_delay_min //p' "$here/enf_top.sdc")
if [ -z "$lib_files" ] || [ -z "$clock_period" ] || [ -z "$port_delay_max" ] || [ -z "$port_delay_min" ]; then
  echo "synth: FAILED, no libraries, clock period or port budget"
  exit 1
fi

# checks that a timing log has every section and no error or warning. The PDK's libraries put
# timing groups on some output pins, which the timer drops with a warning of its own, while any
# other warning (a port not found, a black box, an unclocked register) leaves paths untimed
check_log() {
  local log=$1 status=$2
  shift 2
  for section in "$@"; do
    if ! grep -q "^section $section" "$log"; then
      tail -n 20 "$log"
      echo "synth: FAILED, section $section missing from $log"
      exit 1
    fi
  done
  local problems
  problems=$(grep -E '^(\[ERROR|Error|Warning)' "$log" | grep -v 'timing group from output port')
  if [ "$status" -ne 0 ] || [ -n "$problems" ]; then
    head <<< "$problems"
    echo "synth: FAILED, the timer reported an error or a warning in $log"
    exit 1
  fi
}

# node alone, which also writes the port model used for every ring position
LIB_FILES="$lib_files" \
  NODE_NETLIST="$work/results/asap7/enf/enf_node/1_2_yosys.v" \
  NODE_MODEL="$work/enf_node_model.lib" \
  CLOCK_PERIOD="$clock_period" \
  PORT_DELAY_MAX="$port_delay_max" \
  PORT_DELAY_MIN="$port_delay_min" \
  sta -no_init -no_splash -threads 2 -exit "$here/node_model.tcl" > "$work/node_timing.log" 2>&1
check_log "$work/node_timing.log" $? model node paths end

# the node was synthesized with its default parameters, which are those of the default build, so
# the parameter overrides on its instances are dropped for the timer, which does not read them
perl -0pe 's/enf_node\s*#\((?:[^()]|\([^()]*\))*\)\s*/enf_node /sg' \
  "$work/results/asap7/enf/enf_top/1_2_yosys.v" > "$work/enf_top_linked.v"

LIB_FILES="$lib_files" \
  NODE_MODEL="$work/enf_node_model.lib" \
  TOP_NETLIST="$work/enf_top_linked.v" \
  SDC_FILE="$here/enf_top.sdc" \
  ENF_NODE_PORTS_AT_NODE=1 \
  sta -no_init -no_splash -threads 2 -exit "$here/report.tcl" > "$work/timing.log" 2>&1
check_log "$work/timing.log" $? cells slack paths end

report="$work/timing.log"
for clock in clk tck; do
  if ! grep -q -E "^clock $clock wns " "$report"; then
    echo "synth: FAILED, no slack line for $clock"
    exit 1
  fi
done
if ! grep -q -E '^crossing wns ' "$report"; then
  echo "synth: FAILED, no slack line for the tap crossings"
  exit 1
fi
if ! grep -q -E '^node clk wns ' "$work/node_timing.log"; then
  echo "synth: FAILED, no slack line for the node"
  exit 1
fi

# cells and area from the synthesis statistics, the node counted once for every ring position
node_count=$(grep -c 'enf_node \\g_node' "$work/enf_top_linked.v")
node_stat="$work/reports/asap7/enf/enf_node/synth_stat.txt"
top_stat="$work/reports/asap7/enf/enf_top/synth_stat.txt"
node_area=$(sed -n "s/.*Chip area for module '\\\\enf_node': //p" "$node_stat")
top_area=$(sed -n "s/.*Chip area for module '\\\\enf_top': //p" "$top_stat")
node_cells=$(awk '$NF == "cells" { print $1; exit }' "$node_stat")
top_cells=$(awk '$NF == "cells" { print $1; exit }' "$top_stat")
if [ -z "$node_area" ] || [ -z "$top_area" ] || [ -z "$node_cells" ] || [ -z "$top_cells" ] ||
  [ "$node_count" -eq 0 ]; then
  echo "synth: FAILED, no cell count or area in the synthesis statistics"
  exit 1
fi
awk -v n="$node_count" -v node="$node_cells" -v top="$top_cells" \
  'BEGIN { printf "cells %d (%d nodes of %d, head and tail %d with the node instances)\n", n * node + top - n, n, node, top }'
awk -v n="$node_count" -v node="$node_area" -v top="$top_area" \
  'BEGIN { printf "area %.0f um2 (%d nodes of %.1f um2, head and tail %.1f um2)\n", n * node + top, n, node, top }'
grep -E '^node clk wns ' "$work/node_timing.log"
grep -E '^(clock|crossing) ' "$report"
echo "node paths"
sed -n '/^section paths/,/^Startpoint/p' "$work/node_timing.log" | grep -E '\((MET|VIOLATED)\)' | head -n 10
echo "top paths, worst of each group"
sed -n '/^section paths/,/^Startpoint/p' "$report" | grep -E ' group |\((MET|VIOLATED)\)' |
  awk '/ group / { print; shown = 0; next } shown < 5 { print; shown++ }'
echo "synth: reports in $work/node_timing.log and $report"
if grep -q -E 'failing_endpoints [1-9]' "$work/node_timing.log" "$report"; then
  echo "synth: FAILED, setup slack is negative"
  exit 1
fi
