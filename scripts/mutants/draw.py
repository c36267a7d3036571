#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and add them to the table
# ============================================================================

import argparse
import csv
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
FIELDS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "result"]

# ----------------------------------------------------------------------------
# Line classes
# ----------------------------------------------------------------------------

SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|package\b|endpackage\b|"
    r"function\b|endfunction\b|typedef\b|localparam\b|parameter\b|input\b|output\b|"
    r"logic\b|bit\b|int\b|genvar\b|begin\b|end\s*(:.*)?$|else\s*$|default\s*:\s*$|\.|\)|\}|"
    r"case\b|endcase\b|always|for\b|generate\b|endgenerate\b|assert\b|[a-z_]+\s*:\s*assert)"
)
CONTROL = re.compile(
    r"\bif\b|\?|valid|ready|_en\b|state|_sel\b|count|full|empty|busy|start|last|done|"
    r"kill|err|_ptr|==|!=|&&|\|\|"
)

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------

# Each takes the code part of a line and the enum items of its file, and
# returns the changed code or None where it does not apply.


def invert_condition(code, enums):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return code[:start] + "!(" + code[start:index] + ")" + code[index:]
    return None


def swap_and_or(code, enums):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    new = "||" if match.group() == "&&" else "&&"
    return code[: match.start()] + new + code[match.end() :]


def swap_equality(code, enums):
    match = re.search(r"==|!=", code)
    if not match or code[match.start() - 1 : match.start()] in "<>=!":
        return None
    new = "!=" if match.group() == "==" else "=="
    return code[: match.start()] + new + code[match.end() :]


def right_side(code):
    depth = 0
    for index, char in enumerate(code):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if char != "=" or depth != 0 or code[index - 1 : index] in "=!>" \
                or code[index + 1 : index + 2] == "=":
            continue
        return index + 1
    return 0


