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
KNOWN_MISSES = os.path.join(ROOT, "dv", "coverage", "known_misses")
COVER_FILE = "dv/tb/fj_tb_cover.sv"
TARGET = 90.0


def fail(message):
    print(f"coverage: {message}", flush=True)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Rules of two kinds, each with its reason:
    block ifdef|ifndef MACRO reason, for the lines compiled under a macro, and
    function FILE NAME reason, for a function that only sets a constant.
    """
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 3)
            if len(fields) == 4 and fields[0] == "block" and fields[1] in ("ifdef", "ifndef"):
                rules.append({"kind": "block", "frame": (fields[2], fields[1] == "ifdef"), "reason": fields[3]})
            elif len(fields) == 4 and fields[0] == "function":
                rules.append({"kind": "function", "file": fields[1], "name": fields[2], "reason": fields[3],
                              "used": False})
            else:
                fail(f"{path}:{number}: expected 'block ifdef|ifndef MACRO reason' or 'function FILE NAME reason'")
    return rules


def excluded_lines(path, rules):
    """Map each excluded line of one RTL file to its rule.

    A frame holds the macro and whether the code under it is compiled with
    the macro defined, so an else branch flips it. A function is excluded
    from its declaration to its endfunction.
    """
    lines = {}
    stack = []
    function = None
    directive = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
    declaration = re.compile(r"^\s*function\b.*?(\w+)\s*\(")
    functions = [rule for rule in rules if rule["kind"] == "function" and rule["file"] == os.path.basename(path)]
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
            match = declaration.match(text)
            if match:
                function = next((rule for rule in functions if rule["name"] == match.group(1)), None)
            if function:
                lines[number] = function
                function["used"] = True
                if re.match(r"^\s*endfunction\b", text):
                    function = None
                continue
            for rule in rules:
                if rule["kind"] == "block" and rule["frame"] in stack:
                    lines[number] = rule
                    break
    return lines


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"C '(.*)' (\d+)$")


def read_points(path):
    """Fields and count of every point of one data file.

    verilator_coverage takes an empty, truncated or foreign file without a
    complaint, so each file is checked here before it is merged.
    """
    points = []
    with open(path, errors="replace") as handle:
        lines = handle.read().split("\n")
    if lines[0] != HEADER:
        fail(f"{path}: not a Verilator coverage file (first line {lines[0][:40]!r})")
    for number, text in enumerate(lines[1:], 2):
        if not text or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line {text[:60]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if not all(key in fields for key in ("f", "l", "page", "o")):
            fail(f"{path}:{number}: point without file, line, page or name")
        points.append((fields, int(match.group(2))))
    if not any(fields["f"].startswith("rtl/") for fields, _ in points):
        fail(f"{path}: no point of rtl/")
    return points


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
    files = [os.path.join(folder, name) for name in names]
    points = [point for path in files for point in read_points(path)]
    merged, info = os.path.join(folder, "merged.dat"), os.path.join(folder, "merged.info")
    result = subprocess.run(["verilator_coverage", "--write", merged, "--write-info", info] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        fail("verilator_coverage failed:\n" + result.stdout)
    return len(names), points, info


def read_lines(info):
    """Hit count of each RTL line, from the lcov records of the merge."""
    files, current = {}, None
    with open(info) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                path = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
                current = files.setdefault(path, {}) if path.startswith("rtl/") else None
            elif current is not None and line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                current[int(number)] = current.get(int(number), 0) + int(count)
    return files


def read_branches(points):
    """Hit count of each branch arm of the RTL, over every instance and run.

    An arm is an if or else (v_branch if, else), a side of a conditional
    operator (v_branch cond_then, cond_else) or a case item (v_line case).
    The arm is named by its place in the source, so the instances and
    parameter sets of a module share it.
    """
    files = {}
    for fields, count in points:
        path = fields["f"]
        page, kind = fields["page"].split("/", 1)[0], fields["o"]
        if not path.startswith("rtl/") or not (page == "v_branch" or (page == "v_line" and kind == "case")):
            continue
        key = (int(fields["l"]), fields.get("n", ""), kind)
        arms = files.setdefault(path, {})
        arms[key] = arms.get(key, 0) + count
    return files


def read_cover_points(points):
    """Hit counts of the testbench's cover points, by label."""
    hits = {}
    for fields, count in points:
        if fields["page"].split("/", 1)[0] == "v_user" and fields["f"].endswith(COVER_FILE):
            hits[fields["o"]] = hits.get(fields["o"], 0) + count
    return hits


