#!/usr/bin/env bash
# Test runner
#
# Runs the lines of dv/tests.list whose name matches $1 (all by default), several at a time.
# SIM_TEMPLATE holds the simulator command with FILELIST, TOP, SEED and ARGS to substitute.
# A test passes only if the simulator exits 0 and the log ends with "N passed, 0 failed".
set -u

pattern="${1:-.}"
list="${TEST_LIST:-dv/tests.list}"
logs="${TEST_LOGS:-build/test}"
jobs="${TEST_JOBS:-$(nproc)}"
: "${SIM_TEMPLATE:?set SIM_TEMPLATE (the Makefile does)}"
mkdir -p "$logs"

run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4
  shift 4
  local cmd=${SIM_TEMPLATE//FILELIST/$filelist}
  cmd=${cmd//TOP/$top}
  cmd=${cmd//SEED/$seed}
  cmd=${cmd//ARGS/$*}
  local log="$logs/$name.log"
  local start=$SECONDS
  ${TEST_TIMEOUT:+timeout $TEST_TIMEOUT} bash -c "$cmd" > "$log" 2>&1
  local code=$?
  local summary
  summary=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ $code -eq 0 ] && [[ $summary =~ [0-9]+\ passed,\ 0\ failed ]]; then
    printf 'PASS %-40s %4ds  %s\n' "$name" $((SECONDS - start)) "$summary"
  else
    printf 'FAIL %-40s %4ds  exit %d  %s  (log %s)\n' "$name" $((SECONDS - start)) $code "${summary:-no summary line}" "$log"
  fi
}
export -f run_one
export SIM_TEMPLATE logs TEST_TIMEOUT

# Select tests
mapfile -t lines < <(grep -v -E '^\s*(#|$)' "$list" | awk -v p="$pattern" '$1 ~ p')
if [ ${#lines[@]} -eq 0 ]; then
  echo "no test matches '$pattern' in $list"
  exit 1
fi
echo "running ${#lines[@]} tests, $jobs at a time"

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
