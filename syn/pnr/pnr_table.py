#!/usr/bin/env python3
"""One table of layout figures, a row per design unit."""

import json
import os
import re
import sys

import pnr_units
from pnr_summary import negative, parse_corner_slacks

STAGES = [
    ("1_synth", "netlist"),
    ("2_4_floorplan_pdn", "floorplan"),
    ("3_5_place_dp", "place"),
    ("4_1_cts", "cts"),
    ("5_1_grt", "grt"),
    ("5_2_route", "route"),
    ("6_report", "final"),
]
COLUMNS = ["unit", "instance", "stage", "WC setup", "WC hold", "BC setup", "BC hold", "DRC",
           "unrouted", "cells", "cells um2", "macros", "macros um2", "equivalence", "minutes"]


class Missing(Exception):
    pass


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        raise Missing(f"{path} is missing")


def metric(path, key):
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError:
        raise Missing(f"{path} is not valid JSON")
    if not isinstance(data.get(key), (int, float)):
        raise Missing(f"{path} has no {key}")
    return float(data[key])


def corner_slacks(path):
    """Worst slack per corner and delay, as {(corner, delay): ps}."""
    slacks, problems = parse_corner_slacks(read(path))
    if problems:
        raise Missing(f"{path}: {'; '.join(problems)}")
    return slacks


def route_check(path):
    """Unrouted net count and the router's own verdict from the hook's report."""
    text = read(path)
    count = re.search(r"^unrouted_nets (\d+)$", text, re.M)
    routed = re.search(r"^design_is_routed ([01])$", text, re.M)
    nets = re.search(r"^signal_nets (\d+)$", text, re.M)
    if not (count and routed and nets):
        raise Missing(f"{path} lacks the net count, the unrouted count or the routed flag")
    if int(nets.group(1)) == 0:
        raise Missing(f"{path} counts no signal net")
    return int(count.group(1)), routed.group(1) == "1"


def equivalence(path):
    """Verdict of the equivalence report."""
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError:
        raise Missing(f"{path} is not valid JSON")
    if not isinstance(data.get("verdict"), str):
        raise Missing(f"{path} has no verdict")
    return data["verdict"]


def instance(path):
    """Instance and parameter values that synthesis was given."""
    text = read(path)
    name = re.search(r"^instance (\S+)$", text, re.M)
    values = re.findall(r"^parameter (\w+) (\S+)$", text, re.M)
    if not re.search(r"^module \S+$", text, re.M):
        raise Missing(f"{path} names no module")
    words = [name.group(1) if name else "none"] + [f"{key}={value}" for key, value in values]
    return " ".join(words)


def run_seconds(log, codes):
    """Wall time of layout and equivalence, from the make loop or else from the layout log."""
    if "layout_seconds" in codes and "equivalence_seconds" in codes:
        return codes["layout_seconds"] + codes["equivalence_seconds"]
    text = read(log)
    parts = re.findall(r"^pnr: (?:synthesis|flow) took (\d+) s", text, re.M)
    if len(parts) != 2:
        raise Missing(f"{log} lacks the synthesis or flow time")
    return sum(int(part) for part in parts)


def statuses(path):
    """Exit codes of the layout and equivalence runs, as {step: code}."""
    return {step: int(code) for step, code in re.findall(r"^(\w+) (-?\d+)$", read(path), re.M)}


