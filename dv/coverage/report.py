#!/usr/bin/env python3
# ============================================================================
# report.py : coverage per unit, uncovered lines and cover points
# ============================================================================

import argparse
import collections
import fnmatch
import os
import re
import sys


def read_exclusions(path):
    """Rules of a file glob with a line range, a function glob or neither."""
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0] if line.lstrip().startswith("#") else line
            line = line.strip()
            if not line:
                continue
            fields = line.split(None, 1)
            if len(fields) < 2 or not fields[1].strip():
                sys.exit("%s:%d: exclusion without a reason" % (path, number))
            pattern, lines, function = fields[0], None, None
            match = re.match(r"^(.*):(\d+)(?:-(\d+))?$", pattern)
            if match:
                pattern = match.group(1)
                first = int(match.group(2))
                lines = (first, int(match.group(3) or first))
            elif "#" in pattern:
                pattern, function = pattern.split("#", 1)
            rules.append((pattern, lines, function))
    return rules


FUNCTION_LINES = {}


def function_lines(root, name, function):
    """Lines from each matching function header to its endfunction."""
    key = (name, function)
    if key not in FUNCTION_LINES:
        found = set()
        start = None
        with open(os.path.join(root, name)) as handle:
            for number, text in enumerate(handle, 1):
                header = re.match(r"^\s*function\b.*?(\w+)\s*\(", text)
                if start is None and header and fnmatch.fnmatch(header.group(1), function):
                    start = number
                if start is not None:
                    found.add(number)
                    if re.match(r"^\s*endfunction\b", text):
                        start = None
        FUNCTION_LINES[key] = found
    return FUNCTION_LINES[key]


def excluded(rules, name, line=None, root="."):
    for pattern, lines, function in rules:
        if not fnmatch.fnmatch(name, pattern):
            continue
        if lines is None and function is None:
            return True
        if line is None:
            continue
        if lines is not None and lines[0] <= line <= lines[1]:
            return True
        if function is not None and line in function_lines(root, name, function):
            return True
    return False


def read_lines(path, root, rules, scope):
    """Line counts per repository path from the lcov file, any instance counting."""
    lines = collections.defaultdict(dict)
    name = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                name = os.path.relpath(os.path.realpath(text[3:]), root)
                if not name.startswith(scope) or excluded(rules, name):
                    name = None
            elif name is not None and text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                line = int(line)
                if not excluded(rules, name, line, root):
                    lines[name][line] = max(lines[name].get(line, 0), int(count))
    return lines


def read_points(path, root):
    """Every point of a coverage data file as its key fields and count."""
    points = []
    with open(path, errors="replace") as handle:
        for text in handle:
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            fields["f"] = os.path.relpath(os.path.realpath(fields.get("f", "")), root)
            points.append((fields, int(match.group(2))))
    return points


def read_branches(points, root, rules, scope):
    """Branch counts summed over instances, keyed by line, column and kind.

    The lcov file is not used for branches, because it repeats a branch once
    per bench that elaborated it and lists some plain blocks as branches.
    """
    branches = collections.defaultdict(dict)
    for fields, count in points:
        name = fields["f"]
        if fields.get("t") != "branch" or not name.startswith(scope) or excluded(rules, name):
            continue
        line = int(fields.get("l", 0))
        if excluded(rules, name, line, root):
            continue
        key = (line, fields.get("n", ""), fields.get("o", ""))
        branches[name][key] = branches[name].get(key, 0) + count
    return branches


def read_user_points(points):
    """User cover points summed over instances, keyed by file and name."""
    user = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") == "user":
            key = (fields["f"], fields.get("o", "?"))
            user[key] = user.get(key, 0) + count
    return user


