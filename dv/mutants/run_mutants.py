#!/usr/bin/env python3
"""Apply each fault of mutants.tsv to a copy of the tree and run its test.

run_mutants.py [ID...] runs the named rows only, the whole table without them.
"""

import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
MAX_WAIVED = 2

sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import judge  # noqa: E402


def load_tests():
    tests = {}
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 6:
                tests[words[0]] = words
    return tests


def prepare(row):
    ident, _, path, number, _, old, new = row[:7]
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("mutants.tsv"))
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index] != old:
        places = [i for i, text in enumerate(lines) if text == old]
        if len(places) != 1:
            return None, "line gone"
        index = places[0]
    lines[index] = new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return copy, ""


def run(row, tests, simulator, builder, dpi, timeout):
    ident, test_name = row[0], row[7]
    copy, problem = prepare(row)
    if copy is None:
        return row, "STALE", problem
    test = tests.get(test_name)
    if test is None:
        return row, "STALE", f"test {test_name} is not listed"
    top, seed, dut, lists = test[1], test[2], test[3], test[5:]
    build = subprocess.run([builder, top] + lists, cwd=copy, capture_output=True, text=True,
                           timeout=timeout)
    if build.returncode != 0:
        return row, "NOBUILD", build.stdout[-400:] + build.stderr[-400:]
    try:
        result = subprocess.run([simulator, top, seed, dut, dpi] + lists, cwd=copy,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", "wall-clock limit reached; not a kill"
    output = result.stdout + result.stderr
    with open(os.path.join(WORK, ident + ".log"), "w") as handle:
        handle.write(output)
    passed = judge({"top": top, "expect": test[4], "args": lists}, result.returncode, output, False)
    silent = test[4] == "fires" and result.returncode == 0 and f"TEST PASSED {top}" in output
    detail = "(the checker did not fire)" if silent else ""
    return row, ("SURVIVED" if passed else "KILLED"), detail


def main():
    if not os.path.exists(TABLE):
        print("mutants: no table")
        return 1
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    rows = [row + [""] * (9 - len(row)) for row in rows if row and row[0]]
    if not rows:
        print("mutants: the table has no rows")
        return 1

    # Keep the named rows
    wanted = sys.argv[1:]
    if wanted:
        unknown = [ident for ident in wanted if ident not in {row[0] for row in rows}]
        if unknown:
            print(f"mutants: not in the table: {' '.join(unknown)}")
            return 1
        rows = [row for row in rows if row[0] in wanted]
    os.makedirs(WORK, exist_ok=True)
    simulator = os.environ.get("QTM_SIM", os.path.join(ROOT, "tools", "sim.sh"))
    builder = os.environ.get("QTM_SIM_BUILD", os.path.join(ROOT, "tools", "sim_build.sh"))
    timeout = int(os.environ.get("QTM_TEST_TIMEOUT", "600"))
    dpi = os.path.join(ROOT, "build", "test", "libqtm_dpi.so")
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--dpi-only"],
                   check=True)
    tests = load_tests()
    jobs = int(os.environ.get("QTM_JOBS", len(os.sched_getaffinity(0)) or 2))
    counts = {}
    waived = 0
    bad = []
    print(f"mutants: {len(rows)} faults on {jobs} jobs (deliberate test bugs, each in its own copy)",
          flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run, row, tests, simulator, builder, dpi, timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail = future.result()
            note = row[8]
            if status == "SURVIVED" and note.startswith("waived"):
                status = "WAIVED"
                waived += 1
            counts[status] = counts.get(status, 0) + 1
            print(f"mutants: {row[0]} {status:8} {row[2]}:{row[3]} by {row[7]} {detail}".rstrip(),
                  flush=True)
            if status not in ("KILLED", "WAIVED"):
                bad.append(row[0])
    summary = ", ".join(f"{count} {status.lower()}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} waived, at most {MAX_WAIVED} allowed")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
