#!/usr/bin/env python3
"""Fault simulation flow check."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import run_faultsim  # noqa: E402
from run_faultsim import progress  # noqa: E402

# Deliberate test bugs: faults whose class is known, and a copy of the netlist
# with the request valid tied low, which the good machine check must refuse
EXPECTED = [
    ("output tx_valid_o", 0, "escaped"),
    ("output tx_valid_o", 1, "escaped"),
    ("output freeze_o", 1, "flagged"),
    ("output freeze_o", 0, "escaped"),
]


def classify(boundary, faults, record, margin):
    args = argparse.Namespace(margin=margin, halt_latency=3)
    data = run_faultsim.stimulus(boundary, [record])
    escaped, differed, extra, _, _, mismatches, _ = run_faultsim.run_batch(boundary, faults, 1, data, args,
                                                                        good_check=True)
    escaped = run_faultsim.bits(escaped, len(faults))
    differed = run_faultsim.bits(differed, len(faults))
    extra = run_faultsim.bits(extra, len(faults))
    outcomes = ["escaped" if escaped[i] else "flagged" if differed[i] or extra[i] else "masked"
                for i in range(len(faults))]
    return outcomes, mismatches


def main():
    netlist, record, workdir = sys.argv[1], sys.argv[2], sys.argv[3]
    os.makedirs(workdir, exist_ok=True)
    failures = 0

    # Planted faults on the product netlist
    boundary = run_faultsim.Boundary(netlist)
    faults = []
    for ending, value, expected in EXPECTED:
        lines = [line for line, name in boundary.site_names.items() if name.endswith(" -> " + ending)]
        if len(lines) != 1:
            sys.exit(f"check: {len(lines)} fault sites end in {ending}")
        faults.append((lines[0], value))
    outcomes, mismatches = classify(boundary, faults, record, 6)
    if mismatches:
        progress(f"check: FAILED, the product netlist differs from the RTL on {sorted(mismatches)}")
        failures += 1
    for (ending, value, expected), outcome in zip(EXPECTED, outcomes):
        word = "ok" if outcome == expected else "FAILED"
        failures += outcome != expected
        progress(f"check: planted sa{value} on {ending}: {outcome}, expected {expected}, {word}")

    # Planted bug in a copy of the netlist
    with open(netlist) as handle:
        text = handle.read()
    planted, count = re.subn(r"\.(Y|QN|CON|SN|H|L)\(tx_valid_o\)", r".\1(planted_tx_valid)", text)
    if count != 1:
        sys.exit(f"check: tx_valid_o is driven {count} times in {netlist}")
    planted = planted.replace("endmodule", "  wire planted_tx_valid;\n  assign tx_valid_o = 1'b0;\nendmodule", 1)
    copy = os.path.join(workdir, "planted_tx_valid.v")
    with open(copy, "w") as handle:
        handle.write(planted)
    boundary = run_faultsim.Boundary(copy)
    _, mismatches = classify(boundary, [], record, 6)
    if "tx_valid_o" in mismatches:
        progress(f"check: planted tie of tx_valid_o in a copy: refused by the good machine check, ok")
    else:
        progress("check: planted tie of tx_valid_o in a copy: not seen, FAILED")
        failures += 1

    progress(f"check: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
