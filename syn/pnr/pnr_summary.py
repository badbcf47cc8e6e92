#!/usr/bin/env python3
"""Layout figures from the reports of one flow run."""

import json
import math
import os
import re
import sys

CORNERS = ("WC", "BC")
HUB = "qtm_top"
SPEC_CLOCK_PERIOD_PS = 2222.0
NAMES_SHOWN = 10
CELL_AREA_TARGET_UM2 = 50000.0
STAGES = [
    ("1_synth", "netlist read"),
    ("2_4_floorplan_pdn", "floorplan"),
    ("3_5_place_dp", "placement"),
    ("4_1_cts", "clock tree"),
    ("5_1_grt", "global route"),
    ("5_2_route", "detailed route"),
    ("6_report", "final report"),
]


def fail(message):
    sys.exit(f"pnr: FAIL: {message}")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        fail(f"report {path} is missing")


def metrics(path, keys):
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError:
        fail(f"report {path} is not valid JSON")
    missing = [key for key in keys if not isinstance(data.get(key), (int, float))]
    if missing:
        fail(f"report {path} has no {', '.join(missing)}")
    return {key: float(data[key]) for key in keys}


def slack_rows(body):
    """Slack of each path group in one slack_only table, or the reason it cannot be read."""
    lines = [line.strip() for line in body.splitlines() if line.strip()]
    if len(lines) < 2 or not re.fullmatch(r"Group\s+Slack", lines[0]) or not re.fullmatch(r"-+", lines[1]):
        return None, "no table of group slacks"
    rows = []
    for line in lines[2:]:
        row = re.fullmatch(r"(\S+)\s+(-?[0-9]+(?:\.[0-9]+)?)", line)
        if not row:
            return None, f"unread line '{line}'"
        rows.append(float(row.group(2)))
    if not rows:
        return None, "no path group"
    return rows, None


def worst(values):
    """Least value, taking -0.0 (a small negative slack after rounding) below 0.0."""
    return min(values, key=lambda value: (value, math.copysign(1.0, value)))


def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


def parse_corner_slacks(text):
    """Worst slack per corner and delay, as {(corner, delay): ps}, and the sections that cannot be read."""
    slacks = {}
    problems = []
    sections = re.split(r"^corner (\w+) path_delay (max|min)\s*$", text, flags=re.M)
    if sections[0].strip():
        problems.append("text before the first section")
    for corner, delay, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        if (corner, delay) in slacks:
            problems.append(f"corner {corner} {delay} twice")
        rows, problem = slack_rows(body)
        if problem:
            problems.append(f"corner {corner} {delay}: {problem}")
        else:
            slacks[(corner, delay)] = worst(rows)
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in slacks and not any(p.startswith(f"corner {corner} {delay}") for p in problems):
                problems.append(f"no section for corner {corner} {delay}")
    return slacks, problems


def corner_slacks(path):
    """Worst slack per corner and delay from the corner report, as {(corner, delay): ps}."""
    slacks, problems = parse_corner_slacks(read(path))
    if problems:
        fail(f"report {path}: {'; '.join(problems)}")
    return slacks


