#!/usr/bin/env python3
"""Print the standard-cell area of one synthesized unit and its parts, and its worst slacks."""

import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from synth_summary import module_areas, module_children, read, subtree  # noqa: E402


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_unit_summary.py MODULE FOLDER")
    top, folder = sys.argv[1:]
    cells = read(folder, "cells.txt")
    netlist = read(folder, f"{top}.v")
    results = read(folder, "results.txt")
    internal = read(folder, "paths_internal.txt")
    modules = module_areas(cells, top)
    children = module_children(netlist, modules)
    memo = {}

    # Walk the unit two levels down
    def show(name, label, depth):
        area, seq = subtree(name, modules, children, memo)
        print(f"synth: {label:<40} {area:9.0f} {seq:13.0f}")
        if depth > 0:
            for instance, child in sorted(children[name], key=lambda c: -subtree(c[1], modules, children, memo)[0]):
                show(child, f"{label}.{instance}", depth - 1)

    print(f"synth: {'part':<40} {'um2':>9} {'registers um2':>13}")
    show(top, top, 2)
    slack = re.search(r"^worst slack (\S+)", results, re.M)
    worst = re.search(r"^Endpoint (\S+), slack (\S+)\nStartpoint (\S+)", internal, re.M)
    if not slack or not worst:
        sys.exit("synth: a slack line was not found")
    print(f"synth: worst slack before repair, ideal clock: {slack.group(1)} ps")
    print(f"synth: worst slack between registers: {worst.group(2)} ps, "
          f"from {worst.group(3)} to {worst.group(1)}")
    if os.path.exists(os.path.join(folder, "paths_between.txt")):
        between = re.search(r"^Endpoint (\S+), slack (\S+)\nStartpoint (\S+)",
                            read(folder, "paths_between.txt"), re.M)
        if not between:
            sys.exit("synth: paths_between.txt holds no path")
        print(f"synth: worst slack from QTM_PATH_FROM to QTM_PATH_TO: {between.group(2)} ps, "
              f"from {between.group(3)} to {between.group(1)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
