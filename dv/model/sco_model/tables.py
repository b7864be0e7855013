import numpy as np

from .fixed import entry_delta, entry_parity_error
from .generation import StimulusError

WRITER_NONE = 0
WRITER_SOLVER = 1
WRITER_APB = 2
WRITER_MIXED = 3

VERIFY_PASS = "pass"
VERIFY_WRITER = "writer"
VERIFY_PARITY = "parity"
VERIFY_MISMATCH = "mismatch"
VERIFY_MONOTONE = "monotone"

MONOTONE_LIMIT = -16


class TablePool:
    def __init__(self, build):
        self.build = build
        self.entries = np.zeros((build.tables, build.codes), dtype=np.int64)
        self.known = np.zeros((build.tables, build.codes), dtype=bool)
        self.locked = False
        self.reset()

    def reset(self):
        self.spare = self.build.channels
        self.tag = WRITER_NONE
        self.verified = False
        self.busy_until = None
        self.result = None

    def spare_tables(self):
        first = self.spare * self.build.lanes_per_channel
        return np.arange(first, first + self.build.lanes_per_channel)

    def change_spare(self, spare):
        if spare != self.spare:
            self.spare = spare
            self.tag = WRITER_NONE
            self.verified = False

    def busy(self, cycle):
        return self.busy_until is not None and cycle < self.busy_until

    def _take(self, cycle, what):
        if self.busy(cycle):
            raise StimulusError(f"{what} at cycle {cycle} during a verify pass")

    def write(self, cycle, writer, pair, entries):
        self._take(cycle, "write")
        if self.locked:
            return False
        tables = self.spare_tables()
        for offset, entry in enumerate(entries):
            self.entries[tables, 2 * pair + offset] = entry
            self.known[tables, 2 * pair + offset] = True
        if self.tag in (WRITER_NONE, writer):
            self.tag = writer
        else:
            self.tag = WRITER_MIXED
        self.verified = False
        return True

    def read(self, cycle, copy, pair):
        self._take(cycle, "read")
        table = self.spare * self.build.lanes_per_channel + copy
        codes = [2 * pair, 2 * pair + 1]
        if not self.known[table, codes].all():
            raise StimulusError(f"read of unwritten pair {pair} of table {table}")
        return tuple(int(value) for value in self.entries[table, codes])

    def clear(self, cycle):
        self.tag = WRITER_NONE
        self.verified = False
        if self.busy(cycle):
            self.result = VERIFY_WRITER

    def verify(self, cycle):
        self._take(cycle, "verify")
        if self.tag in (WRITER_NONE, WRITER_MIXED):
            self.busy_until = cycle + 4
            self.result = VERIFY_WRITER
            return self.result
        tables = self.spare_tables()
        if not self.known[tables].all():
            raise StimulusError("verify of a spare set that is not fully written")
        content = self.entries[tables]
        deltas = entry_delta(content[0])
        if entry_parity_error(content).any():
            self.result = VERIFY_PARITY
        elif (content != content[0]).any():
            self.result = VERIFY_MISMATCH
        elif (np.diff(deltas) < MONOTONE_LIMIT).any():
            self.result = VERIFY_MONOTONE
        else:
            self.result = VERIFY_PASS
        self.busy_until = cycle + self.build.verify_cycles
        self.verified = self.result == VERIFY_PASS
        return self.result

    def flip(self, table, entry, bit):
        self.entries[table, entry] ^= 1 << bit

    def lookup(self, tables, enabled, codes):
        entries = self.entries[tables, codes]
        known = self.known[tables, codes]
        error = enabled & entry_parity_error(entries)
        delta = np.where(enabled & ~error, entry_delta(entries), 0)
        return delta, error, enabled & ~known
