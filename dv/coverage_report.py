#!/usr/bin/env python3
"""Line, branch and functional coverage report of the Verilator run."""

import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TARGET = 90.0
DESIGN_LISTS = ["rtl/common/macro_models.f", "rtl/qtm.f"]
EXCLUSIONS = os.path.join(ROOT, "dv", "cover", "exclusions.txt")
COVER_MODULE = os.path.join(ROOT, "dv", "cover", "qtm_cover.sv")
MERGED = os.path.join(run_tests.COVERAGE_BUILD, "merged.dat")
REPORT = os.path.join(run_tests.COVERAGE_BUILD, "report.txt")
MISSED = os.path.join(run_tests.COVERAGE_BUILD, "missed_lines.txt")
PASSED_WORDS = ("PASS", "XPASS", "XPASS-V")


def fail(message):
    print(f"coverage: {message}", flush=True)
    sys.exit(1)


def newest_source():
    newest = 0.0
    for folder in ("rtl", "dv"):
        for base, _, files in os.walk(os.path.join(ROOT, folder)):
            for name in files:
                if name.endswith((".sv", ".svh", ".f", ".vlt", ".c", ".list")):
                    newest = max(newest, os.path.getmtime(os.path.join(base, name)))
    return newest


def load_results(tests):
    results = {}
    if os.path.exists(run_tests.COVERAGE_RESULTS):
        with open(run_tests.COVERAGE_RESULTS) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    results[words[0]] = words[1]
    stale = (not results or os.path.getmtime(run_tests.COVERAGE_RESULTS) < newest_source()
             or any(test["name"] not in results for test in tests))
    return results, stale


def parse_key(key):
    """Fields of one coverage point key, split on its control characters."""
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path, only=""):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            if only not in line:
                continue
            match = pattern.match(line.rstrip("\n"))
            if match:
                points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def line_span(fields):
    """Source lines that a line point stands for."""
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def load_exclusions():
    rules = []
    if not os.path.exists(EXCLUSIONS):
        return rules
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            if len(words) < 3:
                fail(f"{EXCLUSIONS}:{number}: expected FILE LINE[-LINE] REASON")
            first, _, last = words[1].partition("-")
            rules.append({"file": words[0], "first": int(first), "last": int(last or first),
                          "reason": words[2], "points": 0, "where": f"exclusions.txt:{number}"})
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if rule["file"] == path and rule["first"] <= line <= rule["last"]:
            rule["points"] += 1
            return True
    return False


def cover_names():
    """Cover point labels in the order of the cover module."""
    names = []
    with open(COVER_MODULE) as handle:
        for line in handle:
            match = re.match(r"\s*`QTM_COVER\((\w+),", line) or re.match(r"\s*(c_\w+)\s*:\s*$", line)
            if match:
                names.append(match.group(1))
    return names


