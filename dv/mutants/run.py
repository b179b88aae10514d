#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""A mutant is killed only when its test builds, runs and reports a failure
that the unmutated tree does not report.

A build error, a time-out or a missing line is reported, never counted as a
kill. Deliberate test bugs live only in temporary copies of the tree.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Processor seconds of the costliest row of each unit in a clean-clone run of
# make mutants at -j 2 (most rows stop at their first failing check), used
# only to start the longest rows first
UNIT_COST = {
    "restore": 120,
    "top": 80,
    "undo_wr": 80,
    "commit": 60,
    "walk": 45,
    "trie": 45,
    "icpt": 40,
    "copier": 30,
    "common": 30,
    "apply": 25,
    "regs": 25,
    "filter": 20,
    "recov": 20,
    "mem_port": 10,
    "freelist": 5,
    "sched": 5,
}


def load(table):
    with open(table) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        return [dict(zip(header, line.rstrip("\n").split("\t")))
                for line in handle if line.strip()]


def load_notes(path):
    notes = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    mutant, reason = line.rstrip("\n").split("\t", 1)
                    notes[mutant] = reason
    return notes


def use_ccache(build):
    """Put ccache in front of the C++ compiler when it is installed.

    A mutant changes one module, so most of the C++ that Verilator writes for
    its unit is the same as for the other rows and the test run.
    """
    masquerade = "/usr/lib/ccache"
    if not os.path.isfile(os.path.join(masquerade, "c++")):
        print("ccache not installed, compiling without a cache", flush=True)
        return
    if not os.environ.get("PATH", "").startswith(masquerade + os.pathsep):
        os.environ["PATH"] = masquerade + os.pathsep + os.environ.get("PATH", "")
    os.environ.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")


def cost(row):
    if "run_tests.py" in row["test"]:
        return UNIT_COST["top"]
    return UNIT_COST.get(row["unit"], 60)


# -----------------------------------------------------------------------------
# Baseline
# -----------------------------------------------------------------------------
FAIL_LINE = re.compile(r"FAIL|ERROR|Assertion failed|watchdog")


def failure_names(output, work):
    """Failing checks of one run, without cycles, values and paths."""
    names = set()
    for line in output.splitlines():
        if not FAIL_LINE.search(line):
            continue
        line = line.replace(work, "")
        line = re.sub(r"\(see [^)]*\)", "", line)
        line = re.sub(r"\b(0x)?[0-9a-fA-F_]*[0-9][0-9a-fA-F_]*\b", "#", line)
        names.add(" ".join(line.split()))
    return names


def logged_check(output, work):
    """First failing check of a failing script, from the log it names.

    Several unit scripts print only that a run failed and name its log, which
    is removed with the copy, so the log is read here. A script that prints
    only "<simulator>: FAIL" names no log, and every log of its build is read,
    newest first.
    """
    first = next((line for line in output.splitlines() if FAIL_LINE.search(line)), "")
    logs = re.findall(r"see (\S+?\.log)", first)
    if not logs and not re.fullmatch(r"\s*\w+: FAIL\s*", first):
        names = failure_names(first, work)
        return names.pop() if names else None
    if not logs:
        found = []
        for folder, _, files in os.walk(os.path.join(work, "build")):
            found += [os.path.join(folder, name) for name in files
                      if name.endswith(".log")]
        logs = sorted(found, key=os.path.getmtime, reverse=True)
    for path in logs:
        try:
            with open(path, errors="replace") as handle:
                for line in handle:
                    names = failure_names(line, work)
                    if names:
                        return names.pop()
        except OSError:
            continue
    return None


def known_failing(tests_list):
    """Unit scripts and top-level tests with a known_fail line in the list."""
    known = set()
    with open(tests_list) as handle:
        for line in handle:
            if line.startswith("#") or "known_fail:" not in line:
                continue
            fields = line.split()
            script = re.search(r"dv/unit/\w+/run\.sh", line)
            known.add(script.group(0) if script else fields[0])
    return known


def needs_baseline(row, known):
    """A test that fails on the unmutated tree is compared with a baseline.

    Every other unit script and top-level test passes on the unmutated tree
    in make test, so any failure of its mutant is new.
    """
    script = re.search(r"dv/unit/\w+/run\.sh", row["test"])
    if script:
        return script.group(0) in known
    name = re.search(r"--filter '\^?(\w+)\$?'", row["test"])
    return bool(name) and name.group(1) in known


class Baseline:
    """One run of a test command on the unmodified tree."""

    def __init__(self, command):
        self.command = command
        self.done = threading.Event()
        self.names = None
        self.verdict = None


