#!/usr/bin/env bash
# usage: run.sh ID...      run these rows of dv/mutants/table.tsv
#        run.sh --listed   run the rows of the units in dv/mutants/units.txt
# MUTANT_BUILD checks that a copy compiles and MUTANT_RUN runs one test in it,
# reading TEST and SEED (both from the Makefile). MUTANT_BLOCK names the block
# whose testbench they build, engine or sch, and TEST_LIST gives its seeds.
# Rows of units named sch_* are the scheduler's, the others the engine's.
set -u
cd "$(dirname "$0")/../.." || exit 2
root=$PWD

table=dv/mutants/table.tsv
units=dv/mutants/units.txt
out=${MUTANT_OUT:-build/mutants}
limit=${MUTANT_TIMEOUT:-1200}
build_limit=${MUTANT_BUILD_TIMEOUT:-600}
jobs=${JOBS:-2}
block=${MUTANT_BLOCK:-engine}
test_list=${TEST_LIST:-dv/tests.list}

for var in MUTANT_BUILD MUTANT_RUN; do
  if [ -z "${!var:-}" ]; then
    echo "mutants: $var is not set (run through make mutants)"
    exit 2
  fi
done
if [ ! -f "$table" ]; then
  echo "mutants: $table is missing"
  exit 1
fi

field() {
  awk -F'\t' -v id="$1" -v col="$2" '$1 == id { print $col; exit }' "$table"
}

block_of() {
  case "$1" in sch_*) echo sch ;; *) echo engine ;; esac
}

. dv/mutants/locate.sh

# copy of the work tree with its own rtl/, everything else linked
make_copy() {
  local dir=$1 entry
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  for entry in $(ls -A); do
    case "$entry" in rtl|build|.git) ;; *) ln -s "$root/$entry" "$dir/$entry" ;; esac
  done
}

build_copy() {
  (cd "$1" && timeout "$build_limit" bash -c "$MUTANT_BUILD") > "$1/build.log" 2>&1
}

# 0 on a clean pass, 1 on a failure of the started test, 124 on a time-out
# and 125 when the simulation never reached the test
# The simulator compiles and runs in one command, so a failure before the
# test printed its first line is no kill.
run_test() {
  local dir=$1 test=$2 seed=$3 log=$4 status
  (cd "$dir" && TEST=$test SEED=$seed timeout "$limit" bash -c "$MUTANT_RUN") > "$log" 2>&1
  status=$?
  [ $status -eq 124 ] && return 124
  if [ $status -eq 0 ] && ! grep -q "TEST FAILED" "$log" && grep -qE "TEST PASSED $test seed=$seed( |$)" "$log"; then
    return 0
  fi
  grep -qE "^TEST START $test seed=$seed( |$)" "$log" && return 1
  return 125
}

seed_of() {
  local seed
  seed=$(awk -v t="$1" '$1 == t { print $2; exit }' "$test_list" 2>/dev/null)
  echo "${seed:-1}"
}

run_one() {
  local id=$1
  local dir=$out/$id
  local file line old new test seed at status
  file=$(field "$id" 3); line=$(field "$id" 4)
  old=$(field "$id" 5); new=$(field "$id" 6); test=$(field "$id" 7)
  rm -rf "$dir"
  mkdir -p "$dir"
  result() { echo "$1" > "$dir/result"; }

  if [ -z "$file" ]; then
    result "no such row"; return
  fi
  if [ "$(block_of "$(field "$id" 2)")" != "$block" ]; then
    result "row of the other block, run it alone"; return
  fi
  if [ -z "$test" ] || [ "$test" = "-" ]; then
    result "no catching test"; return
  fi
  if [ ! -f "$file" ]; then
    result "line gone, $file is missing"; return
  fi
  at=$(locate "$file" "$line" "$old" "$(drawn_at "$table" "$id")")
  case "$at" in
    "gone 0") result "line gone, the text is on no line of $file"; return ;;
    gone*) result "line gone, the text is on ${at#gone } lines of $file"; return ;;
  esac
  echo "$at" > "$dir/line"
  if [ "$(cat "$out/ref/$test.result" 2>/dev/null)" != pass ]; then
    result "catching test fails on the unmutated copy"; return
  fi

  make_copy "$dir"
  apply_row "$file" "$at" "$new" "$dir/$file"
  build_copy "$dir"
  status=$?
  if [ $status -eq 124 ]; then
    result "build timed out, not decided"; return
  elif [ $status -ne 0 ]; then
    result "build error"; return
  fi
  seed=$(seed_of "$test")
  run_test "$dir" "$test" "$seed" "$dir/test.log"
  status=$?
  if [ $status -eq 124 ]; then
    result "timeout, not a kill"
  elif [ $status -eq 125 ]; then
    result "simulation did not start, not decided"
  elif [ $status -ne 0 ]; then
    result "killed"
  else
    result "survived"
  fi
}

