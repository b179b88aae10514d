#!/usr/bin/env python3
# =============================================================================
# report.py : merged RTL coverage and cover points of the top-level runs
# =============================================================================

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions")
COVER_FILE = "dv/tb/fj_tb_cover.sv"
TARGET = 90.0


def fail(message):
    print(f"coverage: {message}", flush=True)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions():
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 3)
            if len(fields) < 4 or fields[0] != "block" or fields[1] not in ("ifdef", "ifndef"):
                fail(f"{EXCLUSIONS}:{number}: expected 'block ifdef|ifndef MACRO reason'")
            rules.append((fields[2], fields[1] == "ifdef", fields[3]))
    return rules


def excluded_lines(path, rules):
    """Map each line inside a matching conditional block to its reason.

    A frame holds the macro and whether the code under it is compiled with
    the macro defined, so an else branch flips it.
    """
    reasons = {}
    stack = []
    directive = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
    with open(os.path.join(ROOT, path), errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            match = directive.match(text)
            if match:
                kind, macro = match.groups()
                if kind in ("ifdef", "ifndef"):
                    stack.append((macro, kind == "ifdef"))
                elif kind == "else" and stack:
                    stack[-1] = (stack[-1][0], not stack[-1][1])
                elif kind == "elsif" and stack:
                    stack[-1] = (macro, True)
                elif kind == "endif" and stack:
                    stack.pop()
                continue
            for macro, defined, reason in rules:
                if (macro, defined) in stack:
                    reasons[number] = reason
                    break
    return reasons


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
def merge(folder):
    manifest = os.path.join(folder, "manifest")
    if not os.path.exists(manifest):
        fail(f"no coverage data in {folder}; run make test with coverage first")
    with open(manifest) as handle:
        names = [line.strip() for line in handle if line.strip()]
    if not names:
        fail(f"{manifest} names no instrumented run")
    missing = [name for name in names if not os.path.exists(os.path.join(folder, name))]
    if missing:
        fail(f"{len(missing)} of {len(names)} data files missing (a run that crashed, timed out or "
             f"never started): {' '.join(missing)}")
    merged, info = os.path.join(folder, "merged.dat"), os.path.join(folder, "merged.info")
    files = [os.path.join(folder, name) for name in names]
    result = subprocess.run(["verilator_coverage", "--write", merged, "--write-info", info] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        fail("verilator_coverage failed:\n" + result.stdout)
    return len(names), merged, info


def read_info(info):
    """Line and branch counts per RTL file, from the lcov records."""
    files, current = {}, None
    with open(info) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                path = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
                current = files.setdefault(path, {"lines": {}, "branches": {}}) if path.startswith("rtl/") else None
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                current["lines"][int(number)] = current["lines"].get(int(number), 0) + int(count)
            elif line.startswith("BRDA:"):
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
    return files


def read_cover_points(merged):
    """Hit counts of the testbench's cover points, by label."""
    points = {}
    with open(merged, errors="replace") as handle:
        for raw in handle:
            match = re.match(r"C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("page") != "v_user" or not fields.get("f", "").endswith(COVER_FILE):
                continue
            name = fields.get("h", "").rsplit(".", 1)[-1]
            points[name] = points.get(name, 0) + int(match.group(2))
    return points


def planned_cover_points():
    with open(os.path.join(ROOT, COVER_FILE)) as handle:
        return re.findall(r"^\s*(cp_\w+)\s*:", handle.read(), re.MULTILINE)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge and report the coverage of the top-level runs.")
    parser.add_argument("--build", required=True, help="build folder of make test (its sim folder)")
    args = parser.parse_args()
    folder = os.path.join(os.path.abspath(args.build), "coverage")

    runs, merged, info = merge(folder)
    rules = read_exclusions()
    files = read_info(info)
    if not files:
        fail(f"{info} holds no record of rtl/")

    rows, excluded = [], {}
    totals = [0, 0, 0, 0]
    for path in sorted(files):
        skip = excluded_lines(path, rules)
        lines = {n: c for n, c in files[path]["lines"].items() if n not in skip}
        branches = {k: c for k, c in files[path]["branches"].items() if k[0] not in skip}
        for number in set(files[path]["lines"]) & set(skip):
            excluded[skip[number]] = excluded.get(skip[number], 0) + 1
        counts = [sum(c > 0 for c in lines.values()), len(lines),
                  sum(c > 0 for c in branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append((percent(counts[0], counts[1]), percent(counts[2], counts[3]), path, counts))

    print(f"RTL coverage of {runs} top-level runs, lowest line figure first")
    print(f"{'file':36s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    for line_pct, branch_pct, path, (lh, lt, bh, bt) in sorted(rows):
        print(f"{path:36s} {lh:7d} of {lt:5d} {line_pct:6.1f} {bh:7d} of {bt:5d} {branch_pct:6.1f}")
    line_total, branch_total = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':36s} {totals[0]:7d} of {totals[1]:5d} {line_total:6.1f} "
          f"{totals[2]:7d} of {totals[3]:5d} {branch_total:6.1f}")
    print("excluded lines:")
    for reason, count in sorted(excluded.items()):
        print(f"  {count:6d}  {reason}")

    points = read_cover_points(merged)
    planned = planned_cover_points()
    print("cover points:")
    unhit = []
    for name in planned:
        count = points.get(name, 0)
        print(f"  {name:32s} {count:8d}")
        if count == 0:
            unhit.append(name)

    problems = []
    if unhit:
        problems.append(f"{len(unhit)} cover points never hit: {' '.join(unhit)}")
    if line_total < TARGET:
        problems.append(f"line coverage {line_total:.1f} % below {TARGET:.0f} %")
    if branch_total < TARGET:
        problems.append(f"branch coverage {branch_total:.1f} % below {TARGET:.0f} %")
    print(f"FIGURE coverage lines {line_total:.1f} %, branches {branch_total:.1f} %, "
          f"cover points {len(planned) - len(unhit)} of {len(planned)}")
    if problems:
        fail("; ".join(problems))
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