def run_baseline(baseline, root, timeout):
    start = time.time()
    work = tempfile.mkdtemp(prefix="fj_base_")
    try:
        for folder in ("rtl", "dv", "sw"):
            shutil.copytree(os.path.join(root, folder),
                            os.path.join(work, folder))
        command = baseline.command.replace("BUILD", os.path.join(work, "build"))
        status, output, cpu = run_command(command, work, timeout, stop_at_fail=False)
        baseline.names = failure_names(output, work)
        if status is None:
            baseline.verdict = "timeout"
        elif status != 0 and not baseline.names:
            baseline.verdict = "error"
        else:
            baseline.verdict = "ok"
        return output, time.time() - start, cpu
    finally:
        baseline.done.set()
        shutil.rmtree(work, ignore_errors=True)


# -----------------------------------------------------------------------------
# One row
# -----------------------------------------------------------------------------
def group_cpu(pgid):
    """Processor seconds of the live processes of a group and their children."""
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == pgid:
            total += sum(int(value) for value in fields[11:15])
    return total / os.sysconf("SC_CLK_TCK")


def run_command(command, cwd, timeout, stop_at_fail=True, new_failure=None):
    """Run a shell command in its own process group.

    Returns the exit status (None on a time-out), the output and the processor
    seconds of the command and every process it waited for. new_failure is
    called on each output line and stops the command once it returns true.
    """
    env = dict(os.environ)
    if not stop_at_fail:
        env.pop("FJ_STOP_AT_FAIL", None)
    proc = subprocess.Popen(command, shell=True, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, start_new_session=True,
                            env=env)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    lines = []
    stopped_cpu = 0.0
    for raw in proc.stdout:
        lines.append(raw.decode(errors="replace"))
        if new_failure and new_failure(lines[-1]):
            # The killed processes are never reaped by the shell, so their
            # time is read before the stop
            stopped_cpu = group_cpu(proc.pid)
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            break
    proc.stdout.read()
    output = "".join(lines)
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = max(usage.ru_utime + usage.ru_stime, stopped_cpu)
    return (None if expired.is_set() else proc.returncode), output, cpu


def run_proof(row, root, timeout):
    """eqy proof of a surviving row, run on the unmodified tree.

    Returns None when the row has no proof, else the verdict and output.
    """
    proof = os.path.join("dv", "mutants", "eqy", f"{row['id']}.eqy")
    if not os.path.exists(os.path.join(root, proof)):
        return None
    work = tempfile.mkdtemp(prefix=f"fj_eqy_{row['id']}_")
    try:
        status, output, cpu = run_command(
            f"eqy -f -j 1 -d {os.path.join(work, 'eqy')} {proof}", root, timeout)
    finally:
        shutil.rmtree(work, ignore_errors=True)
    if status == 0 and re.search(r"DONE \(PASS", output):
        return "equivalent", output, cpu
    return ("timeout" if status is None else "survived"), output, cpu


