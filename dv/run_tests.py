#!/usr/bin/env python3
"""Run the self-checking testbenches listed in dv/tests.list.

By default every test runs in the simulator behind QTM_SIM. With --verilator
the same testbenches are compiled by Verilator, once per testbench, into
build/verilator and run from there. With --coverage they are compiled with
line, branch and user coverage into build/coverage instead, and every test
leaves its coverage data in build/coverage/data for make coverage.
--quick-build compiles the C++ without optimization. --list FILE restricts the
run to the test names in FILE.

A test expected to "fire" injects a fault that a bound checker must catch. It
passes when the testbench's own checks pass and the run still fails, naming
the checker module given by +fires=MODULE. Verilator ignores the scope given
to $assertoff, so these tests are expected to fail there.
"""

import concurrent.futures
import os
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "test")
VERILATOR_BUILD = os.path.join(ROOT, "build", "verilator")
COVERAGE_BUILD = os.path.join(ROOT, "build", "coverage")
COVERAGE_DATA = os.path.join(COVERAGE_BUILD, "data")
COVERAGE_RESULTS = os.path.join(COVERAGE_BUILD, "results.txt")
COVERAGE_CONTROL = os.path.join("dv", "cover", "coverage.vlt")
DPI_SRC = os.path.join(ROOT, "dv", "common", "qtm_dpi.c")
DPI_LIB = os.path.join(BUILD, "libqtm_dpi.so")

# Verilator warnings that do not apply to a testbench build; lint covers the design
VERILATOR_WAIVERS = [
    "-Wno-lint",  # make lint runs Verilator -Wall on the design itself
    "-Wno-style",  # likewise
    "-Wno-TIMESCALEMOD",  # only the testbench top carries a timescale, --timescale sets the rest
    "-Wno-SYMRSVDWORD",  # testbench names such as "reference" are C++ words, which Verilator renames
    "-Wno-MULTIDRIVEN",  # unit testbenches force design state and drive inputs from initial and clocked blocks
    "-Wno-IMPURE",  # test tasks kept out of line (no_inline_task) read testbench variables
]

# Expected results: pass, xfail (fails in both simulators), vxfail (fails in Verilator only),
# fires (a bound checker must catch the injected fault)
EXPECTS = ("pass", "xfail", "vxfail", "fires")


