#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the top-level and unit tests
# =============================================================================

import argparse
import heapq
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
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
    "dv/tb/fj_hold_check.sv",
    "dv/tb/fj_tb_direct.sv",
    "dv/tb/tb_top.sv",
]

# Design builds: name, top-level parameters
VARIANTS = {
    "full": {},
    "noconsol": {"CONSOLIDATOR_EN": 0},
    "undo": {"REDO_EN": 0},
}

# Jobs start in order of the processor time from their start to the end of
# the last job that waits for them, the longest first: a build counts with
# its longest run, so that it starts ahead of shorter jobs and its runs are
# not left to the end. The figures are processor seconds in make test with an
# empty compiler cache (builds instrumented for coverage) and only decide the
# order.
BUILD_COST = {
    ("verilator", "full"): 720, ("verilator", "noconsol"): 210, ("verilator", "undo"): 95,
    ("icarus", "full"): 2, ("icarus", "noconsol"): 2, ("icarus", "undo"): 1,
}
UNIT_COST = {
    "trie_icarus_on":  1280, "trie_icarus_off": 605, "copier":   380, "consol":  305,
    "restore":          285, "apply":           205, "recov":    185, "undo_wr": 175,
    "commit":           175, "regs":            150, "trie":      90, "common":   55,
    "freelist":          55, "icpt":             35, "filter":    30, "mem_port": 20,
    "regmap":            15, "sched":             5,
}
ICARUS_CYCLES_PER_SECOND = 3000
VERILATOR_CYCLES_PER_SECOND = 100000
DEFAULT_WATCHDOG = 400000

# C++ optimization of the files that evaluate the model every cycle, per
# Verilator build. The full and no-consolidator builds carry the long redo,
# restore and random tests, which run about three times as fast as at -O0.
# -O1 compiles the model in a third of the time that -O2 takes, and the runs
# are within a tenth of their -O2 time. The undo-only build runs a few short
# tests.
MODEL_OPT = {"full": "-O1", "noconsol": "-O1", "undo": "-O0"}

# Coverage of the top-level Verilator builds: line and branch counts of the
# RTL, the cover points of the testbench, and one data file per run
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "+define+FJ_COVERAGE", "dv/coverage/fj_cov.vlt",
                  f"{ROOT}/dv/coverage/fj_cov_exit.cpp"]
COVERAGE_TB = ["dv/tb/fj_tb_cover.sv"]


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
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
            expect = None
            if "known_fail:" in line:
                line, known = line.split("known_fail:", 1)
                known = known.strip() or "known failure"
                match = re.search(r"\sexpect=(\S+)", line)
                if not match:
                    sys.exit(f"{path}:{number}: a known_fail line needs expect=REGEX for its failing checks")
                expect = re.compile(match.group(1))
                line = line[:match.start()] + line[match.end():]
            fields = line.split()
            if fields[0] == "unit":
                if len(fields) < 3:
                    sys.exit(f"{path}:{number}: expected unit, name and command")
                tests.append({"kind": "unit", "name": fields[1], "command": " ".join(fields[2:]), "known": known,
                              "expect": expect})
                continue
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected name, simulators and seed")
            variant = "full"
            plusargs = []
            for field in fields[3:]:
                if field.startswith("build="):
                    variant = field.split("=", 1)[1]
                    if variant not in VARIANTS:
                        sys.exit(f"{path}:{number}: unknown build {variant}")
                else:
                    plusargs.append(field)
            tests.append({
                "kind": "top",
                "name": fields[0],
                "sims": fields[1].split(","),
                "seed": int(fields[2]),
                "variant": variant,
                "plusargs": plusargs,
                "known": known,
                "expect": expect,
            })
    return tests


def watchdog_of(test):
    for plusarg in test.get("plusargs", []):
        if plusarg.startswith("+WATCHDOG="):
            return int(plusarg.split("=", 1)[1])
    return DEFAULT_WATCHDOG


