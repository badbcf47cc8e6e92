# Bit-parallel stuck-at kernel over kyupy's simulation ops

import numpy as np
from kyupy import numba, sim

BUF1 = int(sim.BUF1)
INV1 = int(sim.INV1)
AND2, AND3, AND4 = int(sim.AND2), int(sim.AND3), int(sim.AND4)
NAND2, NAND3, NAND4 = int(sim.NAND2), int(sim.NAND3), int(sim.NAND4)
OR2, OR3, OR4 = int(sim.OR2), int(sim.OR3), int(sim.OR4)
NOR2, NOR3, NOR4 = int(sim.NOR2), int(sim.NOR3), int(sim.NOR4)
XOR2, XOR3, XOR4 = int(sim.XOR2), int(sim.XOR3), int(sim.XOR4)
XNOR2, XNOR3, XNOR4 = int(sim.XNOR2), int(sim.XNOR3), int(sim.XNOR4)
AO21, AOI21, OA21, OAI21 = int(sim.AO21), int(sim.AOI21), int(sim.OA21), int(sim.OAI21)
AO22, AOI22, OA22, OAI22 = int(sim.AO22), int(sim.AOI22), int(sim.OA22), int(sim.OAI22)
AO211, AOI211, OA211, OAI211 = int(sim.AO211), int(sim.AOI211), int(sim.OA211), int(sim.OAI211)
MUX21 = int(sim.MUX21)

KNOWN = (BUF1, INV1, AND2, AND3, AND4, NAND2, NAND3, NAND4, OR2, OR3, OR4, NOR2, NOR3, NOR4, XOR2,
         XOR3, XOR4, XNOR2, XNOR3, XNOR4, AO21, AOI21, OA21, OAI21, AO22, AOI22, OA22, OAI22, AO211,
         AOI211, OA211, OAI211, MUX21)


@numba.njit(cache=True)
def step(ops, values, pending, enabled, fanout_start, fanout_ops, inject_start, inject_end, inject_word,
         inject_clear, inject_set, seen_one, seen_zero, everything):
    """Propagate one cycle through the ops in order, only those marked pending.

    values[loc, word] holds 64 machines a word. An op whose output changes in
    any machine marks the ops that read it. Disabled ops are the fanout
    branches without a fault in this batch; their readers read the stem. The
    first cycle evaluates every enabled op. Stuck-at faults are applied after
    their op, and the good machine (bit 0 of word 0) records the values that
    each location took.
    """
    words = values.shape[1]
    result = np.empty(words, dtype=np.uint64)
    for index in range(ops.shape[0]):
        kind = ops[index, 0]
        out = ops[index, 1]
        i0 = ops[index, 2]
        i1 = ops[index, 3]
        i2 = ops[index, 4]
        i3 = ops[index, 5]
        if not (everything or pending[index]) or not enabled[index]:
            continue
        pending[index] = False
        a = values[i0]
        b = values[i1]
        c = values[i2]
        d = values[i3]
        if kind == BUF1:
            for w in range(words):
                result[w] = a[w]
        elif kind == INV1:
            for w in range(words):
                result[w] = ~a[w]
        elif kind == AND2:
            for w in range(words):
                result[w] = a[w] & b[w]
        elif kind == AND3:
            for w in range(words):
                result[w] = a[w] & b[w] & c[w]
        elif kind == AND4:
            for w in range(words):
                result[w] = a[w] & b[w] & c[w] & d[w]
        elif kind == NAND2:
            for w in range(words):
                result[w] = ~(a[w] & b[w])
        elif kind == NAND3:
            for w in range(words):
                result[w] = ~(a[w] & b[w] & c[w])
        elif kind == NAND4:
            for w in range(words):
                result[w] = ~(a[w] & b[w] & c[w] & d[w])
        elif kind == OR2:
            for w in range(words):
                result[w] = a[w] | b[w]
        elif kind == OR3:
            for w in range(words):
                result[w] = a[w] | b[w] | c[w]
        elif kind == OR4:
            for w in range(words):
                result[w] = a[w] | b[w] | c[w] | d[w]
        elif kind == NOR2:
            for w in range(words):
                result[w] = ~(a[w] | b[w])
        elif kind == NOR3:
            for w in range(words):
                result[w] = ~(a[w] | b[w] | c[w])
        elif kind == NOR4:
            for w in range(words):
                result[w] = ~(a[w] | b[w] | c[w] | d[w])
        elif kind == XOR2:
            for w in range(words):
                result[w] = a[w] ^ b[w]
        elif kind == XOR3:
            for w in range(words):
                result[w] = a[w] ^ b[w] ^ c[w]
        elif kind == XOR4:
            for w in range(words):
                result[w] = a[w] ^ b[w] ^ c[w] ^ d[w]
        elif kind == XNOR2:
            for w in range(words):
                result[w] = ~(a[w] ^ b[w])
        elif kind == XNOR3:
            for w in range(words):
                result[w] = ~(a[w] ^ b[w] ^ c[w])
        elif kind == XNOR4:
            for w in range(words):
                result[w] = ~(a[w] ^ b[w] ^ c[w] ^ d[w])
        elif kind == AO21:
            for w in range(words):
                result[w] = (a[w] & b[w]) | c[w]
        elif kind == AOI21:
            for w in range(words):
                result[w] = ~((a[w] & b[w]) | c[w])
        elif kind == OA21:
            for w in range(words):
                result[w] = (a[w] | b[w]) & c[w]
        elif kind == OAI21:
            for w in range(words):
                result[w] = ~((a[w] | b[w]) & c[w])
        elif kind == AO22:
            for w in range(words):
                result[w] = (a[w] & b[w]) | (c[w] & d[w])
        elif kind == AOI22:
            for w in range(words):
                result[w] = ~((a[w] & b[w]) | (c[w] & d[w]))
        elif kind == OA22:
            for w in range(words):
                result[w] = (a[w] | b[w]) & (c[w] | d[w])
        elif kind == OAI22:
            for w in range(words):
                result[w] = ~((a[w] | b[w]) & (c[w] | d[w]))
        elif kind == AO211:
            for w in range(words):
                result[w] = (a[w] & b[w]) | c[w] | d[w]
        elif kind == AOI211:
            for w in range(words):
                result[w] = ~((a[w] & b[w]) | c[w] | d[w])
        elif kind == OA211:
            for w in range(words):
                result[w] = (a[w] | b[w]) & c[w] & d[w]
        elif kind == OAI211:
            for w in range(words):
                result[w] = ~((a[w] | b[w]) & c[w] & d[w])
        elif kind == MUX21:
            for w in range(words):
                result[w] = (a[w] & ~c[w]) | (b[w] & c[w])
        else:
            for w in range(words):
                result[w] = a[w]
        for j in range(inject_start[index], inject_end[index]):
            w = inject_word[j]
            result[w] = (result[w] & ~inject_clear[j]) | inject_set[j]
        target = values[out]
        differs = False
        for w in range(words):
            if result[w] != target[w]:
                differs = True
                target[w] = result[w]
        if differs:
            for k in range(fanout_start[out], fanout_start[out + 1]):
                pending[fanout_ops[k]] = True
        if target[0] & np.uint64(1):
            seen_one[out] = True
        else:
            seen_zero[out] = True