def ranges(numbers):
    text = []
    numbers = sorted(numbers)
    start = previous = None
    for number in numbers + [None]:
        if start is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            text.append(str(start) if start == previous else "%d-%d" % (start, previous))
        start = previous = number
    return ", ".join(text)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--tests", default=None, help="folder of the per-test data files")
    parser.add_argument("--exclude", required=True, action="append", help="exclusion list, may repeat")
    parser.add_argument("--scope", default="rtl/", help="folder measured, whose subfolders are the units")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--listed", type=int, default=20, help="uncovered lines shown per unit")
    parser.add_argument("--require-covers", action="store_true")
    parser.add_argument("--not-run", action="append", default=[],
                        help="test plan cover point whose test is left out of this run")
    parser.add_argument("--out", default=None)
    args = parser.parse_args()

    root = os.path.realpath(args.root)
    scope = args.scope.rstrip("/") + "/"
    rules = [rule for path in args.exclude for rule in read_exclusions(path)]
    lines = read_lines(args.info, root, rules, scope)
    data = read_points(args.data, root)
    branches = read_branches(data, root, rules, scope)
    points = read_user_points(data)

    # Tests that reach each cover point
    reached = collections.defaultdict(list)
    if args.tests:
        for folder, _, names in sorted(os.walk(args.tests)):
            for file_name in sorted(names):
                if not file_name.endswith(".dat"):
                    continue
                test = os.path.splitext(file_name)[0]
                for key, hits in read_user_points(read_points(os.path.join(folder, file_name), root)).items():
                    if hits:
                        reached[key].append(test)
    report = []

    def say(text=""):
        report.append(text)
        print(text)

    # Per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    files = sorted(set(lines) | set(branches))
    depth = scope.count("/")
    for name in files:
        unit = name.split("/")[depth]
        counts = units[unit]
        counts[0] += sum(1 for hits in lines[name].values() if hits)
        counts[1] += len(lines[name])
        counts[2] += sum(1 for hits in branches[name].values() if hits)
        counts[3] += len(branches[name])

    say("Line and branch coverage of %s" % scope)
    say()
    say("%-8s %8s %8s %8s   %8s %8s %8s" % ("Unit", "Lines", "Hit", "Line %", "Branches", "Hit", "Branch %"))
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        counts = units[unit]
        total = [a + b for a, b in zip(total, counts)]
        say("%-8s %8d %8d %8.1f   %8d %8d %8.1f" % (unit, counts[1], counts[0], percent(counts[0], counts[1]),
                                                    counts[3], counts[2], percent(counts[2], counts[3])))
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    say("%-8s %8d %8d %8.1f   %8d %8d %8.1f" % ("total", total[1], total[0], line_total,
                                                total[3], total[2], branch_total))

    # Least covered files
    say()
    say("Least covered files, uncovered lines (first %d per unit)" % args.listed)
    for unit in sorted(units):
        unit_files = [name for name in files if name.split("/")[depth] == unit]
        unit_files.sort(key=lambda name: (percent(sum(1 for hits in lines[name].values() if hits),
                                                  len(lines[name])), name))
        left = args.listed
        for name in unit_files:
            missed = [line for line, hits in lines[name].items() if not hits]
            missed_branches = sorted({key[0] for key, hits in branches[name].items() if not hits})
            if not missed and not missed_branches:
                continue
            line_hit = len(lines[name]) - len(missed)
            branch_hit = sum(1 for hits in branches[name].values() if hits)
            shown = sorted(missed)[:max(left, 0)]
            left -= len(shown)
            say("  %-32s line %5.1f  branch %5.1f" % (name, percent(line_hit, len(lines[name])),
                                                      percent(branch_hit, len(branches[name]))))
            if shown:
                say("      lines    %s%s" % (ranges(shown), " ..." if len(shown) < len(missed) else ""))
            if missed_branches and left > 0:
                say("      branches %s" % ranges(missed_branches[:left]))
            if left <= 0:
                break

    # Cover points
    plan = [(key, hits) for key, hits in points.items() if key[0].startswith("dv/")]
    checker = [(key, hits) for key, hits in points.items() if not key[0].startswith("dv/")]
    for title, group in (("Test plan cover points", plan), ("Checker cover points", checker)):
        say()
        say("%s: %d of %d hit" % (title, sum(1 for _, hits in group if hits), len(group)))
        for (name, point), hits in sorted(group, key=lambda item: item[0][1]):
            tests = reached.get((name, point), [])
            shown = ", ".join(tests[:3]) + (" and %d more" % (len(tests) - 3) if len(tests) > 3 else "")
            missed = "NOT RUN" if point in args.not_run else "MISSED"
            say("  %-36s %10d  %s" % (point, hits, shown if hits else missed))

    failed = []
    if line_total < args.min_line:
        failed.append("line coverage %.1f%% is below %.0f%%" % (line_total, args.min_line))
    if branch_total < args.min_branch:
        failed.append("branch coverage %.1f%% is below %.0f%%" % (branch_total, args.min_branch))
    if args.require_covers and any(hits == 0 and key[1] not in args.not_run for key, hits in plan):
        failed.append("a test plan cover point was missed")
    if not total[1]:
        failed.append("no RTL line was measured")
    not_run = sorted(key[1] for key, hits in plan if hits == 0 and key[1] in args.not_run)
    say()
    say("coverage: " + ("; ".join(failed) if failed else "passed") +
        (" (not run: %s)" % ", ".join(not_run) if not_run else ""))

    if args.out:
        with open(args.out, "w") as handle:
            handle.write("\n".join(report) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