def tag_of(test, sim=None):
    if test["kind"] == "unit":
        return f"unit.{test['name']}"
    suffix = "" if test["variant"] == "full" else f"-{test['variant']}"
    return f"{test['name']}.{sim}{suffix}.{test['seed']}"


# -----------------------------------------------------------------------------
# Processes
# -----------------------------------------------------------------------------
def run_process(args, timeout, shell=False, env=None, cpu_limit=None):
    """Run a command in its own process group and measure it.

    Returns the exit status (None on a time-out), the output and the processor
    seconds of the command and every process it waited for. With cpu_limit the
    command is stopped after that many processor seconds, and the wall limit
    is only a backstop.
    """
    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 5))

    proc = subprocess.Popen(args, shell=shell, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, start_new_session=True,
                            preexec_fn=limit if cpu_limit else None)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    output = proc.stdout.read().decode(errors="replace")
    _, status, usage = os.wait4(proc.pid, 0)
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if cpu_limit and proc.returncode in (-signal.SIGXCPU, -signal.SIGKILL) and cpu >= cpu_limit - 1:
        expired.set()
    return (None if expired.is_set() else proc.returncode), output, cpu


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
def use_ccache(build_dir):
    """Put ccache in front of the C++ compiler when it is installed.

    The mutant builds and the test builds of a unit share most of their
    generated C++, so a cache kept for the whole run saves most recompiles.
    """
    masquerade = "/usr/lib/ccache"
    if not os.path.isfile(os.path.join(masquerade, "c++")):
        print("ccache not installed, compiling without a cache", flush=True)
        return
    if not os.environ.get("PATH", "").startswith(masquerade + os.pathsep):
        os.environ["PATH"] = masquerade + os.pathsep + os.environ.get("PATH", "")
    os.environ.setdefault("CCACHE_DIR", os.path.join(build_dir, "ccache"))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")


def sequences_as_cold(obj):
    """Move every generated file that holds a coroutine to the slow class list.

    Those files carry the test sequences, about three quarters of the C++ of
    the model and little of its run time, so they are compiled with OPT_SLOW
    and its own precompiled header.
    """
    path = os.path.join(obj, "Vtb_top_classes.mk")
    with open(path) as handle:
        text = handle.read()
    fast = re.search(r"VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)", text)
    moved, kept = [], []
    for name in re.findall(r"  (\S+) \\\n", fast.group(1)):
        with open(os.path.join(obj, name + ".cpp"), errors="replace") as source:
            coroutine = any(line.startswith("VlCoroutine ") and line.rstrip().endswith("{") for line in source)
        (moved if coroutine else kept).append(name)
    text = text.replace(fast.group(0), "VM_CLASSES_FAST += \\\n" + "".join(f"  {n} \\\n" for n in kept))
    text = text.replace("VM_CLASSES_SLOW += \\\n", "VM_CLASSES_SLOW += \\\n" + "".join(f"  {n} \\\n" for n in moved), 1)
    with open(path, "w") as handle:
        handle.write(text)


# A dispatch block starts one test by name; the bodies it calls are left alone
DISPATCH = re.compile(r'^initial begin(?: : \w+)?\n'
                      r'  wait \(tests_go\);\n'
                      r'  if \(test_name == "(\w+)"\) begin\n'
                      r'(?:    .*\n)*?'
                      r'  end\n'
                      r'end\n', re.MULTILINE)
TEST_NAME = re.compile(r'^(?:initial )?\s*test_names\.push_back\("(\w+)"\);\n', re.MULTILINE)


