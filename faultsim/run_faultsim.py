#!/usr/bin/env python3
"""Voter stuck-at fault simulation."""

import argparse
import multiprocessing
import os
import re
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kyupy import verilog, sim  # noqa: E402

import asap7_cells  # noqa: E402
import fault_kernel  # noqa: E402
from kyupy import numba  # noqa: E402

ONES = np.uint64(0xFFFFFFFFFFFFFFFF)

# Data outputs and the valid that makes them count
QUALIFIERS = {
    "tx_req_o": "tx_valid_o",
    "tx_pio_o": "tx_valid_o",
    "tx_port_o": "tx_valid_o",
    "local_req_write_o": "local_req_valid_o",
    "local_req_addr_o": "local_req_valid_o",
    "local_req_wdata_o": "local_req_valid_o",
    "local_req_slice_wdata_o": "local_req_valid_o",
    "local_req_strb_o": "local_req_valid_o",
    "rdval_op_o": "rdval_valid_o",
    "decided_op_o": "decided_o",
}

# Output groups that an escaped fault is charged to
GROUPS = (("tx_", "requests to the transmitters"), ("local_", "hub register accesses"),
          ("rdval_", "read values to the slices"), ("slice_ready_", "slice op handshakes"),
          ("voteout_", "vote-outs and halt requests"), ("evt_", "events"),
          ("decided_", "decided ops shown to the join logic"))

# Outputs that belong to the checkers, not to the voter's traffic
CHECK_OUTPUTS = ("freeze_o", "halt_o")


def progress(message):
    print(f"faultsim: {message}", flush=True)


def split_name(name):
    """'bus[3]' gives ('bus', 3), 'bit' gives ('bit', 0)."""
    if name.endswith("]") and "[" in name:
        base, index = name[:-1].split("[", 1)
        return base, int(index)
    return name, 0


def load_record(path):
    """Read one port record into a dict of name -> bool array [cycles, width]."""
    with open(path) as handle:
        header = handle.readline().split()
        columns = []
        for word in header:
            name, width = word.split(":")
            columns.append((name, int(width)))
        tokens = [line.split() for line in handle if line.strip()]
    if not tokens:
        sys.exit(f"{path}: no cycles recorded")
    values = {}
    for position, (name, width) in enumerate(columns):
        nibbles = (width + 3) // 4
        text = []
        for number, row in enumerate(tokens):
            if len(row) != len(columns):
                sys.exit(f"{path}:{number + 2}: {len(row)} values, expected {len(columns)}")
            word = row[position]
            if any(ch in "xXzZ" for ch in word):
                sys.exit(f"{path}:{number + 2}: unknown value in {name}")
            text.append(word.rjust(nibbles, "0")[-nibbles:])
        raw = np.frombuffer(bytes.fromhex("".join(t if len(t) % 2 == 0 else "0" + t for t in text)),
                            dtype=np.uint8)
        per_row = (nibbles + 1) // 2
        bits = np.unpackbits(raw.reshape(len(tokens), per_row), axis=1)[:, ::-1]
        values[name] = bits[:, :width].astype(bool)
    return values


