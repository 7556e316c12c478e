#!/usr/bin/env bash
# usage: run.sh ID...      run these rows of dv/mutants/table.tsv
#        run.sh --listed   run the rows of the units in dv/mutants/units.txt
# VL_FLAGS holds the Verilator build options of the testbench (from the Makefile).
set -u
cd "$(dirname "$0")/../.." || exit 2

table=dv/mutants/table.tsv
units=dv/mutants/units.txt
out=build/mutants
tb_top=${TB_TOP:-slb_tb}
limit=${MUTANT_TIMEOUT:-1200}
jobs=$(( ${JOBS:-2} / 2 ))
[ "$jobs" -ge 1 ] || jobs=1

if [ -z "${VL_FLAGS:-}" ]; then
  echo "mutants: VL_FLAGS is not set (run through make mutants)"
  exit 2
fi
if [ ! -f "$table" ]; then
  echo "mutants: $table is missing"
  exit 1
fi

field() {
  awk -F'\t' -v id="$1" -v col="$2" '$1 == id { print $col; exit }' "$table"
}

run_one() {
  local id=$1
  local dir=$out/$id
  local unit file line old new test note seed current status entry
  unit=$(field "$id" 2); file=$(field "$id" 3); line=$(field "$id" 4)
  old=$(field "$id" 5); new=$(field "$id" 6); test=$(field "$id" 7); note=$(field "$id" 8)
  rm -rf "$dir"
  mkdir -p "$dir"
  result() { echo "$1" > "$dir/result"; }

  if [ -z "$file" ]; then
    result "no such row"; return
  fi
  if [ -z "$test" ] || [ "$test" = "-" ]; then
    result "no catching test"; return
  fi
  current=$(sed -n "${line}p" "$file" 2>/dev/null | tr '\t' ' ' | sed 's/^ *//; s/ *$//')
  if [ "$current" != "$old" ]; then
    result "stale"; return
  fi

  # mutated copy of rtl/, everything else shared with the work tree
  cp -r rtl "$dir/rtl"
  OLD=$old NEW=$new awk -v n="$line" '
    NR == n { match($0, /^[ ]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$file" > "$dir/$file"
  for entry in $(ls -A); do
    case "$entry" in rtl|build|.git) ;; *) ln -s "../../../$entry" "$dir/$entry" ;; esac
  done

  seed=$(awk -v t="$test" '$1 == t { print $2; exit }' dv/tests.list 2>/dev/null)
  seed=${seed:-1}
  if ! (cd "$dir" && timeout "$limit" verilator $VL_FLAGS -j 2 -Mdir obj) > "$dir/build.log" 2>&1; then
    result "build error"; return
  fi
  (cd "$dir" && timeout "$limit" "obj/V$tb_top" +verilator+rand+reset+2 +verilator+seed+$((seed + 1)) \
    +TEST="$test" +SEED="$seed") > "$dir/test.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    result "timeout, not a kill"
  elif [ $status -ne 0 ] || grep -q "TEST FAILED" "$dir/test.log" \
    || ! grep -qE "TEST PASSED $test seed=$seed( |$)" "$dir/test.log"; then
    result "killed"
  else
    result "survived"
  fi
}
export -f run_one field
export table out tb_top limit VL_FLAGS

if [ "${1:-}" = "--listed" ]; then
  if [ ! -f "$units" ]; then
    echo "mutants: $units is missing"
    exit 1
  fi
  listed=$(grep -v '^#' "$units" | tr -s ' \t' '\n\n' | grep -v '^$' || true)
  if [ -z "$listed" ]; then
    echo "mutants: no unit listed in $units, no row run"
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

waived_rows=$(awk -F'\t' '$1 !~ /^#/ && $8 ~ /^waived: *[^ ]/' "$table" | wc -l)
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -n 1 bash -c 'run_one "$0"'

killed=0; survived=0; waived=0; other=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "no result")
  note=$(field "$id" 8)
  where="$(field "$id" 3):$(field "$id" 4)"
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
  printf '%-6s %-8s %-28s %-24s %s\n' "$id" "$(field "$id" 2)" "$where" "$(field "$id" 7)" "$result"
done
echo "mutants: $killed killed, $survived survived, $waived waived, $other not decided (stale, build error, time-out or no test)"
if [ "$waived_rows" -gt 2 ]; then
  echo "mutants: $waived_rows rows are waived, at most 2 may be"
  exit 1
fi
[ $survived -eq 0 ] && [ $other -eq 0 ]
