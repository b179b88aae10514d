#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the top-level tests
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

TB_FILES = [
    "dv/tb/fj_tb_pkg.sv",
    "dv/bfm/fj_axi_mem.sv",
    "dv/bfm/fj_axi_l2_master.sv",
    "dv/bfm/fj_apb_driver.sv",
    "dv/bfm/fj_hint_driver.sv",
    "dv/bfm/fj_err_driver.sv",
    "dv/tb/fj_ref_model.sv",
    "dv/tb/fj_dram_monitor.sv",
    "dv/tb/fj_tb_direct.sv",
    "dv/tb/tb_top.sv",
]


def rtl_files():
    with open(os.path.join(ROOT, "rtl", "fj_cpr.f")) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith(("#", "//"))]


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            known = None
            if "known_fail:" in line:
                line, known = line.split("known_fail:", 1)
                known = known.strip() or "known failure"
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected name, simulators and seed")
            tests.append({
                "name": fields[0],
                "sims": fields[1].split(","),
                "seed": int(fields[2]),
                "plusargs": fields[3:],
                "known": known,
            })
    return tests


def build(sim, build_dir, no_dut):
    out = os.path.join(build_dir, sim)
    os.makedirs(out, exist_ok=True)
    sources = TB_FILES if no_dut else rtl_files() + TB_FILES
    # Icarus 13 rejects the design's concurrent assertions, so only Verilator runs them
    defines = (["FJ_ASSERT"] if sim == "verilator" else []) + (["FJ_TB_NO_DUT"] if no_dut else [])
    if sim == "verilator":
        cmd = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--assert",
               "-Irtl/common", "-Idv/tests", "--top-module", "tb_top", "-Mdir", os.path.join(out, "obj"),
               "-o", "tb", "-j", "4",
               "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
        cmd += [f"+define+{d}" for d in defines] + sources
        binary = [os.path.join(out, "obj", "tb")]
    else:
        cmd = ["iverilog", "-g2012", "-Idv/tests", "-s", "tb_top", "-o", os.path.join(out, "tb.vvp")]
        cmd += [f"-D{d}" for d in defines] + sources
        binary = ["vvp", "-n", os.path.join(out, "tb.vvp")]
    start = time.time()
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(out, "build.log"), "w") as log:
        log.write(" ".join(cmd) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        print(f"BUILD {sim} FAILED ({time.time() - start:.0f} s), see {out}/build.log")
        print("\n".join((result.stdout + result.stderr).splitlines()[-20:]))
        return None
    print(f"BUILD {sim} ok ({time.time() - start:.0f} s)")
    return binary


def run_one(test, sim, binary, build_dir, timeout):
    args = binary + [f"+TEST={test['name']}", f"+SEED={test['seed']}"] + test["plusargs"]
    if sim == "verilator":
        args.append(f"+verilator+seed+{test['seed']}")
    else:
        args = [a for a in args if not a.startswith("+verilator+")]
    tag = f"{test['name']}.{sim}.{test['seed']}"
    log_path = os.path.join(build_dir, "logs", tag + ".log")
    start = time.time()
    try:
        result = subprocess.run(args, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        crashed = result.returncode
    except subprocess.TimeoutExpired as exc:
        output = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        output += f"\nrunner: timeout after {timeout} s\n"
        crashed = "timeout"
    with open(log_path, "w") as log:
        log.write(" ".join(args) + "\n" + output)
    verdict, reason = "FAIL", "no final line"
    for line in output.splitlines():
        match = re.match(r"TEST (\S+) (PASS|FAIL)(?:: (.*))?", line)
        if match and match.group(1) == test["name"]:
            verdict, reason = match.group(2), match.group(3) or ""
    if crashed == "timeout":
        verdict, reason = "FAIL", f"timeout after {timeout} s"
    elif verdict == "PASS" and crashed != 0:
        verdict, reason = "FAIL", f"exit code {crashed}"
    figures = [line for line in output.splitlines() if line.startswith("FIGURE")]
    return tag, verdict, reason, time.time() - start, figures


def main():
    parser = argparse.ArgumentParser(description="Build and run the top-level tests.")
    parser.add_argument("--sim", choices=["verilator", "icarus", "both"], default="both")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "dv"))
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--no-dut", action="store_true", help="wire the L2 master straight to DRAM")
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build)
    os.makedirs(os.path.join(build_dir, "logs"), exist_ok=True)
    sims = ["verilator", "icarus"] if args.sim == "both" else [args.sim]
    tests = [t for t in parse_list(args.list) if re.search(args.filter, t["name"])]

    jobs = []
    build_failed = False
    for sim in sims:
        chosen = [t for t in tests if sim in t["sims"]]
        if not chosen:
            continue
        binary = build(sim, build_dir, args.no_dut)
        build_failed = build_failed or binary is None
        for test in chosen:
            jobs.append((test, sim, binary))

    passed = failed = known = 0
    figures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        futures = {}
        for test, sim, binary in jobs:
            if binary is None:
                futures[pool.submit(lambda t=test, s=sim: (f"{t['name']}.{s}.{t['seed']}", "FAIL", "build failed", 0.0,
                                                         []))] = test
            else:
                futures[pool.submit(run_one, test, sim, binary, build_dir, args.timeout)] = test
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            tag, verdict, reason, seconds, figs = future.result()
            figures += [f"{tag}: {f}" for f in figs]
            if test["known"]:
                known += 1
                if verdict == "PASS":
                    print(f"known-fail PASSED {tag:40s} {seconds:6.1f} s  (remove the marker: {test['known']})")
                else:
                    print(f"known-fail        {tag:40s} {seconds:6.1f} s  {reason}")
            elif verdict == "PASS":
                passed += 1
                print(f"PASS              {tag:40s} {seconds:6.1f} s")
            else:
                failed += 1
                print(f"FAIL              {tag:40s} {seconds:6.1f} s  {reason}")
    for line in sorted(figures):
        print(line)
    print(f"{known} known-fail")
    print(f"{passed} passed, {failed} failed")
    # A failed build fails the run even when every test on it is a known failure
    return 1 if failed or build_failed or (passed + known) == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
