#!/usr/bin/env bash
# make gates: the top flattened through the flow's synthesis, and its simulation model
set -uo pipefail

usage="usage: gates.sh synth|model WORK_FOLDER NODE_COUNT"
step=${1:?$usage}
work=$(realpath -m "${2:?$usage}")
node_count=${3:?$usage}
here=$(cd "$(dirname "$0")" && pwd)
flow=${FLOW_HOME:?FLOW_HOME is not set}
export TMPDIR=/tmp
variant=enf_top_$node_count
netlist="$work/results/asap7/enf/$variant/1_2_yosys.v"
mkdir -p "$work"

fail() {
  echo "gates: FAILED, $1"
  exit 1
}

for tool in make yosys python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

flow_make() {
  make -f "$flow/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" SYN_TOP=enf_top \
    SYN_NODE_COUNT="$node_count" NUM_CORES="${NUM_CORES:-2}" "$@"
}

case $step in
  synth)
    start=$(date +%s)
    echo "gates: enf_top with NODE_COUNT=$node_count through the flow's synthesis"
    if ! flow_make "$netlist" > "$work/flow.log" 2>&1; then
      tail -n 20 "$work/flow.log"
      fail "the flow stopped, log in $work/flow.log"
    fi
    [ -s "$netlist" ] || fail "no netlist $netlist"

    # the node must be synthesized into the top, not left as a black box
    if grep -q -E '^\s*(module\s+)?enf_node\b' "$netlist"; then
      fail "enf_node is a module or cell of $netlist"
    fi
    memories=$(python3 "$flow/scripts/mem_dump.py" --max-bits 4096 "$work/results/asap7/enf/$variant/mem.json")
    grep -q 'Status: OK' <<< "$memories" || fail "an array above 4096 bits is built from flops"

    stat="$work/reports/asap7/enf/$variant/synth_stat.txt"
    cells=$(awk '$NF == "cells" { print $1; exit }' "$stat")
    area=$(sed -n "s/.*Chip area for module '\\\\enf_top': //p" "$stat")
    flops=$(grep -c -E '^\s*DFF[A-Za-z0-9_]+ ' "$netlist")
    macros=$(grep -c -E '^\s*fakeregfile_128x64 ' "$netlist")
    [ -n "$cells" ] && [ -n "$area" ] || fail "no cell count or area in $stat"
    echo "gates: $cells cells, $flops flops, $macros register file macros, area $area um2," \
      "$(($(date +%s) - start)) s, netlist $netlist"
    ;;

  model)
    # the cells' functions from their liberty views, flattened into one module for verilator.
    # the register file macro stays a cell, simulated by its own model
    [ -s "$netlist" ] || fail "no netlist $netlist, run the synth step first"
    lib_files=$(flow_make -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
    [ -n "$lib_files" ] || fail "no liberty files from the flow"
    script=""
    for lib in $lib_files; do
      case $lib in
        *fakeregfile*) script+="read_liberty -lib $lib; " ;;
        *) script+="read_liberty -ignore_miss_func $lib; " ;;
      esac
    done
    # read_liberty skips the cells that have no function (the clock gates), so hierarchy -check
    # fails on a netlist that uses one
    script+="read_verilog $netlist; hierarchy -check -top enf_top; flatten; "
    script+="rename enf_top enf_top_netlist; write_verilog -noattr $work/enf_top_netlist.v"
    if ! yosys -q -l "$work/model.log" -p "$script" > /dev/null 2>&1; then
      tail -n 20 "$work/model.log"
      fail "yosys could not build the simulation model, log in $work/model.log"
    fi
    echo "gates: simulation model $work/enf_top_netlist.v"
    ;;

  *)
    fail "$usage"
    ;;
esac