ref_test() {
  local seed
  seed=$(seed_of "$1")
  if run_test "$out/ref" "$1" "$seed" "$out/ref/$1.log"; then
    echo pass > "$out/ref/$1.result"
  else
    echo fail > "$out/ref/$1.result"
  fi
}
export -f run_one field locate holders drawn_at apply_row make_copy build_copy run_test seed_of ref_test block_of
export root table out limit build_limit block test_list MUTANT_BUILD MUTANT_RUN

if [ "${1:-}" = "--listed" ]; then
  if [ ! -f "$units" ]; then
    echo "mutants: $units is missing"
    exit 1
  fi
  listed=$(grep -v '^#' "$units" | tr -s ' \t' '\n\n' | grep -v '^$' || true)
  listed=$(for unit in $listed; do [ "$(block_of "$unit")" = "$block" ] && echo "$unit"; done)
  if [ -z "$listed" ]; then
    echo "mutants: no $block unit listed in $units, no row run"
    exit 0
  fi
  ids=()
  for unit in $listed; do
    found=$(awk -F'\t' -v u="$unit" '$1 !~ /^#/ && $2 == u { print $1 }' "$table")
    if [ -z "$found" ]; then
      echo "mutants: unit $unit is listed but has no row in $table"
      exit 1
    fi
    ids+=($found)
  done
else
  ids=("$@")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "usage: run.sh ID... | --listed"
  exit 2
fi

# unmutated copy first
# Its test runs show that every catching test passes without the fault.
rm -rf "$out/ref"
make_copy "$out/ref"
if ! build_copy "$out/ref"; then
  echo "mutants: the unmutated copy does not build, see $out/ref/build.log"
  tail -n 20 "$out/ref/build.log"
  exit 1
fi
for id in "${ids[@]}"; do [ "$(block_of "$(field "$id" 2)")" != "$block" ] || field "$id" 7; done \
  | grep -v '^-\?$' | sort -u \
  | xargs -r -P "$jobs" -n 1 bash -c 'ref_test "$0"'

# a waived row with an equivalence harness is proved by make mutant-equiv and
# does not count against the limit of two waivers
waived_rows=0
for id in $(awk -F'\t' '$1 !~ /^#/ && $8 ~ /^waived: *[^ ]/ { print $1 }' "$table"); do
  [ -f "formal/equiv/$id.eqy" ] || waived_rows=$((waived_rows + 1))
done
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -n 1 bash -c 'run_one "$0"'

killed=0; survived=0; waived=0; other=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "no result")
  note=$(field "$id" 8)
  line=$(field "$id" 4)
  where="$(field "$id" 3):$line"
  at=$(cat "$out/$id/line" 2>/dev/null || echo "$line")
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [[ "$note" =~ ^waived:\ *[^\ ] ]]; then
        waived=$((waived + 1)); result="survived, waived: ${note#waived: }"
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
  [ "$at" = "$line" ] || result="$result (text moved from line $line to $at)"
  printf '%-6s %-8s %-28s %-24s %s\n' "$id" "$(field "$id" 2)" "$where" "$(field "$id" 7)" "$result"
done
echo "mutants: $killed killed, $survived survived, $waived waived, $other not decided" \
  "(line gone, build error, build or test time-out, failing test or no test)"
if [ "$waived_rows" -gt 2 ]; then
  echo "mutants: $waived_rows rows are waived without a proof, at most 2 may be"
  exit 1
fi
[ $survived -eq 0 ] && [ $other -eq 0 ]
