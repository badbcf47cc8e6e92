#!/usr/bin/env python3
"""Test runner for the simulator and Verilator."""

import concurrent.futures
import heapq
import itertools
import os
import re
import shutil
import signal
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
SOAK_LIST = os.path.join(ROOT, "dv", "soak.list")
SIM_LONG_LIST = os.path.join(ROOT, "dv", "sim_long.list")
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

# C++ levels of a Verilator build: design evaluation, testbench processes, and code that runs once
OPT_LEVELS = {"fast": "-O2", "testbench": "-O0", "slow": "-O0"}
DESIGN_FUNCTION = re.compile(r"___(act|nba|ico|stl)_")

# Expected results: pass, xfail (fails in both simulators), vxfail (fails in Verilator only),
# fires (a bound checker must catch the injected fault, in both simulators)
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


def without(tests, path):
    """The tests of a plain run, without those of one list."""
    left_out = set(load_names(path))
    known = {test["name"] for test in tests}
    missing = sorted(left_out - known)
    if missing:
        sys.exit(f"{os.path.relpath(path, ROOT)}: not in dv/tests.list: {' '.join(missing)}")
    return [test for test in tests if test["name"] not in left_out]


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


def measured(command, log, timeout=None, cwd=ROOT):
    """Run a command with its output appended to log; returns (code, wall s, CPU s).
    The CPU time is that of the command and every process it waited for."""
    start = time.time()
    with open(log, "a") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        timer = None
        expired = threading.Event()
        if timeout:
            def stop():
                expired.set()
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            timer = threading.Timer(timeout, stop)
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        if timer:
            timer.cancel()
        code = -1 if expired.is_set() else process.returncode
        if expired.is_set():
            handle.write(f"\nwall-clock limit of {timeout} s reached\n")
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def testbench_file(path):
    """Whether a generated C++ file holds only testbench processes and no design evaluation."""
    with open(path, errors="replace") as handle:
        text = handle.read()
    return "VlCoroutine" in text and not DESIGN_FUNCTION.search(text)


class Runtime:
    """Verilator's own library objects, compiled by the first build and copied into the others,
    whose flags are the same."""

    def __init__(self, folder, donor):
        self.folder = folder
        self.donor = donor
        self.ready = threading.Event()

    def names(self, build_folder, top):
        with open(os.path.join(build_folder, f"V{top}_classes.mk")) as handle:
            text = handle.read()
        match = re.search(r"VM_GLOBAL_FAST \+= \\\n((?:  \S+ \\\n)*)", text)
        return [name + ".o" for name in match.group(1).replace("\\", " ").split()] if match else []

    def fetch(self, build_folder, top):
        self.ready.wait()
        for name in self.names(build_folder, top):
            source = os.path.join(self.folder, name)
            if os.path.exists(source):
                shutil.copyfile(source, os.path.join(build_folder, name))

    def keep(self, build_folder, top, ok):
        if ok:
            os.makedirs(self.folder, exist_ok=True)
            for name in self.names(build_folder, top):
                if os.path.exists(os.path.join(build_folder, name)):
                    shutil.copyfile(os.path.join(build_folder, name), os.path.join(self.folder, name))
        self.ready.set()


def up_to_date(binary, lists, command):
    """Whether a built testbench is newer than every file it was built from, by the same command."""
    record = os.path.join(os.path.dirname(binary), "command.txt")
    if not os.path.exists(binary) or not os.path.exists(record):
        return False
    with open(record) as handle:
        if handle.read() != command:
            return False
    inputs = [os.path.join(ROOT, name) for name in sources(lists)] + [DPI_SRC, os.path.join(ROOT, COVERAGE_CONTROL)]
    for name in lists:
        inputs.append(os.path.join(ROOT, name))
        with open(os.path.join(ROOT, name)) as handle:
            words = handle.read().split()
        for word in words:
            if word == "-f" or word.endswith(".f"):
                inputs.append(os.path.join(ROOT, word))
            if word.startswith("+incdir+"):
                folder = os.path.join(ROOT, word[len("+incdir+"):])
                inputs += [os.path.join(folder, header) for header in os.listdir(folder)]
    built = os.path.getmtime(binary)
    return all(os.path.getmtime(path) < built for path in inputs if os.path.exists(path))


