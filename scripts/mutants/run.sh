#!/usr/bin/env bash
# ============================================================================
# run.sh : apply one mutant to a copy and run its test
# ============================================================================

set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "${MUTANT_ROOT:-$here/../..}" && pwd)"
table="${MUTANT_TABLE:-$here/table.csv}"
limit="${MUTANT_TIMEOUT:-900}"

if [ $# -ne 1 ]; then
  echo "usage: run.sh ID   (MUTANT_TABLE, MUTANT_TEST, MUTANT_TIMEOUT, MUTANT_WORK, MUTANT_KEEP)" >&2
  exit 2
fi
id="$1"
case "$table" in
  /*) ;;
  *) table="$PWD/$table" ;;
esac
start=$SECONDS

# Killed, proved and waived rows exit 0, a survivor 1, anything else 2.
report() {
  echo "mutant $id: $1 ($((SECONDS - start)) s)"
  case "$1" in
    killed | proved* | waived*) exit 0 ;;
    survived) exit 1 ;;
    *) exit 2 ;;
  esac
}

# ----------------------------------------------------------------------------
# Copy of the tree
# ----------------------------------------------------------------------------

work="${MUTANT_WORK:-$(mktemp -d)}"
mkdir -p "$work"
work="$(cd "$work" && pwd)"
case "$work/" in
  "$root"/*) echo "run.sh: the copy must lie outside $root" >&2; exit 2 ;;
esac
copy="$work/mutant_$id"
rm -rf "$copy" "$copy.build"
mkdir -p "$copy"
if [ "${MUTANT_KEEP:-0}" != 1 ]; then
  trap 'rm -rf "$copy" "$copy.build"' EXIT
fi

tar -C "$root" --exclude=./.git --exclude=./build -cf - . | tar -C "$copy" -xf -

# ----------------------------------------------------------------------------
# Mutation
# ----------------------------------------------------------------------------

# The row is applied where its line still reads as the old text. A line that
# has moved is found again only where the old text is unique in its file.
row="$(python3 - "$table" "$id" "$copy" <<'EOF'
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
    found = [index for index, line in enumerate(lines) if line == row["old"]]
    if len(found) != 1:
        print("gone")
        sys.exit(0)
    number = found[0]
lines[number] = row["new"]
with open(path, "w") as handle:
    handle.write("\n".join(lines))
block = "cte"
for prefix in ("dfl", "mec"):
    if row["file"].startswith("rtl/%s/" % prefix):
        block = prefix
print("%s\t%s\t%s" % (block, row.get("result", ""), row["test"]))
EOF
)"

case "$row" in
  missing) report "no such row" ;;
  gone) report "line gone" ;;
esac
block="${row%%$'\t'*}"
row="${row#*$'\t'}"
result="${row%%$'\t'*}"
test_command="${MUTANT_TEST:-${row#*$'\t'}}"
case "$block" in
  dfl) default_check="verilator --lint-only -Wno-fatal --top-module ade_dfl_top -f rtl/build_dfl_default.f -F rtl/ade_dfl_sim.f" ;;
  mec) default_check="verilator --lint-only -Wno-fatal --top-module ade_mec_top -f rtl/build_mec_default.f -F rtl/ade_mec_sim.f" ;;
  *) default_check="verilator --lint-only -Wno-fatal --top-module ade_cte_top -f rtl/build_default.f -F rtl/ade_sim.f" ;;
esac
build_check="${MUTANT_BUILD:-$default_check}"
# A row of a unit whose own tests do not all pass yet is held out of the run,
# and doc/known_issues.rst lists it.
case "$result" in
  held*) echo "mutant $id: $result"; exit 0 ;;
esac
[ -n "$test_command" ] || report "no test named"

# ----------------------------------------------------------------------------
# Build and test
# ----------------------------------------------------------------------------

cd "$copy"

if ! $build_check > "$work/mutant_$id.build.log" 2>&1; then
  report "build error"
fi

# Each test builds into a folder of its own, so mutants can run in parallel.
export BUILD_DIR="$copy.build"
mkdir -p "$BUILD_DIR"

status=0
timeout -k 30 "$limit" bash -c "$test_command" > "$work/mutant_$id.test.log" 2>&1 || status=$?

case "$status" in
  0) ;;
  124 | 137) report timeout ;;
  *) report killed ;;
esac

# A survivor passes only with a proof of equivalence or a waiver.
case "$result" in
  proved*)
    # The proof reads the unchanged tree from gold/ and the mutant from rtl/.
    proof="$copy/scripts/mutants/equiv/mutant_$id.eqy"
    [ -f "$proof" ] || report survived
    ln -sfn "$root" "$copy/gold"
    if eqy -f "$proof" -d "$copy/eqy" > "$work/mutant_$id.eqy.log" 2>&1; then
      report "proved equivalent"
    fi
    report survived
    ;;
  waived*) report "waived" ;;
  *) report survived ;;
esac
