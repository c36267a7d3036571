#!/usr/bin/env bash
# ============================================================================
# pnr_gate.sh : top netlist test and reset from unknown state
# ============================================================================

# Usage: pnr_gate.sh TOP BUILD_LIST DESIGN_LIST OUT_DIR TEST SEED DV_DIR RESET_TB PACKAGE
# DV_DIR holds the Makefile of the top testbench, and the reset testbench
# imports PACKAGE. PNR_THREADS sets the threads of each tool (4 by default).

set -u

top=$1
build_list=$(realpath "$2")
design_list=$(realpath "$3")
mkdir -p "$4/gate"
out=$(realpath "$4/gate")

tools_dir=$(dirname "$(realpath "$0")")
repo=$(dirname "$tools_dir")
threads=${PNR_THREADS:-4}
build=$(basename "$build_list" .f)
build=${build##*_}
test_name=$5
test_seed=$6
dv_dir=$(realpath "$7")
reset_tb=$(realpath "$8")
reset_top=$(basename "$reset_tb" .sv)
package=$(realpath "$9")

source "$tools_dir/pnr_libs.sh"

cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cell_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v
  "$cell_dir"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
macro_models=("$repo"/rtl/common/macros/*.sv)

# ----------------------------------------------------------------------------
# Synthesis of the top
# ----------------------------------------------------------------------------

echo "gate: $top synthesis"
gatesyn --top "$top" "${synth_flags[@]}" --sdc "$repo/syn/ade_cte.sdc" --threads "$threads" \
  --stat "$out/$top.stat" -o "$out/$top.v" \
  -f "$build_list" -F "$design_list" > "$out/synth.log" 2>&1 ||
  { echo "gate: synthesis failed, see $out/synth.log"; exit 1; }

# ----------------------------------------------------------------------------
# Reset from unknown state
# ----------------------------------------------------------------------------

# Every register and macro word starts as x, and the cells run without delays.
echo "gate: reset from x"
poppy sim --top "$reset_top" -nospecify --timescale 1ns/1ps --threads "$threads" \
  -f "$build_list" "$package" "$reset_tb" \
  "$out/$top.v" "${cell_models[@]}" "${macro_models[@]}" > "$out/reset.log" 2>&1
reset_status=$?
grep '^reset:' "$out/reset.log" | tail -n 1

# ----------------------------------------------------------------------------
# Top-level test on the netlist
# ----------------------------------------------------------------------------

# The testbench is built as for the RTL, with the netlist and cell models in
# place of the design and its checkers.
echo "gate: $test_name on the netlist"
make -f "$dv_dir/Makefile" tb BUILD="$build" BUILD_DIR="$out/dv" JOBS="$threads" \
  SIM_VERILATE="poppy verilate" \
  RTL_FILES="--timescale 1ns/1ps $out/$top.v ${cell_models[*]} ${macro_models[*]}" \
  > "$out/tb_build.log" 2>&1 ||
  { echo "gate: testbench build failed, see $out/tb_build.log"; exit 1; }

"$out/dv/obj/V$top" +test=$test_name +seed=$test_seed > "$out/test.log" 2>&1
test_status=$?
tail -n 1 "$out/test.log"

[ $reset_status -eq 0 ] && [ $test_status -eq 0 ]
