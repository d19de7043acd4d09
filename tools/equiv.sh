#!/usr/bin/env bash
# Equivalence of a routed block with its RTL
#
# Usage: tools/equiv.sh BLOCK. Proves the routed netlist of build/pnr/BLOCK equal to the RTL
# that syn/config.mk names for BLOCK, with the macros compared at their pins. Exits 0 only
# when eqcheck proves the two equal.

set -uo pipefail

block=${1:?usage: tools/equiv.sh BLOCK}
root=$(pwd)
results=$root/build/pnr/$block/results/asap7/$block/base
work=$root/build/equiv/$block
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
fail() { echo "equiv: $block: $*"; exit 1; }

# Take the routed netlist and the synthesis stages as inputs one folder down
[ -f "$results/6_final.v" ] || fail "no routed netlist in $results"
rm -rf "$work"
mkdir -p "$work/in"
cp "$results/6_final.v" "$work/in/routed.v"
[ -d "$results/1_2_stages" ] || fail "no synthesis stages in $results"
cp -r "$results/1_2_stages" "$work/in/stages"

# Read a variable of the layout config for this block
config_value() {
  make -s --no-print-directory -f "$root/syn/config.mk" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$block" --eval "tsd-value: ; @printf '%s\n' \$($1)" tsd-value
}

# Unpack the slow-corner cells and the macros
libs=()
for lib in "$libdir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_nldm_2*.lib* \
  $(config_value TSD_MACROS | sed "s|.*|$libdir/&.lib|"); do
  name=$(basename "${lib%.gz}")
  if [[ $lib == *.gz ]]; then zcat "$lib" > "$work/in/$name"; else cp "$lib" "$work/in/$name"; fi
  libs+=("in/$name")
done

# Write the reference from the RTL of the block
mapfile -t files < <(config_value VERILOG_FILES)
[ ${#files[@]} -gt 0 ] || fail "no RTL files for $block in syn/config.mk"
read -r -a defines <<< "$(config_value VERILOG_DEFINES)"
echo "equiv: $block: reference from ${#files[@]} RTL files ${defines[*]}"
cd "$work"
gatesyn ref --top "$block" $(printf -- '--lib %s ' "${libs[@]}") -o in/ref.v \
  --findings in/ref.findings "${defines[@]}" "${files[@]}" > ref.log 2>&1 ||
  fail "reference not written, see $work/ref.log"

# Prove the routed netlist equal to the reference
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$block'"
  echo "verilog_design2_top: '$block'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: 1800"
  echo "threads: 1"
} > job.yaml
echo "equiv: $block: proving the routed netlist"
eqcheck --config job.yaml > run.log 2>&1
code=$?
tail -n 3 run.log | sed "s/^/equiv: $block: /"
case $code in
  0) echo "equiv: $block: equal" ;;
  1) fail "not equal (exit 1), see $work/run.log" ;;
  2) fail "no answer (exit 2), see $work/run.log" ;;
  *) fail "eqcheck refused or could not run (exit $code), see $work/run.log" ;;
esac
