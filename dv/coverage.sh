#!/usr/bin/env bash
# RTL line and branch coverage
set -u
cd "$(dirname "$0")/.."

usage() {
  echo "usage: dv/coverage.sh [--report-only] [--reuse] [--init random|ones|zeros] [--only FILE] [--skip FILE]... [--uncovered FILE] [pattern]"
  echo "  pattern        run only the tests of dv/tests.list whose name matches it"
  echo "  --only FILE    run only the tests that FILE names, one a line"
  echo "  --skip FILE    leave out the tests or benches that FILE names, one a line with its reason"
  echo "  --uncovered FILE  also accept the cover points that FILE names as unhit, each with its reason"
  echo "  --report-only  print the figures but exit 0 whatever they are"
  echo "  --init         initial value of every variable (random by default, seeded by the test's seed)"
  echo "  --reuse        keep the models already verilated in build/cov, and only bring the"
  echo "                 compiled models up to date"
}

report_only=0
reuse=0
init=random
pattern=.
only_list=
skip_lists=()
uncovered_lists=()
while [ $# -gt 0 ]; do
  case $1 in
    --report-only) report_only=1 ;;
    --reuse) reuse=1 ;;
    --init)
      shift
      init=${1:-}
      ;;
    --only)
      shift
      only_list=${1:-}
      [ -f "$only_list" ] || { echo "coverage: no test list '$only_list'"; exit 2; }
      ;;
    --skip)
      shift
      [ -f "${1:-}" ] || { echo "coverage: no skip list '${1:-}'"; exit 2; }
      skip_lists+=("$1")
      ;;
    --uncovered)
      shift
      [ -f "${1:-}" ] || { echo "coverage: no list of unhit cover points '${1:-}'"; exit 2; }
      uncovered_lists+=("$1")
      ;;
    -h | --help) usage; exit 0 ;;
    -*) usage; exit 2 ;;
    *) pattern=$1 ;;
  esac
  shift
done

# Start from random values by default, as the simulator does in make test. Every bench drives its
# reset high and then low before the first clock edge, and the port readies are gated by the
# reset level, so a synchronizer output that starts low leaves no port ready.
case $init in
  zeros) reset_mode=0 ;;
  ones) reset_mode=1 ;;
  random) reset_mode=2 ;;
  *) usage; exit 2 ;;
esac

list=${TEST_LIST:-dv/tests.list}
known=${KNOWN_LIST:-dv/known_failures.list}
verilator_known=${COV_KNOWN_LIST:-dv/coverage/known_failures.list}
exclusions=${COV_EXCLUSIONS:-dv/coverage_exclusions.txt}
out=${COV_DIR:-build/cov}
jobs=${COV_JOBS:-$(nproc)}
# Give each run 30 minutes of wall time. The longest run takes 13 minutes on an idle
# eight-core machine and ran near 15 under continuous integration, and a hang is caught
# earlier by each bench's cycle watchdog.
timeout=${COV_TIMEOUT:-1800}
verilator=${VERILATOR:-verilator}
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}
start=$SECONDS

# Compile without optimisation. The test bodies become single coroutines of tens of
# thousands of lines, which take minutes each at -O1 and seconds at -O0.
opt="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Build with coverage of lines and cover points and with every variable left for the run
# to initialise. Note that --x-initial-edge is not used, because it also gives a rising
# clock edge at time zero, which a four-state simulator never does. Leave out Verilator's gate
# optimisation (-fno-gate): it took 300 of the 370 s of verilating a two-core top-level bench and
# changes neither the coverage points nor the model's behaviour.
vflags=(--cc --exe --main --timing --assert
  --coverage-line --coverage-user
  --x-assign unique --x-initial unique -fno-gate
  -Wno-fatal dv/coverage/coverage.vlt)

rm -rf "$out/run" "$out/annotate"
mkdir -p "$out/obj" "$out/run" "$out/log"