class Boundary:
    """The netlist, its fault sites and the simulation ops."""

    def __init__(self, netlist):
        # Refuse a cell that the function table does not know
        with open(netlist) as handle:
            kinds = set(re.findall(r"^\s*(\w+_ASAP7_75t_\w+)\s", handle.read(), re.M))
        unknown = sorted(kind for kind in kinds if kind not in asap7_cells.ASAP7_RVT.cells)
        if unknown:
            sys.exit(f"{netlist}: cells without a function in the table: {' '.join(unknown)}")
        self.circuit = verilog.load(netlist, tlib=asap7_cells.ASAP7_RVT)
        circuit = self.circuit
        tlib = asap7_cells.ASAP7_RVT

        # Name every line at a cell pin before the cells are replaced by primitives
        for line in circuit.lines:
            driver, reader = line.driver, line.reader
            if driver.kind == "__fork__":
                if reader.kind == "__fork__":
                    continue
                if reader.kind in tlib.cells:
                    pin = tlib.pin_name(reader.kind, line.reader_pin)
                    if pin == "CLK":
                        continue
                    where = f"{reader.name}/{pin}"
                else:
                    where = f"output {reader.name}"
                line.site = f"{driver.name} -> {where}"
                if len(driver.outs) == 1 and driver.ins[0] is not None:
                    line.stem = driver.ins[0]
            else:
                line.site = reader.name if reader.kind == "__fork__" else driver.name
        self.gates = []
        for node in circuit.cells.values():
            if node.kind in tlib.cells:
                ins = [line for line in node.ins if line is not None]
                outs = [line for line in node.outs if line is not None]
                self.gates.append((node.kind, ins, outs))
        circuit.resolve_tlib_cells(tlib)

        # Drop the logic that reaches no output and no register, which kyupy cannot order
        sequential = set(id(node) for node in circuit.s_nodes)
        reached = set()
        stack = [node.ins[0] for node in circuit.s_nodes if len(node.ins) > 0]
        while stack:
            line = stack.pop()
            if line is None or id(line) in reached:
                continue
            reached.add(id(line))
            if id(line.driver) not in sequential:
                stack.extend(line.driver.ins)
        self.unobservable = []
        for line in [line for line in circuit.lines if line is not None and id(line) not in reached]:
            if hasattr(line, "site"):
                self.unobservable.append(line.site)
            line.remove()
        self.ops = sim.SimOps(circuit, c_reuse=False, strip_forks=False)
        ops = self.ops

        # Translate the ops from line indices to value locations
        self.op_kind = ops.ops[:, 0].astype(np.int64)
        unknown = set(self.op_kind.tolist()) - set(fault_kernel.KNOWN)
        if unknown:
            sys.exit(f"primitives that the kernel cannot evaluate: {sorted(unknown)}")
        self.op_loc = ops.c_locs[ops.ops[:, 1:6]].astype(np.int64)
        if (self.op_loc[:, :2] < 0).any():
            sys.exit("an op reads or writes a line without a value location")
        # The clock pins of the registers have no value; their ops never read them
        self.op_loc[self.op_loc < 0] = int(ops.c_locs[ops.zero_idx])
        self.op_of_line = {int(line): index for index, line in enumerate(ops.ops[:, 1])}
        self.op_of_location = {int(location): index for index, location in enumerate(self.op_loc[:, 0])}

        # Ports by name and bit
        self.inputs = {}
        self.outputs = {}
        for position, node in enumerate(circuit.io_nodes):
            base, bit = split_name(node.name)
            if len(node.outs) > 0:
                self.inputs[(base, bit)] = int(ops.c_locs[ops.ppi_offset + position])
            if len(node.ins) > 0:
                self.outputs[(base, bit)] = int(ops.c_locs[ops.ppo_offset + position])
        self.state_ppi = ops.ppi_c_locs.astype(np.int64)
        self.state_ppo = ops.ppo_c_locs.astype(np.int64)
        self.zero = int(ops.c_locs[ops.zero_idx])
        self.locations = int(ops.c_len)
        self.line_count = len(circuit.lines)

        # Fanout branches read their stem unless a fault sits on the branch
        self.redirect = np.arange(self.locations, dtype=np.int64)

        def stem(line):
            while line.driver.kind == "__fork__" and line.driver.ins[0] is not None:
                line = line.driver.ins[0]
            return line

        self.branch_op = np.zeros(len(self.op_kind), dtype=np.bool_)
        for index, line_index in enumerate(ops.ops[:, 1]):
            line = circuit.lines[int(line_index)]
            if line.driver.kind == "__fork__":
                self.branch_op[index] = True
                self.redirect[ops.c_locs[line.index]] = ops.c_locs[stem(line).index]
        inputs = self.op_loc[:, 1:]
        self.static_inputs = self.redirect[inputs]
        self.branch_readers = {}
        for index, column in zip(*np.nonzero(self.static_inputs != inputs)):
            self.branch_readers.setdefault(int(inputs[index, column]), []).append((index, column))

        # Ops that read each location, for the event-driven pass
        readers = [[] for _ in range(self.locations)]
        for index in range(len(self.op_kind)):
            for location in set(self.static_inputs[index].tolist()):
                if location != self.zero:
                    readers[location].append(index)
        self.fanout_start = np.zeros(self.locations + 1, dtype=np.int64)
        self.fanout_start[1:] = np.cumsum([len(entry) for entry in readers])
        self.fanout_ops = np.array([index for entry in readers for index in entry], dtype=np.int64)

        # Fault sites are the pin lines that an op writes
        self.sites = [line.index for line in circuit.lines if line is not None and hasattr(line, "site")]
        unwritten = [line for line in self.sites if line not in self.op_of_line]
        if unwritten:
            sys.exit(f"{len(unwritten)} fault sites are written by no op")
        self.site_location = {line: int(self.redirect[ops.c_locs[line]]) for line in self.sites}
        self.site_names = {line.index: line.site for line in circuit.lines
                           if line is not None and hasattr(line, "site")}
        self.single_reader = {line.index: line.stem.index for line in circuit.lines
                              if line is not None and hasattr(line, "stem")
                              and line.stem.circuit is not None and hasattr(line.stem, "site")}

    def collapse(self):
        """Equivalent stuck-at faults: nets with one reader, and the inputs of simple gates."""
        parent = {}
        for line in self.sites:
            parent[(line, 0)] = (line, 0)
            parent[(line, 1)] = (line, 1)

        def find(fault):
            while parent[fault] != fault:
                parent[fault] = parent[parent[fault]]
                fault = parent[fault]
            return fault

        def join(kept, dropped):
            if kept in parent and dropped in parent:
                a, b = find(kept), find(dropped)
                if a != b:
                    parent[b] = a

        # Stem and branch of a net with one reader
        for branch, stem in self.single_reader.items():
            join((stem, 0), (branch, 0))
            join((stem, 1), (branch, 1))

        # Controlling input values of inverters, buffers and one-level gates
        rules = (("INV", None, 1), ("HB1", None, 0), ("BUF", None, 0), ("AND", 0, 0),
                 ("NAND", 0, 1), ("OR", 1, 1), ("NOR", 1, 0))
        for kind, in_lines, out_lines in self.gates:
            ins = [line.index for line in in_lines if line.circuit is not None]
            outs = [line.index for line in out_lines if line.circuit is not None]
            if len(outs) != 1 or kind.startswith(("AND5", "NAND5", "OR5", "NOR5")):
                continue
            for prefix, control, result in rules:
                if kind.startswith(prefix):
                    for line in ins:
                        if control is None:
                            join((outs[0], 0 ^ result), (line, 0))
                            join((outs[0], 1 ^ result), (line, 1))
                        else:
                            join((outs[0], result), (line, control))
                    break
        faults = sorted({find(fault) for fault in parent})
        return faults, len(parent)