@numba.njit(cache=True)
def load_inputs(values, pending, fanout_start, fanout_ops, locations, bits):
    """Drive every machine's inputs with the recorded bits of one cycle."""
    words = values.shape[1]
    for i in range(locations.shape[0]):
        fill = np.uint64(0xFFFFFFFFFFFFFFFF) if bits[i] else np.uint64(0)
        location = locations[i]
        differs = False
        for w in range(words):
            if values[location, w] != fill:
                values[location, w] = fill
                differs = True
        if differs:
            for k in range(fanout_start[location], fanout_start[location + 1]):
                pending[fanout_ops[k]] = True


@numba.njit(cache=True)
def clock(values, pending, fanout_start, fanout_ops, ppi, ppo):
    """Take the next state into the registers."""
    words = values.shape[1]
    for i in range(ppi.shape[0]):
        differs = False
        for w in range(words):
            if values[ppi[i], w] != values[ppo[i], w]:
                values[ppi[i], w] = values[ppo[i], w]
                differs = True
        if differs:
            for k in range(fanout_start[ppi[i]], fanout_start[ppi[i] + 1]):
                pending[fanout_ops[k]] = True


@numba.njit(cache=True)
def compare(values, outputs, qualifiers, difference):
    """Mark the machines whose counted outputs differ from the good machine's."""
    words = values.shape[1]
    for w in range(words):
        difference[w] = np.uint64(0)
    for i in range(outputs.shape[0]):
        location = outputs[i]
        good = np.uint64(0xFFFFFFFFFFFFFFFF) if values[location, 0] & np.uint64(1) else np.uint64(0)
        qualifier = qualifiers[i]
        if qualifier >= 0:
            good_valid = values[qualifier, 0] & np.uint64(1)
            for w in range(words):
                valid = values[qualifier, w]
                if good_valid:
                    valid = np.uint64(0xFFFFFFFFFFFFFFFF)
                difference[w] |= (values[location, w] ^ good) & valid
        else:
            for w in range(words):
                difference[w] |= values[location, w] ^ good
