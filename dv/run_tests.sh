#!/usr/bin/env bash
# Test runner
#
# Runs the lines of dv/tests.list whose name matches $1 (all by default), several at a time.
# SIM_TEMPLATE holds the simulator command with FILELIST, TOP, SEED, START and ARGS to substitute.
# SIM_START_TEMPLATE holds the options that start one module of the design from random state,
# with MODULE and SEED to substitute, and is empty when the design starts unknown.
# SIM_START_UNKNOWN holds the options of a design that starts unknown, with SEED to substitute.
# Every bench also gets the seed as +seed, from which it draws its own stimulus.
# A test passes only if the simulator exits 0 and the log ends with "N passed, 0 failed".
# TEST_SKIP names a list of tests to leave out, one a line with its reason.
set -u

pattern="${1:-.}"
list="${TEST_LIST:-dv/tests.list}"
logs="${TEST_LOGS:-build/test}"
jobs="${TEST_JOBS:-$(nproc)}"
: "${SIM_TEMPLATE:?set SIM_TEMPLATE (the Makefile does)}"
: "${SIM_START_TEMPLATE?set SIM_START_TEMPLATE, empty for an unknown start (the Makefile does)}"
: "${SIM_START_UNKNOWN?set SIM_START_UNKNOWN (the Makefile does)}"
mkdir -p "$logs"

# Design modules of each bench, which start from random state with everything below them. The
# reset benches of dv/gate check that the design leaves reset from unknown state, so theirs
# starts unknown in every mode.
design_modules() {
  case $1 in
    tsd_tb_c2 | tsd_tb_c3 | tsd_tb_c5 | tsd_tb_c8) echo tsd_top ;;
    tsd_tb_l2_c2 | tsd_tb_l2_c3 | tsd_tb_l2_c5 | tsd_tb_l2_c8) echo tsd_top ;;
    tsd_l1_tb) echo tsd_l1 ;;
    tb_pipe) echo tsd_tag_pipe ;;
    tb_coh) echo tsd_mshr_file tsd_snoop_pipe tsd_wb_buffer tsd_l1_bus_port ;;
    tb_amo) echo tsd_atomics ;;
    tb_fabric) echo tsd_bus_fabric ;;
    tb_l2_bank) echo tsd_l2_bank ;;
    tb_mem_port) echo tsd_mem_port ;;
    tb_slot_rsv) echo tsd_slot_rsv ;;
    tb_apb_regs) echo tsd_apb_regs ;;
    tb_data_array) echo tsd_data_array ;;
    tb_fifo) echo tsd_fifo ;;
    tb_ram) echo tsd_ram_sp tsd_ram_1r1w tsd_reset_sync ;;
    tb_rr_arb) echo tsd_rr_arb ;;
    tb_secded) echo tsd_secded_enc tsd_secded_dec ;;
    tb_top_reset_x | tb_fabric_reset_x) echo - ;;
  esac
}

# Print every source file of a file list, following nested lists
list_sources() {
  local option path
  while read -r option path; do
    case $option in
      -f) list_sources "$path" ;;
      '' | '#'* | +* | -*) ;;
      *) echo "$option" ;;
    esac
  done < "$1"
}

# Build the start options of one bench, or fail when its design is not named or not found
start_options() {
  local filelist=$1 top=$2 modules module options=""
  [ -n "$SIM_START_TEMPLATE" ] || return 0
  modules=$(design_modules "$top")
  if [ -z "$modules" ]; then
    echo "no design module named for bench $top in dv/run_tests.sh" >&2
    return 1
  fi
  [ "$modules" = - ] && return 0
  for module in $modules; do
    if ! list_sources "$filelist" | xargs grep -l -E "^\s*module\s+$module\b" > /dev/null 2>&1; then
      echo "design module $module of bench $top is in no file of $filelist" >&2
      return 1
    fi
    options+=" ${SIM_START_TEMPLATE//MODULE/$module}"
  done
  echo "$options"
}