def run_one(row, root, timeout, baseline=None):
    start = time.time()
    work = tempfile.mkdtemp(prefix=f"fj_{row['id']}_")
    try:
        for folder in ("rtl", "dv", "sw"):
            shutil.copytree(os.path.join(root, folder),
                            os.path.join(work, folder))
        path = os.path.join(work, row["file"])
        if not os.path.exists(path):
            return "line-gone", "", 0.0, 0.0
        with open(path) as handle:
            lines = handle.read().split("\n")
        # The line may have moved since the draw; take the nearest copy
        matches = [number for number, text in enumerate(lines)
                   if text.strip() == row["old"]]
        if not matches:
            return "line-gone", "", 0.0, 0.0
        index = min(matches, key=lambda number: abs(number + 1 -
                                                    int(row["line"])))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        command = row["test"].replace("BUILD", os.path.join(work, "build"))
        if baseline is None:
            status, output, cpu = run_command(command, work, timeout)
        else:
            # Every part runs, because the unmutated tree already fails one;
            # the run stops at the first check the baseline passed
            def new_failure(line):
                return (baseline.done.is_set() and baseline.verdict == "ok" and
                        bool(failure_names(line, work) - baseline.names))
            status, output, cpu = run_command(command, work, timeout,
                                              stop_at_fail=False,
                                              new_failure=new_failure)
        wall = time.time() - start
        if status is None:
            return "timeout", output, wall, cpu
        if status == 0:
            return "survived", output, wall, cpu
        # A build that fails is an error, whichever script reports it
        if re.search(r"FAIL: *\w+ build\b|^BUILD \S+ FAILED|build failed",
                     output, re.MULTILINE):
            return "error", output, wall, cpu
        names = failure_names(output, work)
        if baseline is not None:
            baseline.done.wait()
            if baseline.verdict != "ok":
                return "error", f"baseline {baseline.verdict}\n" + output, wall, cpu
            if names and not names - baseline.names:
                return "baseline", output, wall, cpu
            names -= baseline.names
            if names:
                output += "\nnew failing checks: " + "; ".join(sorted(names)[:3])
        if names:
            if baseline is None:
                # A script that names a log without a failing check in it
                # stopped for another reason, such as a crash
                check = logged_check(output, work)
                if check is None:
                    return "error", output + "\nno failing check in the log", wall, cpu
                output += "\nfirst failing check: " + check
            return "killed", output, wall, cpu
        return "error", output, wall, cpu
    finally:
        shutil.rmtree(work, ignore_errors=True)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="",
                        help="comma-separated units to run (default all)")
    parser.add_argument("--ids", default="",
                        help="comma-separated mutant ids to run (default all)")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"),
                        help="folder for the shared Verilator runtime objects")
    parser.add_argument("--tests-list", default="dv/tests.list",
                        help="known_fail lines select the tests run against a baseline")
    parser.add_argument("--baseline", choices=("known", "all"), default="known",
                        help="run a baseline for known-failing tests or for all")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("-j", type=int, default=2)
    args = parser.parse_args()

    waived = load_notes(args.waivers)

    # Every mutant build compiles unoptimized and takes the runtime library
    # from one cache
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    os.environ.setdefault("OBJCACHE", f"{sys.executable} {ROOT}/dv/model_compile.py")
    os.environ.setdefault("FJ_COMPILE_OPT", "-O0")
    os.environ.setdefault("FJ_COMPILE_CACHE", os.path.join(build, "runtime"))
    # A top-level row builds only its test, and at -O0, because that test
    # runs for seconds and the optimized model takes minutes to compile
    os.environ.setdefault("FJ_MODEL_OPT", "-O0")
    # The unit scripts stop at the first failing check, which decides the row
    os.environ["FJ_STOP_AT_FAIL"] = "1"
    use_ccache(build)

    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.ids.split(",")))
    rows = [row for row in load(args.table)
            if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    counts = {"killed": 0, "survived": 0, "waived": 0, "equivalent": 0,
              "line-gone": 0, "undecided": 0}
    bad = 0
    wall = time.time()
    order = sorted(rows, key=cost, reverse=True)
    known_fail = known_failing(args.tests_list)
    baselines = {}
    for row in order:
        if args.baseline == "all" or needs_baseline(row, known_fail):
            baselines.setdefault(row["test"], Baseline(row["test"]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        # Baselines are queued first, because their rows wait for them
        base_futures = {pool.submit(run_baseline, base, os.getcwd(), args.timeout): base
                        for base in baselines.values()}
        futures = {pool.submit(run_one, row, os.getcwd(), args.timeout,
                               baselines.get(row["test"])): row
                   for row in order}
        results = {}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["id"]] = future.result()
        cpu_base = 0.0
        for future, base in base_futures.items():
            output, seconds, cpu = future.result()
            cpu_base += cpu
            print(f"baseline {base.command}: {base.verdict}, "
                  f"{len(base.names)} failing checks "
                  f"[{seconds:.0f} s, processor {cpu:.0f} s]", flush=True)
            for name in sorted(base.names):
                print(f"  {name}")

    cpu_total = cpu_base
    for row in rows:
        verdict, output, seconds, cpu = results[row["id"]]
        note = ""
        # A row that fails only the checks its baseline fails may hide its
        # fault behind them, so it is neither killed nor a survivor
        if verdict == "baseline":
            note = " (fails only the checks that the unmutated tree fails)"
        elif verdict == "error":
            note = " (error, no failing check)"
        elif verdict == "timeout":
            note = " (time-out)"
        if verdict == "survived" and row["id"] in waived:
            verdict = "waived"
            note = f" ({waived[row['id']]})"
        elif verdict == "survived":
            # A survivor that is not waived counts only when its proof passes
            proof_start = time.time()
            proof = run_proof(row, os.getcwd(), args.timeout)
            if proof is not None:
                verdict, proof_output, proof_cpu = proof
                seconds += time.time() - proof_start
                cpu += proof_cpu
                output += proof_output
                if verdict == "equivalent":
                    note = f" (proved by dv/mutants/eqy/{row['id']}.eqy)"
                elif verdict == "timeout":
                    note = " (proof time-out)"
                else:
                    note = " (proof failed)"
        cpu_total += cpu
        if verdict in ("killed", "survived", "waived", "equivalent", "line-gone"):
            counts[verdict] += 1
        else:
            counts["undecided"] += 1
        if verdict not in ("killed", "waived", "equivalent", "line-gone"):
            bad += 1
        shown = verdict if verdict in counts else "undecided"
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{row['operator']}: {shown}{note} "
              f"[{seconds:.0f} s, processor {cpu:.0f} s]", flush=True)
        if verdict in ("error", "timeout"):
            print("\n".join(output.splitlines()[-5:]))
        elif verdict == "killed":
            print(output.splitlines()[-1])
    print(f"{len(rows)} rows: " +
          ", ".join(f"{count} {name}" for name, count in counts.items()))
    print(f"wall time {time.time() - wall:.0f} s, processor time {cpu_total:.0f} s")
    if len(waived) > 2:
        print("more than two waivers")
        bad += 1
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
