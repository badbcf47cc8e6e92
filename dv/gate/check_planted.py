#!/usr/bin/env python3
"""Reset check against its deliberate test bugs."""

import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "gate", "planted")
REGISTER = r"\u_csr.cmd_i.join_set_q[0]$_SDFF_PP0_"


def fail(message):
    print(f"gate-check: FAIL: {message}")
    sys.exit(1)


def plant_halt_undriven(text):
    top = text.index("\nmodule qtm_top(")
    at = text.find(".Y(halt_o),", top)
    if at < 0:
        fail("no cell drives halt_o in qtm_top")
    return text[:at] + ".Y(halt_o_planted)," + text[at + len(".Y(halt_o),"):]


def plant_register_no_reset(text):
    at = text.find(REGISTER + " ")
    if at < 0:
        fail(f"register {REGISTER} not found")
    end = text.index(");", at)
    cell = text[at:end]
    output = re.search(r"\.QN\(([^)]+)\)", cell)
    data = re.search(r"\.D\(([^)]+)\)", cell)
    if not output or not data:
        fail(f"cannot read the pins of {REGISTER}")
    cell = cell.replace(data.group(0), f".D({output.group(1)})")
    return text[:at] + cell + text[end:]


PLANTS = {"halt_undriven": plant_halt_undriven, "register_no_reset": plant_register_no_reset}


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_planted.py NETLIST")
    with open(sys.argv[1]) as handle:
        netlist = handle.read()
    rows = []
    with open(os.path.join(ROOT, "dv", "gate", "planted.tsv")) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, _, expected = line.rstrip("\n").split("\t")
            rows.append((name, expected))
    if sorted(name for name, _ in rows) != sorted(PLANTS):
        fail("planted.tsv and the plants of this script differ")

    # Plant each bug in its own copy and expect the check to fail on it
    missed = []
    for name, expected in rows:
        folder = os.path.join(BUILD, name)
        os.makedirs(folder, exist_ok=True)
        copy = os.path.join(folder, "qtm_top.v")
        with open(copy, "w") as handle:
            handle.write(PLANTS[name](netlist))
        print(f"gate-check: {name}: running the reset check on {os.path.relpath(copy, ROOT)}", flush=True)
        run = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "gate", "run_gate.py"), copy, "gate_reset_x",
                              "--build", folder],
                             cwd=ROOT, capture_output=True, text=True)
        caught = run.returncode != 0 and expected in run.stdout
        print(f"gate-check: {name}: exit {run.returncode}, "
              f"{'caught' if caught else 'MISSED'} (expected '{expected}' in the output)", flush=True)
        if not caught:
            missed.append(name)
            print(run.stdout)
    if missed:
        fail(f"the reset check missed {', '.join(missed)}")
    print(f"gate-check: the reset check caught all {len(rows)} deliberate test bugs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
