#!/usr/bin/env python3
"""Run the self-checking testbenches listed in dv/tests.list."""

import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "test")
DPI_SRC = os.path.join(ROOT, "dv", "common", "qtm_dpi.c")
DPI_LIB = os.path.join(BUILD, "libqtm_dpi.so")


def load(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            if len(line) < 6 or line[4] not in ("pass", "xfail"):
                sys.exit(f"{path}:{number}: expected NAME TOP SEED DUT pass|xfail FILELIST...")
            tests.append({"name": line[0], "top": line[1], "seed": line[2], "dut": line[3],
                          "expect": line[4], "args": line[5:]})
    return tests


def build_dpi():
    os.makedirs(BUILD, exist_ok=True)
    include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                             text=True, check=True).stdout.strip()
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-I", os.path.join(include, "include", "vltstd"),
                    DPI_SRC, "-lz", "-o", DPI_LIB], check=True)


def run(test, simulator, timeout):
    log = os.path.join(BUILD, test["name"] + ".log")
    command = [simulator, test["top"], test["seed"], test["dut"], DPI_LIB] + test["args"]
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
    passed = code == 0 and f"TEST PASSED {test['top']}" in output and "TEST FAILED" not in output
    return test, passed, time.time() - start, log


def main():
    names = [word for word in sys.argv[1:] if not word.startswith("-")]
    if "--dpi-only" in sys.argv:
        build_dpi()
        return 0
    simulator = os.environ.get("QTM_SIM", os.path.join(ROOT, "tools", "sim.sh"))
    timeout = int(os.environ.get("QTM_TEST_TIMEOUT", "600"))
    tests = load(os.path.join(ROOT, "dv", "tests.list"))
    if names:
        tests = [test for test in tests if test["name"] in names]
        if not tests:
            sys.exit("no test matches " + " ".join(names))
    build_dpi()
    jobs = int(os.environ.get("QTM_JOBS", os.cpu_count() or 2))
    failed = []
    known = []
    passed = 0
    print(f"running {len(tests)} tests on {jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run, test, simulator, timeout) for test in tests]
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
