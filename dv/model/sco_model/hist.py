from collections import deque
from dataclasses import dataclass, field, replace

import numpy as np

from .generation import StimulusError

COUNT_MAX = (1 << 32) - 1
END_DELAY = 4
READ_LATENCY = 2

LOG_RUN_FEW_CODES = 0x10
LOG_RUN_RAIL = 0x11
LOG_RUN_EXCLUSION = 0x12
LOG_RUN_GAP = 0x13
LOG_RUN_ABANDONED = 0x14

IDLE = "idle"
CLEAR = "clear"
COUNT = "count"

# channel fields by lane map, shared by every frame that uses one
CHANNEL_FIELDS = {}


@dataclass
class CodeFrame:
    """Frame at the ingress output: codes, over-range bits and the channel field of every lane."""
    valid: bool
    codes: np.ndarray
    overrange: np.ndarray
    chan: np.ndarray

    @classmethod
    def make(cls, build, codes, valid=True, overrange=0, lanemap=None):
        lanes = build.lanes
        codes = np.asarray(codes, dtype=np.int64)
        if codes.shape != (lanes,):
            codes = np.resize(codes, lanes)
        if np.isscalar(overrange) or np.ndim(overrange) == 0:
            overrange = (int(overrange) >> np.arange(lanes)) & 1
        lanemap = tuple(range(build.channels)) if lanemap is None else tuple(lanemap)
        chan = CHANNEL_FIELDS.get((lanes, lanemap))
        if chan is None:
            chan = CHANNEL_FIELDS.setdefault((lanes, lanemap), np.resize(np.asarray(lanemap), lanes))
        return cls(bool(valid), codes, np.asarray(overrange, dtype=bool), chan)


@dataclass(frozen=True)
class Start:
    chan: int
    run_log2: int
    capture: bool = False


@dataclass(frozen=True)
class Request:
    ram: int
    pair: int
    write: bool = False
    wdata: int = 0


@dataclass
class RunRecord:
    done: bool = False
    capture: bool = False
    abandoned: bool = False
    cause: int = 0
    chan: int = 0
    samples: int = 0
    rail_low: int = 0
    rail_high: int = 0
    overrange: int = 0
    distinct: int = 0


@dataclass
class Outputs:
    run: RunRecord
    busy: bool
    rsp: object = None


@dataclass
class Run:
    start: Start
    start_cycle: int
    clear_left: int
    target: int
    frames: int = 0
    totals: RunRecord = field(default_factory=RunRecord)
    end_cycle: int = None