def test_subset(names, folder):
    """Copy the test files with the dispatch blocks of the named tests only.

    Every test body inlines the library tasks it calls, so the test sequences
    are most of the C++ of the model. A build that runs a few tests compiles
    only those. Returns the include folder, or the full one when a named test
    has no dispatch block of the expected form.
    """
    source = os.path.join(ROOT, "dv", "tests")
    texts, found = {}, set()
    for entry in sorted(os.listdir(source)):
        with open(os.path.join(source, entry)) as handle:
            text = handle.read()

        def keep(match):
            found.add(match.group(1))
            return match.group(0) if match.group(1) in names else ""
        text = DISPATCH.sub(keep, text)
        texts[entry] = TEST_NAME.sub(lambda match: match.group(0) if match.group(1) in names else "", text)
    if not names <= found:
        print(f"no dispatch block for {' '.join(sorted(names - found))}, building every test", flush=True)
        return "dv/tests"
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for entry, text in texts.items():
        with open(os.path.join(folder, entry), "w") as handle:
            handle.write(text)
    return folder


def build(sim, variant, build_dir, no_dut, jobs, names, coverage=False):
    out = os.path.join(build_dir, sim if variant == "full" else f"{sim}-{variant}")
    os.makedirs(out, exist_ok=True)
    sources = TB_FILES if no_dut else rtl_files() + TB_FILES
    coverage = coverage and sim == "verilator" and not no_dut
    params = VARIANTS[variant]
    # Icarus 13 rejects the design's concurrent assertions, so only Verilator runs them
    defines = (["FJ_ASSERT"] if sim == "verilator" else []) + (["FJ_TB_NO_DUT"] if no_dut else [])
    if sim == "verilator":
        # The variable-lifetime passes are skipped because they double the
        # verilation time of this model and do not change what it simulates.
        # An optimized build leaves its files ungrouped, so that the test
        # sequences can stay at -O0 and the compiler cache serves the files a
        # mutant leaves alone. Grouped files compile faster at -O0.
        obj = os.path.join(out, "obj")
        tests = test_subset(set(names), os.path.join(out, "tests"))
        # FJ_MODEL_OPT overrides the level for a quicker debugging build
        level = os.environ.get("FJ_MODEL_OPT", MODEL_OPT[variant])
        split = level != "-O0"
        cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--assert", "-fno-life", "-fno-life-post", "-Irtl/common", f"-I{tests}", "--top-module", "tb_top",
               "-Mdir", obj, "-o", "tb", "-j", str(jobs), "--output-split", "20000"]
        cmd += ["--output-groups", "0"] if split else []
        cmd += [f"-G{name}={value}" for name, value in params.items()]
        cmd += [f"+define+{d}" for d in defines] + sources
        cmd += COVERAGE_FLAGS + COVERAGE_TB if coverage else []
        # The unit scripts' single level does not apply to the top-level model
        make_env = {name: value for name, value in os.environ.items() if name != "FJ_COMPILE_OPT"}
        make = ["make", "-C", obj, "-f", "Vtb_top.mk", "-j", str(jobs), f"OPT_FAST={level}", "OPT_SLOW=-O0",
                f"OPT_GLOBAL={level}", "tb"]
        steps = [(cmd, None, None), (make, make_env, obj if split else None)]
        binary = [os.path.join(obj, "tb")]
    else:
        cmd = ["iverilog", "-g2012", "-Idv/tests", "-s", "tb_top", "-o", os.path.join(out, "tb.vvp")]
        cmd += [f"-Ptb_top.{name}={value}" for name, value in params.items()]
        cmd += [f"-D{d}" for d in defines] + sources
        steps = [(cmd, None, None)]
        binary = ["vvp", "-n", os.path.join(out, "tb.vvp")]
    start = time.time()
    log_text, cpu, status = "", 0.0, 0
    for cmd, env, cold in steps:
        if cold:
            sequences_as_cold(cold)
        status, output, seconds = run_process(cmd, None, env=env)
        log_text += " ".join(cmd) + "\n" + output
        cpu += seconds
        if status != 0:
            break
    seconds = time.time() - start
    with open(os.path.join(out, "build.log"), "w") as log:
        log.write(log_text)
    if status != 0:
        print(f"BUILD {sim}-{variant} FAILED ({seconds:.0f} s), see {out}/build.log", flush=True)
        print("\n".join(log_text.splitlines()[-20:]), flush=True)
        return None, seconds, cpu
    print(f"BUILD {sim}-{variant} ok ({seconds:.0f} s, processor {cpu:.0f} s)", flush=True)
    return binary, seconds, cpu


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def coverage_file(build_dir, tag):
    return os.path.join(build_dir, "coverage", tag + ".dat")


