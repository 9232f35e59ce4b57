#!/usr/bin/env bash
# make pnr: each layout piece through the flow to its final report, one after another
set -uo pipefail

work=$(realpath -m "${1:?usage: pnr.sh WORK_FOLDER}")
here=$(cd "$(dirname "$0")" && pwd)
flow=${FLOW_HOME:?FLOW_HOME is not set}
export TMPDIR=/tmp

# piece name and the module laid out for it
all_pieces="head:enf_head aon:enf_node_aon scan:enf_node_scan mbist:enf_mbist bira:enf_bira
  store:enf_node_store"

entries=()
for name in ${PIECES:-$(sed 's/:[a-z_]*//g' <<< "$all_pieces")}; do
  entry=$(tr ' ' '\n' <<< "$all_pieces" | grep -E "^$name:")
  if [ -z "$entry" ]; then
    echo "pnr: FAILED, no piece $name (pieces: $(sed 's/:[a-z_]*//g' <<< "$all_pieces" | tr -s ' \n' ' '))"
    exit 1
  fi
  entries+=("$entry")
done

# each piece is read alone with every warning as an error first, so a piece that does not
# elaborate as its own top stops before the flow
lint_piece() {
  (cd "$here/.." && slang -q -Werror --top "$1" -f rtl/enf_rtl.f -f rtl/enf_macros.f)
}

for entry in "${entries[@]}"; do
  piece=${entry%%:*}
  top=${entry#*:}
  mkdir -p "$work/$piece"
  echo "pnr: $piece ($top)"
  if ! lint_piece "$top" > "$work/$piece/lint.log" 2>&1; then
    head -n 20 "$work/$piece/lint.log"
    echo "pnr: $piece FAILED in slang, log in $work/$piece/lint.log"
    continue
  fi
  if ! make -f "$flow/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work/$piece" SYN_TOP="$top" \
    NUM_CORES="${NUM_CORES:-4}" "$work/$piece/logs/asap7/enf/$top/6_report.log" \
    > "$work/$piece/flow.log" 2>&1; then
    tail -n 20 "$work/$piece/flow.log"
    echo "pnr: $piece stopped in the flow, log in $work/$piece/flow.log"
  fi
done

bash "$here/pnr_report.sh" "$work" "${entries[@]}"
