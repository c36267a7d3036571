#!/usr/bin/env python3
# ============================================================================
# parts.py : split a gatesyn netlist at its kept modules
# ============================================================================

"""Usage: parts.py NETLIST TOP BOXES OUT_DIR PART...

Writes OUT_DIR/top.v, the netlist without its part modules and with each part
instance named as its box of BOXES, and OUT_DIR/MODULE.v for each part module,
and prints one line for each: the netlist module, its part and its parameters.
"""

import os
import re
import sys

MODULE_RE = re.compile(r"^module\s+([^\s(]+)\s*\(")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(\[[^\]]+\]\s+)?([^\s;]+)\s*;")
PARAMS_RE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$")
VALUE_RE = re.compile(r"\.(\w+)\(([^()]*)\)")


# ----------------------------------------------------------------------------
# Reading
# ----------------------------------------------------------------------------

def read_modules(path):
    """Returns the modules of a file in order, as (name, lines)."""
    modules = []
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE_RE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules.append((name, lines))
                name = None
    return modules


def port_signature(lines):
    ports = []
    for line in lines:
        match = PORT_RE.match(line)
        if match:
            width = (match.group(2) or "").replace(" ", "")
            ports.append((match.group(3), match.group(1), width))
    return tuple(sorted(ports))


def read_box_parameters(path):
    parameters = {}
    with open(path) as handle:
        for line in handle:
            match = PARAMS_RE.match(line)
            if match:
                values = VALUE_RE.findall(match.group(3))
                parameters[match.group(1)] = [f"{key}={value}" for key, value in values]
    return parameters


def base_name(name, parts):
    for part in parts:
        if name == part or re.fullmatch(re.escape(part) + r"__[0-9a-f]+", name):
            return part
    return None


# ----------------------------------------------------------------------------
# Pairing
# ----------------------------------------------------------------------------

# gatesyn names the variants of a kept module PART__hash8 in the netlist and
# PART__hash16 in the boxes of a reference, where comments give their
# parameters. A variant is paired with the box whose ports it has.
def main(argv):
    if len(argv) < 6:
        sys.stderr.write(__doc__)
        return 2
    netlist, top, boxes, out_dir = argv[1:5]
    parts = argv[5:]

    boxes_by_part = {}
    for name, lines in read_modules(boxes):
        part = base_name(name, parts)
        if part is not None:
            boxes_by_part.setdefault(part, []).append((name, port_signature(lines)))
    box_parameters = read_box_parameters(boxes)

    modules = read_modules(netlist)
    renames = {}
    part_modules = []
    status = 0
    for name, lines in modules:
        part = base_name(name, parts)
        if part is None:
            continue
        signature = port_signature(lines)
        matches = [box for box, box_signature in boxes_by_part.get(part, [])
                   if box_signature == signature]
        if len(matches) != 1:
            print(f"parts: {name} fits {len(matches)} boxes of the reference", file=sys.stderr)
            status = 1
            continue
        renames[name] = matches[0]
        part_modules.append((name, part, box_parameters.get(matches[0], []), lines))

    found = {part for _, part, _, _ in part_modules}
    for part in parts:
        if part not in found:
            print(f"parts: the netlist holds no module {part}", file=sys.stderr)
            status = 1
    paired = set(renames.values())
    for part, variants in boxes_by_part.items():
        for box, _ in variants:
            if box not in paired:
                print(f"parts: no netlist module fits box {box}", file=sys.stderr)
                status = 1
    if status:
        return status

    # ------------------------------------------------------------------------
    # Writing
    # ------------------------------------------------------------------------

    os.makedirs(out_dir, exist_ok=True)
    instance_re = re.compile(r"^(\s*)(" + "|".join(re.escape(name) for name in renames) + r")(\s)")
    with open(os.path.join(out_dir, "top.v"), "w") as handle:
        for name, lines in modules:
            if name in renames:
                continue
            for line in lines:
                match = instance_re.match(line)
                if match:
                    line = match.group(1) + renames[match.group(2)] + line[match.end(2):]
                handle.write(line)

    for name, part, parameters, lines in part_modules:
        with open(os.path.join(out_dir, name + ".v"), "w") as handle:
            handle.writelines(lines)
        print(name, part, *parameters)
    if not any(name == top for name, _ in modules):
        print(f"parts: the netlist holds no module {top}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