# Select tests
mapfile -t tests < <(grep -v -E '^\s*(#|$)' "$list" | awk -v p="$pattern" '$1 ~ p')
if [ ${#tests[@]} -eq 0 ]; then
  echo "coverage: no test matches '$pattern' in $list"
  exit 1
fi

# Keep only the tests of the given list, each of which must be in the list of tests
if [ -n "$only_list" ]; then
  while read -r name _; do
    grep -v -E '^\s*(#|$)' "$list" | awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' ||
      { echo "coverage: $only_list names $name, which $list does not hold"; exit 1; }
  done < <(grep -v -E '^\s*(#|$)' "$only_list")
  mapfile -t tests < <(printf '%s\n' "${tests[@]}" |
    awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) wanted[$1] = 1; next } ($1 in wanted)' "$only_list" -)
  echo "coverage: ${#tests[@]} tests of $only_list"
fi

# Leave out the tests of each skip list, each with its reason in the report
for skip_list in "${skip_lists[@]}"; do
  kept=()
  for line in "${tests[@]}"; do
    read -r name _ top _ <<< "$line"
    entry=$(grep -E "^($name|$top)(\s|$)" "$skip_list" | head -n 1)
    if [ -n "$entry" ]; then
      reason=$(cut -s -d ' ' -f 2- <<< "$entry")
      echo "coverage: $name left out: ${reason:-no reason given}"
      [ -n "$reason" ] || { echo "coverage: $skip_list gives no reason for $name"; exit 1; }
    else
      kept+=("$line")
    fi
  done
  while read -r name _; do
    [ -n "$name" ] || continue
    grep -v -E '^\s*(#|$)' "$list" | awk -v name="$name" '$1 == name || $3 == name { found = 1 } END { exit !found }' ||
      { echo "coverage: $skip_list names $name, which is no test or bench of $list"; exit 1; }
  done < <(grep -v -E '^\s*(#|$)' "$skip_list")
  tests=("${kept[@]}")
done
if [ ${#tests[@]} -eq 0 ]; then
  echo "coverage: every test is left out"
  exit 1
fi

# Name one build per file list and top
bench_of() {
  echo "$2_$(printf '%s' "$1" | cksum | cut -d ' ' -f 1)"
}
declare -A benches
for line in "${tests[@]}"; do
  read -r _ filelist top _ <<< "$line"
  benches[$(bench_of "$filelist" "$top")]="$filelist $top"
done
echo "coverage: ${#tests[@]} tests on ${#benches[@]} benches, $init initial state, $jobs jobs"

# Verilate every bench, and a census of each shipped build
censuses=(census census_l2)
builds=("census rtl/tsd_bus_only.f tsd_top" "census_l2 rtl/tsd_l2.f tsd_top")
for bench in "${!benches[@]}"; do builds+=("$bench ${benches[$bench]}"); done

verilate_one() {
  local bench=$1 filelist=$2 top=$3
  local dir="$out/obj/$bench"
  local log="$out/log/$bench.build.log"
  local flags=() flag
  rm -f "$dir/sim" "$dir/verilated.ok"

  # Give a census its own main, which never clocks the model
  for flag in "${vflags[@]}"; do
    [[ $bench == census* ]] && [ "$flag" = --main ] || flags+=("$flag")
  done
  [[ $bench == census* ]] && flags+=(-f rtl/macros.f -GNumCores=2 "$PWD/dv/coverage/census.cpp")
  [ "$bench" = census_l2 ] && flags+=(-GBuild=1)

  if "$verilator" "${flags[@]}" -f "$filelist" --top-module "$top" -Mdir "$dir" -o sim > "$log" 2>&1; then
    touch "$dir/verilated.ok"
  else
    echo "coverage: verilating $bench failed, log $log"
    return 1
  fi
}
export -f verilate_one
export out verilator
export VFLAGS="${vflags[*]}"

verilate_failed=0
compile_failed=0
to_verilate=()
for line in "${builds[@]}"; do
  read -r bench _ <<< "$line"
  [ $reuse -eq 1 ] && [ -f "$out/obj/$bench/verilated.ok" ] || to_verilate+=("$line")
done
echo "coverage: verilating ${#to_verilate[@]} of ${#builds[@]} models"
if [ ${#to_verilate[@]} -gt 0 ]; then
  printf '%s\n' "${to_verilate[@]}" |
    /usr/bin/time -o "$out/log/verilate.time" -f '%e %U %S' \
      xargs -P "$jobs" -L 1 bash -c 'vflags=($VFLAGS); verilate_one "$@"' _
  verilate_failed=$?
fi

# Measure the C++ of each verilated model
model_size() {
  find "$out/obj/$1/" -maxdepth 1 -name '*.cpp' ! -name '*__ALL.cpp' -exec cat {} + | wc -c
}

# Compile every model under one job server, the largest first. A model of up to 60 MB of C++ is
# compiled as one unit, which took 40% less processor time than a unit a file for the L1 bench.
# A larger one stays split, because one unit of a two-core top-level bench saved 3% and needed
# 6.4 GB.
{
  echo "all:"
  for line in "${builds[@]}"; do
    read -r bench _ top <<< "$line"
    [ -f "$out/obj/$bench/verilated.ok" ] || continue
    echo "$(model_size "$bench") $bench $top"
  done | sort -k1,1nr | while read -r size bench top; do
    units=""
    [ "$size" -le 60000000 ] && units="VM_PARALLEL_BUILDS=0"
    echo "all: $bench"
    echo ".PHONY: $bench"
    echo "$bench:"
    printf '\t@$(MAKE) -s -C %s -f V%s.mk %s %s > ../log/%s.make.log 2>&1 || { echo "coverage: compiling %s failed, log %s"; exit 1; }\n' \
      "$bench" "$top" "$opt" "$units" "$bench" "$bench" "$out/log/$bench.make.log"
  done
} > "$out/obj/Makefile"
echo "coverage: compiling"
/usr/bin/time -o "$out/log/compile.time" -f '%e %U %S' make -s -k -C "$out/obj" -j "$jobs"
compile_failed=$?
echo "coverage: builds done after $((SECONDS - start)) s"

# Run one test from the repository root, writing its own coverage file
run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4
  shift 4
  local sim="$out/obj/$(bench_of "$filelist" "$top")/sim"
  local log="$out/log/$name.log"
  local begin=$SECONDS
  if [ ! -x "$sim" ]; then
    printf 'FAIL %-32s  not built\n' "$name"
    return
  fi
  timeout "$timeout" "$sim" +verilator+seed+"$seed" +verilator+rand+reset+"$reset_mode" \
    +verilator+error+limit+100 +verilator+coverage+file+"$out/run/$name.part" +seed="$seed" "$@" > "$log" 2>&1
  local code=$?
  local summary
  summary=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)

  # Count a failed assertion, which the error limit lets the run go past
  if grep -q '%Error' "$log"; then
    summary="$summary, $(grep -c '%Error' "$log") error lines"
    [ $code -ne 0 ] || code=1
  fi
  if [ $code -eq 0 ] && [[ $summary =~ [0-9]+\ passed,\ 0\ failed ]] && [ -f "$out/run/$name.part" ]; then
    mv "$out/run/$name.part" "$out/run/$name.dat"
    printf 'PASS %-32s %4ds  %s\n' "$name" $((SECONDS - begin)) "$summary"
  else
    printf 'FAIL %-32s %4ds  exit %d  %s  (log %s)\n' "$name" $((SECONDS - begin)) $code \
      "${summary:-no summary line}" "$log"
  fi
}
export -f run_one bench_of
export timeout reset_mode

# Start the eight-core tests first, because they are the longest and would otherwise
# finish alone at the end
mapfile -t tests < <(printf '%s\n' "${tests[@]}" | awk '{ print ($1 ~ /_c8/ ? 0 : 1), $0 }' |
  sort -s -k1,1n | cut -d ' ' -f 2-)

echo "coverage: running"
results=$(printf '%s\n' "${tests[@]}" |
  /usr/bin/time -o "$out/log/run.time" -f '%e %U %S' xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)
echo "$results" | sort -k2
for census in "${censuses[@]}"; do
  "$out/obj/$census/sim" +verilator+coverage+file+"$out/run/$census.dat" > "$out/log/$census.log" 2>&1 ||
    echo "coverage: $census failed, log $out/log/$census.log"
done

# Count failures; a known failure is reported but its coverage is left out. A test listed as
# failing under Verilator only must fail on its expected first check, so that list stays exact.
failed=0
while read -r verdict name _; do
  [ -n "$verdict" ] || continue
  entry=""
  [ -f "$verilator_known" ] && entry=$(grep -E "^$name[[:space:]]*\|" "$verilator_known" | head -n 1)
  if [ -n "$entry" ]; then
    expected=$(echo "$entry" | awk -F'|' '{ gsub(/^[ \t]+|[ \t]+$/, "", $2); print $2 }')
    first=$(grep -m 1 -E '^(ERROR|FATAL)|%Error' "$out/log/$name.log" 2> /dev/null)
    if [ "$verdict" = PASS ]; then
      echo "coverage: $name passes under Verilator: take it off $verilator_known"
      failed=$((failed + 1))
    elif [ -n "$expected" ] && [[ $first == *"$expected"* ]]; then
      echo "coverage: $name is a known failure under Verilator, its coverage is left out"
    else
      echo "coverage: $name fails on another check: ${first:-no error line}"
      echo "coverage:   expected: ${expected:-nothing given}"
      failed=$((failed + 1))
    fi
    continue
  fi
  [ "$verdict" = FAIL ] || continue
  if [ -f "$known" ] && grep -q -E "^$name(\s|$)" "$known"; then
    echo "coverage: $name is a known failure, its coverage is left out"
  else
    failed=$((failed + 1))
  fi
done <<< "$results"

# Merge the passing runs with the census and report
echo "coverage: merging $(ls "$out"/run/*.dat 2> /dev/null | wc -l) coverage files"
"$verilator_coverage" --write "$out/merged.dat" "$out"/run/*.dat > "$out/log/merge.log" 2>&1 || {
  echo "coverage: merge failed, log $out/log/merge.log"
  exit 1
}
"$verilator_coverage" --write-info "$out/merged.info" "$out/merged.dat" > /dev/null 2>&1
"$verilator_coverage" --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" > /dev/null 2>&1
echo "coverage: annotated sources in $out/annotate, lcov file $out/merged.info"
echo

known_uncovered=(--known-uncovered dv/coverage/known_uncovered.list)
for uncovered_list in "${uncovered_lists[@]}"; do known_uncovered+=(--known-uncovered "$uncovered_list"); done
python3 dv/coverage/report.py "$out/merged.dat" --exclusions "$exclusions" "${known_uncovered[@]}" \
  --uncovered "$out/uncovered.txt" --report-only | tee "$out/report.txt"
python3 dv/coverage/report.py "$out/merged.dat" --exclusions "$exclusions" "${known_uncovered[@]}" > /dev/null
report_failed=$?

echo
echo "coverage: took $((SECONDS - start)) s"

# Give the processor time of each step, which sets the time on another machine
for step in verilate compile run; do
  [ -f "$out/log/$step.time" ] || continue
  read -r wall user system < <(tail -n 1 "$out/log/$step.time")
  printf 'coverage: %-8s %6.0f s wall, %7.0f s of processor time\n' "$step" "$wall" \
    "$(awk -v u="$user" -v s="$system" 'BEGIN { print u + s }')"
done
problems=()
[ $verilate_failed -eq 0 ] && [ $compile_failed -eq 0 ] || problems+=("a bench did not build")
for census in "${censuses[@]}"; do
  [ -f "$out/run/$census.dat" ] || problems+=("$census did not run")
done
[ $failed -eq 0 ] || problems+=("$failed tests failed")
[ $report_failed -eq 0 ] || problems+=("the report failed, see coverage: FAIL above")
for section in files units exclusions "cover points" summary; do
  grep -q "^coverage: $section" "$out/report.txt" || problems+=("the report has no $section section")
done
if [ ${#problems[@]} -eq 0 ]; then
  echo "coverage: passed"
  exit 0
fi
for problem in "${problems[@]}"; do echo "coverage: $problem"; done
if [ $report_only -eq 1 ]; then
  echo "coverage: report only, exit 0"
  exit 0
fi
exit 1
