#!/usr/bin/env bash
# ============================================================================
# pnr.sh : synthesis, layout and equivalence of one unit
# ============================================================================

# Usage: pnr.sh UNIT BUILD_LIST DESIGN_LIST OUT_DIR
# PNR_THREADS sets the threads of each tool (4 by default).

set -u

unit=$1
build_list=$(realpath "$2")
design_list=$(realpath "$3")
mkdir -p "$4/$unit"
out=$(realpath "$4/$unit")

tools_dir=$(dirname "$(realpath "$0")")
repo=$(dirname "$tools_dir")
threads=${PNR_THREADS:-4}

source "$tools_dir/pnr_libs.sh"

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# eqcheck reads its inputs from a real folder one level below its own.
rm -rf "$out/synth" "$out/eq"
mkdir -p "$out/synth" "$out/eq/in"

echo "pnr: $unit synthesis"
gatesyn --top "$unit" "${synth_flags[@]}" --sdc "$repo/syn/ade_cte.sdc" --threads "$threads" \
  --stages "$out/eq/in/st" --stat "$out/synth/$unit.stat" -o "$out/synth/$unit.v" \
  -f "$build_list" -F "$design_list" > "$out/synth/$unit.log" 2>&1 ||
  { echo "pnr: $unit synthesis failed, see $out/synth/$unit.log"; exit 1; }

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

echo "pnr: $unit layout"
rm -rf "$out/flow"
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$repo/pnr/config.mk" \
  DESIGN_NAME="$unit" \
  SYNTH_NETLIST_FILES="$out/synth/$unit.v" \
  WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="$threads" \
  finish > "$out/flow.log" 2>&1 ||
  { echo "pnr: $unit layout failed, see $out/flow.log"; exit 1; }

results=$out/flow/results/asap7/$unit/base
reports=$out/flow/reports/asap7/$unit/base
cp "$reports/pnr_results.txt" "$out/results.txt"

# Hold buffers of every repair pass, from RSZ-0032 in the stage logs. A run
# without that message writes no figure, and the verdict fails on it.
cat "$out"/flow/logs/asap7/"$unit"/base/[0-9]*.log |
  awk '/RSZ-0032\] Inserted [0-9]+ hold buffers/ { total += $4; found = 1 }
       END { if (found) print "hold_buffers", total }' \
  >> "$out/results.txt"

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------

echo "pnr: $unit equivalence"
gatesyn ref --top "$unit" "${lib_flags[@]}" -o "$out/eq/in/ref.v" \
  --findings "$out/eq/ref.findings" \
  -f "$build_list" -F "$design_list" > "$out/eq/ref.log" 2>&1 ||
  { echo "pnr: $unit reference failed, see $out/eq/ref.log"; exit 1; }
cp "$results/6_final.v" "$out/eq/in/route.v"

lib_list=$(printf "'%s', " "${libs[@]}")

# An x that the RTL assigns, or a read past the end of an array, may take any
# value in the netlist, so the check then treats it as a don't-care.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$out/eq/ref.findings"; then
  golden_x=dont_care
fi
cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/route.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: 1800
threads: $threads
report_json: 'eq.json'
log_file: 'eq.log'
JOB

(cd "$out/eq" && eqcheck --config job.yaml > eq.out 2>&1)
equiv_status=$?
echo "equivalence_exit $equiv_status" >> "$out/results.txt"

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------

# Every corner needs its setup, hold, recovery and removal figure, and a
# missing one fails like a negative one.
awk -v unit="$unit" -v corners="WC BC" '
  { value[$1] = $2 }
  END {
    fail = 0
    if (value["unrouted_nets"] != 0) fail = 1
    if (value["drc_violations"] != 0) fail = 1
    if (value["equivalence_exit"] != 0) fail = 1
    count = split(corners, corner, " ")
    for (i = 1; i <= count; i++) {
      split("setup hold recovery removal", checks, " ")
      for (j = 1; j <= 4; j++) {
        key = checks[j] "_wns_" corner[i]
        if (!(key in value)) {
          figure[key] = "none"
          fail = 1
        } else {
          figure[key] = sprintf("%.1f", value[key])
          if (value[key] < 0) fail = 1
        }
      }
    }
    if (!("hold_buffers" in value)) fail = 1
    printf "%-13s %7d %9.0f %7d %8d %4d %8s %8s %8s %8s %8s %8s %8s %8s %8s %6s\n", unit,
      value["cells"], value["cell_area_um2"], value["routed_nets"],
      value["unrouted_nets"], value["drc_violations"],
      figure["setup_wns_WC"], figure["hold_wns_WC"],
      figure["setup_wns_BC"], figure["hold_wns_BC"],
      figure["recovery_wns_WC"], figure["removal_wns_WC"],
      figure["recovery_wns_BC"], figure["removal_wns_BC"],
      ("hold_buffers" in value) ? value["hold_buffers"] : "none",
      value["equivalence_exit"] == 0 ? "pass" : "fail"
    exit fail
  }' "$out/results.txt" > "$out.summary"
