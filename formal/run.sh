#!/usr/bin/env bash
# ============================================================================
# run.sh : run every formal proof and summarize
# ============================================================================

set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
work="${1:-$here/../build/formal}"
# The bounded packer run over 128-byte records took 277 s to 396 s with two
# proofs at a time, so each proof gets 900 s before it counts as a failure.
limit="${FORMAL_TIMEOUT:-900}"
jobs_max="${FORMAL_JOBS:-2}"

mkdir -p "$work"
work="$(cd "$work" && pwd)"
export TMPDIR=/tmp

command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }

# ----------------------------------------------------------------------------
# Proof list
# ----------------------------------------------------------------------------

# Every task a .sby file runs by default is one proof, named unit/file:task.
proofs=()
for sby_file in "$here"/*/*.sby; do
  [ -e "$sby_file" ] || continue
  tasks="$(sby --dumpdefaults "$sby_file" 2> /dev/null)"
  if [ -z "$tasks" ]; then
    proofs+=("$sby_file:")
  else
    for task in $tasks; do
      proofs+=("$sby_file:$task")
    done
  fi
done

if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no .sby file under $here"
  exit 1
fi

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# A bmc pass is bounded at its depth. A prove pass holds for every depth. An
# unknown, failed, errored or timed out run fails the target.
option() {
  awk -v key="$2" '
    /^\[/ { section = $0; next }
    section == "[options]" && $1 == key { print $2; exit }
  ' <<< "$1"
}

engine() {
  awk '
    /^\[/ { section = $0; next }
    section == "[engines]" && NF > 0 && $1 !~ /^#/ { $1 = $1; print; exit }
  ' <<< "$1"
}

run_one() {
  local sby_file="$1" task="$2" name="$3" run_dir="$4" eng="$5" mode="$6" depth="$7"
  local rc result start seconds

  start=$SECONDS
  (cd "$(dirname "$sby_file")" &&
    timeout "$limit" sby -f -d "$run_dir" "$(basename "$sby_file")" $task) > "$run_dir.log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))

  result="$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$run_dir.log" | tail -n 1)"
  if [ $rc -eq 124 ]; then
    result="TIMEOUT"
  elif [ -z "$result" ]; then
    result="ERROR"
  fi
  if [ $rc -ne 0 ] || [ "$result" != "PASS" ]; then
    grep -E "failed assertion|Unreached cover|ERROR" "$run_dir.log" | head -n 5
    echo "formal: $name $result, log in $run_dir.log"
    [ "$result" = "PASS" ] && result="ERROR"
  fi
  echo "$result" > "$run_dir.status"
  printf '%-34s %-16s %-6s %-10s %-8s %5s\n' \
    "$name" "$eng" "$mode" "$depth" "$result" "$seconds" > "$run_dir.result"
}

# Proofs run FORMAL_JOBS at a time, each under its own time limit.
result_files=()

for proof in "${proofs[@]}"; do
  sby_file="${proof%:*}"
  task="${proof##*:}"
  unit="$(basename "$(dirname "$sby_file")")"
  base="$(basename "$sby_file" .sby)"
  name="$unit/$base${task:+:$task}"
  run_dir="$work/$unit-$base${task:+-$task}"

  config="$(sby --dumpcfg "$sby_file" $task 2> /dev/null)"
  mode="$(option "$config" mode)"
  depth="$(option "$config" depth)"
  eng="$(engine "$config")"
  depth="${depth:-default}"
  [ "$mode" = "prove" ] && [[ "$eng" == abc\ pdr* ]] && depth="unbounded"

  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  echo "formal: $name ($eng, $mode, depth $depth)"
  rm -f "$run_dir.result" "$run_dir.status"
  result_files+=("$run_dir.result")
  run_one "$sby_file" "$task" "$name" "$run_dir" "$eng" "$mode" "$depth" &
done
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

status=0
echo
printf '%-34s %-16s %-6s %-10s %-8s %5s\n' proof engine mode depth result s
for result_file in "${result_files[@]}"; do
  if [ -f "$result_file" ]; then
    cat "$result_file"
    [ "$(cat "${result_file%.result}.status")" = "PASS" ] || status=1
  else
    echo "formal: no result in $result_file"
    status=1
  fi
done

exit $status
