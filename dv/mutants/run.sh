#!/usr/bin/env bash
# Run each drawn fault against its test
# Usage, from the repository root: dv/mutants/run.sh [-u] [ID...]   (-u writes the status column)
set -uo pipefail

dir=dv/mutants
table=${MUTANT_TABLE:-$dir/mutants.tsv}
work=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-1200}
update=0
if [ "${1:-}" = -u ]; then
  update=1
  shift
fi
mkdir -p "$work"
[ -f "$table" ] || { echo "mutants: no table, run dv/mutants/draw.sh first"; exit 1; }

# Copy the tree without build output
copy_tree() {
  mkdir -p "$2"
  tar -C "$1" --exclude=./build --exclude=./.git -cf - . | tar -C "$2" -xf -
}

# Run one test in one tree. Only a run that reaches a verdict and fails is a kill: its log holds
# the testbench's summary line, its cycle watchdog or a checker's error report. A wall-clock
# time-out is not a kill. The simulator ends the run at its first error, which already decides
# the verdict.
verdict() {
  local tree=$1 test=$2 log=${3:-mutant-run.log}
  local out
  out=$(cd "$tree" && KNOWN_LIST=/dev/null TEST_TIMEOUT=$limit make -s test-one TEST="$test" SIM_ERROR_LIMIT=1 2>&1)
  echo "$out" > "$tree/$log"
  if echo "$out" | grep -q "^PASS "; then
    echo survived
  elif echo "$out" | grep -q "exit 124"; then
    echo timeout
  elif grep -q -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed|watchdog|^ERROR: ' "$tree/build/test/$test.log" 2>/dev/null; then
    echo killed
  else
    echo no-verdict
  fi
}

# Apply one fault and judge it
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local tree=$work/$id
  rm -rf "$tree"
  copy_tree . "$tree"
  # Follow a line that moved; it is gone only when its text is nowhere in the file
  line=$(awk -v want="$old" -v at="$line" '{
      text = $0
      sub(/[[:space:]]*\/\/.*$/, "", text)
      gsub(/^[[:space:]]+|[[:space:]]+$/, "", text)
      if (text == want) { d = NR - at; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    } END { print best }' "$tree/$file")
  if [ -z "$line" ]; then
    echo -e "$id\tline-gone\t"
    return
  fi
  NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my ($indent) = /^(\s*)/; $_ = $indent . $ENV{NEW} . "\n"; }' "$tree/$file"
  local result
  result=$(verdict "$tree" "$test")
  [ "$result" = no-verdict ] && result=no-build
  echo -e "$id\t$result\t$line"
  [ "$result" = killed ] && rm -rf "$tree"
}
export -f copy_tree verdict run_one
export work limit

# Pick the rows to run
mapfile -t rows < <(awk -F'\t' -v ids=" $* " '
  !/^#/ && $10 !~ /^(waived|equivalent|line-gone|no-build)$/ && (ids == "  " || index(ids, " " $1 " "))' "$table")
[ ${#rows[@]} -gt 0 ] || { echo "mutants: nothing to run"; exit 0; }

# Check that every test passes without a fault first, all in one copy of the tree
baseline() {
  local test=$1 result
  result=$(verdict "$work/baseline" "$test" "baseline-$test.log")
  if [ "$result" = survived ]; then
    echo "mutants: baseline $test passed"
  else
    echo "mutants: $test fails without a fault ($result), see $work/baseline/baseline-$test.log"
  fi
}
export -f baseline
rm -rf "$work/baseline"
copy_tree . "$work/baseline"
baseline_tests=$(printf '%s\n' "${rows[@]}" | cut -f9 | sort -u)
echo "mutants: baseline of $(wc -w <<< "$baseline_tests") tests, $jobs at a time"
baseline_results=$(xargs -P "$jobs" -n 1 bash -c 'baseline "$@"' _ <<< "$baseline_tests")
echo "$baseline_results"
grep -q "without a fault" <<< "$baseline_results" && exit 1

# Start the faults of eight-core tests first, because those tests take longest
mapfile -t rows < <(printf '%s\n' "${rows[@]}" | awk -F'\t' '{ print ($9 ~ /_c8/ ? 0 : 1) "\t" $0 }' |
  sort -s -t $'\t' -k1,1n | cut -f 2-)

echo "mutants: running ${#rows[@]} faults, $jobs at a time"
results=$(printf '%s\n' "${rows[@]}" |
  while IFS=$'\t' read -r id unit file line class operator old new test status note; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _)
echo "$results" | sort > "$work/results.tsv"
while IFS=$'\t' read -r id result _; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  printf 'mutant %s %-8s %-12s %s:%s %s\n' "$id" "$result" "$(cut -f2 <<< "$row")" \
    "$(cut -f3 <<< "$row")" "$(cut -f4 <<< "$row")" "$(cut -f6 <<< "$row")"
done < "$work/results.tsv"

# Rewrite the status column
if [ $update -eq 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; moved[$1] = $3; next }
    !/^#/ && ($1 in result) { $10 = result[$1]; if (moved[$1] != "") $4 = moved[$1] } { print }' \
    "$work/results.tsv" "$table" > "$work/table.tsv"
  cp "$work/table.tsv" "$table"
fi

killed=$(cut -f2 "$work/results.tsv" | grep -c -x killed)
# A row that was run and found no line or did not build is open too, because its fault never ran;
# a row that is gone for good carries that status in the table and is not run
open=$(cut -f2 "$work/results.tsv" | grep -c -v -x killed)
waived=$(awk -F'\t' '!/^#/ && $10 == "waived"' "$table" | wc -l)
echo "mutants: $killed killed, $open open, $waived waived"

# Allow two waivers at most; every other row must be killed or proved equivalent
[ "$waived" -le 2 ] || { echo "mutants: more than two waived"; exit 1; }
echo "$killed passed, $open failed"
[ "$open" -eq 0 ]