def load(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            if len(line) < 6 or line[4] not in EXPECTS:
                sys.exit(f"{path}:{number}: expected NAME TOP SEED DUT pass|xfail|vxfail|fires FILELIST...")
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


def verilator_folder(top, quick, coverage):
    base = COVERAGE_BUILD if coverage else VERILATOR_BUILD
    return os.path.join(base, top + ("-quick" if quick else ""))


def verilator_build(top, lists, jobs, quick, coverage):
    """Compile one testbench; returns (ok, seconds, log)."""
    folder = verilator_folder(top, quick, coverage)
    log = folder + ".build.log"
    command = ["verilator", "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
               "--x-assign", "unique", "--x-initial", "unique", "--top-module", top,
               "-Mdir", folder, "-o", top, "-j", str(jobs)] + VERILATOR_WAIVERS
    # Line and branch coverage of the design, and the cover properties; the
    # control file turns line coverage off in testbench and checker files
    if coverage:
        command += ["--coverage-line", "--coverage-user", COVERAGE_CONTROL]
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


def verilator_command(test, quick, coverage):
    binary = os.path.join(verilator_folder(test["top"], quick, coverage), test["top"])
    seed = test["seed"]
    # A random start state for every variable without an initial value, as the
    # simulator gives the DUT; the design under test is two-state here
    reset = "2" if test["dut"] != "-" else "0"
    command = [binary, f"+verilator+seed+{seed}", f"+verilator+rand+reset+{reset}",
               "+verilator+error+limit+100", f"+seed={seed}"]
    if coverage:
        command.append(f"+verilator+coverage+file+{coverage_file(test)}")
    return command + plusargs(test)


class Slots:
    """Job slots shared by builds and tests. One build at a time collects its
    slots as they come free, half of them while built tests are waiting, and
    tests wait until it has them so that builds are never starved."""

    def __init__(self, count):
        self.free = count
        self.tests_waiting = 0
        self.build_short = 0
        self.condition = threading.Condition()
        self.collecting = threading.Lock()

    def add_tests(self, count):
        with self.condition:
            self.tests_waiting += count

    def take_test(self):
        with self.condition:
            while self.free < 1 or self.build_short:
                self.condition.wait()
            self.free -= 1
            self.tests_waiting -= 1

    def take_build(self, count):
        with self.collecting:
            with self.condition:
                if self.tests_waiting:
                    count = max(1, count // 2)
                self.build_short = count
                while self.build_short:
                    if self.free < 1:
                        self.condition.wait()
                        continue
                    self.free -= 1
                    self.build_short -= 1
                self.condition.notify_all()
        return count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


def coverage_file(test):
    return os.path.join(COVERAGE_DATA, test["name"] + ".dat")


def verdict(test, ok, use_verilator):
    """Word printed for a result, and whether it counts as a failure."""
    expect = test["expect"]
    if expect == "fires":
        expect = "vxfail" if use_verilator else "pass"
    if expect == "vxfail" and not use_verilator:
        expect = "pass"
    if expect == "pass":
        return ("PASS", False) if ok else ("FAIL", True)
    if expect == "vxfail":
        return ("XPASS-V", False) if ok else ("XFAIL-V", False)
    return ("XPASS", False) if ok else ("XFAIL", False)


def judge(test, code, output):
    """Whether a finished run meets the test's expectation."""
    # Verilator goes on past a failed assertion under the raised error limit and exits 0
    own_pass = (f"TEST PASSED {test['top']}" in output and "TEST FAILED" not in output
                and "%Error" not in output)
    if test["expect"] != "fires":
        return code == 0 and own_pass
    checkers = [word.split("=", 1)[1] for word in test["args"] if word.startswith("+fires=")]
    own_pass = f"TEST PASSED {test['top']}" in output and "TEST FAILED" not in output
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
    coverage = "--coverage" in args
    use_verilator = "--verilator" in args or coverage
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
    results = {}
    start = time.time()

    def report(test, ok, seconds, log):
        word, failed = verdict(test, ok, use_verilator)
        results[test["name"]] = (word, failed)
        note = "  (expected to fail in Verilator only)" if word.endswith("-V") else ""
        print(f"{word:7} {test['name']:40} {seconds:6.1f} s  {os.path.relpath(log, ROOT)}{note}", flush=True)

    if use_verilator:
        folder = COVERAGE_BUILD if coverage else VERILATOR_BUILD
        os.makedirs(folder, exist_ok=True)
        if coverage:
            os.makedirs(COVERAGE_DATA, exist_ok=True)
            for test in tests:
                if os.path.exists(coverage_file(test)):
                    os.remove(coverage_file(test))
        builds = {}
        for test in tests:
            lists = filelists(test)
            if test["top"] in builds and builds[test["top"]] != lists:
                sys.exit(f"{test['name']}: {test['top']} is listed with two different file lists")
            builds[test["top"]] = lists
        # Builds run largest first and take several jobs each; the tests of a
        # testbench start as soon as it is built, on the jobs left over
        parallel = max(1, min(len(builds), jobs // 4))
        per_build = max(1, jobs // parallel)
        order = sorted(builds, key=lambda top: -len(sources(builds[top])))
        print(f"verilator: building {len(builds)} testbenches, {parallel} at a time"
              + (" with coverage" if coverage else "") + f", running tests on {jobs} jobs", flush=True)
        slots = Slots(jobs)

        def build(top):
            taken = slots.take_build(per_build)
            try:
                ok, seconds, log = verilator_build(top, builds[top], taken, quick, coverage)
                if ok:
                    slots.add_tests(sum(1 for test in tests if test["top"] == top))
                return ok, seconds, log
            finally:
                slots.give(taken)

        def test_run(test):
            slots.take_test()
            try:
                return run(test, verilator_command(test, quick, coverage), folder, timeout)
            finally:
                slots.give(1)

        run_start = time.time()
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds) + jobs) as pool:
            pending = {pool.submit(build, top): top for top in order}
            while pending:
                done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    top = pending.pop(future)
                    if isinstance(top, dict):
                        report(*future.result())
                        continue
                    ok, seconds, log = future.result()
                    word = "BUILT" if ok else "NOBUILD"
                    print(f"{word:7} {top:40} {seconds:6.1f} s  {os.path.relpath(log, ROOT)}", flush=True)
                    for test in tests:
                        if test["top"] != top:
                            continue
                        if ok:
                            pending[pool.submit(test_run, test)] = test
                        else:
                            word, failed = verdict(test, False, True)
                            results[test["name"]] = (word, failed)
                            print(f"{word:7} {test['name']:40} testbench did not build", flush=True)
    else:
        folder = BUILD
        build_dpi()
        commands = [(test, [simulator, test["top"], test["seed"], test["dut"], DPI_LIB] + test["args"])
                    for test in tests]
        run_start = time.time()
        print(f"running {len(commands)} tests on {jobs} jobs", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            futures = [pool.submit(run, test, command, folder, timeout) for test, command in commands]
            for future in concurrent.futures.as_completed(futures):
                report(*future.result())
    print(f"verilator and tests took {time.time() - start:.0f} s" if use_verilator
          else f"tests took {time.time() - run_start:.0f} s", flush=True)

    # Results in list order, for the coverage report
    if coverage:
        with open(COVERAGE_RESULTS, "w") as handle:
            for test in load(os.path.join(ROOT, "dv", "tests.list")):
                if test["name"] in results:
                    handle.write(f"{test['name']} {results[test['name']][0]}\n")

    passed = sum(1 for word, _ in results.values() if word == "PASS")
    failed = sorted(name for name, (_, bad) in results.items() if bad)
    for label, words in (("known issues, not counted", ("XFAIL", "XPASS")),
                         ("expected to fail in Verilator only, not counted", ("XFAIL-V", "XPASS-V"))):
        listed = sorted(name for name, (word, _) in results.items() if word in words)
        if listed:
            print(f"{label}: {' '.join(listed)}")
    unexpected = sorted(name for name, (word, _) in results.items() if word.startswith("XPASS"))
    if unexpected:
        print(f"passed although expected to fail: {' '.join(unexpected)}")
    for name in failed:
        print(f"failed: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
