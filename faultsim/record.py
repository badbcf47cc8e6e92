#!/usr/bin/env python3
"""Voter port recording."""

import concurrent.futures
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIMULATOR = os.environ.get("QTM_SIM", os.path.join(ROOT, "tools", "sim.sh"))
DPI_LIB = os.path.join(ROOT, "build", "test", "libqtm_dpi.so")
JOBS = int(os.environ.get("QTM_JOBS", "2"))

# Top-level traffic: TMR with skew, a lagging slice voted out, DMR miscompare
# with probation, DMR halt, and a lone DMR presenter voted out down to simplex
TOP_TESTS = [
    ("top_pio_skew", ["+test=top_pio_skew"]),
    ("top_lag_timeout", ["+test=top_lag_timeout"]),
    ("top_dmr_probation", ["+test=top_dmr_probation"]),
    ("top_dmr_halt", ["+test=top_dmr_halt"]),
    ("top_dmr_lone_presenter", ["+test=top_dmr_lone", "+probation=presenter"]),
]

# Unit cases that force values inside the voter cannot be replayed from its
# ports. The two 1 ms skew cases take 450,000 cycles each and are left out for
# run time; skew_within and skew_past time the same paths with a shorter limit.
UNIT_EXCLUDED = re.compile(r"^(fault_.*|late_.*|fatal_register_stuck|entry_parity|dissent_parity|"
                           r"deadline_parity|control_parity|skew_one_ms_within|skew_one_ms_past)$")

# Only the first random cases, for run time
UNIT_RANDOM = re.compile(r"^random_fault_(\d+)$")
UNIT_RANDOM_CASES = 12


def simulate(name, top, dut, lists, plusargs, outdir):
    record = os.path.join(outdir, name + ".txt")
    log = os.path.join(outdir, name + ".log")
    command = [SIMULATOR, top, "1", dut, DPI_LIB] + lists + plusargs + [f"+voter_dump={record}"]
    if top == "tb_top":
        command.append(f"+fabric_dump={os.path.join(outdir, name + '.fabric.txt')}")
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    passed = result.returncode == 0 and f"TEST PASSED {top}" in text and "TEST FAILED" not in text
    return name, passed, record, log


def trim_unit(record, log, outdir):
    """Keep the unit cases that can be replayed; every case starts in reset."""
    with open(log) as handle:
        names = re.findall(r"^\[\d+\] case (\S+)", handle.read(), re.M)
    with open(record) as handle:
        header = handle.readline()
        rows = handle.readlines()
    starts = [i for i, row in enumerate(rows) if row[0] == "0" and (i == 0 or rows[i - 1][0] != "0")]
    if len(starts) != len(names) + 1:
        sys.exit(f"{record}: {len(starts)} resets for {len(names)} cases")
    kept = []
    left_out = []
    for number, name in enumerate(names):
        random_case = UNIT_RANDOM.match(name)
        if UNIT_EXCLUDED.match(name) or (random_case and int(random_case.group(1)) >= UNIT_RANDOM_CASES):
            left_out.append(name)
            continue
        kept.extend(rows[starts[number]:starts[number + 1]])
    path = os.path.join(outdir, "unit_replayed.txt")
    with open(path, "w") as handle:
        handle.write(header)
        handle.writelines(kept)
    print(f"record: unit testbench, {len(names) - len(left_out)} of {len(names)} cases kept, "
          f"{len(kept)} cycles; left out: {' '.join(left_out)}", flush=True)
    return path


def fabric_margin(outdir):
    """Fewest cycles from a PIO request handshake to a new beat on a fabric port."""
    gaps = []
    path = os.path.join(outdir, "top_pio_latency.fabric.txt")
    with open(path) as handle:
        handle.readline()
        rows = [line.split() for line in handle if line.strip()]
    for cycle, row in enumerate(rows):
        if row[0] != "1":
            continue
        for later in range(cycle, min(cycle + 64, len(rows))):
            rising = int(rows[later][1], 16) & ~int(rows[later - 1][1], 16)
            if rising:
                gaps.append(later - cycle)
                break
    if not gaps:
        sys.exit(f"{path}: no PIO request reached the fabric")
    print(f"record: {len(gaps)} PIO requests reached the fabric {min(gaps)} to {max(gaps)} cycles "
          f"after their handshake", flush=True)
    return min(gaps)


def main():
    outdir = os.path.abspath(sys.argv[1])
    os.makedirs(outdir, exist_ok=True)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--dpi-only"], check=True)
    runs = [("unit", "tb_pio_voter", "qtm_pio_voter",
             ["dv/unit/pio_voter/tb_pio_voter.f", "faultsim/voter_dump.f"], [])]
    runs.append(("top_pio_latency", "tb_top", "qtm_top",
                 ["dv/top/tb_top.f", "faultsim/voter_dump.f", "faultsim/top_dump.f"],
                 ["+test=top_pio_latency"]))
    for name, plusargs in TOP_TESTS:
        runs.append((name, "tb_top", "qtm_top", ["dv/top/tb_top.f", "faultsim/voter_dump.f"], plusargs))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        futures = [pool.submit(simulate, name, top, dut, lists, plusargs, outdir)
                   for name, top, dut, lists, plusargs in runs]
        for future in concurrent.futures.as_completed(futures):
            name, passed, record, log = future.result()
            print(f"record: {name} {'passed' if passed else 'FAILED'}, {os.path.relpath(log, ROOT)}",
                  flush=True)
            if not passed:
                sys.exit(f"record: {name} failed; see {log}")
            results[name] = (record, log)
    unit = trim_unit(*results["unit"], outdir)
    margin = fabric_margin(outdir)
    with open(os.path.join(outdir, "records.txt"), "w") as handle:
        handle.write(f"margin {margin}\n{unit}\n")
        for name, _ in TOP_TESTS:
            handle.write(results[name][0] + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
