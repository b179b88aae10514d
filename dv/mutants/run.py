#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""A mutant is killed only when its test builds, runs and reports a failure.

A build error, a time-out or a missing line is reported, never counted as a
kill. Deliberate test bugs live only in temporary copies of the tree.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile


def load(table):
    with open(table) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t")))
                for line in handle if line.strip()]


def run_one(row, root, timeout):
    work = tempfile.mkdtemp(prefix=f"fj_{row['id']}_")
    try:
        for folder in ("rtl", "dv", "sw"):
            shutil.copytree(os.path.join(root, folder),
                            os.path.join(work, folder))
        path = os.path.join(work, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        # The line may have moved since the draw; take the nearest copy
        matches = [number for number, text in enumerate(lines)
                   if text.strip() == row["old"]]
        if not matches:
            return "line-gone", ""
        index = min(matches, key=lambda number: abs(number + 1 -
                                                    int(row["line"])))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        command = row["test"].replace("BUILD", os.path.join(work, "build"))
        try:
            result = subprocess.run(command, shell=True, cwd=work,
                                    capture_output=True, text=True,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout", ""
        output = result.stdout + result.stderr
        if result.returncode == 0:
            return "survived", output
        if re.search(r"FAIL: *\w+ build\b", output):
            return "error", output
        if re.search(r"FAIL|ERROR|Assertion failed|watchdog", output):
            return "killed", output
        return "error", output
    finally:
        shutil.rmtree(work, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="",
                        help="comma-separated units to run (default all)")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--known", default="dv/mutants/known.tsv",
                        help="open survivors listed as known issues")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("-j", type=int, default=2)
    args = parser.parse_args()

    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    mutant, reason = line.rstrip("\n").split("\t", 1)
                    waived[mutant] = reason

    known = {}
    if os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    mutant, reason = line.rstrip("\n").split("\t", 1)
                    known[mutant] = reason

    units = set(filter(None, args.units.split(",")))
    rows = [row for row in load(args.table)
            if not units or row["unit"] in units]
    counts = {"killed": 0, "survived": 0, "error": 0, "timeout": 0,
              "line-gone": 0}
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        results = list(pool.map(
            lambda row: run_one(row, os.getcwd(), args.timeout), rows))
    for row, (verdict, output) in zip(rows, results):
        counts[verdict] += 1
        note = ""
        if verdict == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif verdict == "survived" and row["id"] in known:
            note = f" (known issue: {known[row['id']]})"
        elif verdict not in ("killed", "line-gone"):
            bad += 1
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{row['operator']}: {verdict}{note}", flush=True)
        if verdict == "error":
            print("\n".join(output.splitlines()[-5:]))
    print(", ".join(f"{count} {name}" for name, count in counts.items()))
    if len(waived) > 2:
        print("more than two waivers")
        bad += 1
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
