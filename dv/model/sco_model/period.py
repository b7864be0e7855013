import bisect
from dataclasses import dataclass

import numpy as np

PHASE_TRANSIT = 0
PHASE_WAIT = 1
PHASE_SETTLE = 2
PHASE_ACCUM = 3
PHASE_SOLVE = 4

TAP_LATENCY = 28
TRANSIT_FRAMES = TAP_LATENCY - 1
SETTLE_FRAMES = 2
SOLVE_FRAMES = 4096
SNAP_READY = 128
VERDICT_BUDGET = 1024
PROGRAM_END = 3584
SW_GUARD = 29
INDEX_MASK = 0xFFFF
HIST_LEAD = 26


@dataclass
class Period:
    settle0: int
    window_log2: int
    index: int
    wait_start: int

    @property
    def frames(self):
        return 1 << self.window_log2

    @property
    def accum_first(self):
        return self.settle0 + SETTLE_FRAMES

    @property
    def half_last(self):
        return self.accum_first + self.frames // 2 - 1

    @property
    def window_last(self):
        return self.accum_first + self.frames - 1

    @property
    def solve_start(self):
        return self.window_last + 1

    @property
    def decision(self):
        return self.solve_start + SOLVE_FRAMES - 1

    @property
    def transit_last(self):
        return self.decision + TRANSIT_FRAMES

    def slot(self, count):
        return self.solve_start + count

    def ahead_accum(self, cycle):
        # the frame at the ingress output in this cycle is an accumulation frame at the tap
        return self.accum_first <= cycle + HIST_LEAD <= self.window_last

    def state(self, cycle):
        # period_t of the tap frame in this cycle, for cycles from wait_start to transit_last
        index = self.index
        fields = dict(settle0=False, half_last=False, window_last=False, decision=False,
                      window_log2=self.window_log2)
        if cycle < self.settle0:
            fields.update(phase=PHASE_WAIT, count=0)
        elif cycle < self.accum_first:
            fields.update(phase=PHASE_SETTLE, count=cycle - self.settle0, settle0=cycle == self.settle0)
        elif cycle <= self.window_last:
            count = cycle - self.accum_first
            fields.update(phase=PHASE_ACCUM, count=count, half_last=cycle == self.half_last,
                          window_last=cycle == self.window_last)
        elif cycle <= self.decision:
            index += 1
            fields.update(phase=PHASE_SOLVE, count=cycle - self.solve_start,
                          decision=cycle == self.decision)
        else:
            index += 1
            fields.update(phase=PHASE_TRANSIT, count=cycle - self.decision - 1)
        fields["window_index"] = index & INDEX_MASK
        return fields


class Sequencer:
    """Period sequencer at the statistics tap, driven by the validity of the tap frames."""

    def __init__(self):
        self.reset(0)

    def reset(self, first_cycle):
        self.wait_start = first_cycle
        self.window_index = 0
        self.current = None
        self.last = None
        self.periods = []

    def find_settle(self, tap_valid, first_cycle):
        # tap_valid[i] is the validity of the tap frame in cycle first_cycle + i
        if self.current is not None:
            return self.current
        start = self.wait_start - first_cycle
        if start < 0:
            raise ValueError("tap validity does not reach back to the wait start")
        hits = np.flatnonzero(np.asarray(tap_valid[start:], dtype=bool))
        if hits.size == 0:
            return None
        return int(first_cycle + start + hits[0])

    def start(self, settle0, window_log2):
        if settle0 < self.wait_start:
            raise ValueError(f"settle 0 at {settle0} before the wait start {self.wait_start}")
        self.current = Period(settle0=settle0, window_log2=window_log2, index=self.window_index,
                              wait_start=self.wait_start)
        self.periods.append(self.current)
        return self.current

    def close(self):
        # the decision point of the current period has passed
        period = self.current
        self.window_index = (period.index + 1) & INDEX_MASK
        self.wait_start = period.transit_last + 1
        self.current = None
        self.last = period
        return period

    def state(self, cycle):
        if self.current is not None and cycle >= self.current.wait_start:
            return self.current.state(cycle)
        if self.last is not None and self.last.decision < cycle < self.wait_start:
            return self.last.state(cycle)
        return dict(phase=PHASE_WAIT if cycle >= self.wait_start else PHASE_TRANSIT, count=0,
                    settle0=False, half_last=False, window_last=False, decision=False,
                    window_log2=None, window_index=self.window_index)


def schedule(tap_valid, window_log2, first_cycle=0, limit=None):
    """Periods of a tap validity stream with a fixed W, for scenarios and tests."""
    sequencer = Sequencer()
    sequencer.reset(first_cycle)
    end = first_cycle + len(tap_valid)
    periods = []
    while limit is None or len(periods) < limit:
        settle0 = sequencer.find_settle(tap_valid, first_cycle)
        if settle0 is None:
            break
        period = sequencer.start(settle0, window_log2)
        if period.decision >= end:
            periods.append(period)
            break
        periods.append(period)
        sequencer.close()
    return periods


def decision_points(frame_cycles, frame_valid, segments, window_changes):
    """Decision cycles of a stimulus, known ones in the future included.

    segments holds (first cycle, cycle the next reset starts or None) for the start and for every
    reset, window_changes the cycles at which WINDOW_LOG2 is written, so the sequencer can be
    followed without the loop.
    """
    cycles = np.asarray(frame_cycles, dtype=np.int64)
    valid = np.asarray(frame_valid, dtype=bool)
    change_cycles = [cycle for cycle, _ in window_changes]
    points = []

    def window_at(cycle):
        position = bisect.bisect_right(change_cycles, cycle) - 1
        return window_changes[position][1]

    for first, end in segments:
        inside = (cycles >= first) & (valid if end is None else valid & (cycles < end))
        if end is not None:
            inside &= cycles + TAP_LATENCY < end
        taps = cycles[inside] + TAP_LATENCY
        wait = first
        window_log2 = window_at(first)
        while True:
            position = np.searchsorted(taps, wait)
            if position >= len(taps):
                break
            settle0 = int(taps[position])
            decision = settle0 + SETTLE_FRAMES + (1 << window_log2) + SOLVE_FRAMES - 1
            if end is not None and decision >= end:
                break
            points.append(decision)
            window_log2 = window_at(decision)
            wait = decision + TRANSIT_FRAMES + 1
    return points
