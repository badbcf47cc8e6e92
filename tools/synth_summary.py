#!/usr/bin/env python3
"""Summarize the synthesis reports in build/syn against the area targets."""

import re
import sys

OUT = "build/syn"
HIER_OUT = "build/syn/hier"
CELL_AREA_TARGET_UM2 = 50000.0
MACRO_BYTES_TARGET = 28 * 1024
# Children of a unit get a row of their own from this area up
CHILD_ROW_UM2 = 250.0


def read(folder, name):
    try:
        with open(f"{folder}/{name}") as handle:
            return handle.read()
    except OSError:
        sys.exit(f"synth: report {folder}/{name} is missing")


def macro_figures(cells):
    """Area and bytes of the SRAM macros in a cell report."""
    area = 0.0
    size = 0
    for count, cell_area, name in re.findall(r"^\s+(\d+)\s+([0-9.]+)\s+(fake\w+)$", cells, re.M):
        words, width = re.search(r"_(\d+)x(\d+)$", name).groups()
        area += float(cell_area)
        size += int(count) * int(words) * int(width) // 8
    return area, size


def module_areas(cells, top="qtm_top"):
    """Own standard-cell and register area of each module of a hierarchical cell report."""
    modules = {}
    blocks = re.split(r"^=== (.+) ===$", cells, flags=re.M)
    for name, body in zip(blocks[1::2], blocks[2::2]):
        if name == "design hierarchy":
            continue
        total = re.search(r"Chip area for module '\\?(\S+)': ([0-9.]+)", body)
        seq = re.search(r"of which used for sequential elements: ([0-9.]+)", body)
        if not total or not seq or total.group(1) != name:
            sys.exit(f"synth: the area lines of module {name} were not found")
        macro_area, _ = macro_figures(body)
        modules[name] = (float(total.group(2)) - macro_area, float(seq.group(1)))
    if top not in modules:
        sys.exit(f"synth: the hierarchical cell report has no {top}")
    return modules


def module_children(netlist, modules):
    """Instances of kept modules inside each module of the hierarchical netlist."""
    children = {}
    current = None
    for line in netlist.splitlines():
        if line.startswith("module "):
            current = re.match(r"module (\S+?)\(", line).group(1)
            children[current] = []
            continue
        match = re.match(r"^  (\S+) (\\\S+|\S+)\s*\($", line)
        if current and match and match.group(1) in modules:
            children[current].append((match.group(2).lstrip("\\"), match.group(1)))
    missing = [name for name in modules if name not in children]
    if missing:
        sys.exit(f"synth: modules without a netlist body: {' '.join(missing[:5])}")
    return children


def subtree(name, modules, children, memo):
    """Standard-cell and register area of a module with everything below it."""
    if name not in memo:
        own, seq = modules[name]
        for _, child in children[name]:
            child_own, child_seq = subtree(child, modules, children, memo)
            own += child_own
            seq += child_seq
        memo[name] = (own, seq)
    return memo[name]


def unit_table():
    """Rows of units and their larger children, from the run that kept the hierarchy."""
    cells = read(HIER_OUT, "cells.txt")
    netlist = read(HIER_OUT, "qtm_top.v")
    modules = module_areas(cells)
    children = module_children(netlist, modules)
    memo = {}
    total, total_seq = subtree("qtm_top", modules, children, memo)
    rows = []
    units = sorted(children["qtm_top"], key=lambda unit: -subtree(unit[1], modules, children, memo)[0])
    for instance, module in units:
        area, seq = subtree(module, modules, children, memo)
        rows.append((instance, area, seq))
        parts = sorted(children[module], key=lambda part: -subtree(part[1], modules, children, memo)[0])
        for part_instance, part_module in parts:
            part_area, part_seq = subtree(part_module, modules, children, memo)
            if part_area >= CHILD_ROW_UM2:
                rows.append((f"  {instance}.{part_instance}", part_area, part_seq))
    own, own_seq = modules["qtm_top"]
    rows.append(("(top-level logic)", own, own_seq))
    return rows, total, total_seq


def main():
    results = read(OUT, "results.txt")
    cells = read(OUT, "cells.txt")
    log = read(OUT, "synth.log")
    total = re.search(r"^area ([0-9.]+)", results, re.M)
    slack = re.search(r"^worst slack (\S+)", results, re.M)
    estimate = re.search(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); (.*)", log)
    if not total or not slack or not estimate:
        sys.exit("synth: a report line was not found")
    macro_area, macro_bytes = macro_figures(cells)
    if macro_area == 0.0:
        sys.exit("synth: no macro was found in the cell report")
    cell_area = float(total.group(1)) - macro_area

    rows, hier_total, hier_seq = unit_table()
    width = max(len(row[0]) for row in rows)
    print(f"synth: standard cells by unit, from the run that kept the hierarchy ({HIER_OUT})")
    print(f"synth:   {'unit':<{width}}  {'um2':>9}  {'share':>6}  {'registers um2':>13}")
    for name, area, seq in rows:
        print(f"synth:   {name:<{width}}  {area:9.0f}  {100.0 * area / hier_total:5.1f}%  {seq:13.0f}")
    print(f"synth:   {'total':<{width}}  {hier_total:9.0f}  {100.0:5.1f}%  {hier_seq:13.0f}")
    print(f"synth: flat run ({OUT}):")
    print(f"synth: {estimate.group(1)} cells, {estimate.group(2)} registers")
    print(f"synth: standard cells {cell_area:.0f} um2 (target at most {CELL_AREA_TARGET_UM2:.0f}), "
          f"{'met' if cell_area <= CELL_AREA_TARGET_UM2 else 'MISSED'}")
    print(f"synth: SRAM macros {macro_bytes} bytes, {macro_area:.0f} um2 (target at most "
          f"{MACRO_BYTES_TARGET} bytes), {'met' if macro_bytes <= MACRO_BYTES_TARGET else 'MISSED'}")
    print(f"synth: clock 2222 ps: {estimate.group(4)}")
    print(f"synth: worst slack before repair, ideal clock: {slack.group(1)} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