def in_index_or_width(code, at):
    # A number inside a bit select or a cast width changes a type, not a value.
    if code[:at].count("[") > code[:at].count("]"):
        return True
    depth = 0
    for index in range(at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth < 0:
            if code[index + 1 : index + 2] == "'":
                return True
            depth = 0
    return False


def off_by_one(code, enums):
    # Only the right side changes, so no mutant moves the target of a write.
    pattern = re.compile(r"(\d+'d)(\d+)|(?<![\w'])()(\d+)(?![\w'])")
    for match in pattern.finditer(code, right_side(code)):
        if in_index_or_width(code, match.start()):
            continue
        prefix = match.group(1) or ""
        value = int(match.group(2) or match.group(4))
        new = prefix + str(value + 1 if value == 0 else value - 1)
        return code[: match.start()] + new + code[match.end() :]
    return None


def swap_compare(code, enums):
    # Outside parentheses "<=" is a nonblocking assignment, not a comparison.
    depth = 0
    for index, char in enumerate(code):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if char not in "<>" or code[index - 1 : index] in "<>" or code[index + 1 : index + 2] in "<>":
            continue
        wide = code[index + 1 : index + 2] == "="
        if char == "<" and wide and depth == 0:
            continue
        old = code[index : index + 1 + wide]
        new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[old]
        return code[:index] + new + code[index + len(old) :]
    return None


def swap_state(code, enums):
    for name, items in enums:
        for index, item in enumerate(items):
            match = re.search(r"(<=|=|:)\s*" + re.escape(item) + r"\b", code)
            if match and len(items) > 1:
                new = items[(index + 1) % len(items)]
                at = match.end() - len(item)
                return code[:at] + new + code[match.end() :]
    return None


def stuck_enable(code, enums):
    match = re.match(r"(\s*assign\s+\w+_en\s*=\s*)(.*);", code)
    if match:
        return match.group(1) + "1'b0;"
    match = re.search(r"\bif\s*\((\s*\w+_en\s*)\)", code)
    if match:
        return code[: match.start(1)] + "1'b0" + code[match.end(1) :]
    return None


def swap_mux_arms(code, enums):
    match = re.search(r"\?\s*([^:?;]+?)\s*:\s*([^:?;]+?)\s*;", code)
    if not match or "(" in match.group(1) + match.group(2) or ")" in match.group(1) + match.group(2):
        return None
    return code[: match.start(1)] + match.group(2) + " : " + match.group(1) + code[match.end(2) :]


def swap_add_sub(code, enums):
    match = re.search(r"(?<=[\w\)\]]\s)[+-](?=\s[\w\(])", code)
    if not match:
        return None
    new = "-" if match.group() == "+" else "+"
    return code[: match.start()] + new + code[match.end() :]


def flip_bit(code, enums):
    match = re.search(r"1'b[01]", code)
    if not match:
        return None
    new = "1'b0" if match.group() == "1'b1" else "1'b1"
    return code[: match.start()] + new + code[match.end() :]


def drop_negation(code, enums):
    match = re.search(r"(?<![!=<>])[!~](?!=)", code)
    if not match:
        return None
    return code[: match.start()] + code[match.end() :]


OPERATORS = [
    invert_condition,
    swap_and_or,
    off_by_one,
    swap_state,
    stuck_enable,
    swap_mux_arms,
    swap_equality,
    swap_compare,
    swap_add_sub,
    flip_bit,
    drop_negation,
]

# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------


def enum_items(text):
    found = []
    for body, name in re.findall(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)", text):
        items = [re.split(r"\s*=", item)[0].strip() for item in body.split(",")]
        items = [re.sub(r"//.*", "", item).strip() for item in items]
        found.append((name, [item for item in items if item]))
    return found


def split_comment(line):
    at = line.find("//")
    return (line, "") if at < 0 else (line[:at], line[at:])


def candidates(root, patterns):
    files = []
    for pattern in patterns:
        files += glob.glob(os.path.join(root, pattern))
    control, data = [], []
    for path in sorted(set(files)):
        relative = os.path.relpath(path, root)
        if relative.endswith("_chk.sv") or relative.endswith("_pkg.sv"):
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        enums = enum_items("\n".join(lines))
        in_type = False
        reset_depth = 0
        for number, line in enumerate(lines, start=1):
            code, _ = split_comment(line)

            # Reset branches are skipped, because most reset values are written
            # again before use and such a mutant is equivalent.
            if reset_depth:
                reset_depth += len(re.findall(r"\bbegin\b", code))
                reset_depth -= len(re.findall(r"\bend\b", code))
                continue
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b", code):
                reset_depth = 1
                continue

            # Type bodies are skipped, because a changed encoding does not build.
            if re.search(r"\btypedef\s+(enum|struct|union)\b", code):
                in_type = "}" not in code
                continue
            if in_type:
                in_type = "}" not in code
                continue

            if not code.strip() or SKIP.match(code) or "rst_n" in code:
                continue
            if not any(operator(code, enums) for operator in OPERATORS):
                continue
            entry = "%s:%d" % (relative, number)
            (control if CONTROL.search(code) else data).append(entry)
    return control, data


def unit_name(relative):
    # rtl/<unit>/... for the record engine, rtl/<block>/<unit>/... for the others
    parts = relative.split("/")
    return parts[1] + "_" + parts[2] if parts[1] in ("dfl", "mec") else parts[1]


def shuffle(entries, count, source):
    if not entries or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "--random-source=" + source, "-n", str(count)],
        input="\n".join(entries) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def mutate(root, entry, order):
    relative, number = entry.rsplit(":", 1)
    with open(os.path.join(root, relative)) as handle:
        text = handle.read()
    line = text.split("\n")[int(number) - 1]
    code, comment = split_comment(line)
    enums = enum_items(text)
    for step in range(len(OPERATORS)):
        operator = OPERATORS[(order + step) % len(OPERATORS)]
        new = operator(code, enums)
        if new is not None and new != code:
            return relative, int(number), line, new + comment, operator.__name__
    return None

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description="Draw RTL mutants into the table.")
    parser.add_argument("--root", default=os.path.normpath(os.path.join(HERE, "..", "..")))
    parser.add_argument("--table", default=os.path.join(HERE, "table.csv"))
    parser.add_argument("--random-source", default=os.path.join(HERE, "random_source.bin"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", nargs="+", default=["rtl/*/ade_*.sv"],
                        help="globs relative to the root; the shared files and tops are left out")
    args = parser.parse_args()

    patterns = [p for p in args.files]
    control, data = candidates(args.root, patterns)
    shared = ("rtl/common/", "rtl/top/", "rtl/dfl/base/", "rtl/dfl/top/")
    control = [e for e in control if not e.startswith(shared)]
    data = [e for e in data if not e.startswith(shared)]

    # Lines already in the table are never drawn again.
    rows = read_table(args.table)
    taken = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    control = [e for e in control if e not in taken]
    data = [e for e in data if e not in taken]

    control_count = (args.count + 1) // 2
    drawn = shuffle(control, control_count, args.random_source)
    drawn += shuffle(data, args.count - len(drawn), args.random_source)
    if len(drawn) < args.count:
        drawn += shuffle([e for e in control if e not in drawn],
                         args.count - len(drawn), args.random_source)

    control_set = set(control)
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for entry in drawn:
        mutant = mutate(args.root, entry, next_id)
        if mutant is None:
            continue
        relative, number, old, new, operator = mutant
        rows.append({"id": next_id, "unit": unit_name(relative), "file": relative,
                     "line": number, "old": old, "new": new, "operator": operator,
                     "class": "control" if entry in control_set else "data",
                     "test": "", "result": ""})
        next_id += 1

    write_table(args.table, rows)
    print("draw: %d control and %d data candidates, table has %d rows"
          % (len(control), len(data), len(rows)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
