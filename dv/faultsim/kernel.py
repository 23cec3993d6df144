"""Kyupy logic simulation with a different stuck-at fault in each parallel slot."""

import numpy as np
from kyupy import numba, sim
from kyupy.logic_sim import LogicSim

BUF1, INV1 = sim.BUF1, sim.INV1
AND2, AND3, AND4 = sim.AND2, sim.AND3, sim.AND4
NAND2, NAND3, NAND4 = sim.NAND2, sim.NAND3, sim.NAND4
OR2, OR3, OR4 = sim.OR2, sim.OR3, sim.OR4
NOR2, NOR3, NOR4 = sim.NOR2, sim.NOR3, sim.NOR4
XOR2, XNOR2 = sim.XOR2, sim.XNOR2
KNOWN = {BUF1, INV1, AND2, AND3, AND4, NAND2, NAND3, NAND4, OR2, OR3, OR4, NOR2, NOR3, NOR4,
         XOR2, XNOR2}


@numba.njit
def propagate(ops, c_locs, c, line_row, and_mask, or_mask):
    words = c.shape[1]
    for k in range(ops.shape[0]):
        op = ops[k, 0]
        line = ops[k, 1]
        o = c_locs[line]
        a = c_locs[ops[k, 2]]
        b = c_locs[ops[k, 3]]
        d = c_locs[ops[k, 4]]
        e = c_locs[ops[k, 5]]
        if op == BUF1:
            for w in range(words):
                c[o, w] = c[a, w]
        elif op == INV1:
            for w in range(words):
                c[o, w] = ~c[a, w]
        elif op == AND2:
            for w in range(words):
                c[o, w] = c[a, w] & c[b, w]
        elif op == OR2:
            for w in range(words):
                c[o, w] = c[a, w] | c[b, w]
        elif op == XOR2:
            for w in range(words):
                c[o, w] = c[a, w] ^ c[b, w]
        elif op == AND3:
            for w in range(words):
                c[o, w] = c[a, w] & c[b, w] & c[d, w]
        elif op == AND4:
            for w in range(words):
                c[o, w] = c[a, w] & c[b, w] & c[d, w] & c[e, w]
        elif op == NAND2:
            for w in range(words):
                c[o, w] = ~(c[a, w] & c[b, w])
        elif op == NAND3:
            for w in range(words):
                c[o, w] = ~(c[a, w] & c[b, w] & c[d, w])
        elif op == NAND4:
            for w in range(words):
                c[o, w] = ~(c[a, w] & c[b, w] & c[d, w] & c[e, w])
        elif op == OR3:
            for w in range(words):
                c[o, w] = c[a, w] | c[b, w] | c[d, w]
        elif op == OR4:
            for w in range(words):
                c[o, w] = c[a, w] | c[b, w] | c[d, w] | c[e, w]
        elif op == NOR2:
            for w in range(words):
                c[o, w] = ~(c[a, w] | c[b, w])
        elif op == NOR3:
            for w in range(words):
                c[o, w] = ~(c[a, w] | c[b, w] | c[d, w])
        elif op == NOR4:
            for w in range(words):
                c[o, w] = ~(c[a, w] | c[b, w] | c[d, w] | c[e, w])
        else:
            for w in range(words):
                c[o, w] = ~(c[a, w] ^ c[b, w])
        row = line_row[line]
        if row >= 0:
            for w in range(words):
                c[o, w] = (c[o, w] & and_mask[row, w]) | or_mask[row, w]


class FaultSim(LogicSim):
    """Two-valued LogicSim whose propagation injects one stuck-at fault per slot.

    LogicSim.c_prop takes one fault line per call, so we keep its schedule, value arrays and
    state handling and replace only the propagation. Slot 0 of every batch stays fault-free.
    """

    def __init__(self, circuit, slots):
        slots = max(64, (slots + 63) // 64 * 64)
        super().__init__(circuit, sims=slots, m=2, c_reuse=True)
        unknown = set(int(op) for op in self.ops[:, 0]) - KNOWN
        if unknown:
            raise ValueError(f"primitives without a kernel case: {sorted(unknown)}")
        self.words = self.c.view(np.uint64).reshape(self.c.shape[0], -1)
        self.line_row = np.full(len(self.c_locs), -1, dtype=np.int32)
        self.and_mask = np.zeros((1, self.words.shape[1]), dtype=np.uint64)
        self.or_mask = np.zeros((1, self.words.shape[1]), dtype=np.uint64)

    def set_faults(self, faults):
        """faults: (line index, stuck value) per slot from slot 1 on."""
        self.line_row[:] = -1
        lines = sorted(set(line for line, _ in faults))
        for row, line in enumerate(lines):
            self.line_row[line] = row
        rows = max(1, len(lines))
        words = self.words.shape[1]
        and_bits = np.ones((rows, words * 64), dtype=np.uint8)
        or_bits = np.zeros((rows, words * 64), dtype=np.uint8)
        for slot, (line, value) in enumerate(faults, start=1):
            row = self.line_row[line]
            if value:
                or_bits[row, slot] = 1
            else:
                and_bits[row, slot] = 0
        self.and_mask = np.packbits(and_bits, axis=1, bitorder="little").view(np.uint64).copy()
        self.or_mask = np.packbits(or_bits, axis=1, bitorder="little").view(np.uint64).copy()

    def c_prop(self, sims=None, inject_cb=None, fault_line=-1, fault_mask=None, fault_model=2):
        propagate(self.ops, self.c_locs, self.words, self.line_row, self.and_mask, self.or_mask)