def stimulus(boundary, records):
    """Input bits, recorded output bits and segment starts over every record."""
    input_keys = sorted(boundary.inputs)
    output_keys = sorted(key for key in boundary.outputs if key[0] not in CHECK_OUTPUTS)
    inputs = []
    outputs = []
    for path in records:
        values = load_record(path)
        cycles = len(next(iter(values.values())))
        block = np.zeros((cycles, len(input_keys)), dtype=bool)
        for column, (base, bit) in enumerate(input_keys):
            if base == "clk_i":
                continue
            if base not in values:
                sys.exit(f"{path}: input {base} not recorded")
            block[:, column] = values[base][:, bit]
        inputs.append(block)
        block = np.zeros((cycles, len(output_keys)), dtype=bool)
        for column, (base, bit) in enumerate(output_keys):
            if base not in values:
                sys.exit(f"{path}: output {base} not recorded")
            block[:, column] = values[base][:, bit]
        outputs.append(block)
        progress(f"{path}: {cycles} cycles")
    inputs = np.concatenate(inputs)
    outputs = np.concatenate(outputs)
    reset_column = input_keys.index(("rst_ni", 0))
    in_reset = ~inputs[:, reset_column]
    starts = np.flatnonzero(in_reset & ~np.concatenate([[False], in_reset[:-1]]))
    return input_keys, output_keys, inputs, outputs, set(int(start) for start in starts)


