#!/usr/bin/env python3
"""Run the self-checking testbenches listed in dv/tests.list.

By default every test runs in the simulator behind QTM_SIM. With --verilator
the same testbenches are compiled by Verilator, once per testbench, into
build/verilator and run from there; --quick-build compiles the C++ without
optimization, which halves the build and slows the run. --list FILE restricts
the run to the test names in FILE (dv/verilator.list names the tests that make
test also runs in Verilator).

A test expected to "fire" injects a fault that a bound checker must catch. It
passes when the testbench's own checks pass and the run still fails, naming
the checker module given by +fires=MODULE.
"""

import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "test")
VERILATOR_BUILD = os.path.join(ROOT, "build", "verilator")
DPI_SRC = os.path.join(ROOT, "dv", "common", "qtm_dpi.c")
DPI_LIB = os.path.join(BUILD, "libqtm_dpi.so")

# Verilator warnings that do not apply to a testbench build; lint covers the design
VERILATOR_WAIVERS = [
    "-Wno-lint",  # make lint runs Verilator -Wall on the design itself
    "-Wno-style",  # likewise
    "-Wno-TIMESCALEMOD",  # only the testbench top carries a timescale, --timescale sets the rest
    "-Wno-SYMRSVDWORD",  # testbench names such as "reference" are C++ words, which Verilator renames
    "-Wno-MULTIDRIVEN",  # unit testbenches force design state and drive inputs from initial and clocked blocks
]


def load(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            if len(line) < 6 or line[4] not in ("pass", "xfail", "fires"):
                sys.exit(f"{path}:{number}: expected NAME TOP SEED DUT pass|xfail|fires FILELIST...")
            if line[4] == "fires" and not any(word.startswith("+fires=") for word in line[5:]):
                sys.exit(f"{path}:{number}: a fault-injection test names its checker with +fires=")
            tests.append({"name": line[0], "top": line[1], "seed": line[2], "dut": line[3],
                          "expect": line[4], "args": line[5:]})
    return tests


def load_names(path):
    names = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            names.extend(words)
    return names


def build_dpi():
    os.makedirs(BUILD, exist_ok=True)
    include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                             text=True, check=True).stdout.strip()
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-I", os.path.join(include, "include", "vltstd"),
                    DPI_SRC, "-lz", "-o", DPI_LIB], check=True)


def filelists(test):
    return [word for word in test["args"] if not word.startswith("+")]


def plusargs(test):
    return [word for word in test["args"] if word.startswith("+")]


def sources(lists):
    """Every source file that the file lists name, nested lists included."""
    found = []
    for name in lists:
        with open(os.path.join(ROOT, name)) as handle:
            words = handle.read().split()
        position = 0
        while position < len(words):
            word = words[position]
            if word == "-f":
                found += sources([words[position + 1]])
                position += 2
                continue
            if not word.startswith(("+", "-", "//", "#")):
                found.append(word)
            position += 1
    return found


def uses_dpi(lists):
    for name in sources(lists):
        path = os.path.join(ROOT, name)
        if os.path.isfile(path):
            with open(path, errors="replace") as handle:
                if '"DPI-C"' in handle.read():
                    return True
    return False


def verilator_folder(top, quick):
    return os.path.join(VERILATOR_BUILD, top + ("-quick" if quick else ""))


def verilator_build(top, lists, jobs, quick):
    """Compile one testbench; returns (ok, seconds, log)."""
    folder = verilator_folder(top, quick)
    log = folder + ".build.log"
    command = ["verilator", "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
               "--x-assign", "unique", "--x-initial", "unique", "--top-module", top,
               "-Mdir", folder, "-o", top, "-j", str(jobs)] + VERILATOR_WAIVERS
    for name in lists:
        command += ["-f", name]
    # The C model links only into testbenches that import it
    if uses_dpi(lists):
        command += [DPI_SRC, "-LDFLAGS", "-lz"]
    if quick:
        command += ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
    start = time.time()
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + result.stdout + result.stderr)
    ok = result.returncode == 0 and os.path.exists(os.path.join(folder, top))
    return ok, time.time() - start, log


def verilator_command(test, quick):
    binary = os.path.join(verilator_folder(test["top"], quick), test["top"])
    seed = test["seed"]
    # A random start state for every variable without an initial value, as the
    # simulator gives the DUT; the design under test is two-state here
    reset = "2" if test["dut"] != "-" else "0"
    return [binary, f"+verilator+seed+{seed}", f"+verilator+rand+reset+{reset}",
            "+verilator+error+limit+100", f"+seed={seed}"] + plusargs(test)


