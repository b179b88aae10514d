#!/usr/bin/env python3
# =============================================================================
# selftest.py : failure cases of the coverage report
# =============================================================================

import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
REPORT = os.path.join(ROOT, "dv", "coverage", "report.py")
COVER_FILE = "dv/tb/fj_tb_cover.sv"
RTL_FILE = "rtl/common/fj_skid.sv"
LINES = 20
# Inside the FJ_ASSERT block of RTL_FILE
ASSERT_LINES = range(53, 61)
# Inside the body of pair_table
CONSTANT_FILE = "rtl/core/fj_regs_check.sv"
CONSTANT_LINE = 47
RULES = """block ifdef FJ_ASSERT assertion-only code
function fj_regs_check.sv pair_table constant function
"""


# -----------------------------------------------------------------------------
# Synthetic data
# -----------------------------------------------------------------------------
def point(path, line, page, name, count, column=1):
    fields = [("f", path), ("l", str(line)), ("n", str(column)), ("t", page.split("/")[0][2:]),
              ("page", page), ("o", name), ("h", f"tb_top.u.{name}")]
    text = "".join(f"\x01{key}\x02{value}" for key, value in fields)
    return f"C '{text}' {count}\n"


def data_file(line_hits=LINES, branch_hits=LINES, cover_skip=None, asserts=False, constant_hits=0):
    """One run over RTL_FILE: line points on lines 1 to LINES, an if and an
    else on each of the next LINES lines, optionally unhit points inside the
    file's FJ_ASSERT block, and a point in the body of a constant function."""
    text = "# SystemC::Coverage-3\n"
    text += point(CONSTANT_FILE, CONSTANT_LINE, "v_line/fj_regs_check", "block", constant_hits)
    for line in range(1, LINES + 1):
        text += point(RTL_FILE, line, "v_line/fj_skid", "block", int(line <= line_hits))
        text += point(RTL_FILE, LINES + line, "v_branch/fj_skid", "if", int(line <= branch_hits), 2)
        text += point(RTL_FILE, LINES + line, "v_branch/fj_skid", "else", 1, 3)
    for line in ASSERT_LINES if asserts else []:
        text += point(RTL_FILE, line, "v_line/fj_skid", "block", 0)
        text += point(RTL_FILE, line, "v_branch/fj_skid", "if", 0, 2)
    with open(os.path.join(ROOT, COVER_FILE)) as handle:
        names = re.findall(r"^\s*(cp_\w+)\s*:", handle.read(), re.MULTILINE)
    for number, name in enumerate(names):
        text += point(COVER_FILE, 100 + number, "v_user/fj_tb_cover", name, int(name != cover_skip))
    return text, names


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def run(case, files, manifest=None, exclusions=RULES, known=""):
    """Write the data files of one case and return the report's status."""
    folder = tempfile.mkdtemp(prefix="fj_cov_")
    data = os.path.join(folder, "coverage")
    os.makedirs(data)
    for name, text in files.items():
        with open(os.path.join(data, name), "w") as handle:
            handle.write(text)
    if manifest is not False:
        with open(os.path.join(data, "manifest"), "w") as handle:
            handle.write("".join(f"{name}\n" for name in (files if manifest is None else manifest)))
    command = [sys.executable, REPORT, "--build", folder, "--known", os.path.join(folder, "known_misses")]
    with open(command[-1], "w") as handle:
        handle.write(known)
    if exclusions:
        command += ["--exclusions", os.path.join(folder, "exclusions")]
        with open(command[-1], "w") as handle:
            handle.write(exclusions)
    result = subprocess.run(command,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    shutil.rmtree(folder)
    last = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
    return result.returncode, last


def main():
    good, names = data_file()
    low_lines, _ = data_file(line_hits=LINES - 5)
    edge_lines, _ = data_file(line_hits=LINES - 4)
    low_branches, _ = data_file(branch_hits=LINES - 5)
    missed, _ = data_file(cover_skip=names[-1])
    asserts, _ = data_file(asserts=True)
    cut = good.index("\n", len(good) // 2) - 5
    constant_ran, _ = data_file(constant_hits=1)
    no_reason = "block ifdef FJ_ASSERT\n"
    no_function = RULES + "function fj_regs_check.sv range_table constant function\n"
    cases = [
        ("every figure met", 0, {"a.dat": good}, None),
        ("unhit assertion lines", 0, {"a.dat": asserts}, None),
        ("line figure 90 %", 0, {"a.dat": edge_lines}, None),
        ("line figure 87.5 %", 1, {"a.dat": low_lines}, None),
        ("branch figure 87.5 %", 1, {"a.dat": low_branches}, None),
        ("one cover point never hit", 1, {"a.dat": missed}, None),
        ("a data file missing", 1, {"a.dat": good}, ["a.dat", "b.dat"]),
        ("no manifest", 1, {"a.dat": good}, False),
        ("empty manifest", 1, {"a.dat": good}, []),
        ("an empty data file", 1, {"a.dat": good, "b.dat": ""}, None),
        ("a truncated data file", 1, {"a.dat": good, "b.dat": good[:cut]}, None),
        ("a foreign data file", 1, {"a.dat": good, "b.dat": "cycles 100\n"}, None),
        ("no point of rtl/", 1, {"a.dat": good, "b.dat": "# SystemC::Coverage-3\n"}, None),
    ]
    wrong = 0
    cases = [case + (RULES,) for case in cases]
    cases += [
        ("unhit assertion lines kept", 1, {"a.dat": asserts}, None, "# no rule\n"),
        ("an exclusion without reason", 1, {"a.dat": good}, None, no_reason),
        ("an excluded function ran", 1, {"a.dat": constant_ran}, None, RULES),
        ("an excluded function absent", 1, {"a.dat": good}, None, no_function),
    ]
    cases = [case + ("",) for case in cases]
    cases += [
        ("a listed cover point unhit", 0, {"a.dat": missed}, None, RULES, f"{names[-1]} no test\n"),
        ("a listed cover point hit", 1, {"a.dat": good}, None, RULES, f"{names[-1]} no test\n"),
        ("a listed point without reason", 1, {"a.dat": missed}, None, RULES, f"{names[-1]}\n"),
        ("a listed point not planned", 1, {"a.dat": missed}, None, RULES, f"cp_none no test\n{names[-1]} x\n"),
    ]
    for case, expected, files, manifest, exclusions, known in cases:
        status, last = run(case, files, manifest, exclusions, known)
        ok = (status == 0) == (expected == 0)
        wrong += not ok
        print(f"{'ok' if ok else 'WRONG':5s} {case:28s} status {status}  {last}")
    if wrong:
        print(f"coverage selftest: {wrong} of {len(cases)} cases wrong")
        return 1
    print(f"coverage selftest: {len(cases)} cases as expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
