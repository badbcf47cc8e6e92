#!/usr/bin/env python3
"""Layouts of the hub's units, with the parameter values of their instances."""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys

FILE_LIST = "rtl/qtm.f"
TOP = "qtm_top"
ELABORATION = "build/pnr/top_elaboration.json"
LITERAL = re.compile(r"^(?:(\d+)?'s?([bdho]))?([0-9a-fA-F_]+)$")
BASES = {"b": 2, "d": 10, "h": 16, "o": 8}


def fail(message):
    sys.exit(f"pnr-units: FAIL: {message}")


def source_files(path):
    """Source files of a file list, with nested lists expanded."""
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError:
        fail(f"{path} is missing")
    files = []
    for line in text.splitlines():
        words = line.split("//")[0].split()
        if not words or words[0].startswith("+"):
            continue
        if words[0] == "-f" and len(words) == 2:
            files += source_files(words[1])
        elif not words[0].startswith("-"):
            files.append(words[0])
    return files


def modules():
    """Every module that the sources define."""
    names = set()
    for path in source_files(FILE_LIST):
        with open(path) as handle:
            names.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    return names


def elaborate():
    """Elaborate the top once per change of its sources, and return its tree."""
    newest = max(os.path.getmtime(path) for path in source_files(FILE_LIST) + [FILE_LIST])
    if not os.path.exists(ELABORATION) or os.path.getmtime(ELABORATION) < newest:
        if not shutil.which("slang"):
            fail("slang is missing, so the top cannot be elaborated")
        os.makedirs(os.path.dirname(ELABORATION), exist_ok=True)
        partial = f"{ELABORATION}.{os.getpid()}"

        # Leave the macros unknown, because only their wrappers are read here
        command = ["slang", "-q", "-f", FILE_LIST, "--top", TOP, "--ignore-unknown-modules",
                   "--ast-json", partial, "--ast-json-scope", TOP]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stderr.write(result.stdout + result.stderr)
            fail(f"elaboration of {TOP} ended with exit {result.returncode}")
        os.replace(partial, ELABORATION)
    try:
        with open(ELABORATION) as handle:
            return json.load(handle)
    except (OSError, json.JSONDecodeError) as error:
        fail(f"{ELABORATION} cannot be read: {error}")


def integer(name, text):
    """A parameter value as a plain decimal number for synthesis."""
    match = LITERAL.match(text.strip())
    if not match:
        fail(f"parameter {name} has the value {text}, which is not a number")
    base = BASES[match.group(2)] if match.group(2) else 10
    return int(match.group(3).replace("_", ""), base)


def instances(tree):
    """Units of the top in source order, as (instance, module, ((parameter, value), ..))."""
    body = tree.get("body")
    if not isinstance(body, dict) or body.get("name") != TOP:
        fail(f"the elaboration has no body of {TOP}")
    found = []
    for member in body.get("members", []):
        if member.get("kind") != "Instance" or not isinstance(member.get("body"), dict):
            continue
        module = member["body"].get("name", "")
        if not module.startswith("qtm_") or module.endswith("_if"):
            continue
        values = []
        for symbol in member["body"].get("members", []):
            if symbol.get("kind") == "TypeParameter" and symbol.get("isPort"):
                fail(f"{member['name']} takes a type parameter, which synthesis cannot be given")
            if symbol.get("kind") == "Parameter" and symbol.get("isPort") and not symbol.get("isLocal"):
                values.append((symbol["name"], integer(symbol["name"], str(symbol.get("value", "")))))
        found.append((member["name"], module, tuple(values)))
    if not found:
        fail(f"no unit instance was found in {TOP}")
    return found


def layouts(found):
    """One layout per module and set of values, named by module, and by instance where a module has several."""
    sets = {}
    for instance, module, values in found:
        sets.setdefault(module, {}).setdefault(values, instance)
    named = []
    for module, by_values in sets.items():
        for values, instance in by_values.items():
            name = module if len(by_values) == 1 else f"{module}-{instance}"
            named.append((name, module, instance, values))
    return named


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--layout", help="print the module and parameter values of this layout")
    parser.add_argument("--list", action="store_true", help="print every layout with its instance and values")
    parser.add_argument("--check", nargs="+", metavar="LAYOUT", help="fail unless each name can be laid out")
    arguments = parser.parse_args()
    named = layouts(instances(elaborate()))

    # Accept a layout, the top, or a module below the units, as --layout does
    if arguments.check:
        laid_out = {module for _, module, *_ in named}
        names = {name for name, *_ in named}
        known = modules()
        unknown = [name for name in arguments.check
                   if name not in names and (name in laid_out or name not in known)]
        if unknown:
            fail(f"{' '.join(unknown)} {'is' if len(unknown) == 1 else 'are'} no layout of {TOP}; "
                 f"the layouts are {' '.join(n for n, *_ in named)}")
        return 0

    # Print the module and values of one layout, a line each
    if arguments.layout:
        for name, module, instance, values in named:
            if name == arguments.layout:
                print(f"module {module}")
                print(f"instance {instance}")
                for parameter, value in values:
                    print(f"parameter {parameter} {value}")
                return 0

        # Take the top, or a module below the units, with its own defaults
        names = [name for name, module, *_ in named if module == arguments.layout]
        if names or arguments.layout not in modules():
            fail(f"{arguments.layout} is no layout of {TOP}; the layouts are {' '.join(n for n, *_ in named)}")
        print(f"module {arguments.layout}")
        if arguments.layout != TOP:
            print(f"pnr-units: {arguments.layout} is no unit of {TOP}, so its parameters keep their defaults",
                  file=sys.stderr)
        return 0

    if arguments.list:
        for name, module, instance, values in named:
            settings = " ".join(f"{parameter}={value}" for parameter, value in values)
            print(f"{name} {instance} {settings}".rstrip())
        return 0
    print(" ".join(name for name, *_ in named))
    return 0


if __name__ == "__main__":
    sys.exit(main())