def unit_row(build, unit):
    """Figures of one unit, and the reasons it fails."""
    work = f"{build}/pnr/{unit}"
    logs = f"{work}/logs/asap7/{unit}/base"
    reports = f"{work}/reports/asap7/{unit}/base"
    row = {"unit": unit}
    problems = []

    def take(column, function, *args):
        try:
            value = function(*args)
        except Missing as error:
            row[column] = "missing"
            problems.append(str(error))
            return None
        return value

    # Instance and values that synthesis was given
    row["instance"] = take("instance", instance, f"{work}/netlist/unit.txt") or "missing"

    # Exit codes written by the make loop
    codes = take("stage", statuses, f"{build}/pnr-status/{unit}.status") or {}
    for step in ("layout", "equivalence"):
        if step not in codes:
            problems.append(f"no exit code of the {step} run")
        elif codes[step] != 0:
            problems.append(f"the {step} run exited {codes[step]}")

    # Last stage that finished
    reached = [label for stage, label in STAGES if os.path.exists(f"{logs}/{stage}.json")]
    row["stage"] = reached[-1] if reached else "none"
    if row["stage"] != STAGES[-1][1]:
        problems.append(f"the flow stopped after {row['stage']}")

    # Timing at both corners
    slacks = take("WC setup", corner_slacks, f"{reports}/6_corner_slack.rpt") or {}
    for corner in ("WC", "BC"):
        for delay, check in (("max", "setup"), ("min", "hold")):
            column = f"{corner} {check}"
            if (corner, delay) not in slacks:
                row[column] = "missing"
                problems.append(f"no {check} slack at corner {corner}")
            else:
                row[column] = f"{slacks[(corner, delay)]:.1f}"
                if negative(slacks[(corner, delay)]):
                    problems.append(f"{check} missed at corner {corner}")

    # Design rules and routed nets after detailed routing
    drc = take("DRC", metric, f"{logs}/5_2_route.json", "detailedroute__route__drc_errors")
    if drc is not None:
        row["DRC"] = f"{int(drc)}"
        if drc != 0:
            problems.append(f"{int(drc)} DRC violations after routing")
    nets = take("unrouted", route_check, f"{reports}/5_route_nets.rpt")
    if nets is not None:
        count, routed = nets
        row["unrouted"] = f"{count}" if routed else f"{count}, open"
        if count != 0 or not routed:
            problems.append(f"{count} nets without a wire, router verdict {'routed' if routed else 'not routed'}")

    # Counts and area after the final report
    for column, key in (("cells", "finish__design__instance__count__stdcell"),
                        ("macros", "finish__design__instance__count__macros")):
        count = take(column, metric, f"{logs}/6_report.json", key)
        if count is not None:
            row[column] = f"{int(count)}"
    for column, key in (("cells um2", "finish__design__instance__area__stdcell"),
                        ("macros um2", "finish__design__instance__area__macros")):
        area = take(column, metric, f"{logs}/6_report.json", key)
        if area is not None:
            row[column] = f"{area:.1f}"

    # Wall time, of which the layout log gives synthesis and flow alone
    seconds = take("minutes", run_seconds, f"{build}/pnr-status/{unit}.log", codes)
    if seconds is not None:
        whole = "layout_seconds" in codes and "equivalence_seconds" in codes
        row["minutes"] = f"{seconds / 60:.1f}" + ("" if whole else " flow")

    # Equivalence of the routed netlist, from the exit code and the checker's report
    verdict = take("equivalence", equivalence, f"{build}/eq/{unit}/report.json")
    if verdict is not None and "equivalence" in codes:
        equal = codes["equivalence"] == 0 and verdict == "EQUIVALENT"
        row["equivalence"] = "equal" if equal else f"{verdict.lower()}, exit {codes['equivalence']}"
        if not equal:
            problems.append(f"equivalence verdict {verdict}")

    for column in COLUMNS:
        row.setdefault(column, "missing")
    return row, problems


def gate_checks(build):
    """Problems of the gate-level test and reset check, from their exit codes."""
    try:
        codes = statuses(f"{build}/pnr-status/gate.status")
    except Missing as error:
        return [str(error)]
    problems = []
    for step, name in (("gate", "gate-level test"), ("gate_reset", "reset check")):
        if step not in codes:
            problems.append(f"no exit code of the {name}")
        elif codes[step] != 0:
            problems.append(f"the {name} exited {codes[step]}")
        else:
            print(f"pnr: {name} on the synthesized hub netlist: passed")
    return problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_table.py BUILD_DIR UNIT...")
    build, units = sys.argv[1], sys.argv[2:]
    rows = []
    failures = 0
    for unit in units:
        row, problems = unit_row(build, unit)
        rows.append(row)
        for problem in problems:
            print(f"pnr: {unit}: {problem}")
        failures += bool(problems)

    # Print the table, slack in ps at the 2222 ps clock
    widths = [max(len(column), *(len(row[column]) for row in rows)) for column in COLUMNS]
    print()
    print("  ".join(column.ljust(width) for column, width in zip(COLUMNS, widths)))
    print("  ".join("-" * width for width in widths))
    for row in rows:
        print("  ".join(row[column].ljust(width) for column, width in zip(COLUMNS, widths)))
    print()

    # Gate-level checks of the synthesized hub
    gate_problems = gate_checks(build)
    for problem in gate_problems:
        print(f"pnr: gate-level checks: {problem}")

    # Say which layouts of the hub were left out of this run
    every = [name for name, *_ in pnr_units.layouts(pnr_units.instances(pnr_units.elaborate()))]
    left_out = [name for name in every if name not in units]
    if left_out:
        print(f"pnr: {len(left_out)} of the {len(every)} layouts of the hub were not run: {' '.join(left_out)}")

    if failures or gate_problems:
        sys.exit(f"pnr: FAIL: {failures} of {len(units)} layouts failed or lack a figure"
                 f"{', and the gate-level checks failed' if gate_problems else ''}")
    scope = "every unit of the hub" if not left_out else f"{len(units)} of the {len(every)} layouts of the hub"
    print(f"pnr: PASS: {len(units)} layouts ({scope}) and the gate-level checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