class HistUnit:
    """Cycle model of sco_hist. ``step`` takes the inputs of one cycle and returns the outputs
    of that cycle, which depend on earlier cycles only."""

    def __init__(self, build):
        self.build = build
        rams = build.lanes_per_channel + 1
        self.rams = np.zeros((rams, build.codes), dtype=np.int64)
        self.known = np.zeros((rams, build.codes), dtype=bool)
        self.cycle = 0
        self.runs = []
        self.reset()

    @property
    def ensemble(self):
        return self.build.lanes_per_channel

    def reset(self):
        self.known[:] = False
        self.state = IDLE
        self.run = None
        self.record = RunRecord()
        self.pending = None
        self.reads = deque([None] * READ_LATENCY)
        self.previous_lanemap = None

    @property
    def busy(self):
        return self.state in (CLEAR, COUNT)

    def word(self, ram, pair):
        """The two counters of a word, or None where the model does not know them."""
        codes = slice(2 * pair, 2 * pair + 2)
        if not self.known[ram, codes].all():
            return None
        low, high = (int(v) for v in self.rams[ram, codes])
        return low | (high << 32)

    def counts(self, ram):
        return self.rams[ram].copy(), self.known[ram].copy()

    def increment(self, ram, code):
        before = int(self.rams[ram, code])
        self.rams[ram, code] = min(before + 1, COUNT_MAX)
        return before

    def step(self, frame=None, ahead_accum=False, start=None, frozen=False, owner_change=False,
             lanemap=None, excluded=0, req=None):
        cycle = self.cycle
        done = self.pending is not None and self.pending[0] == cycle
        if done:
            self.record = self.pending[1]
            self.pending = None
        record = replace(self.record, done=True) if done else self.record
        outputs = Outputs(run=record, busy=self.busy, rsp=self.reads.popleft())

        if lanemap is not None and not isinstance(lanemap, tuple):
            lanemap = tuple(int(c) for c in lanemap)
        map_changed = (lanemap is not None and self.previous_lanemap is not None
                       and lanemap != self.previous_lanemap)
        if lanemap is not None:
            self.previous_lanemap = lanemap

        self.reads.append(self._port(req))
        other = frozen or owner_change or map_changed

        if self.state == CLEAR:
            if not self._abandon(cycle, False, excluded, other):
                self.run.clear_left -= 1
                if self.run.clear_left == 0:
                    self.rams[:] = 0
                    self.known[:] = True
                    self.state = COUNT
        elif self.state == COUNT:
            gap = frame is not None and not frame.valid and ahead_accum
            if not self._abandon(cycle, gap, excluded, other):
                if frame is not None and frame.valid and ahead_accum:
                    self._count(cycle, frame)

        if start is not None:
            if self.busy:
                raise StimulusError(f"histogram start at cycle {cycle} during a run")
            self._start(cycle, start)

        self.cycle += 1
        return outputs

    def _port(self, req):
        if req is None:
            return None
        if self.busy:
            raise StimulusError(f"histogram RAM request at cycle {self.cycle} during a run")
        if not 0 <= req.ram <= self.ensemble:
            raise StimulusError(f"histogram RAM {req.ram} does not exist")
        if req.write:
            codes = slice(2 * req.pair, 2 * req.pair + 2)
            self.rams[req.ram, codes] = (req.wdata & COUNT_MAX, (req.wdata >> 32) & COUNT_MAX)
            self.known[req.ram, codes] = True
            return ("write", None)
        return ("read", self.word(req.ram, req.pair))

    def _start(self, cycle, start):
        target = 1 << start.run_log2
        if target % self.build.lanes_per_channel:
            raise StimulusError("run length below one frame")
        self.run = Run(start=start, start_cycle=cycle, clear_left=self.build.pairs,
                       target=target,
                       totals=RunRecord(capture=start.capture, chan=start.chan))
        self.state = CLEAR

    def _abandon(self, cycle, gap, excluded, other):
        if gap:
            cause = LOG_RUN_GAP
        elif (int(excluded) >> self.run.start.chan) & 1:
            cause = LOG_RUN_EXCLUSION
        elif other:
            cause = LOG_RUN_ABANDONED
        else:
            return False
        if self.state == CLEAR:
            # the order of the clear is free, so a partly cleared RAM is unknown
            self.known[:] = False
        self._end(cycle, cycle + 1, abandoned=True, cause=cause)
        return True

    def _count(self, cycle, frame):
        build = self.build
        run = self.run
        chan = run.start.chan
        slots = list(frame.chan[:build.channels]).count(chan)
        if slots != 1:
            raise StimulusError(f"channel {chan} is not in exactly one slot at cycle {cycle}")
        slot = list(frame.chan[:build.channels]).index(chan)
        lanes = range(slot, build.lanes, build.channels)
        all_codes = np.asarray(frame.codes).tolist()
        codes = [all_codes[lane] for lane in lanes]
        overrange = np.asarray(frame.overrange).tolist()
        totals = run.totals
        for copy, code in enumerate(codes):
            before = self.increment(copy, code)
            if copy == 0 and before == 0:
                totals.distinct += 1
        self.increment(self.ensemble, all_codes[run.frames % build.lanes])
        totals.samples += len(codes)
        totals.rail_low += codes.count(0)
        totals.rail_high += codes.count(build.codes - 1)
        totals.overrange += sum(bool(overrange[lane]) for lane in lanes)
        run.frames += 1
        if totals.samples >= run.target:
            self._end(cycle, cycle + END_DELAY, abandoned=False, cause=0)

    def _end(self, cycle, done_cycle, abandoned, cause):
        run = self.run
        run.end_cycle = cycle
        record = replace(run.totals, done=False, abandoned=abandoned, cause=cause)
        self.pending = (done_cycle, record)
        self.runs.append((run, done_cycle, record))
        self.state = IDLE
