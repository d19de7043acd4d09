#!/usr/bin/env bash
# Sign-off table of the laid-out blocks
#
# Usage: tools/pnr_summary.sh BLOCK... Reads the synthesis, router and sign-off reports of
# each block under build/pnr and prints one row per block. Exits 1 if any block is missing a
# report, has an unrouted net or a router DRC violation, or has negative slack.

set -uo pipefail

status=0
printf '%-18s %8s %8s %6s %6s %10s %10s %10s %10s %s\n' block cells placed open drc \
  setup_WC hold_WC setup_BC hold_BC verdict
for block in "$@"; do
  base=build/pnr/$block
  reports=$base/reports/asap7/$block/base
  logs=$base/logs/asap7/$block/base
  signoff=$reports/6_signoff.txt

  # Read the figures; a missing one is a failure
  cells=$(awk '/ cells$/ {print $1; exit}' "$reports/synth_stat.txt" 2>/dev/null)
  placed=$(awk '/^  Total / {total = $2} /^  (Fill|Tap) cell / {physical += $3}
    END {if (total != "") print total - physical}' "$logs/6_report.log" 2>/dev/null)
  drc=$(grep -h 'DRT-0199' "$logs/5_2_route.log" 2>/dev/null | tail -n 1 | sed -E 's/.*= *([0-9]+).*/\1/')
  value() { awk -v key="$1" '$1 == key {print $2}' "$signoff" 2>/dev/null; }
  open=$(value unrouted_nets)
  setup_wc=$(value setup_slack_WC)
  hold_wc=$(value hold_slack_WC)
  setup_bc=$(value setup_slack_BC)
  hold_bc=$(value hold_slack_BC)

  # Judge the block
  verdict=pass
  for figure in "$cells" "$placed" "$drc" "$open" "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
    [ -n "$figure" ] || verdict="FAIL (report missing)"
  done
  if [ "$verdict" = pass ]; then
    [ "$open" -eq 0 ] || verdict="FAIL (unrouted nets)"
    [ "$drc" -eq 0 ] || verdict="FAIL (DRC)"
    for slack in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
      awk -v s="$slack" 'BEGIN {exit !(s < 0)}' && verdict="FAIL (negative slack)"
    done
  fi
  [ "$verdict" = pass ] || status=1
  printf '%-18s %8s %8s %6s %6s %10s %10s %10s %10s %s\n' "$block" "${cells:--}" \
    "${placed:--}" "${open:--}" "${drc:--}" "${setup_wc:--}" "${hold_wc:--}" "${setup_bc:--}" \
    "${hold_bc:--}" "$verdict"
done
exit $status