run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4
  shift 4
  local log="$logs/$name.log"
  local start
  if ! start=$(start_options "$filelist" "$top" 2> "$log"); then
    printf 'FAIL %-40s %4ds  %s  (log %s)\n' "$name" 0 "$(head -n 1 "$log")" "$log"
    return
  fi
  local cmd=${SIM_TEMPLATE//START/${start:-$SIM_START_UNKNOWN}}
  cmd=${cmd//FILELIST/$filelist}
  cmd=${cmd//TOP/$top}
  cmd=${cmd//SEED/$seed}
  cmd=${cmd//ARGS/+seed=$seed $*}
  local begin=$SECONDS
  if [ -n "$start" ]; then
    echo "design start: random, $(design_modules "$top")" > "$log"
  else
    echo "design start: unknown" > "$log"
  fi
  ${TEST_TIMEOUT:+timeout $TEST_TIMEOUT} bash -c "$cmd" >> "$log" 2>&1
  local code=$?
  local summary
  summary=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ $code -eq 0 ] && [[ $summary =~ [0-9]+\ passed,\ 0\ failed ]]; then
    printf 'PASS %-40s %4ds  %s\n' "$name" $((SECONDS - begin)) "$summary"
  else
    printf 'FAIL %-40s %4ds  exit %d  %s  (log %s)\n' "$name" $((SECONDS - begin)) $code "${summary:-no summary line}" "$log"
  fi
}
export -f run_one design_modules list_sources start_options
export SIM_TEMPLATE SIM_START_TEMPLATE SIM_START_UNKNOWN logs TEST_TIMEOUT

# Select tests
mapfile -t lines < <(grep -v -E '^\s*(#|$)' "$list" | awk -v p="$pattern" '$1 ~ p')

# Leave out the tests of the skip list. Every name on it must be a test of the list and carry
# a reason, so that a renamed test is not dropped without notice.
skip=${TEST_SKIP:-}
if [ -n "$skip" ]; then
  [ -f "$skip" ] || { echo "no skip list '$skip'"; exit 1; }
  bad=$(awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) listed[$1] = 1; next }
    /^[[:space:]]*(#|$)/ { next }
    !($1 in listed) { print "skip list " FILENAME " names " $1 ", which is not a test" }
    NF < 2 { print "skip list " FILENAME " gives no reason for " $1 }' "$list" "$skip")
  [ -z "$bad" ] || { echo "$bad"; exit 1; }
  before=${#lines[@]}
  mapfile -t lines < <(printf '%s\n' "${lines[@]}" | awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) skipped[$1] = 1; next }
    NF && !($1 in skipped)' "$skip" -)
  echo "leaving out $((before - ${#lines[@]})) tests of $skip"
fi
if [ ${#lines[@]} -eq 0 ]; then
  echo "no test matches '$pattern' in $list"
  exit 1
fi

# Start the eight-core tests first, because they are the longest and would otherwise finish
# alone at the end
mapfile -t lines < <(printf '%s\n' "${lines[@]}" | awk '{ print ($3 ~ /_c8$/ ? 0 : 1), $0 }' |
  sort -s -k1,1n | cut -d ' ' -f 2-)
start_mode=unknown
[ -n "$SIM_START_TEMPLATE" ] && start_mode=random
echo "running ${#lines[@]} tests, $jobs at a time, design start $start_mode"

# Run and count. A listed known failure must fail with its expected first check: a listed test
# that passes, or that fails on another check, fails the run so that the list stays exact.
known="${KNOWN_LIST:-dv/known_failures.list}"
results=$(printf '%s\n' "${lines[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)
echo "$results" | sort -k2
passed=0
failed=0
known_failed=0
while read -r verdict name _; do
  [ -n "$verdict" ] || continue
  entry=""
  [ -f "$known" ] && entry=$(grep -E "^$name[[:space:]]*\|" "$known" | head -n 1)
  if [ -z "$entry" ]; then
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    continue
  fi
  expected=$(echo "$entry" | awk -F'|' '{ gsub(/^[ \t]+|[ \t]+$/, "", $2); print $2 }')
  first=$(grep -m 1 -E '^(ERROR|FATAL)' "$logs/$name.log" 2> /dev/null)
  if [ "$verdict" = PASS ]; then
    echo "known failure $name passes: take it off $known"
    failed=$((failed + 1))
  elif [ -z "$expected" ]; then
    echo "known failure $name has no expected check in $known"
    failed=$((failed + 1))
  elif [[ $first == *"$expected"* ]]; then
    known_failed=$((known_failed + 1))
  else
    echo "known failure $name fails on another check: ${first:-no error line}"
    echo "  expected: $expected"
    failed=$((failed + 1))
  fi
done <<< "$results"
[ $known_failed -gt 0 ] && echo "$known_failed known failures, listed in $known and in the known-issues list"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
