#!/usr/bin/env bash
# usage: dprove.sh DIR TASK
# Proves TASK of formal/slb_props.sby with ABC's dprove (fraiging, then
# induction and reachability) on the model that SymbiYosys writes for its
# ABC engines. The arithmetic lemmas need it, because a SAT solver meets the
# byte-split adders against plain adds as one miter, while fraiging merges
# the equal bits first. Prints the assertions of the task, then
# DONE (PASS|FAIL|UNKNOWN|ERROR). A failure names no assertion, because the
# model joins them into one output.
set -u
cd "$(dirname "$0")/.." || exit 2

dir=$1
task=$2
rm -rf "${dir:?}"

if ! sby -f formal/slb_props.sby -d "$dir" --setup "$task" > /dev/null 2>&1; then
  echo "DONE (ERROR, rc=2) setup failed"
  exit 2
fi

# the model steps of the task's own ABC engine
mkdir -p "$dir/model"
sed -n '/^\[script\]/,/^\[/p' formal/slb_props.sby | sed -n "s/^$task: //p" > "$dir/model/design.ys"
cat >> "$dir/model/design.ys" <<'YS'
hierarchy -smtcheck
tee -q -o ../model/asserts.txt select -list t:$check r:FLAVOR=assert %i
async2sync
chformal -assume -early
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
setundef -undriven -anyseq
flatten
formalff -assume
setundef -undriven -anyseq
setattr -unset keep
delete -output
opt -full
techmap
opt -fast
memory_map -formal
formalff -clk2ff -ff2anyinit
simplemap
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit -no-startoffset ../model/design.aig
YS
if ! (cd "$dir/src" && yosys -ql ../model/design.log ../model/design.ys > /dev/null 2>&1); then
  echo "DONE (ERROR, rc=2) model failed, see $dir/model/design.log"
  exit 2
fi

if [ ! -s "$dir/model/asserts.txt" ]; then
  echo "DONE (ERROR, rc=2) the task asserts nothing"
  exit 2
fi
sed 's/^.*\//asserted by the task: /' "$dir/model/asserts.txt"

(cd "$dir/model" && TMPDIR=/tmp timeout "${DPROVE_TIMEOUT:-900}" yosys-abc \
  -c "read_aiger design.aig; fold; dprove -v") > "$dir/dprove.log" 2>&1
case "$(cat "$dir/dprove.log")" in
  *"Networks are equivalent"*) echo "DONE (PASS, rc=0)"; exit 0 ;;
  *"NOT EQUIVALENT"*) echo "DONE (FAIL, rc=2)"; exit 2 ;;
  *) echo "DONE (UNKNOWN, rc=1) see $dir/dprove.log"; exit 1 ;;
esac
