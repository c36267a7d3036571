#!/usr/bin/env bash
# ============================================================================
# pnr.sh : synthesis, layout and equivalence of one unit
# ============================================================================

# Usage: pnr.sh UNIT BUILD_LIST DESIGN_LIST OUT_DIR
# PNR_THREADS sets the threads of each tool (4 by default) and PNR_EQ_BUDGET_S
# the wall budget of each eqcheck run (1,800 s, or 3,600 s for a unit that
# pnr/parts.txt lists and that is therefore checked by parts).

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

# A unit checked by parts keeps the ports of each part. Its checks run
# without the stages of synthesis, which hold the unit flat, so the rewrites
# that are hardest to prove without them are left out.
parts=($(awk -v unit="$unit" '$1 == unit { for (i = 2; i <= NF; i++) print $i }' \
  "$repo/pnr/parts.txt"))
if [ ${#parts[@]} -eq 0 ]; then
  unit_flags=(--stages "$out/eq/in/st")
  budget=${PNR_EQ_BUDGET_S:-1800}
else
  unit_flags=(--keep-ports --provable)
  for part in "${parts[@]}"; do
    unit_flags+=(--keep "$part")
  done
  budget=${PNR_EQ_BUDGET_S:-3600}
fi

# ----------------------------------------------------------------------------
# Equivalence checks
# ----------------------------------------------------------------------------

lib_list=$(printf "'%s', " "${libs[@]}")

# An x that the RTL assigns, or a read past the end of an array, may take any
# value in the netlist, so the check then treats it as a don't-care.
x_form() {
  if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$1"; then
    echo dont_care
  else
    echo free
  fi
}

# Usage: run_check DIR GOLDEN CANDIDATE GOLDEN_TOP CANDIDATE_TOP GOLDEN_X COARSE [HINTS]
# The inputs lie in DIR/in, because eqcheck reads them from a real folder one
# level below its own. Adds the folder, exit code and seconds of the check to
# $out/eq/checks.txt.
run_check() {
  local dir=$1
  local hints_line=""
  [ -n "${8:-}" ] && hints_line="hints: ['$8']"
  cat > "$dir/job.yaml" <<JOB
input_paths:
  - $2
  - $3
verilog_design1_top: '$4'
verilog_design2_top: '$5'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $6
coarse_cells: $7
clock: ['clk']
$hints_line
budget_wall_s: $budget
threads: $threads
report_json: 'eq.json'
log_file: 'eq.log'
JOB
  local start=$SECONDS
  (cd "$dir" && eqcheck --config job.yaml > eq.out 2>&1)
  local status=$?
  echo "${dir#$out/} $status $((SECONDS - start))" >> "$out/eq/checks.txt"
}

# The top with its parts as black boxes, then each part alone, both against
# the RTL. The part modules of the netlist are paired with the boxes of the
# reference by tools/parts.py.
check_parts() {
  mv "$out/eq/split/top.v" "$out/eq/top/in/synth.v"
  run_check "$out/eq/top" "['in/ref.v', 'in/ref.v.boxes']" "['in/synth.v', 'in/ref.v.boxes']" \
    "$unit" "$unit" "$(x_form "$out/eq/top/ref.findings")" true

  local module part parameters parameter dir
  while read -r module part parameters; do
    dir=$out/eq/$module
    mkdir -p "$dir/in"
    mv "$out/eq/split/$module.v" "$dir/in/synth.v"
    local parameter_flags=()
    for parameter in $parameters; do
      parameter_flags+=(-G "$parameter")
    done
    if gatesyn ref --top "$part" "${parameter_flags[@]}" "${lib_flags[@]}" -o "$dir/in/ref.v" \
         --findings "$dir/ref.findings" \
         -f "$build_list" -F "$design_list" > "$dir/ref.log" 2>&1; then
      run_check "$dir" "['in/ref.v', 'in/ref.v.boxes']" "['in/synth.v', 'in/ref.v.boxes']" \
        "$part" "$module" "$(x_form "$dir/ref.findings")" true
    else
      echo "pnr: $unit reference of $module failed, see $dir/ref.log"
      echo "$module 5 0" >> "$out/eq/checks.txt"
    fi
  done < "$out/eq/parts.txt"
}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

rm -rf "$out/synth" "$out/eq"
mkdir -p "$out/synth" "$out/eq/in"
: > "$out/eq/checks.txt"

echo "pnr: $unit synthesis"
gatesyn --top "$unit" "${synth_flags[@]}" "${unit_flags[@]}" --sdc "$repo/syn/ade_cte.sdc" \
  --threads "$threads" --stat "$out/synth/$unit.stat" -o "$out/synth/$unit.v" \
  -f "$build_list" -F "$design_list" > "$out/synth/$unit.log" 2>&1 ||
  { echo "pnr: $unit synthesis failed, see $out/synth/$unit.log"; exit 1; }

# The checks of the synthesized netlist by parts run beside the layout, which
# they do not need.
parts_pid=""
if [ ${#parts[@]} -gt 0 ]; then
  blackbox_flags=()
  for part in "${parts[@]}"; do
    blackbox_flags+=(--blackbox "$part")
  done
  mkdir -p "$out/eq/top/in"
  gatesyn ref --top "$unit" "${lib_flags[@]}" --boxes-by-parameters "${blackbox_flags[@]}" \
    -o "$out/eq/top/in/ref.v" --findings "$out/eq/top/ref.findings" \
    -f "$build_list" -F "$design_list" > "$out/eq/top/ref.log" 2>&1 ||
    { echo "pnr: $unit reference failed, see $out/eq/top/ref.log"; exit 1; }
  python3 "$tools_dir/parts.py" "$out/synth/$unit.v" "$unit" "$out/eq/top/in/ref.v.boxes" \
    "$out/eq/split" "${parts[@]}" > "$out/eq/parts.txt" 2> "$out/eq/parts.log" ||
    { echo "pnr: $unit parts do not fit the reference, see $out/eq/parts.log"; exit 1; }
  echo "pnr: $unit equivalence by parts"
  check_parts &
  parts_pid=$!
fi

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
  { echo "pnr: $unit layout failed, see $out/flow.log"; [ -z "$parts_pid" ] || wait; exit 1; }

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
if [ ${#parts[@]} -eq 0 ]; then
  cp "$results/6_final.v" "$out/eq/in/route.v"
  gatesyn ref --top "$unit" "${lib_flags[@]}" -o "$out/eq/in/ref.v" \
    --findings "$out/eq/ref.findings" \
    -f "$build_list" -F "$design_list" > "$out/eq/ref.log" 2>&1 ||
    { echo "pnr: $unit reference failed, see $out/eq/ref.log"; exit 1; }
  run_check "$out/eq" "['in/ref.v', 'in/ref.v.boxes']" "['in/route.v', 'in/ref.v.boxes']" \
    "$unit" "$unit" "$(x_form "$out/eq/ref.findings")" true in/st
else

  # The routed netlist differs from the synthesized one only in buffers,
  # sizes and hold cells, so it is checked against that netlist.
  mkdir -p "$out/eq/route/in"
  cp "$out/synth/$unit.v" "$out/eq/route/in/synth.v"
  cp "$results/6_final.v" "$out/eq/route/in/route.v"
  run_check "$out/eq/route" "['in/synth.v']" "['in/route.v']" "$unit" "$unit" free false
  wait "$parts_pid"
fi

# The first check that fails gives the exit code, and a check that left no
# line fails like one that could not run.
expected=1
[ ${#parts[@]} -eq 0 ] || expected=$(($(wc -l < "$out/eq/parts.txt") + 2))
awk -v expected="$expected" '
     $2 != 0 && !failed { print "equivalence_exit", $2; failed = 1 }
     { seconds += $3 }
     END { if (NR != expected && !failed) print "equivalence_exit 5"
           else if (!failed) print "equivalence_exit 0"
           print "equivalence_s", seconds }' "$out/eq/checks.txt" >> "$out/results.txt"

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
