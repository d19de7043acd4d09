#!/usr/bin/env bash
# Summary of make synth: worst slack of every block and of every named stage, read from the
# timing of each written netlist, and of each block of the full-size design timed alone

set -euo pipefail
root=${1:-build/synth}

# Name every timing: the five runs, then the blocks of the two full-size runs
timings=(tsd_l1 tsd_bus_fabric tsd_l2_bank tsd_top_bus_only tsd_top_l2
  tsd_top_bus_only/tsd_l1 tsd_top_l2/tsd_l1 tsd_top_l2/tsd_l2_bank)

for timing in "${timings[@]}"; do
  run=${timing%%/*}
  if [[ $timing == */* ]]; then
    dir=$root/$run/retime_${timing#*/}
  else
    dir=$root/$run/retime
  fi
  if [[ ! -f $dir/results.txt ]]; then
    echo "synth summary: $timing has no timing report" >&2
    exit 1
  fi
  if [[ $timing == */* ]]; then
    cells=-
    registers=-
  else
    cells=$(awk '$1 == "cells" {print $2}' "$root/$run/results.txt")
    registers=$(awk '$1 == "registers" {print $2}' "$root/$run/results.txt")
  fi
  worst=$(awk '/^worst slack/ {print $3}' "$dir/results.txt")
  tns=$(awk '/^tns/ {print $2}' "$dir/results.txt")
  printf '%-24s cells %8s  registers %7s  worst %10s ps  total negative %12s ps\n' \
    "$timing" "$cells" "$registers" "$worst" "$tns"
  for stage in "$dir"/stage_*.txt; do
    case $stage in *_path.txt) continue ;; esac
    name=$(basename "$stage" .txt)
    line=$(head -n 1 "$stage")
    slack=$(sed -E -n 's/.*slack ([-0-9.]+).*/\1/p' <<<"$line")
    from=$(sed -E -n 's/.*, from ([^ ]+).*/\1/p' <<<"$line")
    to=$(sed -E -n 's/^Endpoint ([^ ]+).*/\1/p' <<<"$line")
    printf '  %-26s %10s ps  %s -> %s\n' "${name#stage_}" "${slack:-none}" "$from" "$to"
  done
done
