#!/usr/bin/env bash
# usage: controls.sh [-f SBY] [-t TABLE] OUT [ID...]
# Applies each row of formal/controls.tsv (or TABLE) to its own copy of rtl/
# and runs the row's task of formal/slb_props.sby (or SBY) on it as a bounded
# check to the row's depth, so that a failure is a trace from reset and not a
# failed induction step. A step lemma runs through dprove.sh as in make
# formal, which has no depth. A row is caught when the task ends in FAIL on
# the row's assertion; a pass, another assertion, an error or a time-out is a
# miss. Exit 0 only when every row is caught.
set -u
cd "$(dirname "$0")/.." || exit 2
root=$PWD
. dv/mutants/locate.sh

config=formal/slb_props.sby
table=formal/controls.tsv
while [ "${1:-}" = -f ] || [ "${1:-}" = -t ]; do
  case "$1" in
    -f) config=$2 ;;
    -t) table=$2 ;;
  esac
  shift 2
done
out=${1:-build/formal/controls}
shift
only=("$@")
jobs=${FORMAL_JOBS:-2}
mkdir -p "$out"

if ! command -v sby > /dev/null; then
  echo "controls: sby not found"
  exit 1
fi

run_row() {
  local id=$1 task=$2 depth=$3 file=$4 line=$5 old=$6 new=$7 tree=$out/$1/tree start=$SECONDS
  rm -rf "${out:?}/$id"
  mkdir -p "$tree"
  cp -r rtl "$tree/rtl"
  ln -s "$root/dv" "$tree/dv"
  # no waveform, because writing it for the whole block takes longer than the proof
  mkdir -p "$tree/formal"
  cp formal/*.sv formal/*.f formal/dprove.sh "$tree/formal/"
  sed -e 's/^\[options\]$/[options]\nvcd off/' -e "s/^$task: mode prove$/$task: mode bmc/" \
    -e "s/^$task: depth .*/$task: depth $depth/" "$config" > "$tree/$config"
  local at
  at=$(locate "$file" "$line" "$old")
  case "$at" in
    gone*)
      echo "LINE_GONE 0 $file:$line" > "$out/$id.result"
      return ;;
  esac
  apply_row "$file" "$at" "$new" "$tree/$file"
  if cmp -s "$file" "$tree/$file"; then
    echo "UNCHANGED 0 $file:$at" > "$out/$id.result"
    return
  fi
  case "$task" in
    *_step) (cd "$tree" && timeout 1800 formal/dprove.sh ../run "$task") > "$out/$id.log" 2>&1 ;;
    *) (cd "$tree" && timeout 1800 sby -f "$config" -d ../run "$task") > "$out/$id.log" 2>&1 ;;
  esac
  local verdict
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$id.log" | tail -n 1)
  echo "${verdict:-ERROR} $((SECONDS - start)) $file:$at" > "$out/$id.result"
}

ids=()
wanted=()
running=0
while IFS=$'\t' read -r id task assertion depth file line old new _; do
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ ${#only[@]} -gt 0 ] && [[ ! " ${only[*]} " =~ " $id " ]]; then continue; fi
  ids+=("$id")
  wanted+=("$assertion")
  run_row "$id" "$task" "$depth" "$file" "$line" "$old" "$new" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done < "$table"
wait

caught=0
missed=0
for i in "${!ids[@]}"; do
  id=${ids[$i]}
  read -r verdict seconds where < "$out/$id.result" || verdict=ERROR
  failed=$(sed -n 's/.*failed assertion [^ ]*\.\([a-z_]*\) at .*/\1/p' "$out/$id.log" | sort -u | tr '\n' ' ')
  # dprove names no assertion, so a step task counts only with the row's as its one assertion
  if [ -z "$failed" ] && [ "$verdict" = FAIL ]; then
    failed=$(sed -n 's/^asserted by the task: //p' "$out/$id.log" | tr '\n' ' ')
    [ "$(echo "$failed" | wc -w)" -eq 1 ] || failed="several assertions"
  fi
  if [ "$verdict" = FAIL ] && [[ " $failed" == *" ${wanted[$i]} "* ]]; then
    caught=$((caught + 1))
    printf '%-10s caught  %5s s  %s  %s\n' "$id" "$seconds" "$where" "$failed"
  else
    missed=$((missed + 1))
    printf '%-10s missed  %5s s  %s  (%s %s)\n' "$id" "${seconds:-?}" "${where:-}" "$verdict" "$failed"
  fi
done
echo "controls: $caught caught, $missed missed"
[ "$missed" -eq 0 ]