# Lines of a log that report a failing check, and the summary lines that
# only repeat one (the final verdict, a part's summary, the exit of the test)
FAIL_LINE = re.compile(r"ERROR|Assertion failed|%Error|watchdog|timeout|too many errors")
SUMMARY_LINE = re.compile(r"^TEST \S+ FAIL|^FAIL: .*\(see \S+\)$|^FAIL tb_\w+: \d+ errors$|"
                          r"Assertion failed in (TOP\.)?tb_top\.finish_test|%Error: \S+: Verilog \$stop$")


def unknown_failure(test, output):
    """First failing check of a known-fail run that its expect= pattern does
    not name, read from the output and from the part logs it points to."""
    lines = output.splitlines()
    for log in re.findall(r"\(see (\S+\.log)\)", output):
        try:
            with open(log, errors="replace") as handle:
                lines += handle.read().splitlines()
        except OSError:
            return f"part log {log} not readable"
    checks = [line.strip() for line in lines if FAIL_LINE.search(line) and not SUMMARY_LINE.search(line.strip())]
    if not checks:
        return "no failing check found in the output"
    for line in checks:
        if not test["expect"].search(line):
            return line[:160]
    return None


def run_top(test, sim, binary, build_dir, timeout, coverage=False):
    args = binary + [f"+TEST={test['name']}", f"+SEED={test['seed']}"] + test["plusargs"]
    if sim == "verilator":
        args.append(f"+verilator+seed+{test['seed']}")
    else:
        args = [a for a in args if not a.startswith("+verilator+")]
    if coverage and sim == "verilator":
        args.append(f"+verilator+coverage+file+{coverage_file(build_dir, tag_of(test, sim))}")
    tag = tag_of(test, sim)
    log_path = os.path.join(build_dir, "logs", tag + ".log")
    start = time.time()
    # The limit counts processor time, so that a run on a loaded machine is
    # not cut short; four times the limit in wall time stops a stalled run
    status, output, cpu = run_process(args, 4 * timeout, cpu_limit=timeout)
    crashed = status
    if status is None:
        output += f"\nrunner: stopped at the limit of {timeout} s ({cpu:.0f} s of processor time)\n"
        crashed = "timeout"
    with open(log_path, "w") as log:
        log.write(" ".join(args) + "\n" + output)
    verdict, reason = "FAIL", "no final line"
    for line in output.splitlines():
        match = re.match(r"TEST (\S+) (PASS|FAIL)(?:: (.*))?", line)
        if match and match.group(1) == test["name"]:
            verdict, reason = match.group(2), match.group(3) or ""
    if crashed == "timeout":
        verdict, reason = "FAIL", f"timeout at the limit of {timeout} s"
    elif verdict == "PASS" and crashed != 0:
        verdict, reason = "FAIL", f"exit code {crashed}"
    if verdict == "FAIL" and test["known"]:
        unknown = "stopped at the time limit" if crashed == "timeout" else unknown_failure(test, output)
        if unknown:
            verdict, reason = "NEW", f"not the known failure: {unknown}"
    figures = [line for line in output.splitlines() if line.startswith("FIGURE")]
    return tag, verdict, reason, time.time() - start, figures, cpu


