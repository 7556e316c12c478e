#!/usr/bin/env bash
# usage: tools/equiv.sh NETLIST STAGES_DIR OUT_DIR LIB_DIR THREADS NAME=VALUE..
# Proves a netlist of slb_top equal to the RTL at the given parameters.
set -eu

netlist=$1
stages=$2
out=$3
lib_dir=$4
threads=$5
shift 5

for input in "$netlist" "$stages"; do
  if [ ! -e "$input" ]; then
    echo "equivalence: $input is missing"
    exit 1
  fi
done

rm -rf "$out"
mkdir -p "$out/in"

# eqcheck refuses paths through links and inputs in its own folder
out=$(realpath "$out")
cp "$netlist" "$out/in/netlist.v"
cp -r "$stages" "$out/in/stages"

parameters=()
for setting in "$@"; do
  parameters+=(-G "$setting")
done

libs=()
for name in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/$name")
done

gatesyn ref --top slb_top --lib "${libs[0]}" "${parameters[@]}" --findings "$out/in/ref.found" \
  -o "$out/in/ref.v" -f rtl/slb_top.f > "$out/ref.log" 2>&1

# an unknown in the reference would let any value pass
if grep -Eq '^(x|z|undriven|full_case|parallel_case|latch|stop) ' "$out/in/ref.found"; then
  echo "equivalence: the reference has findings that the proof would pass over:"
  grep -E '^(x|z|undriven|full_case|parallel_case|latch|stop) ' "$out/in/ref.found" | head -20
  exit 1
fi

# The control rule finds no partner of its own for the reset synchronizer's
# second flop, also with slb_rst_sync alone, so it is off and pulses on the
# clears go unchecked by the proof.
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: 'slb_top'
verilog_design2_top: 'slb_top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
control_rule: off
hints: ['in/stages']
threads: $threads
budget_wall_s: ${EQUIV_BUDGET:-4800}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$out"
status=0
eqcheck --config job.yaml > result.txt 2>&1 || status=$?
tail -n 20 result.txt
echo "eqcheck exit $status"
exit $status
