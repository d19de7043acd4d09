#!/usr/bin/env bash
# Formal task runner
# Usage, from the repository root: formal/run.sh ci|full
set -uo pipefail

set_name=${1:-}
out=${FORMAL_DIR:-build/formal}
jobs=${FORMAL_JOBS:-4}

# Pick the tasks of each job
case $set_name in
  ci)
    fabric_tasks="line_order line_order_reach reach safety one_line retry progress_two progress_two_mem_ci retry_three_ci progress_three_mem_ci"
    mem_tasks="reach safety bmc progress reserve"
    port_tasks="reach order"
    claims_tasks="claims waiters waiters_full free returns reach"
    rsv_tasks="order order_l2 reach"
    limit=${FORMAL_TIMEOUT:-1800}
    ;;
  full)
    fabric_tasks="progress_two_mem retry_three progress_three_mem"
    mem_tasks=""
    port_tasks=""
    claims_tasks=""
    rsv_tasks="hold_three live live_left live_reach"
    limit=${FORMAL_TIMEOUT:-5400}
    ;;
  *)
    echo "usage: formal/run.sh ci|full"
    exit 1
    ;;
esac

command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
mkdir -p "$out"

# Run one job's tasks in parallel, under a wall-clock limit
run_job() {
  local job=$1
  shift
  [ $# -eq 0 ] && return 0
  echo "formal: $job: $*"
  timeout "$limit" sby -f -j "$jobs" --prefix "$out/$job" "formal/$job.sby" "$@" \
    > "$out/$job.log" 2>&1
  local code=$?
  [ $code -eq 124 ] && echo "formal: $job: stopped after $limit s"
  return $code
}

# Read a task's mode and depth from its job file
task_option() {
  sed -n "s/^$2: $3 //p" "formal/$1.sby" | head -n 1
}

# Pass a task only on its own verdict at its stated depth
check_task() {
  local job=$1 task=$2
  local log=$out/${job}_$task/logfile.txt
  local mode depth verdict
  mode=$(task_option "$job" "$task" mode)
  depth=$(task_option "$job" "$task" depth)
  if [ ! -f "$log" ]; then
    echo "FAIL $job $task: no log"
    return 1
  fi
  if ! grep -q "DONE (PASS, rc=0)" "$log"; then
    verdict=$(grep -o 'DONE (.*' "$log" | tail -n 1)
    echo "FAIL $job $task: ${verdict:-no verdict, stopped before the end}"
    return 1
  fi
  case $mode in
    prove)
      grep -q "summary: successful proof by k-induction" "$log" \
        || { echo "FAIL $job $task: no k-induction proof"; return 1; }
      echo "PASS $job $task: proved (k-induction, depth $depth)"
      ;;
    bmc)
      grep -q "No output asserted in $depth frames" "$log" \
        || { echo "FAIL $job $task: depth $depth not reached"; return 1; }
      echo "PASS $job $task: bounded, $depth cycles"
      ;;
    cover)
      echo "PASS $job $task: every cover reached within $depth cycles"
      ;;
    *)
      echo "FAIL $job $task: unknown mode '$mode'"
      return 1
      ;;
  esac
}

# Run the jobs side by side
start=$SECONDS
run_job tsd_bus_fabric $fabric_tasks &
fabric_pid=$!
run_job tsd_mem_port $mem_tasks &
mem_pid=$!
run_job tsd_l1_bus_port $port_tasks &
port_pid=$!
run_job tsd_mshr_claims $claims_tasks &
claims_pid=$!
run_job tsd_slot_rsv $rsv_tasks &
rsv_pid=$!
wait $fabric_pid
wait $mem_pid
wait $port_pid
wait $claims_pid
wait $rsv_pid
echo "formal: every job ended after $((SECONDS - start)) s"

# Judge every task from its own log
status=0
passed=0
failed=0
for task in $fabric_tasks; do
  if check_task tsd_bus_fabric "$task"; then passed=$((passed + 1)); else failed=$((failed + 1)); status=1; fi
done
for task in $mem_tasks; do
  if check_task tsd_mem_port "$task"; then passed=$((passed + 1)); else failed=$((failed + 1)); status=1; fi
done
for task in $port_tasks; do
  if check_task tsd_l1_bus_port "$task"; then passed=$((passed + 1)); else failed=$((failed + 1)); status=1; fi
done
for task in $claims_tasks; do
  if check_task tsd_mshr_claims "$task"; then passed=$((passed + 1)); else failed=$((failed + 1)); status=1; fi
done
for task in $rsv_tasks; do
  if check_task tsd_slot_rsv "$task"; then passed=$((passed + 1)); else failed=$((failed + 1)); status=1; fi
done
echo "formal: $passed passed, $failed failed"
exit $status