def constraints(path):
    """Clock periods, ports without a delay and end points without a check, from the timer's report."""
    text = read(path)

    def count(key):
        found = re.findall(rf"^{key} (\d+)$", text, re.M)
        if len(found) != 1:
            fail(f"report {path} has {len(found)} lines '{key}', not one")
        return int(found[0])

    def names(key):
        return re.findall(rf"^{key} (\S+)$", text, re.M)

    clocks = [(name, float(period)) for name, period in
              re.findall(r"^clock (\S+) period_ps ([0-9]+\.[0-9]+) sources ?\S*$", text, re.M)]
    if not clocks or count("clocks") != len(clocks):
        fail(f"report {path} lists {len(clocks)} clocks against its clock count")
    found = {"clocks": clocks}
    for direction in ("input", "output"):
        found[f"{direction}_ports"] = count(f"{direction}_ports")
        if found[f"{direction}_ports"] == 0:
            fail(f"report {path} counts no {direction} port")
        for delay in ("max", "min"):
            ports = names(f"{direction}_lacks_{delay}")
            if count(f"{direction}_without_{delay}") != len(ports):
                fail(f"report {path} names {len(ports)} {direction} ports without a {delay} delay against its count")
            found[f"{direction} {delay}"] = ports
    found["endpoints"] = count("endpoints")
    if found["endpoints"] == 0:
        fail(f"report {path} counts no end point")
    for check in ("setup", "hold"):
        pins = names(f"endpoint_lacks_{check}")
        if count(f"endpoints_without_{check}") != len(pins):
            fail(f"report {path} names {len(pins)} end points without a {check} check against its count")
        found[f"endpoints {check}"] = pins
    found["endpoints unloaded"] = names("endpoint_unloaded")
    if count("endpoints_unloaded") != len(found["endpoints unloaded"]):
        fail(f"report {path} names {len(found['endpoints unloaded'])} outputs that drive nothing against its count")
    timer = re.findall(r"^timer_check_setup (pass|fail)$", text, re.M)
    if len(timer) != 1:
        fail(f"report {path} has no verdict of the timer's own constraint check")
    found["timer"] = timer[0] == "pass"
    return found


def plural(count, noun):
    return f"{count} {noun}" if count == 1 else f"{count} {noun}s"


def listed(names):
    shown = " ".join(names[:NAMES_SHOWN])
    return shown + (f" and {len(names) - NAMES_SHOWN} more" if len(names) > NAMES_SHOWN else "")


def period_text(value):
    return f"{value:g} ps"