def run_unit(test, build_dir, timeout):
    tag = tag_of(test)
    unit_dir = os.path.join(build_dir, "unit", test["name"])
    os.makedirs(unit_dir, exist_ok=True)
    command = test["command"].replace("BUILD", unit_dir)
    log_path = os.path.join(build_dir, "logs", tag + ".log")
    start = time.time()
    status, output, cpu = run_process(command, timeout, shell=True)
    if status is None:
        verdict, reason = "FAIL", f"timeout after {timeout} s"
    else:
        verdict = "PASS" if status == 0 else "FAIL"
        reason = "" if status == 0 else f"exit code {status}"
    with open(log_path, "w") as log:
        log.write(command + "\n" + output)
    if verdict == "FAIL":
        tail = [line for line in output.splitlines() if line.strip()][-1:]
        if tail:
            reason += f" ({tail[0][:100]})"
        if test["known"]:
            unknown = "stopped at the time limit" if status is None else unknown_failure(test, output)
            if unknown:
                verdict, reason = "NEW", f"not the known failure: {unknown}"
    return tag, verdict, reason, time.time() - start, [], cpu


def write_manifest(build_dir, tests, sims):
    """Name the data file that every instrumented run must leave.

    The caller removes old data files first, so that make coverage never
    merges a run that was not part of this one.
    """
    folder = os.path.join(build_dir, "coverage")
    os.makedirs(folder)
    tags = [tag_of(t, "verilator") for t in tests if t["kind"] == "top" and "verilator" in sims
            and "verilator" in t["sims"]]
    with open(os.path.join(folder, "manifest"), "w") as handle:
        handle.write("".join(tag + ".dat\n" for tag in tags))


# -----------------------------------------------------------------------------
# Scheduler
# -----------------------------------------------------------------------------
class Pool:
    """Worker threads that take the costliest ready job first."""

    def __init__(self, workers):
        self.heap = []
        self.order = 0
        self.active = 0
        self.lock = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]

    def add(self, cost, job):
        with self.lock:
            heapq.heappush(self.heap, (-cost, self.order, job))
            self.order += 1
            self.lock.notify()

    def work(self):
        while True:
            with self.lock:
                while not self.heap and self.active > 0:
                    self.lock.wait()
                if not self.heap:
                    self.lock.notify_all()
                    return
                job = heapq.heappop(self.heap)[-1]
                self.active += 1
            try:
                job()
            finally:
                with self.lock:
                    self.active -= 1
                    self.lock.notify_all()

    def run(self):
        for thread in self.threads:
            thread.start()
        for thread in self.threads:
            thread.join()