def read_known_misses(path, planned):
    """Cover points known to be unhit, each with its reason."""
    known = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 1)
            if len(fields) != 2 or fields[0] not in planned:
                fail(f"{path}:{number}: expected 'COVER_POINT reason' naming a cover point of {COVER_FILE}")
            known[fields[0]] = fields[1]
    return known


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
    parser.add_argument("--exclusions", default=EXCLUSIONS, help="exclusion rules")
    parser.add_argument("--known", default=KNOWN_MISSES, help="cover points known to be unhit")
    args = parser.parse_args()
    folder = os.path.join(os.path.abspath(args.build), "coverage")

    runs, points, info = merge(folder)
    rules = read_exclusions(args.exclusions)
    line_files = read_lines(info)
    branch_files = read_branches(points)
    if not line_files:
        fail(f"{info} holds no record of rtl/")

    rows, excluded, missed, problems = [], {}, [], []
    totals = [0, 0, 0, 0]
    for path in sorted(set(line_files) | set(branch_files)):
        skip = excluded_lines(path, rules)
        all_lines, all_branches = line_files.get(path, {}), branch_files.get(path, {})
        lines = {n: c for n, c in all_lines.items() if n not in skip}
        branches = {k: c for k, c in all_branches.items() if k[0] not in skip}
        for number in set(all_lines) & set(skip):
            reason = skip[number]["reason"]
            excluded[reason] = excluded.get(reason, 0) + 1
        # A function excluded as a constant must never run in simulation
        ran = {skip[n]["name"] for n, c in all_lines.items() if c and skip.get(n, {}).get("kind") == "function"}
        ran |= {skip[k[0]]["name"] for k, c in all_branches.items()
                if c and skip.get(k[0], {}).get("kind") == "function"}
        problems += [f"excluded function {name} of {path} ran in simulation" for name in sorted(ran)]
        missed += [f"{path}:{n} line" for n in sorted(lines) if lines[n] == 0]
        missed += [f"{path}:{k[0]} {k[2]} (column {k[1]})" for k in sorted(branches) if branches[k] == 0]
        counts = [sum(c > 0 for c in lines.values()), len(lines),
                  sum(c > 0 for c in branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append((percent(counts[0], counts[1]), percent(counts[2], counts[3]), path, counts))
    for rule in rules:
        if rule["kind"] == "function" and not rule["used"]:
            problems.append(f"excluded function {rule['name']} not found in any {rule['file']} with coverage")

    with open(os.path.join(folder, "uncovered"), "w") as handle:
        handle.write("".join(item + "\n" for item in missed))

    print(f"RTL coverage of {runs} top-level runs, lowest line figure first")
    print(f"{'file':36s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    for line_pct, branch_pct, path, (lh, lt, bh, bt) in sorted(rows):
        print(f"{path:36s} {lh:7d} of {lt:5d} {line_pct:6.1f} {bh:7d} of {bt:5d} {branch_pct:6.1f}")
    line_total, branch_total = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':36s} {totals[0]:7d} of {totals[1]:5d} {line_total:6.1f} "
          f"{totals[2]:7d} of {totals[3]:5d} {branch_total:6.1f}")
    print(f"lines and branch arms never reached: {os.path.join(folder, 'uncovered')}")
    print("excluded lines:")
    for reason, count in sorted(excluded.items()):
        print(f"  {count:6d}  {reason}")

    hits = read_cover_points(points)
    planned = planned_cover_points()
    known = read_known_misses(args.known, planned)
    print("cover points:")
    unhit, known_hit = [], []
    for name in planned:
        count = hits.get(name, 0)
        note = f"  known miss: {known[name]}" if name in known else ""
        print(f"  {name:32s} {count:8d}{note}")
        if count == 0:
            unhit.append(name)
        elif name in known:
            known_hit.append(name)

    # A listed miss is reported and does not fail the target; one that is
    # hit must leave the list so that the list stays true
    new_unhit = [name for name in unhit if name not in known]
    if new_unhit:
        problems.append(f"{len(new_unhit)} cover points never hit: {' '.join(new_unhit)}")
    if known_hit:
        problems.append(f"listed as known misses but hit: {' '.join(known_hit)}")
    if line_total < TARGET:
        problems.append(f"line coverage {line_total:.1f} % below {TARGET:.0f} %")
    if branch_total < TARGET:
        problems.append(f"branch coverage {branch_total:.1f} % below {TARGET:.0f} %")
    print(f"FIGURE coverage lines {line_total:.1f} %, branches {branch_total:.1f} %, "
          f"cover points {len(planned) - len(unhit)} of {len(planned)}, {len(unhit) - len(new_unhit)} unhit known")
    if problems:
        fail("; ".join(problems))
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
