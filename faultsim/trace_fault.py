#!/usr/bin/env python3
"""Voter single fault trace."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fault_kernel  # noqa: E402
import run_faultsim  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("site", help="fault site as escaped.txt names it")
    parser.add_argument("value", type=int, choices=(0, 1))
    parser.add_argument("records", nargs="+")
    parser.add_argument("--first", type=int, default=0, help="first cycle to print")
    parser.add_argument("--last", type=int, default=-1, help="last cycle to simulate")
    args = parser.parse_args()

    # Find the site and place the fault in machine 1, the good machine in 0
    run_faultsim.progress(f"reading {args.netlist}")
    boundary = run_faultsim.Boundary(args.netlist)
    lines = [line for line, name in boundary.site_names.items() if name == args.site]
    if len(lines) != 1:
        sys.exit(f"trace: {len(lines)} fault sites named {args.site}")
    line = lines[0]
    input_keys, output_keys, inputs, _, _ = run_faultsim.stimulus(boundary, args.records)
    last = len(inputs) - 1 if args.last < 0 else min(args.last, len(inputs) - 1)

    values = np.zeros((boundary.locations, 1), dtype=np.uint64)
    pending = np.zeros(len(boundary.op_kind), dtype=np.bool_)
    operations = len(boundary.op_kind)
    inject_op = np.array([boundary.op_of_line[line]], dtype=np.int64)
    inject_word = np.zeros(1, dtype=np.int64)
    inject_clear = np.array([np.uint64(2)], dtype=np.uint64)
    inject_set = np.array([np.uint64(2 * args.value)], dtype=np.uint64)
    inject_start = np.searchsorted(inject_op, np.arange(operations), side="left").astype(np.int64)
    inject_end = np.searchsorted(inject_op, np.arange(operations), side="right").astype(np.int64)

    # Give a faulted branch its own value, read by its readers alone
    enabled = ~boundary.branch_op
    inputs_of_ops = boundary.static_inputs.copy()

    def feed(location, source):
        for reader, column in boundary.branch_readers.get(location, []):
            inputs_of_ops[reader, column] = source
            if boundary.branch_op[reader] and not enabled[reader]:
                feed(int(boundary.op_loc[reader, 0]), source)

    op = boundary.op_of_line[line]
    if boundary.branch_op[op]:
        enabled[op] = True
        feed(int(boundary.op_loc[op, 0]), int(boundary.op_loc[op, 0]))
    ops = np.concatenate([boundary.op_kind[:, None], boundary.op_loc[:, :1], inputs_of_ops],
                         axis=1).astype(np.int64)
    seen_one = np.zeros(boundary.locations, dtype=np.bool_)
    seen_zero = np.zeros(boundary.locations, dtype=np.bool_)

    # Name the outputs and the register inputs
    pi_locations = np.array([boundary.inputs[key] for key in input_keys], dtype=np.int64)
    po_names = [f"{base}[{bit}]" for base, bit in output_keys]
    po_locations = np.array([boundary.outputs[key] for key in output_keys], dtype=np.int64)
    register_names = [boundary.circuit.s_nodes[i].name for i in boundary.ops.ppio_s_locs]
    freeze = boundary.outputs[("freeze_o", 0)]
    reset = input_keys.index(("rst_ni", 0))

    # Print every cycle in which an output or a register's next value differs
    run_faultsim.progress(f"site {args.site} stuck at {args.value}, cycles {args.first} to {last}")
    for cycle in range(last + 1):
        fault_kernel.load_inputs(values, pending, boundary.fanout_start, boundary.fanout_ops,
                                 pi_locations, inputs[cycle])
        fault_kernel.step(ops, values, pending, enabled, boundary.fanout_start, boundary.fanout_ops,
                          inject_start, inject_end, inject_word, inject_clear, inject_set,
                          seen_one, seen_zero, cycle == 0)
        if cycle >= args.first:
            good = (values[:, 0] & np.uint64(1)) != 0
            faulty = (values[:, 0] & np.uint64(2)) != 0
            outputs = [name for name, at in zip(po_names, po_locations) if good[at] != faulty[at]]
            registers = [name for name, at in zip(register_names, boundary.state_ppo)
                         if good[at] != faulty[at]]
            if outputs or registers or good[freeze] != faulty[freeze]:
                print(f"{cycle} reset {int(not inputs[cycle][reset])} freeze "
                      f"{int(good[freeze])}/{int(faulty[freeze])} outputs {' '.join(outputs) or '-'}",
                      flush=True)
                if registers:
                    print(f"  next state differs: {' '.join(registers)}", flush=True)
        fault_kernel.clock(values, pending, boundary.fanout_start, boundary.fanout_ops,
                           boundary.state_ppi, boundary.state_ppo)
    run_faultsim.progress(f"line seen at 1: {bool(seen_one[boundary.site_location[line]])}, "
                          f"at 0: {bool(seen_zero[boundary.site_location[line]])}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