def judge(test, code, output):
    """Whether a finished run meets the test's expectation."""
    own_pass = f"TEST PASSED {test['top']}" in output and "TEST FAILED" not in output
    if test["expect"] != "fires":
        return code == 0 and own_pass
    checkers = [word.split("=", 1)[1] for word in test["args"] if word.startswith("+fires=")]
    return code not in (0, -1) and own_pass and all(f"{name}.sv" in output for name in checkers)


def run(test, command, folder, timeout):
    log = os.path.join(folder, test["name"] + ".log")
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    passed = judge(test, code, output)
    return test, passed, time.time() - start, log


def main():
    args = sys.argv[1:]
    if "--dpi-only" in args:
        build_dpi()
        return 0
    use_verilator = "--verilator" in args
    quick = "--quick-build" in args
    names = []
    list_file = None
    position = 0
    while position < len(args):
        word = args[position]
        if word == "--list":
            list_file = args[position + 1]
            position += 2
            continue
        if not word.startswith("-"):
            names.append(word)
        position += 1
    simulator = os.environ.get("QTM_SIM", os.path.join(ROOT, "tools", "sim.sh"))
    timeout = int(os.environ.get("QTM_TEST_TIMEOUT", "600"))
    tests = load(os.path.join(ROOT, "dv", "tests.list"))
    if list_file:
        wanted = load_names(os.path.join(ROOT, list_file) if not os.path.isabs(list_file) else list_file)
        known = {test["name"] for test in tests}
        missing = [name for name in wanted if name not in known]
        if missing:
            sys.exit(f"{list_file}: not in dv/tests.list: {' '.join(missing)}")
        names += wanted
    if names:
        tests = [test for test in tests if test["name"] in names]
        if not tests:
            sys.exit("no test matches " + " ".join(names))
    jobs = int(os.environ.get("QTM_JOBS", os.cpu_count() or 2))
    failed = []
    known = []
    passed = 0

    if use_verilator:
        folder = VERILATOR_BUILD
        os.makedirs(folder, exist_ok=True)
        builds = {}
        for test in tests:
            lists = filelists(test)
            if test["top"] in builds and builds[test["top"]] != lists:
                sys.exit(f"{test['name']}: {test['top']} is listed with two different file lists")
            builds[test["top"]] = lists
        # Split the jobs between parallel builds and their C++ compiles, largest testbench first
        parallel = max(1, min(len(builds), jobs // 4))
        per_build = max(1, jobs // parallel)
        order = sorted(builds, key=lambda top: -len(sources(builds[top])))
        print(f"verilator: building {len(builds)} testbenches, {parallel} at a time", flush=True)
        broken = set()
        with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
            futures = {pool.submit(verilator_build, top, builds[top], per_build, quick): top for top in order}
            for future in concurrent.futures.as_completed(futures):
                top = futures[future]
                ok, seconds, log = future.result()
                word = "BUILT" if ok else "NOBUILD"
                print(f"{word:7} {top:40} {seconds:6.1f} s  {os.path.relpath(log, ROOT)}", flush=True)
                if not ok:
                    broken.add(top)
        for test in tests:
            if test["top"] in broken:
                word = "XFAIL" if test["expect"] == "xfail" else "FAIL"
                print(f"{word:5} {test['name']:40} testbench did not build", flush=True)
                if test["expect"] == "xfail":
                    known.append(test["name"])
                else:
                    failed.append(test["name"])
        tests = [test for test in tests if test["top"] not in broken]
        commands = [(test, verilator_command(test, quick)) for test in tests]
    else:
        folder = BUILD
        build_dpi()
        commands = [(test, [simulator, test["top"], test["seed"], test["dut"], DPI_LIB] + test["args"])
                    for test in tests]

    print(f"running {len(commands)} tests on {jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run, test, command, folder, timeout) for test, command in commands]
        for future in concurrent.futures.as_completed(futures):
            test, ok, seconds, log = future.result()
            if test["expect"] == "xfail":
                word = "XPASS" if ok else "XFAIL"
                known.append(test["name"])
            else:
                word = "PASS" if ok else "FAIL"
                if ok:
                    passed += 1
                else:
                    failed.append(test["name"])
            print(f"{word:5} {test['name']:40} {seconds:6.1f} s  {os.path.relpath(log, ROOT)}", flush=True)
    if known:
        print(f"known issues, not counted: {' '.join(sorted(known))}")
    for name in failed:
        print(f"failed: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