def main():
    parser = argparse.ArgumentParser(description="Build and run the top-level and unit tests.")
    parser.add_argument("--sim", choices=["verilator", "icarus", "both"], default="both")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "dv"))
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--timeout", type=int, default=600, help="seconds per top-level test")
    parser.add_argument("--unit-timeout", type=int, default=3600,
                        help="seconds per unit script, which builds and runs both simulators")
    parser.add_argument("--no-unit", action="store_true", help="skip the unit-test lines")
    parser.add_argument("--no-dut", action="store_true", help="wire the L2 master straight to DRAM")
    parser.add_argument("--coverage", action="store_true",
                        help="instrument the top-level Verilator builds for make coverage")
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build)
    os.makedirs(os.path.join(build_dir, "logs"), exist_ok=True)
    # Every Verilator build, the unit scripts' too, compiles unoptimized and
    # takes the runtime library from one cache
    os.environ.setdefault("OBJCACHE", f"{sys.executable} {ROOT}/dv/model_compile.py")
    os.environ.setdefault("FJ_COMPILE_OPT", "-O0")
    os.environ.setdefault("FJ_COMPILE_CACHE", os.path.join(build_dir, "runtime"))
    use_ccache(build_dir)
    sims = ["verilator", "icarus"] if args.sim == "both" else [args.sim]
    tests = [t for t in parse_list(args.list) if re.search(args.filter, t["name"])]
    if args.no_unit or args.no_dut:
        tests = [t for t in tests if t["kind"] == "top"]

    coverage = args.coverage and not args.no_dut
    shutil.rmtree(os.path.join(build_dir, "coverage"), ignore_errors=True)
    if coverage:
        write_manifest(build_dir, tests, sims)

    results = []
    timings = []
    build_failed = []
    lock = threading.Lock()
    pool = Pool(max(1, args.j))
    wall = time.time()

    def record(test, outcome):
        with lock:
            results.append((test, outcome))
            tag, verdict, reason, seconds, _, _ = outcome
            if test["known"] and verdict == "NEW":
                state, note = "FAIL", reason
            elif test["known"]:
                state = "known-fail PASSED" if verdict == "PASS" else "known-fail"
                note = f"(remove the marker: {test['known']})" if verdict == "PASS" else reason
            else:
                state, note = verdict, reason
            print(f"{state:17s} {tag:44s} {seconds:6.1f} s (processor {outcome[5]:5.1f} s)  {note}".rstrip(), flush=True)

    # Top-level tests wait for their build
    groups = {}
    for test in tests:
        if test["kind"] != "top":
            continue
        for sim in sims:
            if sim in test["sims"]:
                groups.setdefault((sim, test["variant"]), []).append(test)

    def run_cost(test, sim):
        rate = ICARUS_CYCLES_PER_SECOND if sim == "icarus" else VERILATOR_CYCLES_PER_SECOND
        return min(args.timeout, watchdog_of(test) / rate)

    def build_job(sim, variant, chosen):
        def job():
            binary, seconds, cpu = build(sim, variant, build_dir, args.no_dut, max(1, args.j),
                                         [test["name"] for test in chosen], coverage)
            with lock:
                timings.append((f"build {sim}-{variant}", seconds, cpu))
                if binary is None:
                    build_failed.append(f"{sim}-{variant}")
            for test in chosen:
                if binary is None:
                    record(test, (tag_of(test, sim), "FAIL", "build failed", 0.0, [], 0.0))
                else:
                    pool.add(run_cost(test, sim),
                             lambda t=test: record(t, run_top(t, sim, binary, build_dir, args.timeout, coverage)))
        return job

    for (sim, variant), chosen in groups.items():
        longest = max(run_cost(test, sim) for test in chosen)
        pool.add(BUILD_COST.get((sim, variant), 300) + longest, build_job(sim, variant, chosen))
    for test in tests:
        if test["kind"] == "unit":
            pool.add(UNIT_COST.get(test["name"], 60),
                     lambda t=test: record(t, run_unit(t, build_dir, args.unit_timeout)))
    pool.run()

    # Summary
    passed = failed = known = known_passed = 0
    figures = []
    spent = {"top-level runs": [0.0, 0.0], "unit scripts": [0.0, 0.0]}
    for test, (tag, verdict, reason, seconds, figs, cpu) in results:
        figures += [f"{tag}: {f}" for f in figs]
        kind = spent["unit scripts" if test["kind"] == "unit" else "top-level runs"]
        kind[0] += seconds
        kind[1] += cpu
        if test["known"] and verdict != "NEW":
            known += 1
            known_passed += verdict == "PASS"
        elif verdict == "PASS":
            passed += 1
        else:
            failed += 1
    for line in sorted(figures):
        print(line)
    for name, seconds, cpu in timings:
        print(f"{name:30s} {seconds:6.0f} s, processor {cpu:6.0f} s")
    # The costliest jobs, the first place to look when the run grows
    jobs = [(cpu, seconds, name) for name, seconds, cpu in timings]
    jobs += [(outcome[5], outcome[3], outcome[0]) for _, outcome in results]
    print("costliest jobs by processor time:")
    for cpu, seconds, name in sorted(jobs, reverse=True)[:20]:
        print(f"  {name:44s} {seconds:6.0f} s, processor {cpu:6.0f} s")
    for name, (seconds, cpu) in spent.items():
        print(f"{name:30s} {seconds:6.0f} s, processor {cpu:6.0f} s")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"wall time {time.time() - wall:.0f} s, processor time {usage.ru_utime + usage.ru_stime:.0f} s")
    print(f"{known} known-fail ({known_passed} of them passed)")
    print(f"{passed} passed, {failed} failed")
    # A failed build fails the run even when every test on it is a known failure
    return 1 if failed or build_failed or (passed + known) == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
