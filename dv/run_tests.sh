#!/usr/bin/env bash
# usage: run_tests.sh [NAME SEED [SIZE]]
# The Makefile passes the simulator commands in VL_BUILD, VL_RUN, SIM2_NAME
# and SIM2_RUN; the run commands read TEST, SEED and COVERAGE_FILE, and the
# build and run commands read SIZE_DEFINES and SIZE_SUFFIX. SIMS=second
# runs the second simulator alone, for quick runs while working, and
# SIMS=verilator runs Verilator alone, for coverage; CI runs both.
# A size is PORTSxPRIOS, 16x8 when not given. SIZE set with no test name runs
# only the rows of the list at that size.
# TEST_LIST, TEST_OUT and TEST_BLOCK choose the block: its list, its result
# folder and the name that heads its summary line ("sch: 9 passed, 0 failed").
set -u

list=${TEST_LIST:-dv/tests.list}
block=${TEST_BLOCK:-engine}
out=${TEST_OUT:-build/tests}
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-3600}
sims=${SIMS:-both}
case "$sims" in
  both) sim_names=(verilator "$SIM2_NAME") ;;
  second) sim_names=("$SIM2_NAME") ;;
  verilator) sim_names=(verilator) ;;
  *) echo "run_tests: SIMS is both, second or verilator, not $sims"; echo "$block: 0 passed, 1 failed"; exit 1 ;;
