#!/usr/bin/env python3
"""Design units instantiated in the hub, in the order of the top file."""

import os
import re
import sys

FILE_LIST = "rtl/qtm.f"
TOP = "qtm_top"


def fail(message):
    sys.exit(f"pnr-units: FAIL: {message}")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(f"{path} is missing")


def source_files(path):
    """Source files of a file list, with nested lists expanded."""
    files = []
    for line in read(path).splitlines():
        words = line.split("//")[0].split()
        if not words or words[0].startswith("+"):
            continue
        if words[0] == "-f" and len(words) == 2:
            files += source_files(words[1])
        elif not words[0].startswith("-"):
            files.append(words[0])
    return files


def main():
    modules = {}
    for path in source_files(FILE_LIST):
        for name in re.findall(r"^\s*module\s+(\w+)", read(path), re.M):
            modules[name] = path
    if TOP not in modules:
        fail(f"no module {TOP} in {FILE_LIST}")

    # Take every module that the top instantiates, once each
    text = re.sub(r"//.*", "", read(modules[TOP]))
    units = []
    for name in re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M):
        if name in modules and name != TOP and name not in units:
            units.append(name)
    if not units:
        fail(f"no unit instance was found in {modules[TOP]}")
    print(" ".join(units))
    return 0


if __name__ == "__main__":
    sys.exit(main())
