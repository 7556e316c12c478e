#!/usr/bin/env bash
# usage: run_tests.sh [NAME SEED]
# The Makefile passes the simulator commands in VL_BUILD, VL_RUN, SIM2_NAME
# and SIM2_RUN; the run commands read TEST, SEED and COVERAGE_FILE. SIMS=second
# runs the second simulator alone, for quick runs while working, and
# SIMS=verilator runs Verilator alone, for coverage; CI runs both.
set -u

list=${TEST_LIST:-dv/tests.list}
out=${TEST_OUT:-build/tests}
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-3600}
sims=${SIMS:-both}
case "$sims" in
  both) sim_names=(verilator "$SIM2_NAME") ;;
  second) sim_names=("$SIM2_NAME") ;;
  verilator) sim_names=(verilator) ;;
  *) echo "run_tests: SIMS is both, second or verilator, not $sims"; echo "0 passed, 1 failed"; exit 1 ;;
esac
mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.seconds "$out"/*.cpu "$out"/*.coverage.dat

for var in VL_BUILD VL_RUN SIM2_NAME SIM2_RUN; do
  if [ -z "${!var:-}" ]; then
    echo "run_tests: $var is not set"
    exit 2
  fi
done

# test selection
rows=()
if [ $# -ge 1 ]; then
  rows+=("$1 ${2:-1}")
else
  if [ ! -f "$list" ]; then
    echo "run_tests: $list is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
  while read -r name seed flag extra; do
    case "$name" in ''|'#'*) continue ;; esac
    if [ -z "${seed:-}" ] || ! [[ "$seed" =~ ^[0-9]+$ ]] || { [ -n "${flag:-}" ] && [ "$flag" != xfail ]; } || [ -n "${extra:-}" ]; then
      echo "run_tests: cannot parse line of $list: $name ${seed:-} ${flag:-} ${extra:-}"
      echo "0 passed, 1 failed"
      exit 1
    fi
    rows+=("$name $seed ${flag:-}")
  done < "$list"
fi
if [ ${#rows[@]} -eq 0 ]; then
  echo "run_tests: no test selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# one build of the testbench serves every test
# It runs in the background, so the second simulator starts at once, and the
# Verilator runs wait for it.
rm -f "$out/verilator_build.done"
[ "$sims" != second ] && (
  build_start=$SECONDS
  if eval "$VL_BUILD" > "$out/verilator_build.log" 2>&1; then
    echo 1 > "$out/verilator_build.done"
  else
    echo 0 > "$out/verilator_build.done"
  fi
  echo "$((SECONDS - build_start))" > "$out/verilator_build.seconds"
) &
build_pid=$!

run_one() {
  local sim=$1 name=$2 seed=$3
  local log="$out/${name}_${seed}.${sim}.log"
  local status start
  if [ "$sim" = verilator ]; then
    while [ ! -s "$out/verilator_build.done" ]; do sleep 1; done
    if [ "$(cat "$out/verilator_build.done")" != 1 ]; then
      echo "build failed" > "$out/${name}_${seed}.${sim}.result"
      return
    fi
  fi
  start=$SECONDS
  local cmd=$VL_RUN
  [ "$sim" = verilator ] || cmd=$SIM2_RUN
  # a test with a post-check writes a pfc capture for it, and passes only if both pass
  local post="dv/post_checks/${name}.sh"
  local capture="$out/${name}_${seed}.${sim}.pfc"
  local coverage="$out/${name}_${seed}.${sim}.coverage.dat"
  rm -f "$capture" "$capture".* "$coverage"
  [ -f "$post" ] && cmd="$cmd +PFC_CAPTURE=$capture"
  # processor time goes beside the wall-clock time, because the machine is shared
  local TIMEFORMAT='%U %S'
  { time TEST=$name SEED=$seed COVERAGE_FILE=$coverage timeout "$limit" bash -c "$cmd" > "$log" 2>&1; } \
    2> "$out/${name}_${seed}.${sim}.cpu"
  status=$?
  if [ $status -eq 124 ]; then
    echo "timed out after ${limit}s" > "$out/${name}_${seed}.${sim}.result"
  elif [ $status -eq 127 ]; then
    echo "simulator not found" > "$out/${name}_${seed}.${sim}.result"
  elif grep -q "TEST FAILED" "$log"; then
    echo "failed: $(grep -m1 'TEST FAILED' "$log")" > "$out/${name}_${seed}.${sim}.result"
  elif ! grep -qE "TEST PASSED $name seed=$seed( |$)" "$log"; then
    echo "no TEST PASSED line, exit $status" > "$out/${name}_${seed}.${sim}.result"
  elif [ $status -ne 0 ]; then
    echo "exit $status" > "$out/${name}_${seed}.${sim}.result"
  elif [ -f "$post" ] && ! timeout "$limit" bash "$post" "$capture" >> "$log" 2>&1; then
    echo "post-check $post failed: $(grep -m1 FAIL "$log")" > "$out/${name}_${seed}.${sim}.result"
  else
    echo "ok" > "$out/${name}_${seed}.${sim}.result"
  fi
  echo "$((SECONDS - start))" > "$out/${name}_${seed}.${sim}.seconds"
}
export -f run_one
export out limit VL_RUN SIM2_RUN

# both simulators side by side
# The second simulator needs no build, so its runs start at once, at a lower
# priority, because the Verilator build and the long Verilator runs that
# follow it decide the wall-clock time. Verilator runs go in list order, and
# the list puts its longest runs first.
[ "$sims" != verilator ] && for row in "${rows[@]}"; do
  read -r name seed flag <<< "$row"
  echo "$SIM2_NAME $name $seed"
done | nice -n 10 xargs -P "$jobs" -n 3 bash -c 'run_one "$0" "$1" "$2"' &
sim2_pid=$!

if [ "$sims" != second ]; then
  for row in "${rows[@]}"; do
    read -r name seed flag <<< "$row"
    echo "verilator $name $seed"
  done | xargs -P "$jobs" -n 3 bash -c 'run_one "$0" "$1" "$2"'
  wait "$build_pid"
  if [ "$(cat "$out/verilator_build.done" 2>/dev/null)" != 1 ]; then
    echo "verilator build failed, see $out/verilator_build.log"
    tail -n 20 "$out/verilator_build.log"
  fi
fi
wait "$sim2_pid"

# summary in list order
passed=0
failed=0
known=0
for row in "${rows[@]}"; do
  read -r name seed flag <<< "$row"
  for sim in "${sim_names[@]}"; do
    result=$(cat "$out/${name}_${seed}.${sim}.result" 2>/dev/null || echo "no result")
    log="$out/${name}_${seed}.${sim}.log"
    if [ "$result" = ok ]; then
      passed=$((passed + 1))
      if [ "${flag:-}" = xfail ]; then
        printf 'XPASS %-32s seed=%-6s %-10s listed as xfail but passed\n' "$name" "$seed" "$sim"
      else
        printf 'PASS  %-32s seed=%-6s %s\n' "$name" "$seed" "$sim"
      fi
    elif [ "${flag:-}" = xfail ]; then
      known=$((known + 1))
      printf 'XFAIL %-32s seed=%-6s %-10s known failure: %s (%s)\n' "$name" "$seed" "$sim" "$result" "$log"
    else
      failed=$((failed + 1))
      printf 'FAIL  %-32s seed=%-6s %-10s %s (%s)\n' "$name" "$seed" "$sim" "$result" "$log"
    fi
  done
done
[ $known -eq 0 ] || echo "$known known failures (xfail), not counted as failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
