#!/usr/bin/env python3
"""Escaped fault groups."""

import collections
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import run_faultsim  # noqa: E402


def group_name(name):
    """A register or port without its bit index and the synthesis suffixes."""
    name = re.sub(r"\$.*$", "", name)
    name = re.sub(r"~.*$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def nearest_targets(circuit):
    """For every node, the nearest register or output port that it feeds."""
    target = {}
    for node in circuit.nodes:
        if node is not None and node.kind == "DFF":
            target[id(node)] = (0, group_name(node.name))
        elif node is not None and node.kind == "output":
            target[id(node)] = (0, "output " + group_name(node.name))
    for node in reversed(list(circuit.topological_order())):
        if id(node) in target:
            continue
        best = None
        for line in node.outs:
            if line is None:
                continue
            found = target.get(id(line.reader))
            if found is not None and (best is None or found[0] + 1 < best[0]):
                best = (found[0] + 1, found[1])
        if best is not None:
            target[id(node)] = best
    return target


def main():
    netlist, report = sys.argv[1], sys.argv[2]
    output = sys.argv[3] if len(sys.argv) > 3 else report.replace(".txt", "_classes.txt")
    run_faultsim.progress(f"grouping the faults of {report}")
    boundary = run_faultsim.Boundary(netlist)
    circuit = boundary.circuit
    target = nearest_targets(circuit)
    by_name = {name: line for line, name in boundary.site_names.items()}
    counts = collections.Counter()
    with open(report) as handle:
        for row in handle:
            if row.startswith("#") or not row.strip():
                continue
            outcome, polarity, name = row.rstrip("\n").split(" ", 2)
            line = by_name.get(name)
            if line is None:
                counts[(outcome, "logic that reaches no output")] += 1
                continue
            reader = circuit.lines[line].reader
            found = target.get(id(reader))
            counts[(outcome, found[1] if found else "nothing")] += 1
    with open(output, "w") as handle:
        handle.write("# Faults by the register or port that their line reaches first\n")
        for (outcome, name), count in counts.most_common():
            handle.write(f"{count:7d} {outcome:9s} {name}\n")
    for (outcome, name), count in counts.most_common(25):
        run_faultsim.progress(f"{count:7d} {outcome:9s} {name}")
    run_faultsim.progress(f"all groups in {output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
