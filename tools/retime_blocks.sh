#!/usr/bin/env bash
# Timing of the blocks of a full-size netlist, each alone in its own area
#
# Usage: tools/retime_blocks.sh OUTDIR BLOCK... Times the module of the first instance of
# each BLOCK in OUTDIR/netlist.v with retime.tcl, into OUTDIR/retime_BLOCK. The instances of
# one block differ only in their identity constants.

set -euo pipefail
outdir=${1:?usage: tools/retime_blocks.sh OUTDIR BLOCK...}
shift
netlist=$outdir/netlist.v
tooldir=$(dirname "$0")

for block in "$@"; do
  module=$(awk -v block="$block" '
    $1 != "module" && ($1 == block || index($1, block "__") == 1 || index($1, block "$") == 1) {
      print $1; exit
    }' "$netlist")
  if [[ -z $module ]]; then
    echo "synth: no instance of $block in $netlist" >&2
    exit 1
  fi
  echo "synth: timing $module alone, as $block"
  gatesyn "$tooldir/retime.tcl" "$module" "$netlist" "$outdir/retime_$block" "as=$block"
done
