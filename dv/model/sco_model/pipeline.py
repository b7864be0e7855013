from dataclasses import dataclass

import numpy as np

from .build import INGRESS_LATENCY, LATENCY
from .datapath import (MASK_LEAD, RUN_MAX, IngressCounters, fine_samples, offset_gain, skew_correct,
                       stuck_lanes, tuser_words)
from .generation import GenerationSchedule, StimulusError
from .regs import RegisterModel
from .stimulus import (Apb, Comment, Expected, ExpectedCounters, Flip, Frame, Gen, OverrangeClear, Ready,
                       Reset, StuckThreshold, TableClear, TableLock, TableRead, TableVerify, TableWrite)
from .tables import TablePool

TABLE_GUARD = 32
LOCK_GUARD = 4
FLIP_GUARD = 8
DRAIN = 40
SYNC_CYCLES = 2


@dataclass
class Exclude:
    mask: int

    def line(self, build):
        return f"exclude {self.mask:0{(build.channels + 3) // 4}x}"


DATAPATH_ONLY = (Gen, Exclude, TableWrite, TableRead, TableClear, TableVerify, TableLock, Flip,
                 StuckThreshold, OverrangeClear)
TABLE_REQUESTS = (TableWrite, TableRead, TableClear, TableVerify)


class Pipeline:
    def __init__(self, build, level="datapath", stuck_threshold=0):
        if level not in ("top", "datapath"):
            raise ValueError(f"unknown level {level}")
        self.build = build
        self.level = level
        self.schedule = GenerationSchedule(build)
        self.tables = TablePool(build)
        self.ingress = IngressCounters(build, stuck_threshold)
        self.threshold_changes = [(0, stuck_threshold)]
        self.mask_changes = [(0, 0)]
        self.clear_next = False
        self.clear_cycles = set()
        self.reset_windows = []
        self.run_history = []
        self.count_history = []
        self.cycle = 0
        self.ready = True
        self.request = None
        self.lock_request = None
        self.lock_cycle = None
        self.request_cycle = None
        self.spare_token_cycle = None
        self.frames = []
        self.frame_cycle = []
        self.frame_ready = []
        self.chunks = []
        self.chunk_start = 0
        self.segments = []
        self.segment_start = 0
        self.flips = []
        self.registers = None

    def run(self, commands):
        for command in commands:
            self.step(command)
        return self.finish()

    def step(self, command):
        if self.level == "top" and isinstance(command, DATAPATH_ONLY):
            raise StimulusError(f"{type(command).__name__} is not available at the top level")
        if self.level == "datapath" and isinstance(command, Apb):
            raise StimulusError("APB accesses are top-level only")

        if isinstance(command, Frame):
            self._frame(command)
        elif isinstance(command, Gen):
            self.schedule.set_pending(command.generation, self.cycle)
        elif isinstance(command, TABLE_REQUESTS):
            if self.request is not None:
                raise StimulusError("two spare set requests in one cycle")
            self.request = command
        elif isinstance(command, TableLock):
            self.lock_request = command
        elif isinstance(command, Flip):
            self._flush()
            self.tables.flip(command.table, command.entry, command.bit)
            self.flips.append((len(self.frames), command.table, command.entry))
        elif isinstance(command, Ready):
            self.ready = command.ready
        elif isinstance(command, StuckThreshold):
            if not 0 <= command.threshold <= RUN_MAX:
                raise StimulusError(f"stuck threshold {command.threshold} out of range")
            self.threshold_changes.append((self.cycle, command.threshold))
        elif isinstance(command, OverrangeClear):
            self.clear_next = True
        elif isinstance(command, Exclude):
            if not 0 <= command.mask < 1 << self.build.channels:
                raise StimulusError(f"exclusion mask {command.mask:x} out of range")
            self.mask_changes.append((self.cycle, command.mask))
        elif isinstance(command, Reset):
            self._reset(command.cycles)
        elif isinstance(command, Apb):
            outcome = self._registers().access(command.write, command.address, command.data)
            if not command.write:
                command.data = outcome.data
            command.error = outcome.error
        elif not isinstance(command, Comment):
            raise TypeError(f"unknown command {command!r}")

    def _registers(self):
        # the register file at its reset state, for the accesses of datapath scenarios at the top
        if self.registers is None:
            self.registers = RegisterModel(self.build)
        return self.registers

    def _frame(self, frame):
        if self.level == "top" and frame.token:
            raise StimulusError("token on a top-level frame")
        if frame.token:
            self._flush()
            previous = self.schedule.token(self.cycle)
            if previous.spare_differs(self.schedule.active):
                self._guard(self.request_cycle, "table request before a token that moves the spare")
                if self.tables.busy(self.cycle):
                    raise StimulusError(f"token at cycle {self.cycle} moves the spare during a verify pass")
                self.spare_token_cycle = self.cycle
                self.tables.change_spare(self.schedule.active.spare)
        self._lock()
        self._request()

        # a clear in this cycle removes every earlier frame, and this frame counts a cycle later
        if self.clear_next:
            self.ingress.clear_overrange()
            self.clear_cycles.add(self.cycle)
            self.clear_next = False
        overrange = np.array([(frame.overrange >> lane) & 1 for lane in range(self.build.lanes)],
                             dtype=np.int64)
        self.ingress.update(frame.valid, frame.codes, overrange)
        self.run_history.append(self.ingress.run_length.copy())
        self.count_history.append(self.ingress.overrange_count.copy())
        self.frames.append(frame)
        self.frame_cycle.append(self.cycle)
        self.frame_ready.append(bool(self.ready))
        self.cycle += 1
        if self.registers is not None:
            self.registers.advance()

    def _guard(self, cycle, message):
        if cycle is not None and abs(self.cycle - cycle) <= TABLE_GUARD:
            raise StimulusError(f"{message} at cycle {self.cycle}")

    def _lock(self):
        if self.lock_request is None:
            return
        self.tables.locked = bool(self.lock_request.locked)
        self.lock_cycle = self.cycle
        self.lock_request = None

    def _request(self):
        request, self.request = self.request, None
        if request is None:
            return
        self._guard(self.spare_token_cycle, "table request after a token that moves the spare")
        self.request_cycle = self.cycle
        if isinstance(request, TableWrite):
            if self.lock_cycle is not None and self.cycle - self.lock_cycle < LOCK_GUARD:
                raise StimulusError(f"write at cycle {self.cycle} too close to a lock change")
            request.accepted = self.tables.write(self.cycle, request.writer, request.pair,
                                                 request.entries)
        elif isinstance(request, TableRead):
            request.expected = self.tables.read(self.cycle, request.copy, request.pair)
        elif isinstance(request, TableClear):
            self.tables.clear(self.cycle)
        elif isinstance(request, TableVerify):
            request.result = self.tables.verify(self.cycle)

    def _flush(self):
        first, last = self.chunk_start, len(self.frames)
        if last == first:
            return
        build = self.build
        generation = self.schedule.active
        frames = self.frames[first:last]
        codes = np.array([frame.codes for frame in frames], dtype=np.int64)
        valid = np.array([frame.valid for frame in frames], dtype=bool)

        tables, enabled = generation.lane_tables(build)
        lane_tables = np.broadcast_to(tables, codes.shape)
        lane_enabled = np.broadcast_to(enabled, codes.shape)
        delta, parity_error, unknown = self.tables.lookup(lane_tables, lane_enabled, codes)
        if (unknown & valid[:, None]).any():
            raise StimulusError(f"frames {first}..{last - 1} read an unwritten table entry")

        offset, gain = generation.lane_offset_gain(build)
        y = offset_gain(build, fine_samples(build, codes, delta), offset, gain)
        tau = np.broadcast_to(generation.lane_skew(build), codes.shape)
        channels = np.broadcast_to(generation.lane_channels(build), codes.shape)
        self.chunks.append({"first": first, "y": y, "tau": tau, "parity_error": parity_error,
                            "tables": lane_tables, "enabled": lane_enabled, "codes": codes,
                            "channels": channels})
        self.chunk_start = last

    def _reset(self, cycles):
        if self.request is not None or self.lock_request is not None:
            raise StimulusError("spare set request pending at a reset")
        self._flush()
        self.segments.append((self.segment_start, len(self.frames), True))
        self.segment_start = len(self.frames)
        self.schedule.reset()
        self.tables.reset()
        self.ingress.reset()
        self.clear_next = False
        self.spare_token_cycle = None
        self.request_cycle = None
        self.registers = None
        self.reset_windows.append((self.cycle, self.cycle + cycles + SYNC_CYCLES))
        self.cycle += cycles + SYNC_CYCLES

    def sample_frames(self, first, last):
        # frames up to last + 1 must be stepped first, because each pass looks one frame ahead
        self._flush()
        if first < self.segment_start or last + 2 > len(self.frames):
            raise ValueError(f"frames {first}..{last - 1} are not available")
        begin = max(self.segment_start, first - 2)
        end = last + 2
        valid = np.array([frame.valid for frame in self.frames[begin:end]], dtype=bool)
        y = np.concatenate([chunk["y"] for chunk in self.chunks])[begin:end]
        tau = np.concatenate([chunk["tau"] for chunk in self.chunks])[begin:end]
        excluded = self._excluded()[begin:end]
        return skew_correct(y, valid, tau, excluded)[first - begin:last - begin]

    def _excluded(self):
        # the mask held by the exclusion input when each frame enters the skew unit
        cycles = np.array(self.frame_cycle, dtype=np.int64) + MASK_LEAD
        change_cycles = np.array([cycle for cycle, _ in self.mask_changes], dtype=np.int64)
        change_masks = np.array([mask for _, mask in self.mask_changes], dtype=np.int64)
        masks = change_masks[np.searchsorted(change_cycles, cycles, side="right") - 1]
        channels = np.concatenate([chunk["channels"] for chunk in self.chunks])[:len(cycles)]
        return ((masks[:, None] >> channels) & 1).astype(bool)

    def finish(self):
        self._flush()
        self.segments.append((self.segment_start, len(self.frames), False))
        count = len(self.frames)
        idle = 0
        while idle < count and not self.frames[count - 1 - idle].valid:
            idle += 1
        if idle < DRAIN:
            raise StimulusError(f"stimulus ends with {idle} idle frames, {DRAIN} needed")

        lanes = self.build.lanes
        frame_valid = np.array([frame.valid for frame in self.frames], dtype=bool)
        y = np.concatenate([chunk["y"] for chunk in self.chunks])
        tau = np.concatenate([chunk["tau"] for chunk in self.chunks])
        parity_error = np.concatenate([chunk["parity_error"] for chunk in self.chunks])
        excluded = self._excluded()
        self._check_flips(frame_valid)

        z = np.zeros((count, lanes), dtype=np.int64)
        out_valid = frame_valid.copy()
        for first, last, reset_ended in self.segments:
            if last > first:
                z[first:last] = skew_correct(y[first:last], frame_valid[first:last], tau[first:last],
                                             excluded[first:last])
            if reset_ended:
                out_valid[max(first, last - LATENCY):last] = False

        ready = np.array(self.frame_ready, dtype=bool)
        overrun = np.zeros(count, dtype=bool)
        shown = np.flatnonzero(out_valid)
        overrun[shown] = ~ready[shown + LATENCY]

        words = np.array([frame.overrange for frame in self.frames], dtype=np.int64).reshape(-1)
        overrange = (words[:, None] >> np.arange(lanes)) & 1
        tuser = [word if keep else 0
                 for word, keep in zip(tuser_words(overrange, parity_error), out_valid.tolist())]
        data = np.where(out_valid[:, None], z, 0)
        self.y = y
        self.z = z
        return Expected(valid=out_valid, tuser=tuser, data=data, overrun=overrun,
                        counters=self._counters())

    def _counters(self):
        # counters as seen two cycles after each frame, all zero where that cycle is in reset
        lanes = self.build.lanes
        cycles = np.array(self.frame_cycle, dtype=np.int64)
        seen = cycles + INGRESS_LATENCY
        in_reset = np.zeros(len(cycles), dtype=bool)
        for start, end in self.reset_windows:
            in_reset |= (seen >= start) & (seen < end)
        cleared = np.isin(cycles + 1, np.array(sorted(self.clear_cycles), dtype=np.int64))

        change_cycles = np.array([cycle for cycle, _ in self.threshold_changes], dtype=np.int64)
        change_values = np.array([value for _, value in self.threshold_changes], dtype=np.int64)
        threshold = change_values[np.searchsorted(change_cycles, seen, side="right") - 1]

        run = np.array(self.run_history, dtype=np.int64).reshape(-1, lanes)
        count = np.array(self.count_history, dtype=np.int64).reshape(-1, lanes)
        count[cleared | in_reset] = 0
        stuck = stuck_lanes(run, threshold)
        stuck[in_reset] = False
        return ExpectedCounters(stuck=stuck, count=count)

    def _check_flips(self, frame_valid):
        if not self.flips:
            return
        tables = np.concatenate([chunk["tables"] for chunk in self.chunks])
        enabled = np.concatenate([chunk["enabled"] for chunk in self.chunks])
        codes = np.concatenate([chunk["codes"] for chunk in self.chunks])
        for position, table, entry in self.flips:
            window = slice(max(0, position - FLIP_GUARD), position + FLIP_GUARD)
            hit = (tables[window] == table) & enabled[window] & (codes[window] == entry)
            if (hit & frame_valid[window, None]).any():
                raise StimulusError(f"a valid frame near the flip at frame {position} reads its entry")
