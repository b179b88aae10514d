#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the mutant table
# =============================================================================
"""Draw lines with shuf, pick each line's fault from a fixed operator list.

Rows already in the table are kept; new rows are appended. The table is
written before any mutant is run.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys

OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("inc-dec", r"\+ 1\b", "- 1"),
    ("bitand-bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|idle|done|grant)\b")
SKIP = re.compile(r"^\s*(//|assert|cover|assume|`|import|localparam|parameter|typedef)|genvar|i_rst_n")
HEADER = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest"


def applicable(text):
    for name, pattern, repl in OPERATORS:
        if re.search(pattern, text):
            return name, pattern, repl
    return None


def shuf(lines, count, seed):
    # Deterministic byte stream for shuf, so that a draw can be repeated
    block = hashlib.sha256(seed.encode()).digest()
    source = bytearray()
    while len(source) < 65536:
        block = hashlib.sha256(block).digest()
        source += block
    with open("/tmp/fj_mutant_seed", "wb") as handle:
        handle.write(source)
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=/tmp/fj_mutant_seed"],
        input="\n".join(lines) + "\n", capture_output=True, text=True,
        check=True)
    return [line for line in result.stdout.splitlines() if line]


def was_drawn(root, key, taken):
    _, path, number = key.split(":")
    with open(os.path.join(root, path)) as handle:
        text = handle.read().splitlines()[int(number) - 1]
    return (path, text.strip()) in taken


def in_assertion_block(lines, index):
    depth = 0
    for text in lines[:index]:
        if re.match(r"\s*`ifdef\s+FJ_ASSERT", text):
            depth += 1
        elif re.match(r"\s*`endif", text) and depth:
            depth -= 1
    return depth > 0


def candidates(root, unit, files):
    control, data = [], []
    for path in files:
        with open(os.path.join(root, path)) as handle:
            lines = handle.read().splitlines()
        for number, text in enumerate(lines, 1):
            if SKIP.search(text) or not applicable(text):
                continue
            if in_assertion_block(lines, number - 1):
                continue
            key = f"{unit}:{path}:{number}"
            (control if CONTROL.search(text) else data).append(key)
    return control, data


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True,
                        help="file of lines: unit count test-command files")
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", default="fornjot")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t")
                    for line in handle if not line.startswith("id\t")]
    drawn = {(row[1], row[2], row[3]) for row in rows}

    with open(args.units) as handle:
        specs = [line.split() for line in handle
                 if line.strip() and not line.startswith("#")]

    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    for unit, count, test, *files in specs:
        # A unit keeps its share: rows whose line is gone are replaced by a
        # new draw from the lines not drawn before
        held = [row for row in rows if row[1] == unit]
        need = int(count) - len(held)
        if need <= 0:
            continue
        control, data = candidates(args.root, unit, files)
        taken = {(row[2], row[6]) for row in held}
        control = [key for key in control if not was_drawn(args.root, key, taken)]
        data = [key for key in data if not was_drawn(args.root, key, taken)]
        held_control = sum(1 for row in held if row[4] == "control")
        want_control = max(0, (int(count) + 1) // 2 - held_control)
        want_control = min(want_control, need)
        round_tag = "" if not held else f"-{len(held)}"
        picks = shuf(control, want_control, args.seed + unit + round_tag)
        picks += shuf(data, need - want_control,
                      args.seed + unit + "data" + round_tag)
        for key in picks:
            _, path, number = key.split(":")
            with open(os.path.join(args.root, path)) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            name, pattern, repl = applicable(text)
            new = re.sub(pattern, repl, text, count=1)
            kind = "control" if CONTROL.search(text) else "data"
            if (unit, path, number) in drawn:
                continue
            rows.append([f"M{next_id:02d}", unit, path, number, kind, name,
                         text.strip(), new.strip(),
                         test.replace("@", " ")])
            next_id += 1

    with open(args.table, "w") as handle:
        handle.write(HEADER + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} mutants in {args.table}")


if __name__ == "__main__":
    sys.exit(main())
