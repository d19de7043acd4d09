#!/usr/bin/env bash
# Sign-off table of the laid-out blocks
#
# Usage: tools/pnr_summary.sh BLOCK... Reads the synthesis, router and sign-off reports of
# each block under build/pnr and prints one row per block. Exits 1 if any block is missing a
# report, has an unrouted net or a router DRC violation, or has negative slack. The reset
# columns are the recovery slack at WC and the removal slack at BC from the reset port.

set -uo pipefail

status=0
format='%-18s %7s %7s %5s %5s %9s %9s %9s %9s %9s %9s %s\n'
printf "$format" block cells placed open drc setup_WC hold_WC setup_BC hold_BC reset_WC \
  reset_BC verdict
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
  reset_wc=$(value reset_recovery_slack_WC)
  reset_bc=$(value reset_removal_slack_BC)

  # Judge the block
  verdict=pass
  slacks=("$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$reset_wc" "$reset_bc")
  for figure in "$cells" "$placed" "$drc" "$open" "${slacks[@]}"; do
    [ -n "$figure" ] || verdict="FAIL (report missing)"
  done
  if [ "$verdict" = pass ]; then
    [ "$open" -eq 0 ] || verdict="FAIL (unrouted nets)"
    [ "$drc" -eq 0 ] || verdict="FAIL (DRC)"
    for slack in "${slacks[@]}"; do
      awk -v s="$slack" 'BEGIN {exit !(s < 0)}' && verdict="FAIL (negative slack)"
    done
  fi
  [ "$verdict" = pass ] || status=1
  printf "$format" "$block" "${cells:--}" "${placed:--}" "${open:--}" "${drc:--}" \
    "${setup_wc:--}" "${hold_wc:--}" "${setup_bc:--}" "${hold_bc:--}" "${reset_wc:--}" \
    "${reset_bc:--}" "$verdict"
done
exit $status
