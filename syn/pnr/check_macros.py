#!/usr/bin/env python3
"""Macro models and RAM wrappers against the ASAP7 macro views."""

import argparse
import os
import re
import subprocess
import sys

MODEL_DIR = "rtl/common/macros"
TILE_FILES = ["rtl/common/qtm_ram_1p_tile.sv", "rtl/common/qtm_ram_1r1w_tile.sv"]
MACRO_LIST = "syn/macros.txt"
TILE_SETTINGS = [
    ("qtm_ram_1p_tile", "fakeram7_64x256", ["-GDepth=64", "-GNarrow=0", "-GDataWidth=256"]),
    ("qtm_ram_1p_tile", "fakeram7_64x21", ["-GDepth=64", "-GNarrow=1", "-GDataWidth=21"]),
    ("qtm_ram_1p_tile", "fakeram_256x64", ["-GDepth=256", "-GNarrow=0", "-GDataWidth=64"]),
    ("qtm_ram_1p_tile", "fakeram7_256x32", ["-GDepth=256", "-GNarrow=1", "-GDataWidth=32"]),
    ("qtm_ram_1r1w_tile", "fakeregfile_32x46", ["-GDepth=32", "-GDataWidth=46"]),
    ("qtm_ram_1r1w_tile", "fakeregfile_64x64", ["-GDepth=64", "-GDataWidth=64"]),
    ("qtm_ram_1r1w_tile", "fakeregfile_128x64", ["-GDepth=128", "-GDataWidth=64"]),
]


def fail(message):
    sys.exit(f"macros: FAIL: {message}")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(f"{path} is missing")


def lef_pins(text, name):
    """Signal pins of the LEF macro as {base: (direction, width)}."""
    macro = re.search(rf"^MACRO {name}\b(.*?)^END {name}\b", text, re.M | re.S)
    if not macro:
        fail(f"LEF has no macro {name}")
    bits = {}
    for pin, body in re.findall(r"^\s*PIN (\S+)(.*?)^\s*END \1", macro.group(1), re.M | re.S):
        use = re.search(r"USE (\w+)", body)
        if use and use.group(1) in ("POWER", "GROUND"):
            continue
        direction = re.search(r"DIRECTION (\w+)", body)
        if not direction:
            fail(f"LEF pin {name}/{pin} has no direction")
        match = re.fullmatch(r"(\w+)\[(\d+)\]", pin)
        base, index = (match.group(1), int(match.group(2))) if match else (pin, None)
        bits.setdefault(base, (direction.group(1).lower(), set()))[1].add(index)
    pins = {}
    for base, (direction, indexes) in bits.items():
        if indexes == {None}:
            pins[base] = (direction, 1)
        elif indexes == set(range(len(indexes))):
            pins[base] = (direction, len(indexes))
        else:
            fail(f"LEF bus {name}/{base} has gaps")
    return pins


def liberty_pins(text, name):
    """Pins of the Liberty cell as {base: (direction, width, clock of the output arc)}."""
    widths = {kind: int(width) for kind, width in
              re.findall(r"type\s*\((\w+)\)\s*\{[^}]*?bit_width\s*:\s*(\d+)", text, re.S)}
    cell = text.find(f"cell({name})")
    if cell < 0:
        cell = text.find(f"cell ({name})")
    if cell < 0:
        fail(f"Liberty has no cell {name}")
    body = text[cell:]
    headers = list(re.finditer(r"^\s*(pin|bus)\s*\(\s*(\w+)\s*\)\s*\{", body, re.M))
    pins = {}
    for number, header in enumerate(headers):
        end = headers[number + 1].start() if number + 1 < len(headers) else len(body)
        group = body[header.end():end]
        direction = re.search(r"direction\s*:\s*(\w+)", group)
        if not direction:
            fail(f"Liberty pin {name}/{header.group(2)} has no direction")
        width = 1
        if header.group(1) == "bus":
            kind = re.search(r"bus_type\s*:\s*(\w+)", group)
            if not kind or kind.group(1) not in widths:
                fail(f"Liberty bus {name}/{header.group(2)} has no known bus type")
            width = widths[kind.group(1)]
        clock = None
        if direction.group(1) == "output":
            arc = re.search(r'related_pin\s*:\s*"?(\w+)"?\s*;\s*timing_type\s*:\s*(\w+)', group)
            if not arc:
                fail(f"Liberty output {name}/{header.group(2)} has no timing arc")
            if arc.group(2) != "rising_edge":
                fail(f"Liberty output {name}/{header.group(2)} is {arc.group(2)}, not launched by a clock edge")
            clock = arc.group(1)
        pins[header.group(2)] = (direction.group(1), width, clock)
    return pins


