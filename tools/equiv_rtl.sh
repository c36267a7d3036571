#!/usr/bin/env bash
# ============================================================================
# equiv_rtl.sh : equivalence of one unit across two RTL revisions
# ============================================================================

# Usage: equiv_rtl.sh UNIT REF BUILD_LIST DESIGN_LIST OUT_DIR
# The unit is synthesized from the RTL of git revision REF (before) and its
# netlist is checked against the RTL of the work tree (after). The lists are
# paths from the top of the repository and are read in both trees.
# PNR_THREADS sets the threads of each tool (4 by default). EQUIV_RESET
# names an active-low reset from which both sides start, for a unit whose
# registers were renamed or regrouped.

set -u

if [ $# -ne 5 ]; then
  echo "usage: equiv_rtl.sh UNIT REF BUILD_LIST DESIGN_LIST OUT_DIR" >&2
  exit 2
fi

unit=$1
ref=$2
build_list=$3
design_list=$4
mkdir -p "$5/$unit"
out=$(realpath "$5/$unit")

tools_dir=$(dirname "$(realpath "$0")")
repo=$(dirname "$tools_dir")
threads=${PNR_THREADS:-4}

source "$tools_dir/pnr_libs.sh"

# ----------------------------------------------------------------------------
# Before: the RTL of REF
# ----------------------------------------------------------------------------

# eqcheck reads its inputs from a real folder one level below its own.
rm -rf "$out/before" "$out/eq"
mkdir -p "$out/before" "$out/eq/in"

revision=$(git -C "$repo" rev-parse --verify "$ref^{commit}") ||
  { echo "equiv: $ref is no revision"; exit 2; }
git -C "$repo" archive "$revision" rtl syn | tar -x -C "$out/before" ||
  { echo "equiv: cannot extract $ref"; exit 2; }
echo "equiv: $unit before is $ref ($revision)"

start=$SECONDS
gatesyn --top "$unit" "${synth_flags[@]}" --sdc "$out/before/syn/ade_cte.sdc" \
  --threads "$threads" --stages "$out/eq/in/st" --stat "$out/before.stat" \
  -o "$out/eq/in/before.v" -f "$out/before/$build_list" -F "$out/before/$design_list" \
  > "$out/before.log" 2>&1 ||
  { echo "equiv: synthesis of $ref failed, see $out/before.log"; exit 2; }
echo "equiv: synthesis $((SECONDS - start)) s"

# ----------------------------------------------------------------------------
# After: the RTL of the work tree
# ----------------------------------------------------------------------------

start=$SECONDS
gatesyn ref --top "$unit" "${lib_flags[@]}" -o "$out/eq/in/after.v" \
  --findings "$out/eq/after.findings" \
  -f "$repo/$build_list" -F "$repo/$design_list" > "$out/eq/after.log" 2>&1 ||
  { echo "equiv: reference failed, see $out/eq/after.log"; exit 2; }
echo "equiv: reference $((SECONDS - start)) s"

# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------

# x of the reference is free: the netlist has to agree whatever value it takes
lib_list=$(printf "'%s', " "${libs[@]}")
reset_lines=""
if [ -n "${EQUIV_RESET:-}" ]; then
  reset_lines="reset: {$EQUIV_RESET: 0}
reset_cycles: 2"
fi
cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/after.v', 'in/after.v.boxes']
  - ['in/before.v', 'in/after.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
$reset_lines
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: ${EQUIV_BUDGET_S:-3000}
threads: $threads
report_json: 'eq.json'
log_file: 'eq.log'
JOB

start=$SECONDS
(cd "$out/eq" && eqcheck --config job.yaml > eq.out 2>&1)
status=$?
echo "equiv: check $((SECONDS - start)) s, exit $status"
tail -n 5 "$out/eq/eq.out"

case $status in
  0) echo "equiv: $unit pass" ;;
  *) echo "equiv: $unit fail" ;;
esac
exit "$status"