def main():
    tests = run_tests.without(run_tests.load(os.path.join(ROOT, "dv", "tests.list")), run_tests.SOAK_LIST)
    results, stale = load_results(tests)
    partial = "--partial" in sys.argv[1:]
    if partial:
        stale = False
        print("coverage: partial report of the last coverage run", flush=True)
    if stale:
        print("coverage: no current coverage run, running every test in Verilator with coverage", flush=True)
        status = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--coverage"],
                                cwd=ROOT).returncode
        results, stale = load_results(tests)
        if stale:
            fail("the coverage run left no results for every test")
        if status != 0:
            print("coverage: some tests failed; only passing tests are counted", flush=True)

    counted = [test for test in tests if results.get(test["name"]) in PASSED_WORDS]
    dropped = [test["name"] for test in tests
               if test["name"] in results and results[test["name"]] not in PASSED_WORDS]
    not_run = [test["name"] for test in tests if test["name"] not in results]
    data = []
    for test in counted:
        path = run_tests.coverage_file(test)
        if not os.path.exists(path):
            fail(f"{test['name']} passed but left no coverage data ({os.path.relpath(path, ROOT)})")
        data.append(path)
    if not data:
        fail("no passing test to count")

    # Merge every passing test
    print(f"coverage: merging {len(data)} tests with verilator_coverage", flush=True)
    merge = subprocess.run(["verilator_coverage", "--write", MERGED] + data, cwd=ROOT,
                           capture_output=True, text=True)
    if merge.returncode != 0 or not os.path.exists(MERGED):
        fail("verilator_coverage failed:\n" + merge.stdout + merge.stderr)

    design = sorted(set(run_tests.sources(DESIGN_LISTS)))
    units = {}
    for path in design:
        unit = os.path.dirname(os.path.relpath(path, "rtl"))
        units.setdefault(unit, [])
        units[unit].append(path)
    rules = load_exclusions()

    # Points summed over instances, keyed without the hierarchy
    line_points = {}
    branch_points = {}
    user_points = {}
    for fields, count in read_points(MERGED):
        path = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        page = fields.get("page", "")
        if page.startswith("v_user"):
            label = fields.get("o", "")
            if path == os.path.relpath(COVER_MODULE, ROOT):
                user_points[label] = user_points.get(label, 0) + count
            continue
        if path not in design:
            continue
        key = (path, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S"))
        if page.startswith("v_line"):
            line_points[key] = line_points.get(key, 0) + count
        elif page.startswith("v_branch"):
            branch_points[key] = branch_points.get(key, 0) + count

    # A line is hit when every line point that includes it was hit
    line_state = {}
    for (path, line, _, _, span), count in line_points.items():
        for number in line_span({"S": span or line}):
            if excluded(rules, path, number):
                continue
            before = line_state.get((path, number), True)
            line_state[(path, number)] = before and count > 0
    branch_state = {}
    for (path, line, column, comment, _), count in branch_points.items():
        if excluded(rules, path, int(line)):
            continue
        branch_state[(path, int(line), column, comment)] = count > 0
    unused = [rule for rule in rules if rule["points"] == 0]
    if unused:
        fail("exclusions that match no coverage point: "
             + ", ".join(f"{rule['where']} {rule['file']} {rule['first']}" for rule in unused))

    out = []
    out.append(f"Coverage over {len(counted)} passing tests of {len(tests)}"
               + (f" (failed, not counted: {' '.join(dropped)})" if dropped else ""))
    if not_run:
        out.append(f"Partial report: {len(not_run)} tests were not run")
    out.append("")
    out.append(f"{'unit':22} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}  result")
    below = []
    missed_lines = []
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        files = units[unit]
        lines = [(key, hit) for key, hit in line_state.items() if key[0] in files]
        branches = [(key, hit) for key, hit in branch_state.items() if key[0] in files]
        line_hit = sum(1 for _, hit in lines if hit)
        branch_hit = sum(1 for _, hit in branches if hit)
        line_pct = 100.0 * line_hit / len(lines) if lines else 100.0
        branch_pct = 100.0 * branch_hit / len(branches) if branches else 100.0
        total = [total[0] + line_hit, total[1] + len(lines), total[2] + branch_hit, total[3] + len(branches)]
        ok = line_pct >= TARGET and branch_pct >= TARGET
        if not lines and not branches:
            word = "no code"
        else:
            word = "ok" if ok else "BELOW 90%"
        if not ok:
            below.append(unit)
        out.append(f"{unit or '.':22} {line_hit:6}/{len(lines):<8} {line_pct:6.1f}% "
                   f"{branch_hit:6}/{len(branches):<8} {branch_pct:6.1f}%  {word}")
        for (path, number), hit in sorted(line_state.items()):
            if path in files and not hit:
                missed_lines.append(f"{path}:{number} line")
        for (path, number, column, comment), hit in sorted(branch_state.items()):
            if path in files and not hit:
                missed_lines.append(f"{path}:{number} branch {comment} (column {column})")
    out.append(f"{'all':22} {total[0]:6}/{total[1]:<8} {100.0 * total[0] / max(total[1], 1):6.1f}% "
               f"{total[2]:6}/{total[3]:<8} {100.0 * total[2] / max(total[3], 1):6.1f}%")
    out.append("")
    out.append("Exclusions")
    if not rules:
        out.append("  none")
    for rule in rules:
        out.append(f"  {rule['file']} {rule['first']}-{rule['last']} ({rule['points']} lines and branches): {rule['reason']}")

    # Cover points and the first passing test, in list order, that hit each
    names = cover_names()
    first = {}
    for test in counted:
        waiting = [name for name in names if name not in first]
        if not waiting:
            break
        for fields, count in read_points(run_tests.coverage_file(test), "v_user"):
            if count > 0 and fields.get("page", "").startswith("v_user"):
                label = fields.get("o", "")
                if label in waiting and label not in first:
                    first[label] = test["name"]
    out.append("")
    out.append("Cover points")
    missing = []
    hits = 0
    for name in names:
        if name not in user_points:
            out.append(f"  {name:34} NO DATA")
            missing.append(name)
        elif user_points[name] > 0:
            hits += 1
            out.append(f"  {name:34} hit {user_points[name]:>9}  first in {first.get(name, '?')}")
        else:
            out.append(f"  {name:34} MISSED")
    out.append(f"  {hits} of {len(names)} cover points hit")

    text = "\n".join(out) + "\n"
    print(text, end="")
    with open(REPORT, "w") as handle:
        handle.write(text)
    with open(MISSED, "w") as handle:
        handle.write("\n".join(missed_lines) + "\n")
    print(f"coverage: report in {os.path.relpath(REPORT, ROOT)}, missed lines and branches in "
          f"{os.path.relpath(MISSED, ROOT)}")
    if partial:
        fail("partial report, not a result")
    if missing:
        fail("cover points without data: " + " ".join(missing))
    if below:
        fail("below 90% of lines or branches: " + " ".join(below))
    return 0


if __name__ == "__main__":
    sys.exit(main())