def model_ports(text, name):
    """Ports of the behavioral model as {base: (direction, width, clock of its register)}."""
    module = re.search(rf"module {name}\s*\((.*?)\);(.*?)endmodule", text, re.S)
    if not module:
        fail(f"model {name} has no module of that name")
    ports = {}
    for direction, high, low, port in re.findall(
            r"(input|output)\s+logic\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(\w+)", module.group(1)):
        width = int(high) - int(low) + 1 if high else 1
        ports[port] = [direction, width, None]
    for clock, block in re.findall(r"always_ff\s*@\(posedge (\w+)\)(.*?)(?=always_ff|$)", module.group(2), re.S):
        for target in re.findall(r"(\w+)(?:\[[^\]]*\])?\s*<=", block):
            if target in ports:
                ports[target][2] = clock
    for port, (direction, _, clock) in ports.items():
        if direction == "output" and clock is None:
            fail(f"model {name} output {port} is not a register")
        if direction == "output" and re.search(rf"assign\s+{port}\b", module.group(2)):
            fail(f"model {name} output {port} is also assigned")
    return {port: tuple(value) for port, value in ports.items()}


def tile_connections(paths):
    """Macro instances of the RAM tiles as {macro: set of connected ports}."""
    found = {}
    for path in paths:
        text = read(path)
        for macro, ports in re.findall(r"^\s*(fake\w+)\s+u_macro\s*\((.*?)\);", text, re.M | re.S):
            found[macro] = set(re.findall(r"\.(\w+)\s*\(", ports))
    if not found:
        fail("no macro instance was found in the RAM tiles")
    return found


def lint_tiles(names):
    """Elaborate each tile setting with Verilator, which warns on a port of the wrong width."""
    failures = 0
    models = [f"{MODEL_DIR}/{name}.sv" for name in names]
    for top, macro, settings in TILE_SETTINGS:
        command = ["verilator", "--lint-only", "-Wall", "--top-module", top, *settings, *models, *TILE_FILES]
        try:
            result = subprocess.run(command, capture_output=True, text=True)
        except OSError:
            fail("verilator is missing")
        if result.returncode != 0:
            print(f"macros: {macro}: the tile does not elaborate cleanly at full width:")
            print(result.stderr.strip())
            failures += 1
        else:
            print(f"macros: {macro}: {top} {' '.join(settings)} elaborates without a width warning")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--platform", default=os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"),
                                                           "platforms/asap7"))
    args = parser.parse_args()

    tiles = tile_connections(TILE_FILES)
    listed = re.findall(r"^([a-z]\w*)", read(MACRO_LIST), re.M)
    names = sorted(set(listed) | set(tiles))
    errors = 0
    print(f"macros: checking {len(names)} macros: {' '.join(names)}")

    for name in names:
        lef = lef_pins(read(f"{args.platform}/lef/{name}.lef"), name)
        lib = liberty_pins(read(f"{args.platform}/lib/NLDM/{name}.lib"), name)
        model = model_ports(read(f"{MODEL_DIR}/{name}.sv"), name)
        problems = []

        # Compare names, directions and widths of the three views
        for view, pins in (("LEF", lef), ("Liberty", lib)):
            for port in sorted(set(model) | set(pins)):
                if port not in pins:
                    problems.append(f"model port {port} is not in the {view}")
                elif port not in model:
                    problems.append(f"{view} pin {port} is not in the model")
                elif model[port][:2] != pins[port][:2]:
                    problems.append(f"{port} is {model[port][0]} [{model[port][1]}] in the model, "
                                    f"{pins[port][0]} [{pins[port][1]}] in the {view}")

        # Read latency: one clock edge, from the clock of the Liberty arc
        for port, (direction, _, clock) in lib.items():
            if direction == "output" and port in model and model[port][2] != clock:
                problems.append(f"{port} is registered on {model[port][2]} in the model, "
                                f"launched by {clock} in the Liberty")

        # Wrapper connections
        if name in tiles and tiles[name] != set(model):
            problems.append(f"the RAM tile connects {sorted(tiles[name])}, the model has {sorted(model)}")
        if name not in tiles:
            problems.append("no RAM tile instantiates this macro")

        for problem in problems:
            print(f"macros: {name}: {problem}")
        errors += len(problems)
        if not problems:
            print(f"macros: {name}: {len(model)} ports match the LEF and Liberty, read data one edge after the request")

    covered = {macro for _, macro, _ in TILE_SETTINGS}
    for name in names:
        if name not in covered:
            print(f"macros: {name}: no tile setting elaborates this macro")
            errors += 1
    errors += lint_tiles(names)

    if errors:
        fail(f"{errors} mismatches")
    print("macros: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
