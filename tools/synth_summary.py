#!/usr/bin/env python3
"""Summarize the synthesis reports in build/syn against the area targets."""

import re
import sys

OUT = "build/syn"
CELL_AREA_TARGET_UM2 = 50000.0
MACRO_BYTES_TARGET = 28 * 1024


def read(name):
    try:
        with open(f"{OUT}/{name}") as handle:
            return handle.read()
    except OSError:
        sys.exit(f"synth: report {name} is missing")


def main():
    results = read("results.txt")
    cells = read("cells.txt")
    log = read("synth.log")
    total = re.search(r"^area ([0-9.]+)", results, re.M)
    slack = re.search(r"^worst slack (\S+)", results, re.M)
    estimate = re.search(r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); (.*)", log)
    if not total or not slack or not estimate:
        sys.exit("synth: a report line was not found")
    macro_area = 0.0
    macro_bytes = 0
    for count, area, name in re.findall(r"^\s+(\d+)\s+([0-9.]+)\s+(fake\w+)$", cells, re.M):
        words, width = re.search(r"_(\d+)x(\d+)$", name).groups()
        macro_area += float(area)
        macro_bytes += int(count) * int(words) * int(width) // 8
    if macro_area == 0.0:
        sys.exit("synth: no macro was found in the cell report")
    cell_area = float(total.group(1)) - macro_area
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
