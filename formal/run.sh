#!/usr/bin/env bash
# Formal task runner
# Usage, from the repository root: formal/run.sh ci|full
set -uo pipefail

set_name=${1:-}
out=${FORMAL_DIR:-build/formal}
jobs=${FORMAL_JOBS:-$(nproc)}

# Pick the tasks of each job
case $set_name in
  ci)
    fabric_tasks="line_order line_order_reach reach safety one_line retry progress_two progress_two_mem_ci retry_three_ci progress_three_mem_ci"
    mem_tasks="reach safety bmc progress reserve"
    port_tasks="reach order"
    claims_tasks="claims waiters waiters_full free returns reach idle"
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

# Run one task under a wall-clock limit
run_task() {
  local job=$1 task=$2 begin=$SECONDS
  timeout "$limit" sby -f -d "$out/${job}_$task" "formal/$job.sby" "$task" > "$out/${job}_$task.log" 2>&1
  local code=$?
  if [ $code -eq 124 ]; then
    echo "formal: $job $task stopped after $limit s"
  else
    echo "formal: $job $task ended after $((SECONDS - begin)) s"
  fi
}
export -f run_task
export out limit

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

# Run every task of every job from one pool, a task a core. The tasks that took two minutes or
# more on a loaded eight-core machine start first, then the fabric's, so that no long task is
# left to run alone at the end.
long_tasks="tsd_bus_fabric:retry_three_ci tsd_mem_port:bmc tsd_mem_port:reach tsd_bus_fabric:line_order_reach
  tsd_bus_fabric:line_order tsd_bus_fabric:retry_three tsd_bus_fabric:progress_three_mem tsd_bus_fabric:progress_two_mem"
start=$SECONDS
echo "formal: $(wc -w <<< "$fabric_tasks $mem_tasks $port_tasks $claims_tasks $rsv_tasks") tasks, $jobs at a time"
{
  for task in $fabric_tasks; do echo "tsd_bus_fabric $task"; done
  for task in $mem_tasks; do echo "tsd_mem_port $task"; done
  for task in $port_tasks; do echo "tsd_l1_bus_port $task"; done
  for task in $claims_tasks; do echo "tsd_mshr_claims $task"; done
  for task in $rsv_tasks; do echo "tsd_slot_rsv $task"; done
} | awk -v long="$long_tasks" 'BEGIN { n = split(long, names, " "); for (i = 1; i <= n; i++) rank[names[i]] = i }
    { key = $1 ":" $2; print (key in rank ? rank[key] : n + 1), NR, $0 }' |
  sort -k1,1n -k2,2n | cut -d ' ' -f 3- |
  xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _
echo "formal: every task ended after $((SECONDS - start)) s"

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