def verilator_build(top, lists, jobs, quick, coverage, runtime):
    """Compile one testbench; returns (ok, wall s, CPU s, log)."""
    folder = verilator_folder(top, quick, coverage)
    log = folder + ".build.log"
    # One C++ file per piece, so that the compile runs in parallel and each file gets its own level
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--timescale", "1ns/1ps",
               "--x-assign", "unique", "--x-initial", "unique", "--top-module", top,
               "-Mdir", folder, "-o", top, "--output-groups", "0",
               "--verilate-jobs", str(min(jobs, 4))] + VERILATOR_WAIVERS
    # Line and branch coverage of the design, and the cover properties; the
    # control file turns line coverage off in testbench and checker files
    if coverage:
        command += ["--coverage-line", "--coverage-user", COVERAGE_CONTROL]
    for name in lists:
        command += ["-f", name]
    # The C model links only into testbenches that import it
    if uses_dpi(lists):
        command += [DPI_SRC, "-LDFLAGS", "-lz"]
    levels = {"fast": "-O0", "testbench": "-O0", "slow": "-O0"} if quick else OPT_LEVELS
    # Threads of the front end are left out, as they do not change the model
    kept = [word for word in command if word != "--verilate-jobs" and not word.isdigit()]
    signature = " ".join(kept) + f"\n{levels}\n"
    if up_to_date(os.path.join(folder, top), lists, signature):
        if top == runtime.donor:
            runtime.keep(folder, top, True)
        return True, 0.0, 0.0, log
    shutil.rmtree(folder, ignore_errors=True)
    with open(log, "w"):
        pass
    code, wall, cpu = measured(command, log)
    if code != 0:
        if top == runtime.donor:
            runtime.keep(folder, top, False)
        return False, wall, cpu, log

    # The design's evaluation is optimized; the test tasks and models, which are large
    # coroutines that take most of the compile time and little of the run time, are not
    lines = [f"OPT_FAST = {levels['fast']}", f"OPT_SLOW = {levels['slow']}",
             f"OPT_GLOBAL = {levels['fast']}"]
    # A precompiled header serves only its own level, so the testbench files take the slow one or none
    shared = levels["testbench"] == levels["slow"]
    header = "$(VK_PCH_I_SLOW)" if shared else f"-include V{top}__pch.h"
    for name in sorted(os.listdir(folder)):
        if name.endswith(".cpp") and "__Slow" not in name and testbench_file(os.path.join(folder, name)):
            lines.append(f"{name[:-4]}.o: OPT_FAST = {levels['testbench']}")
            lines.append(f"{name[:-4]}.o: VK_PCH_I_FAST = {header}")
            if shared:
                lines.append(f"{name[:-4]}.o: V{top}__pch.h.slow.gch")
    with open(os.path.join(folder, "levels.mk"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    if top != runtime.donor:
        runtime.fetch(folder, top)
    code, make_wall, make_cpu = measured(["make", "-C", folder, "-f", f"V{top}.mk", "-f", "levels.mk",
                                          "-j", str(jobs)], log)
    ok = code == 0 and os.path.exists(os.path.join(folder, top))
    if ok:
        with open(os.path.join(folder, "command.txt"), "w") as handle:
            handle.write(signature)
    if top == runtime.donor:
        runtime.keep(folder, top, ok)
    return ok, wall + make_wall, cpu + make_cpu, log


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
    """Job slots shared by builds and tests. A build takes several and goes before any
    waiting test. Waiting tests start longest first."""

    def __init__(self, count):
        self.free = count
        self.builds_waiting = 0
        self.waiting = []
        self.order = itertools.count()
        self.condition = threading.Condition()

    def take_build(self, count):
        with self.condition:
            self.builds_waiting += 1
            while self.free < count:
                self.condition.wait()
            self.free -= count
            self.builds_waiting -= 1
            self.condition.notify_all()

    def take_test(self, weight):
        with self.condition:
            entry = (-weight, next(self.order))
            heapq.heappush(self.waiting, entry)
            while self.free < 1 or self.builds_waiting or self.waiting[0] != entry:
                self.condition.wait()
            heapq.heappop(self.waiting)
            self.free -= 1
            self.condition.notify_all()

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


def expected_seconds(test, last):
    """A test's CPU time in the last run, or a guess from its kind."""
    if test["name"] in last:
        return last[test["name"]]
    if "+test=top_random" in test["args"] and not any(word.startswith("+random_ops") for word in test["args"]):
        return 1000.0
    return 100.0 if test["top"] == "tb_top" else 10.0


def last_times(path):
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) >= 4:
                    times[words[0]] = float(words[3])
    return times


def coverage_file(test):
    return os.path.join(COVERAGE_DATA, test["name"] + ".dat")


def verdict(test, ok, use_verilator):
    """Word printed for a result, and whether it counts as a failure."""
    expect = test["expect"]
    if expect == "fires":
        expect = "pass"
    if expect == "vxfail" and not use_verilator:
        expect = "pass"
    if expect == "pass":
        return ("PASS", False) if ok else ("FAIL", True)
    if expect == "vxfail":
        return ("XPASS-V", False) if ok else ("XFAIL-V", False)
    return ("XPASS", False) if ok else ("XFAIL", False)


# A failed assertion or $error as each simulator prints it, with the file that holds it
ERROR_LINE = re.compile(r"^(?:\[\d+\] )?(?:%Error|ERROR): (\S+?\.s\w*):\d+:", re.MULTILINE)


def judge(test, code, output, use_verilator):
    """Whether a finished run meets the test's expectation."""
    # Verilator goes on past a failed assertion under the raised error limit and exits 0
    own_pass = (f"TEST PASSED {test['top']}" in output and "TEST FAILED" not in output
                and "%Error" not in output)
    if test["expect"] != "fires":
        return code == 0 and own_pass
    # A fault-injection test passes by its own checks, and every failure it prints comes from
    # the named checkers, at least one from each; the simulator also exits 1 on them
    checkers = {word.split("=", 1)[1] + ".sv" for word in test["args"] if word.startswith("+fires=")}
    own_pass = f"TEST PASSED {test['top']}" in output and "TEST FAILED" not in output
    failed_in = {os.path.basename(name) for name in ERROR_LINE.findall(output)}
    if code == -1 or not own_pass or failed_in != checkers:
        return False
    return use_verilator or code != 0


def run(test, command, folder, timeout, use_verilator):
    log = os.path.join(folder, test["name"] + ".log")
    with open(log, "w"):
        pass
    code, wall, cpu = measured(command, log, timeout)
    with open(log, errors="replace") as handle:
        output = handle.read()
    return test, judge(test, code, output, use_verilator), wall, cpu, log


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
    timeout = int(os.environ.get("QTM_TEST_TIMEOUT", "900"))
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
    elif "--all" not in args:
        tests = without(tests, SOAK_LIST)
        print(f"skipping the {len(load_names(SOAK_LIST))} tests of dv/soak.list, which make soak runs",
              flush=True)
        # The simulator's run of the long top-level tests is left to make test-sim-long
        if not use_verilator:
            tests = without(tests, SIM_LONG_LIST)
            print(f"skipping the {len(load_names(SIM_LONG_LIST))} tests of dv/sim_long.list in the simulator, "
                  "which make test-sim-long runs", flush=True)
    jobs = int(os.environ.get("QTM_JOBS", len(os.sched_getaffinity(0)) or 2))
    results = {}
    start = time.time()
    cpu_total = [0.0, 0.0]

    def report(test, ok, wall, cpu, log):
        word, failed = verdict(test, ok, use_verilator)
        results[test["name"]] = (word, failed, wall, cpu)
        cpu_total[1] += cpu
        note = "  (expected to fail in Verilator only)" if word.endswith("-V") else ""
        print(f"{word:7} {test['name']:40} {wall:7.1f} s {cpu:7.1f} s CPU  {os.path.relpath(log, ROOT)}{note}",
              flush=True)

    if use_verilator:
        folder = COVERAGE_BUILD if coverage else VERILATOR_BUILD
        os.makedirs(folder, exist_ok=True)
        times_file = os.path.join(folder, "times.txt")
        last = last_times(times_file)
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

        # Builds start largest first, the largest with half the jobs and the rest with
        # one or two, and the tests of a testbench start as soon as it is built
        weight = {top: sum(expected_seconds(test, last) for test in tests if test["top"] == top)
                  for top in builds}
        # The smallest testbench goes first, because it compiles the library that the others copy
        order = sorted(builds, key=lambda top: -len(sources(builds[top])))
        order = order[-1:] + order[:-1]
        share = {top: min(2, max(1, jobs // 4)) for top in order}
        # On a small machine the largest build takes every job, because its tests are the critical path
        largest = max(1, jobs // 2) if jobs > 4 else jobs
        share[order[min(1, len(order) - 1)]] = largest if len(order) > 1 else jobs
        runtime = Runtime(os.path.join(folder, "runtime" + ("-quick" if quick else "")), order[0])
        print(f"verilator: building {len(builds)} testbenches" + (" with coverage" if coverage else "")
              + f", running {len(tests)} tests on {jobs} jobs", flush=True)
        slots = Slots(jobs)

        def build(top):
            slots.take_build(share[top])
            try:
                return verilator_build(top, builds[top], share[top], quick, coverage, runtime)
            finally:
                slots.give(share[top])

        def test_run(test):
            slots.take_test(expected_seconds(test, last))
            try:
                return run(test, verilator_command(test, quick, coverage), folder, timeout, True)
            finally:
                slots.give(1)

        with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds) + len(tests)) as pool:
            pending = {pool.submit(build, top): top for top in order}
            while pending:
                done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    top = pending.pop(future)
                    if isinstance(top, dict):
                        report(*future.result())
                        continue
                    ok, wall, cpu, log = future.result()
                    cpu_total[0] += cpu
                    word = "BUILT" if ok else "NOBUILD"
                    print(f"{word:7} {top:40} {wall:7.1f} s {cpu:7.1f} s CPU  {os.path.relpath(log, ROOT)}",
                          flush=True)
                    for test in sorted((test for test in tests if test["top"] == top),
                                       key=lambda test: -expected_seconds(test, last)):
                        if ok:
                            pending[pool.submit(test_run, test)] = test
                        else:
                            word, failed = verdict(test, False, True)
                            results[test["name"]] = (word, failed, 0.0, 0.0)
                            print(f"{word:7} {test['name']:40} testbench did not build", flush=True)
        print(f"verilator: builds took {cpu_total[0]:.0f} s CPU, tests {cpu_total[1]:.0f} s CPU, "
              f"{time.time() - start:.0f} s in all", flush=True)
        with open(times_file, "w") as handle:
            for name, (word, _, wall, cpu) in sorted(results.items()):
                handle.write(f"{name} {word} {wall:.1f} {cpu:.1f}\n")
    else:
        folder = BUILD
        build_dpi()
        commands = [(test, [simulator, test["top"], test["seed"], test["dut"], DPI_LIB] + test["args"])
                    for test in tests]
        print(f"running {len(commands)} tests on {jobs} jobs", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            futures = [pool.submit(run, test, command, folder, timeout, False) for test, command in commands]
            for future in concurrent.futures.as_completed(futures):
                report(*future.result())
        print(f"tests took {cpu_total[1]:.0f} s CPU, {time.time() - start:.0f} s in all", flush=True)

    # Results in list order, for the coverage report
    if coverage:
        with open(COVERAGE_RESULTS, "w") as handle:
            for test in load(os.path.join(ROOT, "dv", "tests.list")):
                if test["name"] in results:
                    handle.write(f"{test['name']} {results[test['name']][0]}\n")

    passed = sum(1 for word, *_ in results.values() if word == "PASS")
    failed = sorted(name for name, (_, bad, *_) in results.items() if bad)
    for label, words in (("known issues, not counted", ("XFAIL", "XPASS")),
                         ("expected to fail in Verilator only, not counted", ("XFAIL-V", "XPASS-V"))):
        listed = sorted(name for name, (word, *_) in results.items() if word in words)
        if listed:
            print(f"{label}: {' '.join(listed)}")
    unexpected = sorted(name for name, (word, *_) in results.items() if word.startswith("XPASS"))
    if unexpected:
        print(f"passed although expected to fail: {' '.join(unexpected)}")
    for name in failed:
        print(f"failed: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