def qualifier_locations(boundary, keys, read_location):
    """The valid that each output bit is counted under, -1 for always."""
    locations = []
    for base, bit in keys:
        if base in QUALIFIERS:
            locations.append(read_location(boundary.outputs[(QUALIFIERS[base], 0)]))
        elif base == "slice_ready_o":
            locations.append(boundary.inputs[("slice_valid_i", bit)])
        elif base == "voteout_reason_o":
            locations.append(-2)
        elif base == "evt_o" and bit < 29:
            locations.append(read_location(boundary.outputs[("evt_o", 29)]))
        else:
            locations.append(-1)
    return np.array(locations, dtype=np.int64)


def run_batch(boundary, faults, slots_first, stimulus_data, args, good_check):
    """Simulate the good machine and one batch of faults over every cycle."""
    input_keys, output_keys, inputs, recorded, starts = stimulus_data
    machines = len(faults) + 1
    words = (machines + 63) // 64
    values = np.zeros((boundary.locations, words), dtype=np.uint64)
    pending = np.zeros(len(boundary.op_kind), dtype=np.bool_)

    # Place each fault in its own machine, after the op that writes its line
    order = sorted(range(len(faults)), key=lambda i: boundary.op_of_line[faults[i][0]])
    inject_op = np.array([boundary.op_of_line[faults[i][0]] for i in order], dtype=np.int64)
    inject_word = np.array([(i + 1) // 64 for i in order], dtype=np.int64)
    inject_clear = np.array([np.uint64(1) << np.uint64((i + 1) % 64) for i in order], dtype=np.uint64)
    inject_set = np.array([inject_clear[n] if faults[i][1] else np.uint64(0)
                           for n, i in enumerate(order)], dtype=np.uint64)
    operations = len(boundary.op_kind)
    inject_start = np.searchsorted(inject_op, np.arange(operations), side="left").astype(np.int64)
    inject_end = np.searchsorted(inject_op, np.arange(operations), side="right").astype(np.int64)
    # Give each faulted branch its own value, read by its reader alone
    enabled = ~boundary.branch_op
    inputs_of_ops = boundary.static_inputs.copy()
    def feed(location, source):
        # Readers behind further fanout points read the faulted branch too
        for reader, column in boundary.branch_readers.get(location, []):
            inputs_of_ops[reader, column] = source
            if boundary.branch_op[reader] and not enabled[reader]:
                feed(int(boundary.op_loc[reader, 0]), source)

    for line, _ in faults:
        op = boundary.op_of_line[line]
        if boundary.branch_op[op]:
            enabled[op] = True
    for line, _ in faults:
        op = boundary.op_of_line[line]
        if boundary.branch_op[op]:
            feed(int(boundary.op_loc[op, 0]), int(boundary.op_loc[op, 0]))
    ops = np.concatenate([boundary.op_kind[:, None], boundary.op_loc[:, :1], inputs_of_ops],
                         axis=1).astype(np.int64)
    seen_one = np.zeros(boundary.locations, dtype=np.bool_)
    seen_zero = np.zeros(boundary.locations, dtype=np.bool_)

    def read_location(location):
        op = boundary.op_of_location.get(location, -1)
        return location if op < 0 or enabled[op] else int(boundary.redirect[location])

    pi_locations = np.array([boundary.inputs[key] for key in input_keys], dtype=np.int64)
    po_locations = np.array([read_location(boundary.outputs[key]) for key in output_keys], dtype=np.int64)
    state_ppo = np.array([read_location(location) for location in boundary.state_ppo], dtype=np.int64)
    qualifiers = qualifier_locations(boundary, output_keys, read_location)
    reason_rows = np.array([i for i, key in enumerate(output_keys) if key[0] == "voteout_req_o"])
    plain = qualifiers != -2
    group_of = np.array([next(g for g, (prefix, _) in enumerate(GROUPS) if key[0].startswith(prefix))
                         for key in output_keys])
    group_outputs = [po_locations[plain & (group_of == g)] for g in range(len(GROUPS))]
    group_qualifiers = [qualifiers[plain & (group_of == g)] for g in range(len(GROUPS))]
    voteout_group = [g for g, (prefix, _) in enumerate(GROUPS) if prefix == "voteout_"][0]
    reason_outputs = po_locations[~plain]
    freeze = read_location(boundary.outputs[("freeze_o", 0)])
    halt_request = read_location(boundary.outputs[("voteout_halt_o", 0)])
    request_locations = po_locations[reason_rows]

    # Where each output's qualifier was recorded, for the good machine check
    output_column = {location: i for i, location in enumerate(po_locations)}
    input_column = {location: i for i, location in enumerate(pi_locations)}

    def check_valid(i, cycle, values):
        location = qualifiers[i]
        if location == -1:
            return True
        if location == -2:
            return bool(recorded[cycle][reason_rows].any()) or any(
                bool(values[request, 0] & np.uint64(1)) for request in request_locations)
        if location in input_column:
            return bool(inputs[cycle][input_column[location]])
        return bool(recorded[cycle][output_column[location]]) or bool(values[location, 0] & np.uint64(1))

    margin = args.margin
    latency = args.halt_latency
    difference = np.zeros(words, dtype=np.uint64)
    reason_difference = np.zeros(words, dtype=np.uint64)
    group_difference = np.zeros((len(GROUPS), words), dtype=np.uint64)
    history = np.zeros((margin + 1, words), dtype=np.uint64)
    group_history = np.zeros((margin + 1, len(GROUPS), words), dtype=np.uint64)
    charged = np.zeros((len(GROUPS) + 1, words), dtype=np.uint64)
    halt_history = np.zeros((latency + 1, words), dtype=np.uint64)
    raised = np.zeros(words, dtype=np.uint64)
    escaped = np.zeros(words, dtype=np.uint64)
    differed = np.zeros(words, dtype=np.uint64)
    extra_freeze = np.zeros(words, dtype=np.uint64)
    waiting = 0
    mismatches = {}
    retired = np.zeros(words, dtype=np.uint64)
    slot_word = inject_word
    slot_bit = inject_clear.copy()

    for cycle in range(len(inputs)):
        # Close the segment: differences not yet due are judged now
        if cycle in starts:
            for k in range(min(waiting, margin)):
                escaped |= history[(cycle - 1 - k) % (margin + 1)] & ~raised
                charged[:len(GROUPS)] |= group_history[(cycle - 1 - k) % (margin + 1)] & ~raised
            history[:] = 0
            group_history[:] = 0
            halt_history[:] = 0
            raised[:] = 0
            waiting = 0

        fault_kernel.load_inputs(values, pending, boundary.fanout_start, boundary.fanout_ops,
                                 pi_locations, inputs[cycle])
        fault_kernel.step(ops, values, pending, enabled, boundary.fanout_start, boundary.fanout_ops,
                          inject_start, inject_end, inject_word, inject_clear, inject_set,
                          seen_one, seen_zero, cycle == 0)
        for g in range(len(GROUPS)):
            fault_kernel.compare(values, group_outputs[g], group_qualifiers[g], group_difference[g])

        # The reason counts only with a vote-out in either machine
        if reason_outputs.size:
            any_request = np.zeros(words, dtype=np.uint64)
            good_request = False
            for location in request_locations:
                any_request |= values[location]
                good_request = good_request or bool(values[location, 0] & np.uint64(1))
            if good_request:
                any_request[:] = ONES
            fault_kernel.compare(values, reason_outputs, np.full(len(reason_outputs), -1, dtype=np.int64),
                                 reason_difference)
            group_difference[voteout_group] |= reason_difference & any_request
        difference = np.bitwise_or.reduce(group_difference, axis=0)

        # A halt asked of membership freezes the hub a fixed number of cycles later
        halt_history[cycle % (latency + 1)] = values[halt_request]
        frozen = values[freeze].copy()
        good_frozen = bool(frozen[0] & np.uint64(1))
        raised |= frozen | halt_history[(cycle - latency) % (latency + 1)]
        if good_frozen:
            escaped |= ~frozen
            charged[len(GROUPS)] |= ~frozen
        else:
            extra_freeze |= frozen
        differed |= difference
        history[cycle % (margin + 1)] = difference
        group_history[cycle % (margin + 1)] = group_difference
        waiting += 1
        if waiting > margin:
            escaped |= history[(cycle - margin) % (margin + 1)] & ~raised
            charged[:len(GROUPS)] |= group_history[(cycle - margin) % (margin + 1)] & ~raised

        # Check the good machine against the recorded RTL outputs
        if good_check:
            good = values[po_locations, 0] & np.uint64(1)
            wrong = good.astype(bool) != recorded[cycle]
            if wrong.any():
                for i in np.flatnonzero(wrong):
                    if check_valid(i, cycle, values):
                        mismatches.setdefault(output_keys[i][0], []).append(cycle)

        fault_kernel.clock(values, pending, boundary.fanout_start, boundary.fanout_ops,
                           boundary.state_ppi, state_ppo)

        # Turn escaped machines back into good ones so that they stop costing time
        if cycle % 1024 == 1023:
            fresh = escaped & ~retired
            fresh[0] &= ~np.uint64(1)
            if fresh.any():
                gone = (fresh[slot_word] & slot_bit) != 0
                inject_clear[gone] = 0
                inject_set[gone] = 0
                good = np.where(values[:, 0] & np.uint64(1), ONES, np.uint64(0))
                for w in np.flatnonzero(fresh):
                    values[:, w] = (values[:, w] & ~fresh[w]) | (good & fresh[w])
                retired |= fresh
        if cycle and cycle % 5000 == 0:
            progress(f"  machines {slots_first}..{slots_first + len(faults) - 1}: cycle {cycle}")

    for k in range(min(waiting, margin)):
        escaped |= history[(len(inputs) - 1 - k) % (margin + 1)] & ~raised
        charged[:len(GROUPS)] |= group_history[(len(inputs) - 1 - k) % (margin + 1)] & ~raised
    site_one = {line: bool(seen_one[location]) for line, location in boundary.site_location.items()}
    site_zero = {line: bool(seen_zero[location]) for line, location in boundary.site_location.items()}
    return escaped, differed, extra_freeze, site_one, site_zero, mismatches, charged


SHARED = None


def simulate_batch(item):
    """One batch in a worker; the netlist and the stimulus come with the fork."""
    first, batch = item
    boundary, data, args = SHARED
    batch_start = time.time()
    escaped, differed, extra, one, zero, wrong, charged = run_batch(boundary, batch, first + 1, data, args,
                                                                    good_check=first == 0)
    progress(f"faults {first + 1} to {first + len(batch)} done in {time.time() - batch_start:.0f} s")
    return (bits(escaped, len(batch)), bits(differed, len(batch)), bits(extra, len(batch)), one, zero,
            wrong, [bits(row, len(batch)) for row in charged])


def bits(words, count):
    """Machine flags 1..count from packed words."""
    flags = np.unpackbits(words.view(np.uint8), bitorder="little").astype(bool)
    return flags[1:count + 1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("report")
    parser.add_argument("records", nargs="*")
    parser.add_argument("--list", help="records and the measured margin, as record.py writes them")
    parser.add_argument("--margin", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--halt-latency", type=int, default=3)
    # A batch costs a fixed pass over every op in every recorded cycle, so
    # one large batch per process is the fastest split that fits in memory
    parser.add_argument("--batch", type=int, default=65535)
    parser.add_argument("--limit", type=int, default=0)
    parser.add_argument("--min-percent", type=float, default=99.0)
    args = parser.parse_args()
    started = time.time()
    if args.list:
        with open(args.list) as handle:
            for line in handle:
                words = line.split()
                if words and words[0] == "margin":
                    args.margin = args.margin or int(words[1])
                elif words:
                    args.records.append(words[0])
    if not args.records or args.margin <= 0:
        sys.exit("faultsim: no records or no margin given")

    progress(f"reading {args.netlist}")
    boundary = Boundary(args.netlist)
    faults, uncollapsed = boundary.collapse()
    progress(f"{len(boundary.sites)} fault sites, {uncollapsed} stuck-at faults, "
             f"{len(faults)} after collapsing, {len(boundary.unobservable)} sites reach no output")
    collapsed = len(faults)
    if args.limit:
        faults = faults[:: max(1, len(faults) // args.limit)][: args.limit]
        progress(f"an evenly spaced sample of {len(faults)} faults only (--limit)")
    data = stimulus(boundary, args.records)
    progress(f"{len(data[2])} cycles in {len(data[4])} segments, margin {args.margin} cycles")

    # Split the faults into batches of equal size, a whole number of them for
    # each process, so that no process idles through a short last round
    if not faults:
        sys.exit("faultsim: no faults to simulate")
    verdict = {}
    rounds = -(-len(faults) // (args.jobs * args.batch))
    size = -(-len(faults) // (args.jobs * rounds))
    batches = [(first, faults[first:first + size]) for first in range(0, len(faults), size)]
    progress(f"{len(batches)} batches of up to {size} faults on {args.jobs} processes")
    global SHARED
    SHARED = (boundary, data, args)
    if args.jobs > 1:
        context = multiprocessing.get_context("fork")
        with context.Pool(args.jobs) as pool:
            results = pool.map(simulate_batch, batches, chunksize=1)
    else:
        results = [simulate_batch(batch) for batch in batches]
    mismatches = {}
    charges = {}
    for (first, batch), (escaped, differed, extra, one, zero, wrong, charged) in zip(batches, results):
        if first == 0:
            seen_one, seen_zero, mismatches = one, zero, wrong
        for i, fault in enumerate(batch):
            charges[fault] = [g for g in range(len(GROUPS) + 1) if charged[g][i]]
            if escaped[i]:
                verdict[fault] = "escaped"
            elif differed[i] or extra[i]:
                verdict[fault] = "flagged"
            else:
                verdict[fault] = "masked"

    # Faults never excited by the stimulus sit in untested logic
    for fault, outcome in verdict.items():
        line, value = fault
        excited = seen_zero[line] if value else seen_one[line]
        if outcome == "masked" and not excited:
            verdict[fault] = "untested"

    if mismatches:
        for name, cycles in sorted(mismatches.items()):
            progress(f"good machine differs from the RTL on {name} in {len(cycles)} cycles, "
                     f"first at {cycles[0]}")

    counts = {name: 0 for name in ("masked", "flagged", "escaped", "untested")}
    for outcome in verdict.values():
        counts[outcome] += 1
    unobservable = 2 * len(boundary.unobservable)
    if args.limit:
        unobservable = round(unobservable * len(faults) / collapsed)
    total = len(verdict) + unobservable
    good = counts["masked"] + counts["flagged"]
    percent = 100.0 * good / total if total else 0.0
    with open(args.report, "w") as handle:
        handle.write(f"# Escaped stuck-at faults of {os.path.basename(args.netlist)}\n")
        handle.write(f"# {total} collapsed faults: {counts['masked']} masked, {counts['flagged']} flagged, "
                     f"{counts['escaped']} escaped, {counts['untested']} in untested logic, "
                     f"{unobservable} on logic that reaches no output\n")
        handle.write(f"# {percent:.2f}% masked or flagged, margin {args.margin} cycles\n")
        names = [name for _, name in GROUPS] + ["a freeze that the good machine raised"]
        for g, name in enumerate(names):
            count = sum(1 for fault, outcome in verdict.items()
                        if outcome == "escaped" and g in charges.get(fault, []))
            handle.write(f"# {count} escaped through {name}\n")
            progress(f"{count} escaped faults changed {name} past the margin")
        for fault, outcome in sorted(verdict.items(), key=lambda item: boundary.site_names[item[0][0]]):
            if outcome in ("escaped", "untested"):
                handle.write(f"{outcome} sa{fault[1]} {boundary.site_names[fault[0]]}\n")
        for name in sorted(boundary.unobservable):
            handle.write(f"no-output sa0 {name}\nno-output sa1 {name}\n")

    progress(f"masked {counts['masked']}, flagged {counts['flagged']}, escaped {counts['escaped']}, "
             f"untested {counts['untested']}, no output {unobservable}, of {total}")
    progress(f"{percent:.2f}% masked or flagged (target {args.min_percent}%), "
             f"escaped faults listed in {args.report}")
    progress(f"run time {time.time() - started:.0f} s")
    if mismatches:
        progress("FAILED: the good machine does not reproduce the recorded outputs")
        return 1
    if percent < args.min_percent:
        progress("FAILED: below the target")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
