#!/usr/bin/env bash
set -euo pipefail

top=$1
file_list=$2
parameters=$3
netlist=$4
stages=$5
work=$6
std_lib=$7
sram_libs=$8

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

# REFERENCE
lib_options=()
for lib in $std_lib $sram_libs; do
  lib_options+=(--lib "$lib")
done
parameter_options=()
for parameter in $parameters; do
  parameter_options+=(-G "$parameter")
done
gatesyn ref --top "$top" "${lib_options[@]}" -D IGZ_SRAM_MACROS "${parameter_options[@]}" \
  --findings "$work/in/ref.findings" -o "$work/in/ref.v" -f "$file_list"

# INPUTS
# eqcheck refuses links and inputs in its own folder, so real copies go one folder below.
cp "$netlist" "$work/in/net.v"
cp -r "$(realpath "$stages")" "$work/in/stages"
liberty_files="'in/cells.lib'"
cp "$std_lib" "$work/in/cells.lib"
for lib in $sram_libs; do
  cp "$lib" "$work/in/"
  liberty_files+=", 'in/$(basename "$lib")'"
done

# Any x that the reference keeps is a don't-care in the synthesized logic.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)' "$work/in/ref.findings"; then
  golden_x=dont_care
fi

# Clock gating adds keys to the job, named at the head of hints.lec.
extra_keys=""
if [ -f "$work/in/stages/hints.lec" ]; then
  extra_keys=$(sed -n 's/^# the job needs //p' "$work/in/stages/hints.lec")
fi

# The block is always reset before use, so the proof starts after two cycles of
# i_rst_n low. Without a named reset, registers that synthesis codes anew can
# leave the checker no relation to find (exit 2).
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$liberty_files]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
reset: {i_rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 7200
$extra_keys
JOB

# PROOF
cd "$work"
eqcheck --config job.yaml
