#!/usr/bin/env bash
# Layout of one block
#
# Usage: tools/pnr.sh BLOCK [CORES]. Synthesizes BLOCK with gatesyn from syn/config.mk and
# takes it through laypnr under OpenROAD-flow-scripts to a routed, filled layout in
# build/pnr/BLOCK. pnr_summary.sh reads the sign-off figures from its reports.

set -euo pipefail

block=${1:?usage: tools/pnr.sh BLOCK [CORES]}
cores=${2:-2}
root=$(pwd)
work=$root/build/pnr/$block
results=$work/results/asap7/$block/base
reports=$work/reports/asap7/$block/base
logs=$work/logs/asap7/$block/base
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$block" WORK_HOME="$work"
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores")

# Synthesize from the flow's variables
echo "pnr: $block: synthesis"
mkdir -p "$work"
"${flow[@]}" -f "$root/tools/orfs_synth.mk" tsd-synth > "$work/synth.log" 2>&1 ||
  { echo "pnr: $block: synthesis failed, see $work/synth.log"; exit 1; }
awk -v block="$block" '/ cells$/ {printf "pnr: %s: %d cells, %s um^2\n", block, $1, $2; exit}' \
  "$reports/synth_stat.txt"

# Lay out, keeping the netlist just written
echo "pnr: $block: floorplan to final report on $cores cores"
"${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish \
  > "$work/layout.log" 2>&1 ||
  { echo "pnr: $block: layout failed, see $work/layout.log"; tail -5 "$work/layout.log"; exit 1; }
echo "pnr: $block: layout done"