esac
full_size=16x8
mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.seconds "$out"/*.cpu "$out"/*.coverage.dat

# a size within the register map, at most 16 ports and 8 priorities
size_ok() {
  [[ "$1" =~ ^([0-9]+)x([0-9]+)$ ]] && [ "${BASH_REMATCH[1]}" -ge 1 ] && [ "${BASH_REMATCH[1]}" -le 16 ] &&
    [ "${BASH_REMATCH[2]}" -ge 1 ] && [ "${BASH_REMATCH[2]}" -le 8 ]
}

# file name tag of a size; full-size runs keep the plain names
size_tag() {
  [ "$1" = "$full_size" ] || echo "_$1"
}

size_defines() {
  [ "$1" = "$full_size" ] || echo "+define+SLB_NUM_PORTS=${1%x*} +define+SLB_NUM_PRIOS=${1#*x}"
}

size_suffix() {
  [ "$1" = "$full_size" ] || echo "-$1"
}
export -f size_tag size_defines size_suffix
export full_size

want_size=${SIZE:-}
if [ -n "$want_size" ] && ! size_ok "$want_size"; then
  echo "run_tests: SIZE is PORTSxPRIOS with 1 to 16 ports and 1 to 8 priorities, not $want_size"
  echo "$block: 0 passed, 1 failed"
  exit 1
fi

for var in VL_BUILD VL_RUN SIM2_NAME SIM2_RUN; do
  if [ -z "${!var:-}" ]; then
    echo "run_tests: $var is not set"
    exit 2
  fi
done

# test selection
rows=()
if [ $# -ge 1 ]; then
  rows+=("$1 ${2:-1} ${want_size:-$full_size}")
else
  if [ ! -f "$list" ]; then
    echo "run_tests: $list is missing"
    echo "$block: 0 passed, 1 failed"
    exit 1
  fi
  while read -r name seed third fourth extra; do
    case "$name" in ''|'#'*) continue ;; esac
    size=$full_size
    flag=
    more=${extra:-}
    if [ -n "${third:-}" ] && [ "$third" != xfail ]; then
      size=$third
      flag=${fourth:-}
    else
      flag=${third:-}
      more="${fourth:-}${more}"
    fi
    if [ -z "${seed:-}" ] || ! [[ "$seed" =~ ^[0-9]+$ ]] || ! size_ok "$size" ||
       { [ -n "$flag" ] && [ "$flag" != xfail ]; } || [ -n "$more" ]; then
      echo "run_tests: cannot parse line of $list: $name ${seed:-} ${third:-} ${fourth:-} ${extra:-}"
      echo "$block: 0 passed, 1 failed"
      exit 1
    fi
    [ -z "$want_size" ] || [ "$size" = "$want_size" ] || continue
    rows+=("$name $seed $size $flag")
  done < "$list"
fi
if [ ${#rows[@]} -eq 0 ]; then
  echo "run_tests: no test selected"
  echo "$block: 0 passed, 1 failed"
  exit 1
fi

# one build of the testbench serves every test of a size
# The builds run in the background, so the second simulator starts at once,
# and the Verilator runs wait for the build of their size. A reduced-size
# build and its runs go at a lower priority, to leave the processors to the
# full-size build, which decides the wall-clock time.
sizes=()
for row in "${rows[@]}"; do
  read -r name seed size flag <<< "$row"
  [[ " ${sizes[*]} " == *" $size "* ]] || sizes+=("$size")
done
build_pids=()
for size in "${sizes[@]}"; do
  done_file="$out/verilator_build$(size_tag "$size").done"
  rm -f "$done_file"
  [ "$sims" = second ] && continue
  (
    export SIZE_DEFINES SIZE_SUFFIX
    SIZE_DEFINES=$(size_defines "$size")
    SIZE_SUFFIX=$(size_suffix "$size")
    [ "$size" = "$full_size" ] || renice -n 10 -p $BASHPID > /dev/null 2>&1
    build_start=$SECONDS
    if eval "$VL_BUILD" > "$out/verilator_build$(size_tag "$size").log" 2>&1; then
      echo 1 > "$done_file"
    else
      echo 0 > "$done_file"
    fi
    echo "$((SECONDS - build_start))" > "$out/verilator_build$(size_tag "$size").seconds"
  ) &
  build_pids+=($!)
done

run_one() {
  local sim=$1 name=$2 seed=$3 size=$4
  local run="${name}_${seed}$(size_tag "$size").${sim}"
  local log="$out/$run.log"
  local done_file="$out/verilator_build$(size_tag "$size").done"
  local status start
  if [ "$sim" = verilator ]; then
    while [ ! -s "$done_file" ]; do sleep 1; done
    if [ "$(cat "$done_file")" != 1 ]; then
      echo "build failed" > "$out/$run.result"
      return
    fi
  fi
  start=$SECONDS
  local cmd=$VL_RUN
  [ "$sim" = verilator ] || cmd=$SIM2_RUN
  [ "$sim" != verilator ] || [ "$size" = "$full_size" ] || renice -n 10 -p $BASHPID > /dev/null 2>&1
  # a test with a post-check writes a pfc capture for it, and passes only if both pass
  local post="dv/post_checks/${name}.sh"
  local capture="$out/$run.pfc"
  local coverage="$out/$run.coverage.dat"
  rm -f "$capture" "$capture".* "$coverage"
  [ -f "$post" ] && cmd="$cmd +PFC_CAPTURE=$capture"
  # processor time goes beside the wall-clock time, because the machine is shared
  local TIMEFORMAT='%U %S'
  { time TEST=$name SEED=$seed COVERAGE_FILE=$coverage SIZE_DEFINES=$(size_defines "$size") \
    SIZE_SUFFIX=$(size_suffix "$size") timeout "$limit" bash -c "$cmd" > "$log" 2>&1; } 2> "$out/$run.cpu"
  status=$?
  if [ $status -eq 124 ]; then
    echo "timed out after ${limit}s" > "$out/$run.result"
  elif [ $status -eq 127 ]; then
    echo "simulator not found" > "$out/$run.result"
  elif grep -q "TEST FAILED" "$log"; then
    echo "failed: $(grep -m1 'TEST FAILED' "$log")" > "$out/$run.result"
  elif ! grep -qE "TEST PASSED $name seed=$seed( |$)" "$log"; then
    echo "no TEST PASSED line, exit $status" > "$out/$run.result"
  elif [ $status -ne 0 ]; then
    echo "exit $status" > "$out/$run.result"
  elif [ -f "$post" ] && ! timeout "$limit" bash "$post" "$capture" >> "$log" 2>&1; then
    echo "post-check $post failed: $(grep -m1 FAIL "$log")" > "$out/$run.result"
  else
    echo "ok" > "$out/$run.result"
  fi
  echo "$((SECONDS - start))" > "$out/$run.seconds"
}
export -f run_one
export out limit VL_RUN SIM2_RUN

# both simulators side by side
# The second simulator needs no build, so its runs start at once, at a lower
# priority, because the Verilator build and the long Verilator runs that
# follow it decide the wall-clock time. Verilator runs go in list order, and
# the list puts its longest runs first and its short reduced-size runs last.
[ "$sims" != verilator ] && for row in "${rows[@]}"; do
  read -r name seed size flag <<< "$row"
  echo "$SIM2_NAME $name $seed $size"
done | nice -n 10 xargs -P "$jobs" -n 4 bash -c 'run_one "$0" "$1" "$2" "$3"' &
sim2_pid=$!

if [ "$sims" != second ]; then
  for row in "${rows[@]}"; do
    read -r name seed size flag <<< "$row"
    echo "verilator $name $seed $size"
  done | xargs -P "$jobs" -n 4 bash -c 'run_one "$0" "$1" "$2" "$3"'
  for pid in "${build_pids[@]}"; do wait "$pid"; done
  for size in "${sizes[@]}"; do
    tag=$(size_tag "$size")
    if [ "$(cat "$out/verilator_build$tag.done" 2>/dev/null)" != 1 ]; then
      echo "verilator build at $size failed, see $out/verilator_build$tag.log"
      tail -n 20 "$out/verilator_build$tag.log"
    fi
  done
fi
wait "$sim2_pid"

# summary in list order
passed=0
failed=0
known=0
for row in "${rows[@]}"; do
  read -r name seed size flag <<< "$row"
  label="$name$(size_tag "$size")"
  for sim in "${sim_names[@]}"; do
    run="${name}_${seed}$(size_tag "$size").${sim}"
    result=$(cat "$out/$run.result" 2>/dev/null || echo "no result")
    log="$out/$run.log"
    if [ "$result" = ok ]; then
      passed=$((passed + 1))
      if [ "${flag:-}" = xfail ]; then
        printf 'XPASS %-32s seed=%-6s %-10s listed as xfail but passed\n' "$label" "$seed" "$sim"
      else
        printf 'PASS  %-32s seed=%-6s %s\n' "$label" "$seed" "$sim"
      fi
    elif [ "${flag:-}" = xfail ]; then
      known=$((known + 1))
      printf 'XFAIL %-32s seed=%-6s %-10s known failure: %s (%s)\n' "$label" "$seed" "$sim" "$result" "$log"
    else
      failed=$((failed + 1))
      printf 'FAIL  %-32s seed=%-6s %-10s %s (%s)\n' "$label" "$seed" "$sim" "$result" "$log"
    fi
  done
done
[ $known -eq 0 ] || echo "$known known failures (xfail), not counted as failed"
echo "$block: $passed passed, $failed failed"
[ $failed -eq 0 ]
