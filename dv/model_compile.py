#!/usr/bin/env python3
# =============================================================================
# model_compile.py : compiler wrapper for test and mutant builds
# =============================================================================
"""Compiler wrapper for the OBJCACHE hook of Verilator's makefile.

FJ_COMPILE_OPT, when set, replaces every -O option of a model compile, since
compile time dominates the short test runs. The model files are compiled
without exception tables, because neither Verilator's output nor its headers
throw or catch, and the tables cost about a seventh of the compile time of a
large test sequence at -O0. FJ_COMPILE_CACHE, when set, names a folder where
the objects of the Verilator runtime library are kept under a hash of their
full compiler command, so that every later build with the same command
copies them instead of compiling them again.

FJ_MODEL_COMPILE_OPT, when set, replaces the level of every generated file
that is not mostly test sequence. A unit testbench whose tests run from one
large initial block then keeps that block at FJ_COMPILE_OPT and gets a fast
model.
"""
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile


def runtime_source(command):
    sources = [arg for arg in command if arg.endswith(".cpp")]
    if len(sources) != 1 or "-o" not in command:
        return None
    source = sources[0]
    folder = os.path.dirname(os.path.abspath(source))
    if os.path.basename(source).startswith("verilated") and os.path.exists(os.path.join(folder, "verilated.h")):
        return source
    return None


def mostly_sequence(source):
    """True when most lines of a generated file are coroutine bodies.

    Verilator writes each timed initial block as a coroutine that begins on
    a line of its own and ends with a brace in the first column.
    """
    inside, body, total = False, 0, 0
    with open(source, errors="replace") as handle:
        for line in handle:
            total += 1
            if inside:
                body += 1
                inside = not line.startswith("}")
            elif line.startswith("VlCoroutine ") and line.rstrip().endswith("{"):
                inside = True
    return body * 2 > total


def main():
    command = sys.argv[1:]
    level = os.environ.get("FJ_COMPILE_OPT", "")
    model_level = os.environ.get("FJ_MODEL_COMPILE_OPT", "")
    if model_level and runtime_source(command) is None:
        sources = [arg for arg in command if arg.endswith(".cpp")]
        if len(sources) == 1 and mostly_sequence(sources[0]):
            # The precompiled headers are built at the model level, which
            # GCC refuses at another level, so the plain header is read
            command = [re.sub(r"(__pch\.h)\.(fast|slow)$", r"\1", arg) for arg in command]
        else:
            level = model_level
    if level:
        command = [level if re.fullmatch(r"-O[0-3sgz]?", arg) else arg for arg in command]
    if runtime_source(command) is None:
        command.insert(1, "-fno-exceptions")
    cache = os.environ.get("FJ_COMPILE_CACHE", "")
    source = runtime_source(command) if cache else None
    if source is None:
        os.execvp(command[0], command)

    # The key covers every flag and the source file itself
    stat = os.stat(source)
    text = "\0".join(command + [str(stat.st_size), str(stat.st_mtime_ns)])
    stored = os.path.join(cache, hashlib.sha256(text.encode()).hexdigest()[:32] + ".o")
    output = command[command.index("-o") + 1]
    if os.path.exists(stored):
        shutil.copyfile(stored, output)
        return 0

    result = subprocess.run(command)
    if result.returncode == 0:
        os.makedirs(cache, exist_ok=True)
        handle, partial = tempfile.mkstemp(dir=cache, suffix=".part")
        os.close(handle)
        shutil.copyfile(output, partial)
        os.chmod(partial, 0o644)
        os.replace(partial, stored)
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
