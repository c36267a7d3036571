#!/usr/bin/env bash
# ============================================================================
# run.sh : apply one mutant to a copy and run its test
# ============================================================================

set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "${MUTANT_ROOT:-$here/../..}" && pwd)"
table="${MUTANT_TABLE:-$here/table.csv}"
limit="${MUTANT_TIMEOUT:-900}"
build_check="${MUTANT_BUILD:-verilator --lint-only -Wno-fatal --top-module ade_cte_top -f rtl/build_default.f -F rtl/ade_sim.f}"

if [ $# -ne 1 ]; then
  echo "usage: run.sh ID   (MUTANT_TABLE, MUTANT_TIMEOUT, MUTANT_WORK, MUTANT_KEEP)" >&2
  exit 2
fi
id="$1"

# Results: killed exits 0, survived 1, anything else 2 and is no kill.
report() {
  echo "mutant $id: $1"
  case "$1" in
    killed) exit 0 ;;
    survived) exit 1 ;;
    *) exit 2 ;;
  esac
}

# ----------------------------------------------------------------------------
# Copy of the tree
# ----------------------------------------------------------------------------

work="${MUTANT_WORK:-$(mktemp -d)}"
case "$work/" in
  "$root"/*) echo "run.sh: the copy must lie outside $root" >&2; exit 2 ;;
esac
copy="$work/mutant_$id"
rm -rf "$copy"
mkdir -p "$copy"
if [ "${MUTANT_KEEP:-0}" != 1 ]; then
  trap 'rm -rf "$copy"' EXIT
fi

tar -C "$root" --exclude=./.git --exclude=./build -cf - . | tar -C "$copy" -xf -

# ----------------------------------------------------------------------------
# Mutation
# ----------------------------------------------------------------------------

# The row is applied only where its line still reads as the old text.
test_args="$(python3 - "$table" "$id" "$copy" <<'EOF'
import csv, sys
table, wanted, copy = sys.argv[1:]
with open(table, newline="") as handle:
    rows = [row for row in csv.DictReader(handle) if row["id"] == wanted]
if not rows:
    print("missing")
    sys.exit(0)
row = rows[0]
path = copy + "/" + row["file"]
try:
    with open(path) as handle:
        lines = handle.read().split("\n")
except FileNotFoundError:
    print("gone")
    sys.exit(0)
number = int(row["line"]) - 1
if number >= len(lines) or lines[number] != row["old"]:
    print("gone")
    sys.exit(0)
lines[number] = row["new"]
with open(path, "w") as handle:
    handle.write("\n".join(lines))
print("test " + row["test"])
EOF
)"

case "$test_args" in
  missing) report "no such row" ;;
  gone) report "line gone" ;;
  "test ") report "no test named" ;;
esac
test_args="${test_args#test }"

# ----------------------------------------------------------------------------
# Build and test
# ----------------------------------------------------------------------------

cd "$copy"

if ! $build_check > "$work/mutant_$id.build.log" 2>&1; then
  report "build error"
fi

status=0
# shellcheck disable=SC2086
timeout "$limit" make -C dv $test_args > "$work/mutant_$id.test.log" 2>&1 || status=$?

case "$status" in
  0) report survived ;;
  124) report timeout ;;
  *) report killed ;;
esac
