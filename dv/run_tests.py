#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the test list against the known issues
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time


def read_list(path, groups):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                continue
            name, seed, group = fields[0], fields[1], fields[2]
            reset_seed = fields[3] if len(fields) > 3 else None
            if group in groups or "all" in groups:
                tests.append((name, seed, group, reset_seed))
    return tests


def read_known(path):
    """Test names in the first column of the failing-test table."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        lines = handle.read().splitlines()
    in_section = False
    row = None
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.match(r"^=+$", lines[index + 1]) and line.strip():
            in_section = "failing" in line.lower()
            continue
        if not in_section:
            continue
        first = re.match(r"^\s*\* - (.*)$", line)
        second = re.match(r"^\s+- (.*)$", line)
        if first:
            row = first.group(1).strip().strip("`")
        elif second and row is not None:
            if row != "Test":
                known[row] = second.group(1).strip()
            row = None
    return known


def run_one(args, test):
    name, seed, group, reset_seed = test
    if group == "model":
        command = [args.model_check]
    else:
        initial = reset_seed or seed
        command = [args.tb, "+test=" + name, "+seed=" + seed,
                   "+verilator+seed+" + initial, "+verilator+rand+reset+2"]
        if reset_seed:
            command.append("+reset_seed=" + reset_seed)
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=args.timeout)
        output = result.stdout.decode(errors="replace")
        passed = result.returncode == 0
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\ntimeout\n"
        passed = False
    if args.log_dir:
        log_name = name + ("." + reset_seed if reset_seed else "")
        with open(os.path.join(args.log_dir, log_name + ".log"), "w") as handle:
            handle.write(" ".join(command) + "\n" + output)
    shown = name + ("/" + reset_seed if reset_seed else "")
    return name, shown, passed, time.time() - start, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tb", required=True)
    parser.add_argument("--model-check", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--group", default="short")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--log-dir", default=None)
    parser.add_argument("--only", default=None, help="regular expression on test names")
    args = parser.parse_args()

    groups = set(args.group.split(","))
    if "short" in groups:
        groups.add("model")
    tests = read_list(args.list, groups)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test[0])]
    known = read_known(args.known)
    if args.log_dir:
        os.makedirs(args.log_dir, exist_ok=True)

    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, shown, passed, seconds, output in pool.map(lambda test: run_one(args, test), tests):
            if passed:
                verdict = "XPASS" if name in known else "PASS"
            else:
                verdict = "XFAIL" if name in known else "FAIL"
            counts[verdict] += 1
            print("%-6s %-30s %7.1f s" % (verdict, shown, seconds), flush=True)
            if verdict == "FAIL":
                lines = [line for line in output.splitlines() if line.strip()]
                for line in lines[-12:]:
                    print("       " + line)

    print("expected failures: %d, unexpected passes: %d" % (counts["XFAIL"], counts["XPASS"]))
    print("%d passed, %d failed" % (counts["PASS"] + counts["XPASS"], counts["FAIL"]))
    return 1 if counts["FAIL"] or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