def verdict(met):
    return "met" if met else "MISSED"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_summary.py WORK_DIR TOP")
    work, top = sys.argv[1], sys.argv[2]
    logs = f"{work}/logs/asap7/{top}/base"
    reports = f"{work}/reports/asap7/{top}/base"
    results = f"{work}/results/asap7/{top}/base"

    # Report the last stage that finished
    reached = [label for stage, label in STAGES if os.path.exists(f"{logs}/{stage}.json")]
    if not reached:
        fail(f"no stage of the flow has finished in {logs}")
    print(f"pnr: {top}: stages finished up to {reached[-1]}, "
          f"GDS {'written' if os.path.exists(f'{results}/6_final.gds') else 'not written'}")

    # Check the clocks, port delays and end points that the routed design's timer holds
    held = constraints(f"{reports}/6_constraints.rpt")
    missed = []
    for name, period in held["clocks"]:
        met = abs(period - SPEC_CLOCK_PERIOD_PS) < 0.001
        print(f"pnr: clock {name} period {period_text(period)} "
              f"(specification {period_text(SPEC_CLOCK_PERIOD_PS)}), {verdict(met)}")
        if not met:
            missed.append(f"clock {name} period {period_text(period)}")
    for direction in ("input", "output"):
        lacking = [port for delay in ("max", "min") for port in held[f"{direction} {delay}"]]
        print(f"pnr: {direction} ports {held[f'{direction}_ports']}, "
              f"without a max {direction} delay {len(held[f'{direction} max'])}, "
              f"without a min {direction} delay {len(held[f'{direction} min'])}, {verdict(not lacking)}")
        for delay in ("max", "min"):
            ports = held[f"{direction} {delay}"]
            if ports:
                print(f"pnr: no {delay} {direction} delay on {listed(ports)}")
                missed.append(f"{delay} {direction} delay on {plural(len(ports), 'port')} ({listed(ports)})")
    untimed = held["endpoints setup"] + held["endpoints hold"]
    unloaded = held["endpoints unloaded"]
    print(f"pnr: timing end points {held['endpoints']}, of them {len(unloaded)} cell or macro outputs that drive "
          f"nothing, left out; without a setup check {len(held['endpoints setup'])}, "
          f"without a hold check {len(held['endpoints hold'])}, {verdict(not untimed)}")
    for check in ("setup", "hold"):
        pins = held[f"endpoints {check}"]
        if pins:
            print(f"pnr: no {check} check at {listed(pins)}")
            missed.append(f"{check} check at {plural(len(pins), 'end point')} ({listed(pins)})")
    print(f"pnr: the timer's own check of port delays and end points: {verdict(held['timer'])}")
    if not held["timer"]:
        missed.append("the timer's check of port delays and end points")

    # Timing at both corners
    clock_text = ", ".join(period_text(period) for _, period in held["clocks"])
    slacks = corner_slacks(f"{reports}/6_corner_slack.rpt")
    for corner in CORNERS:
        print(f"pnr: corner {corner}: setup worst slack {slacks[(corner, 'max')]:.1f} ps, "
              f"hold worst slack {slacks[(corner, 'min')]:.1f} ps")
    for corner, name in (("WC", "slow"), ("BC", "fast")):
        for delay, check in (("max", "setup"), ("min", "hold")):
            met = not negative(slacks[(corner, delay)])
            print(f"pnr: {check} at the {name} corner ({clock_text} clock): {verdict(met)}")
            if not met:
                missed.append(f"{check} at the {name} corner")

    # Design rules after routing
    drc = metrics(f"{logs}/5_2_route.json", ["detailedroute__route__drc_errors"])
    read(f"{reports}/5_route_drc.rpt")
    count = int(drc["detailedroute__route__drc_errors"])
    print(f"pnr: DRC violations after detailed routing: {count}, {verdict(count == 0)}")
    if count != 0:
        missed.append("DRC")

    # Routed nets, from the check written right after detailed routing
    nets_report = f"{reports}/5_route_nets.rpt"
    text = read(nets_report)
    nets = re.search(r"^signal_nets (\d+)$", text, re.M)
    unrouted = re.search(r"^unrouted_nets (\d+)$", text, re.M)
    routed = re.search(r"^design_is_routed ([01])$", text, re.M)
    if not (nets and unrouted and routed):
        fail(f"report {nets_report} lacks the net count, the unrouted count or the routed flag")
    if int(nets.group(1)) == 0:
        fail(f"report {nets_report} counts no signal net")
    all_routed = int(unrouted.group(1)) == 0 and routed.group(1) == "1"
    print(f"pnr: signal nets {nets.group(1)}, without a wire {unrouted.group(1)}, "
          f"every pin joined by the router's check: {'yes' if routed.group(1) == '1' else 'no'}, "
          f"{verdict(all_routed)}")
    if not all_routed:
        missed.append("routed nets")

    # Area
    keys = ["finish__design__instance__utilization", "finish__design__core__area",
            "finish__design__die__area", "finish__design__instance__area__stdcell",
            "finish__design__instance__area__macros"]
    area = metrics(f"{logs}/6_report.json", keys)
    print(f"pnr: utilization {100 * area['finish__design__instance__utilization']:.1f} %, "
          f"core {area['finish__design__core__area']:.1f} um2, die {area['finish__design__die__area']:.1f} um2")
    cell_area = area["finish__design__instance__area__stdcell"]
    if top == HUB:
        note = f"target at most {CELL_AREA_TARGET_UM2:.0f}, {verdict(cell_area <= CELL_AREA_TARGET_UM2)}"
    else:
        note = "one unit, the area target is the hub's"
    print(f"pnr: standard cells {cell_area:.1f} um2 without fill ({note}), "
          f"macros {area['finish__design__instance__area__macros']:.1f} um2")

    # Where the macros of each memory stand
    memories = re.findall(r"^memory (\S+) macros (\d+) widest_gap_um ([0-9.]+) others_between (\d+)$",
                          read(f"{reports}/6_macro_rows.rpt"), re.M)
    for memory, count, gap, between in memories:
        print(f"pnr: memory {memory}: {count} macros, widest gap {float(gap):.1f} um, "
              f"{between} macros of other memories inside its bounding box")
    if missed:
        fail(f"missed: {', '.join(missed)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
