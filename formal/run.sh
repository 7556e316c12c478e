#!/usr/bin/env bash
# usage: run.sh [-f SBY] OUT [TASK...]
# Runs the tasks of formal/slb_props.sby, or of the SymbiYosys file SBY,
# FORMAL_JOBS at a time, each in OUT/TASK. Without TASK, SBY runs every task
# of its [tasks] section. Exit 0 only when every task ends in PASS.
set -u
cd "$(dirname "$0")/.." || exit 2

config=formal/slb_props.sby
if [ "${1:-}" = -f ]; then
  config=$2
  shift 2
fi
out=${1:-build/formal}
shift
tasks=("$@")
if [ ${#tasks[@]} -eq 0 ]; then
  if [ "$config" = formal/slb_props.sby ]; then
    tasks=(adm cons_step cons cons_sum rel pfctx egr rel_cover pfctx_cover egr_cover)
  else
    mapfile -t tasks < <(sed -n '/^\[tasks\]/,/^\[/{/^[a-z_]/p}' "$config")
  fi
fi
if [ ${#tasks[@]} -eq 0 ]; then
  echo "formal: no task in $config"
  exit 1
fi
jobs=${FORMAL_JOBS:-2}

if ! command -v sby > /dev/null; then
  echo "formal: sby not found"
  echo "0 passed, ${#tasks[@]} failed"
  exit 1
fi
mkdir -p "$out"

# sby ends a task at the timeout of the .sby file, and the outer limit only
# catches a hang of the tool itself. The step lemmas go to dprove.sh.
run_task() {
  local task=$1 start=$SECONDS
  rm -rf "${out:?}/$task"
  case "$task" in
    *_step) timeout 1800 formal/dprove.sh "$out/$task" "$task" > "$out/$task.log" 2>&1 ;;
    *) timeout 1800 sby -f "$config" -d "$out/$task" "$task" > "$out/$task.log" 2>&1 ;;
  esac
  local verdict
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$task.log" | tail -n 1)
  echo "${verdict:-ERROR} $((SECONDS - start))" > "$out/$task.result"
}

running=0
for task in "${tasks[@]}"; do
  run_task "$task" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
for task in "${tasks[@]}"; do
  read -r verdict seconds < "$out/$task.result" || verdict=ERROR
  printf '%-10s %-8s %5s s  %s\n' "$task" "$verdict" "${seconds:-?}" "$out/$task.log"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -E "Assert failed|summary: counterexample|ERROR" "$out/$task.log" | head -n 3
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
