import bisect
from dataclasses import dataclass

import numpy as np

from . import coef as coef_unit
from . import solver
from .build import LATENCY
from .datapath import MASK_LEAD, fine_samples, offset_gain, skew_correct, tuser_words
from .generation import StimulusError
from .core_stimulus import Capture, ExcludeClear, HistRead, HistWrite, LogOverflowClear, LogPop
from .datapath import RUN_MAX
from .health import (FAULT_ARITHMETIC, FAULT_BOUND, FAULT_EXCLUSION, FAULT_OVERRUN, FAULT_ROLLBACKS,
                     FAULT_VERIFY, LOG_EXCLUDE_DEAD, LOG_EXCLUDE_STUCK, LOG_WINDOW_GAP,
                     LOG_WINDOW_TOKEN, EventLog, FaultRegister, Verdict, WindowEvents, log_fifo,
                     run_verdict, stuck_channels, window_verdict)
from .hist import COUNT_MAX, CodeFrame, HistUnit, Request, Start
from .period import (PHASE_SOLVE, PROGRAM_END, SNAP_READY, SW_GUARD, TAP_LATENCY, VERDICT_BUDGET,
                     Sequencer)
from .table import TableJob, table_pairs
from .tables import VERIFY_PASS, VERIFY_WRITER, WRITER_SOLVER
from .tloop import PROGRAM, TableLoop
from .stats import NUM_SUMS, Snapshot, window_snapshot
from .stimulus import (CfgSet, Comment, Ctrl, Expected, FaultClear, Flip, Frame, FrameBlock,
                       OverrangeClear, Ready, Reset, ShadowWrite, SwReq, TableClear, TableRead,
                       TableVerify, TableWrite)
from .tables import TablePool

SYNC_CYCLES = 2
PARITY_LATENCY = 6
TABLE_GUARD = 32
LOCK_GUARD = 4
LOCK_HOLD = 32
RECORD_FRAMES = 8192
WAIT_CHUNK = 1024
FRAME_BLOCK = 1 << 16
STAT_MASK = (1 << 48) - 1
TABLE_REQUESTS = (TableWrite, TableRead, TableClear, TableVerify)
EVENT_ORDER = {"verdict": 0, "decision": 1, "token": 2, "bank": 3, "status": 4, "log": 5, "snap": 6,
               "run": 7, "lost": 8, "fifo": 9, "exclude": 10, "done": 11, "irq": 12}
INGRESS_LATENCY = 2
HIST_LEAD = TAP_LATENCY - INGRESS_LATENCY
LIMITS_START = PROGRAM_END

IRQ_FAULT = 0
IRQ_LOG = 1
IRQ_LOG_OVERFLOW = 2
IRQ_WINDOW = 3
IRQ_COMMIT = 4
IRQ_ROLLBACK = 5
IRQ_CONFIRM = 6
IRQ_EXCLUDE = 7
IRQ_PARITY = 8
IRQ_VERIFY_DONE = 9
IRQ_HIST_DONE = 10
IRQ_APPLIED = 11
IRQ_OVERRUN = 12


def cfg_reset(build):
    return coef_unit.cfg_reset(build.code_width)


@dataclass
class Requests:
    map_apply: bool = False
    lanemap: tuple = None
    commit: bool = False
    spare_commit: bool = False
    spare_chan: int = 0

    def any(self):
        return self.map_apply or self.commit or self.spare_commit

    def commits(self):
        return self.commit or self.spare_commit

    def copy(self):
        return Requests(**vars(self))


@dataclass
class WindowRecord:
    period: object
    verdict: Verdict
    metric: int
    proposal: object
    outcome: object
    snapshot: object
    active: object
    spur: object = None


class Stream:
    """Datapath up to the statistics tap. A frame is finished once the frame after it and the
    exclusion mask that fills both are known."""

    def __init__(self, build, tables, masks, parity=None):
        self.build = build
        self.tables = tables
        self.masks = masks
        self.parity = parity
        self.restart()

    def restart(self):
        lanes = self.build.lanes
        self.context = dict(y=np.zeros((0, lanes), np.int64), tau=np.zeros((0, lanes), np.int64),
                            valid=np.zeros(0, bool), excluded=np.zeros((0, lanes), bool))
        self.held = None

    def present(self, first_cycle, codes, valid, overrange, generation):
        build = self.build
        if ((codes < 0) | (codes >= build.codes)).any():
            raise StimulusError(f"frames from cycle {first_cycle} hold codes outside {build.code_width} bits")
        tables, enabled = generation.lane_tables(build)
        lane_tables = np.broadcast_to(tables, codes.shape)
        lane_enabled = np.broadcast_to(enabled, codes.shape)
        delta, parity_error, unknown = self.tables.lookup(lane_tables, lane_enabled, codes)
        if (unknown & valid[:, None]).any():
            raise StimulusError(f"frames from cycle {first_cycle} read an unwritten table entry")
        offset, gain = generation.lane_offset_gain(build)
        chunk = dict(cycle=first_cycle,
                     y=offset_gain(build, fine_samples(build, codes, delta), offset, gain),
                     tau=np.broadcast_to(generation.lane_skew(build), codes.shape).copy(),
                     valid=valid, overrange=overrange, parity=parity_error & valid[:, None],
                     channels=np.broadcast_to(generation.lane_channels(build), codes.shape).copy())
        if self.parity is not None:
            # parity needs no mask, so its events are known before the frames are finished
            self.parity(first_cycle, chunk["parity"], chunk["channels"])
        return self._finish(chunk, keep=MASK_LEAD)

    def flush(self):
        # the frames after a reset or the end count as not valid
        return self._finish(None, keep=0)

    def _finish(self, chunk, keep):
        parts = [part for part in (self.held, chunk) if part is not None]
        if not parts:
            return None
        joined = parts[0] if len(parts) == 1 else {
            key: (parts[0][key] if key == "cycle" else np.concatenate([part[key] for part in parts]))
            for key in parts[0]}
        count = len(joined["valid"])
        ready = count - keep
        if ready <= 0:
            self.held = joined
            return None

        context = len(self.context["valid"])
        y = np.concatenate([self.context["y"], joined["y"]])
        tau = np.concatenate([self.context["tau"], joined["tau"]])
        valid = np.concatenate([self.context["valid"], joined["valid"]])
        masks = self.masks(joined["cycle"] + np.arange(count) + MASK_LEAD)
        excluded = np.concatenate([self.context["excluded"],
                                   ((masks[:, None] >> joined["channels"]) & 1).astype(bool)])
        z = skew_correct(y, valid, tau, excluded)[context:context + ready]

        done = {key: (value if key == "cycle" else value[:ready]) for key, value in joined.items()}
        done["z"] = z
        self.held = None
        if keep:
            self.held = {key: (value + ready if key == "cycle" else value[ready:])
                         for key, value in joined.items()}
        end = context + ready
        self.context = dict(y=y[max(0, end - 2):end], tau=tau[max(0, end - 2):end],
                            valid=valid[max(0, end - 2):end], excluded=excluded[max(0, end - 2):end])
        return done


class CoreModel:
    def __init__(self, build, keep_output=True):
        self.build = build
        self.keep_output = keep_output
        self.snapshot_changes = []
        self.measuring = False
        self.measure_tone = None
        self.tables = TablePool(build)
        self.stream = Stream(build, self.tables, self._masks_seen, self._parity_seen)
        self.coef = coef_unit.CoefUnit(build)
        # the coefficient unit limits a shadow commit, one channel at a time, before its token
        self.shadow_limit_cycles = 11 * build.channels + 206
        self.sequencer = Sequencer()
        self.faults = FaultRegister()
        self.log = EventLog(build, self.window_index)
        self.events = []
        self.windows = []
        self.verdicts = []
        self.tokens = []
        self.frame_cycles = []
        self.frame_valid = []
        self.frame_shown = []
        self.out_z = []
        self.out_tuser = []
        self.ready = True
        self.ready_changes = [(0, True)]
        self.cycle = 0
        self.commands = []
        self.history = None
        self.cfg_in = cfg_reset(build)
        self.ctrl = dict(adapt_en=0, bypass=(0, 0, 0))
        self.index_changes = [(0, 0)]
        self.verdict_slot = VERDICT_BUDGET - 1
        self.strict_timing = True
        self.tloop = TableLoop(build)
        self.hist = HistUnit(build)
        # counts blocks of frames outside HistUnit.step, which the tests compare with step
        self.hist_fast = True
        self.irq = {}
        self.run_lines = []
        self.mask_changes = []
        self.pops = []
        self.overflow_clears = []
        self.resets = []
        self.parity_cycles = []
        self.table_programs = []
        self.exclusions = []
        self.upsets = []
        self._reset_state(0)

    def _reset_state(self, first):
        build = self.build
        self.coef.reset()
        self.sequencer.reset(first)
        self.faults.reset()
        # entries written before the reset stay written, pending ones are lost
        written = self.log.written
        self.log.reset()
        self.log.written = written
        self.log.cursor = first
        # an abandoned period never ends its window
        self.index_changes = [change for change in self.index_changes if change[0] < first]
        self.index_changes.append((first, 0))
        self.cfg = cfg_reset(build)
        self.cfg_load = first
        self.requests = Requests()
        self.request_cycle = None
        self.commit_start = None
        self.commit_seen = None
        self.commit_waits = []
        self.check_span = None
        self.running = False
        self.last_token = None
        self.token_moved_spare = False
        self.lock_held_at_token = False
        self.table_check_before = False
        self.lock_until = 0
        self.last_decision = None
        self.lock_changes = []
        self.token_cycles = []
        self.sw_token_taps = []
        self.wakes = {first}
        self.segment_start = first
        self.parity_events = []
        self.previous_reason = 0
        self.snapshot = Snapshot.zero(build.channels)
        self.window = None
        self.overrun_previous = False
        self.stream.restart()
        self.generation = self.coef.generation()
        self.reset_generation = self.generation
        self.tloop.reset()
        self.hist.reset()
        self.hist.cycle = first
        self.mask = 0
        self.mask_edges = {}
        self.mask_changes.append((first, 0))
        self.mask_checked = first
        self.stuck_events = {}
        self.run_count = np.zeros(build.lanes, np.int64)
        self.run_code = np.zeros(build.lanes, np.int64)
        self.run_seen = False
        self.ingress = []
        self.hist_start = None
        self.hist_request = None
        self.hist_reads = {}
        self.hist_judge = None
        self.program_start = None
        self.owner_change = None

    def window_index(self, cycle):
        position = bisect.bisect_right(self.index_changes, (cycle, 1 << 20)) - 1
        return self.index_changes[position][1] & 0xFFFF

    def included(self):
        lanemap = self.coef.lanemap
        return [not (self.mask >> lanemap[s]) & 1 for s in range(self.build.channels)]

    def excluded(self, mask=None):
        mask = self.mask if mask is None else mask
        return [bool((mask >> chan) & 1) for chan in range(self.build.channels)]

    def mask_at(self, cycle):
        value = 0
        for when, mask in self.mask_changes:
            if when <= cycle:
                value = mask
        return value

    def _irq(self, cycle, bit):
        self.irq[cycle] = self.irq.get(cycle, 0) | (1 << bit)

    # commands

    def run(self, commands, finish=True):
        frames = []
        for command in commands:
            if isinstance(command, Frame):
                frames.append(command)
                # long runs of traffic go in blocks to bound the arrays built from the frames
                if len(frames) == FRAME_BLOCK:
                    self._frames_of(frames)
                    frames = []
                continue
            if getattr(command, "upset", False) and command.table in self.tables.spare_tables():
                self.upsets.append((self.cycle + len(frames), command))
                continue
            if frames:
                self._frames_of(frames)
                frames = []
            if isinstance(command, FrameBlock):
                self.advance(command.codes, command.valid, command.overrange)
            else:
                self.command(command)
        if frames:
            self._frames_of(frames)
        return self.finish() if finish else None

    def _frames_of(self, frames):
        lanes = self.build.lanes
        if any(frame.token for frame in frames):
            raise StimulusError("the core issues its own tokens")
        codes = np.array([frame.codes for frame in frames], dtype=np.int64)
        valid = np.array([frame.valid for frame in frames], dtype=bool)
        words = np.array([int(frame.overrange) for frame in frames], dtype=np.int64)
        overrange = ((words[:, None] >> np.arange(lanes)) & 1).astype(bool)
        self.advance(codes, valid, overrange)

    def command(self, command):
        # every command acts from the next frame
        if getattr(command, "upset", False) and command.table in self.tables.spare_tables():
            # kept until the spare is next used, so that a flip in every cycle does not step the
            # model cycle by cycle
            self.upsets.append((self.cycle, command))
            return
        if isinstance(command, Reset):
            self._reset(command.cycles)
        elif not isinstance(command, Comment):
            self.commands.append(command)
            self.wakes.add(self.cycle)

    def _apply_commands(self, cycle):
        if sum(isinstance(command, ShadowWrite) for command in self.commands) > 1:
            raise StimulusError(f"two shadow writes in cycle {cycle}, the port takes one a cycle")
        for command in self.commands:
            if isinstance(command, CfgSet):
                if command.name not in self.cfg_in:
                    raise StimulusError(f"unknown configuration field {command.name}")
                self.cfg_in[command.name] = int(command.value)
            elif isinstance(command, Ctrl):
                self.ctrl = dict(adapt_en=int(command.adapt_en),
                                 bypass=(int(command.bypass_lut), int(command.bypass_ogain),
                                         int(command.bypass_skew)))
                self.wakes.add(cycle + 1)
            elif isinstance(command, SwReq):
                self._raise_requests(command, cycle)
                self.wakes.add(cycle + 1)
            elif isinstance(command, ShadowWrite):
                self.coef.shadow_write(command.kind, command.chan, command.value & 0xFFFFFFFF)
            elif isinstance(command, FaultClear):
                self.faults.clear(cycle, command.mask)
                self.wakes.add(cycle + 1)
            elif isinstance(command, Ready):
                self.ready = bool(command.ready)
                self.ready_changes.append((cycle, self.ready))
            elif isinstance(command, OverrangeClear):
                pass
            elif isinstance(command, TABLE_REQUESTS):
                self._table_request(command, cycle)
            elif isinstance(command, Flip) and getattr(command, "upset", False):
                # one of a run of flips that leaves no span of cycles with the pair unchanged
                self.tables.flip(command.table, command.entry, command.bit)
            elif isinstance(command, Flip):
                job = self.tloop.job
                spare = range(self.tables.spare * self.build.lanes_per_channel,
                              (self.tables.spare + 1) * self.build.lanes_per_channel)
                if self.strict_timing and job is not None and job.started and command.table in spare:
                    raise StimulusError(f"flip of the spare at cycle {cycle} while a solver table waits "
                                        "for its verify pass")
                self.tables.flip(command.table, command.entry, command.bit)
            elif isinstance(command, ExcludeClear):
                self.mask_edges.setdefault(cycle, [0, 0])[1] |= command.mask
                self.wakes.add(cycle + 1)
            elif isinstance(command, LogPop):
                self.pops.append(cycle)
            elif isinstance(command, LogOverflowClear):
                self.overflow_clears.append(cycle)
            elif isinstance(command, (Capture, HistRead, HistWrite)):
                self._hist_command(command, cycle)
            else:
                raise StimulusError(f"{type(command).__name__} is not available at the core level")
        self.commands = []

    def _hist_command(self, command, cycle):
        if not self._software_owns() or self.hist.busy or self.hist.state != "idle":
            raise StimulusError(f"histogram {type(command).__name__} at cycle {cycle} while the RAMs are "
                                "not owned by software or a run clears or counts")
        if isinstance(command, Capture):
            if self.cfg_in["run_log2"] != self.cfg["run_log2"]:
                raise StimulusError(f"capture at cycle {cycle} with a RUN_LOG2 that is not in effect")
            self.hist_start = (cycle, Start(chan=command.chan, run_log2=self.cfg["run_log2"], capture=True))
            return
        if self.hist_request is not None:
            raise StimulusError(f"two histogram requests in cycle {cycle}")
        if isinstance(command, HistRead):
            self.hist_request = (cycle, Request(command.ram, command.pair), command)
        else:
            self.hist_request = (cycle, Request(command.ram, command.pair, True, command.word), command)

    def _raise_requests(self, command, cycle):
        requests = self.requests
        if command.map_apply:
            requests.map_apply = True
            requests.lanemap = tuple(int(chan) for chan in command.lanemap)
        if command.commit:
            if not requests.commit:
                self.commit_start = cycle
                self.commit_seen = cycle
            requests.commit = True
        if command.spare_commit:
            requests.spare_commit = True
            requests.spare_chan = int(command.spare_chan)
            self.lock_changes.append(cycle)
        if self.request_cycle is None and requests.any():
            self.request_cycle = cycle

    def _spare_locked(self, cycle):
        check = self.coef.check
        return (self.requests.spare_commit or (check is not None and check.table)
                or cycle < self.lock_until)

    def _held_lock(self, cycle):
        # the lock of a swap that stays high through its rollback token and the 32 cycles after it
        return (self.token_moved_spare and self.lock_held_at_token and self.last_token < cycle
                and cycle <= self.lock_until - LOCK_GUARD)

    def _software_owns(self):
        return not (bool(self.ctrl["adapt_en"]) and not any(self.ctrl["bypass"]) and not self.faults.frozen)

    def _apply_upsets(self, cycle):
        kept = []
        for when, flip in self.upsets:
            if when <= cycle:
                self.tables.flip(flip.table, flip.entry, flip.bit)
            else:
                kept.append((when, flip))
        self.upsets = kept

    def _table_request(self, request, cycle):
        self._apply_upsets(cycle)
        if not self._software_owns():
            raise StimulusError(f"software spare request at cycle {cycle} while the solver owns the spare")
        if isinstance(request, TableWrite) and self._held_lock(cycle):
            # refused whichever set the port targets, because the lock was high before the token
            self.tables.locked = True
            request.accepted = self.tables.write(cycle, request.writer, request.pair, request.entries)
            return
        if self.token_moved_spare and abs(cycle - self.last_token) <= TABLE_GUARD:
            raise StimulusError(f"spare request at cycle {cycle} near a token that moves the spare")
        if isinstance(request, TableWrite):
            if any(abs(cycle - change) < LOCK_GUARD for change in self.lock_changes):
                raise StimulusError(f"write at cycle {cycle} too close to a lock change")
            self.tables.locked = self._spare_locked(cycle)
            request.accepted = self.tables.write(cycle, request.writer, request.pair, request.entries)
        elif isinstance(request, TableRead):
            request.expected = self.tables.read(cycle, request.copy, request.pair)
        elif isinstance(request, TableClear):
            self.tables.clear(cycle)
        elif isinstance(request, TableVerify):
            request.result = self.tables.verify(cycle)
            end = cycle + 1 if request.result == VERIFY_WRITER and self.tables.busy_until == cycle + 4 \
                else cycle + self.build.pairs + 3
            self._irq(end, IRQ_VERIFY_DONE)

    def _reset(self, cycles):
        self._apply_upsets(self.cycle)
        if any(isinstance(command, TABLE_REQUESTS) for command in self.commands):
            raise StimulusError("spare set request pending at a reset")
        done = self.stream.flush()
        if done is not None:
            self._taken(done)
        start = self.cycle
        for index in range(len(self.frame_cycles) - 1, -1, -1):
            if self.frame_cycles[index] + LATENCY < start:
                break
            self.frame_shown[index] = False
        self.log.run_until(start)
        self.tables.reset()
        self.cycle = start + cycles + SYNC_CYCLES
        self.resets.append((start, self.cycle))
        self._reset_state(self.cycle)

    # frames

    def advance(self, codes, valid, overrange):
        codes = np.asarray(codes, dtype=np.int64)
        valid = np.asarray(valid, dtype=bool)
        overrange = np.asarray(overrange, dtype=bool)
        index = 0
        count = len(valid)
        while index < count:
            cycle = self.cycle
            self.wakes = {wake for wake in self.wakes if wake >= cycle}
            self._wake(cycle)
            step = count - index
            later = [wake for wake in self.wakes if wake > cycle]
            if later:
                step = min(step, min(later) - cycle)
            if self.window is None:
                # settle 0 reaches the tap at least 28 cycles after its frame and the stream holds
                # the last MASK_LEAD frames, so a shorter chunk keeps the settle 0 wake ahead
                step = min(step, TAP_LATENCY - MASK_LEAD)
            if not self.ready:
                step = self._overrun(cycle, min(step, LATENCY))
            rows = slice(index, index + step)
            step, counts = self._stuck_scan(cycle, codes[rows], valid[rows])
            step = self._hist_steps(cycle, step, codes[rows], valid[rows], overrange[rows])
            rows = slice(index, index + step)
            self._commit_ingress(cycle, codes[rows], valid[rows], overrange[rows], counts[:step])
            self._present(cycle, codes[rows], valid[rows], overrange[rows])
            index += step
            self.cycle += step

    # ingress: run-length counters, stuck channels and the histogram unit

    def _run_lengths(self, codes, valid):
        count = len(valid)
        lanes = self.build.lanes
        positions = np.flatnonzero(valid)
        if positions.size == 0:
            return np.broadcast_to(self.run_count, (count, lanes)).copy()
        chosen = codes[positions]
        previous = np.vstack([self.run_code[None, :], chosen[:-1]])
        equal = chosen == previous
        if not self.run_seen:
            equal[0, :] = False
        index = np.arange(len(positions))[:, None]
        last_break = np.maximum.accumulate(np.where(~equal, index, -1), axis=0)
        runs = np.where(last_break >= 0, index - last_break, self.run_count[None, :] + index + 1)
        runs = np.minimum(runs, RUN_MAX)
        latest = np.searchsorted(positions, np.arange(count), side="right") - 1
        return np.where(latest[:, None] >= 0, runs[np.maximum(latest, 0)], self.run_count[None, :])

    def _ingress_row(self, codes, valid, overrange, counts):
        # the frame at the ingress output offset cycles after the first of codes, built on demand
        channels = self.generation.lane_channels(self.build)
        ingress = list(self.ingress)

        def row(offset):
            position = offset - INGRESS_LATENCY
            if position >= 0:
                return dict(codes=codes[position], valid=bool(valid[position]),
                            overrange=None if overrange is None else overrange[position],
                            chan=channels,
                            count=None if counts is None else counts[position])
            back = len(ingress) + position
            return ingress[back] if back >= 0 else None

        return row

    def _stuck_scan(self, first, codes, valid):
        counts = self._run_lengths(codes, valid)
        step = len(valid)
        threshold = int(self.cfg_in["stuck_threshold"])
        if threshold == 0 or step == 0:
            return step, counts
        earlier = [row["count"] for row in self.ingress if row is not None]
        if max([int(counts.max())] + [int(c.max()) for c in earlier]) < threshold:
            return step, counts
        excluded = self.excluded(self._mask_after_edges())
        channels = self.build.channels
        ingress_row = self._ingress_row(codes, valid, None, counts)
        for offset in range(step):
            row = ingress_row(offset)
            if row is None:
                continue
            stuck = row["count"] >= threshold
            if not stuck.any():
                continue
            found = [chan for chan in stuck_channels(stuck, row["chan"], excluded, channels)
                     if not excluded[chan]]
            if found:
                # registered in this cycle, excluded in the next
                event = first + offset + 1
                self.stuck_events[event] = found
                self.wakes.add(event)
                return offset + 1, counts
        return step, counts

    def _stuck_at_clear(self, cycle, threshold):
        # the stuck test excludes a stuck channel in every cycle, so a clear at the same edge
        # leaves its bit set, with no new exclusion event
        edge = self.mask_edges.get(cycle)
        if edge is None or not edge[1] or threshold == 0 or len(self.ingress) < INGRESS_LATENCY + 1:
            return
        row = self.ingress[-INGRESS_LATENCY - 1]
        stuck = row["count"] >= threshold
        for chan in stuck_channels(stuck, row["chan"], self.excluded(), self.build.channels):
            if (edge[1] >> chan) & 1 and (self.mask >> chan) & 1:
                edge[0] |= 1 << chan

    def _commit_ingress(self, first, codes, valid, overrange, counts):
        step = len(valid)
        if step == 0:
            return
        channels = self.generation.lane_channels(self.build)
        for position in range(max(0, step - INGRESS_LATENCY - 1), step):
            self.ingress.append(dict(codes=codes[position], valid=bool(valid[position]),
                                     overrange=overrange[position], chan=channels,
                                     count=counts[position]))
        self.ingress = self.ingress[-INGRESS_LATENCY - 1:]
        self.run_count = counts[-1].copy()
        positions = np.flatnonzero(valid)
        if positions.size:
            self.run_code = codes[positions[-1]].copy()
            self.run_seen = True

    def _accum_span(self, first, valid):
        # accumulation frames at the tap of the period in progress or the next one
        if self.window is not None:
            period = self.window["period"]
            return period.accum_first, period.window_last
        earliest = max(self.sequencer.wait_start - TAP_LATENCY, self.segment_start)
        position = bisect.bisect_left(self.frame_cycles, earliest)
        known = np.flatnonzero(np.asarray(self.frame_valid[position:], dtype=bool))
        if known.size:
            driven = self.frame_cycles[position + int(known[0])]
        else:
            hits = np.flatnonzero(valid) + first
            hits = hits[hits >= earliest]
            if hits.size == 0:
                return None
            driven = int(hits[0])
        accum_first = driven + TAP_LATENCY + 2
        return accum_first, accum_first + (1 << int(self.cfg["window_log2"])) - 1

    def _hist_idle(self, cycle):
        hist = self.hist
        return (hist.state == "idle" and hist.pending is None and not any(hist.reads)
                and (self.hist_start is None or self.hist_start[0] != cycle)
                and (self.hist_request is None or self.hist_request[0] != cycle))

    def _hist_steps(self, first, step, codes, valid, overrange):
        hist = self.hist
        if self._hist_idle(first):
            hist.cycle = first + step
            return step
        if hist.cycle != first:
            raise AssertionError(f"histogram model at cycle {hist.cycle}, core at {first}")
        span = self._accum_span(first, valid)
        build = self.build
        lanemap = tuple(self.generation.lanemap)
        excluded = self.mask
        frozen = self.faults.frozen
        ingress_row = self._ingress_row(codes, valid, overrange, None)
        offset = 0
        while offset < step:
            cycle = first + offset
            ahead = span is not None and span[0] <= cycle + HIST_LEAD <= span[1]
            if offset > 0 and self.hist_fast:
                skipped = self._hist_skip(first, offset, step, span, codes, valid, overrange, excluded, frozen)
                if skipped:
                    offset += skipped
                    continue
            row = ingress_row(offset)
            if row is None:
                frame = CodeFrame(False, np.zeros(build.lanes, np.int64), np.zeros(build.lanes, bool),
                                  np.asarray(self.generation.lane_channels(build)))
            else:
                frame = CodeFrame(row["valid"], np.asarray(row["codes"]), np.asarray(row["overrange"], bool),
                                  np.asarray(row["chan"]))
            start = self.hist_start[1] if self.hist_start and self.hist_start[0] == cycle else None
            request = None
            if self.hist_request and self.hist_request[0] == cycle:
                request = self.hist_request[1]
                self.hist_reads[cycle + 2] = self.hist_request[2]
                self.hist_request = None
            outputs = hist.step(frame=frame, ahead_accum=ahead, start=start, frozen=frozen,
                                owner_change=self.owner_change == cycle,
                                lanemap=lanemap if offset == 0 else None,
                                excluded=excluded, req=request)
            if outputs.rsp is not None and cycle in self.hist_reads:
                command = self.hist_reads.pop(cycle)
                if outputs.rsp[0] == "read":
                    command.expected = outputs.rsp[1]
            if outputs.run.done:
                self._run_done(cycle, outputs.run)
                return offset + 1
            if self._hist_idle(cycle + 1):
                hist.cycle = first + step
                return step
            offset += 1
        return step

    def _hist_skip(self, first, offset, step, span, codes, valid, overrange, excluded, frozen):
        """Cycles from first + offset on that change nothing but the clear count or the counts,
        applied in one go. Returns how many were taken."""
        hist = self.hist
        run = hist.run
        if (hist.pending is not None or any(hist.reads) or frozen or run is None
                or (excluded >> run.start.chan) & 1):
            return 0
        if hist.state == "clear":
            count = min(step - offset, run.clear_left - 1)
            if count <= 0:
                return 0
            run.clear_left -= count
            hist.cycle += count
            return count
        if hist.state != "count":
            return 0

        # frames outside the accumulation phase are not counted and cannot end the run
        def ahead(cycle):
            return span is not None and span[0] <= cycle + HIST_LEAD <= span[1]

        if not ahead(first + offset):
            count = 1
            while offset + count < step and not ahead(first + offset + count):
                count += 1
            hist.cycle += count
            return count

        # valid accumulation frames of this chunk, short of the one that ends the run
        build = self.build
        per_channel = build.lanes_per_channel
        left = run.target // per_channel - run.frames - 1
        begin = offset - INGRESS_LATENCY
        if begin < 0 or left <= 0:
            return 0
        limit = min(step - offset, left)
        if span is not None:
            limit = min(limit, span[1] - HIST_LEAD - (first + offset) + 1)
        block = valid[begin:begin + limit]
        count = limit if block.all() else int(np.argmin(block))
        if count <= 0:
            return 0
        channels = np.asarray(self.generation.lane_channels(build))
        slots = np.flatnonzero(channels[:build.channels] == run.start.chan)
        if len(slots) != 1:
            return 0
        lanes = slots[0] + build.channels * np.arange(per_channel)
        chunk = codes[begin:begin + count]
        chosen = chunk[:, lanes]
        totals = run.totals
        fresh = np.unique(chosen[:, 0])
        totals.distinct += int(np.count_nonzero(hist.rams[0, fresh] == 0))
        for copy in range(per_channel):
            np.add.at(hist.rams[copy], chosen[:, copy], 1)
        rotation = (run.frames + np.arange(count)) % build.lanes
        np.add.at(hist.rams[per_channel], chunk[np.arange(count), rotation], 1)
        np.minimum(hist.rams, COUNT_MAX, out=hist.rams)
        totals.samples += count * per_channel
        totals.rail_low += int(np.count_nonzero(chosen == 0))
        totals.rail_high += int(np.count_nonzero(chosen == build.codes - 1))
        totals.overrange += int(np.count_nonzero(overrange[begin:begin + count][:, lanes]))
        run.frames += count
        hist.cycle += count
        return count

    def _run_done(self, cycle, record):
        run = self.hist.runs[-1][0]
        self.run_lines.append((cycle, record))
        self.hist_judge = (cycle + 1, record, run.start.run_log2)
        self.wakes.add(cycle + 1)
        if record.capture:
            self._irq(cycle, IRQ_HIST_DONE)

    def _overrun(self, cycle, step):
        # every lost frame raises the interrupt event, while the fault and the freeze that follows
        # in the next cycle come only where an overrun begins
        for offset in range(step):
            shown = self._shown(cycle + offset - LATENCY)
            if shown:
                self._irq(cycle + offset, IRQ_OVERRUN)
            if shown and not self.overrun_previous:
                self.overrun_previous = True
                self._fault(cycle + offset, FAULT_OVERRUN)
                return offset + 1
            self.overrun_previous = shown
        return step

    def _shown(self, frame_cycle):
        if frame_cycle < self.segment_start or not self.frame_cycles:
            return False
        position = len(self.frame_cycles) - 1 - (self.frame_cycles[-1] - frame_cycle)
        return 0 <= position and self.frame_cycles[position] == frame_cycle and self.frame_shown[position]

    def _present(self, cycle, codes, valid, overrange):
        count = len(valid)
        if self.ready:
            self.overrun_previous = False
        self.frame_cycles.extend(range(cycle, cycle + count))
        self.frame_valid.extend(valid.tolist())
        self.frame_shown.extend(valid.tolist())
        done = self.stream.present(cycle, codes, valid, overrange, self.generation)
        if done is not None:
            self._taken(done)

    def _taken(self, done):
        first = done["cycle"]
        if self.keep_output:
            # the output is saturated to 16 bits, so it is kept as int16 to save memory on long runs
            self.out_z.append(done["z"].astype(np.int16))
            self.out_tuser.extend(tuser_words(done["overrange"], done["parity"]))
        if self.measuring:
            self._keep_history(done)

        if first >= self.segment_start:
            self._collect(done)

    def _parity_seen(self, first, parity, channels):
        # a decision point at d retires on the events up to d - 1, which come from frames that
        # the stream still holds, so the events are taken when the frames are presented
        for row in np.flatnonzero(parity.any(axis=1)):
            mask = 0
            for lane in np.flatnonzero(parity[row]):
                mask |= 1 << int(channels[row, lane])
            self.parity_events.append((first + int(row) + PARITY_LATENCY, mask))
            self._irq(first + int(row) + PARITY_LATENCY, IRQ_PARITY)

    def _keep_history(self, done):
        lanes = self.build.lanes
        if self.history is None:
            self.history = (np.zeros((0, lanes), np.int64), np.zeros(0, bool))
        z, valid = self.history
        z = np.concatenate([z, done["z"]])[-RECORD_FRAMES:]
        valid = np.concatenate([valid, done["valid"]])[-RECORD_FRAMES:]
        self.history = (z, valid)

    # window collection

    def _collect(self, done):
        first = done["cycle"]
        count = len(done["valid"])
        if self.window is None:
            if self.sequencer.current is not None:
                return
            taps = first + TAP_LATENCY + np.arange(count)
            hits = np.flatnonzero(done["valid"] & (taps >= self.sequencer.wait_start))
            if hits.size == 0:
                return
            period = self.sequencer.start(int(taps[hits[0]]), int(self.cfg["window_log2"]))
            self.window = self._open_window(period)
        window = self.window
        period = window["period"]
        lanes = self.build.lanes
        settle0 = period.settle0 - TAP_LATENCY
        settle1 = settle0 + 1
        accum = period.accum_first - TAP_LATENCY
        last = period.solve_start + 1 - TAP_LATENCY
        frames = np.arange(first, first + count)

        if first <= settle1 < first + count:
            row = settle1 - first
            window["previous"] = (int(done["z"][row, lanes - 2]), int(done["z"][row, lanes - 1]),
                                  bool(done["valid"][row]))

        begin = max(first, accum)
        end = min(first + count, accum + period.frames)
        if end > begin:
            rows = slice(begin - first, end - first)
            target = slice(begin - accum, end - accum)
            window["samples"][target] = done["z"][rows]
            window["valid"][target] = done["valid"][rows]
            window["overrange"][target] = done["overrange"][rows]

        gap = (frames >= settle1) & (frames <= last) & ~done["valid"]
        window["gap"] |= bool(gap.any())
        parity = done["parity"] & ((frames >= settle0) & (frames <= last))[:, None]
        if parity.any():
            channels = done["channels"][parity]
            lowest = int(channels.min())
            if window["parity_chan"] is None or lowest < window["parity_chan"]:
                window["parity_chan"] = lowest

    def _open_window(self, period):
        lanes = self.build.lanes
        self.index_changes.append((period.solve_start, (period.index + 1) & 0xFFFF))
        self.wakes.update({period.settle0, period.slot(SNAP_READY), period.slot(self.verdict_slot),
                           period.slot(PROGRAM_END), period.decision - 1, period.decision})
        return dict(period=period, samples=np.zeros((period.frames, lanes), np.int64),
                    valid=np.zeros(period.frames, bool),
                    overrange=np.zeros((period.frames, lanes), bool),
                    previous=(0, 0, False), gap=False, parity_chan=None,
                    bypass=False, included=self.included(), lanemap=tuple(self.coef.lanemap),
                    cfg=dict(self.cfg), snapshot=None, proposal=None, program=False,
                    aborted=False, metric=0, events=None, limits_state=(None, None))

    # cycle events

    def _wake(self, cycle):
        self.wakes.discard(cycle)
        before = dict(running=self.running, frozen=self.faults.frozen, ctrl=dict(self.ctrl),
                      requests=self.requests.copy(), request_cycle=self.request_cycle)

        self._apply_mask(cycle)
        threshold = int(self.cfg_in["stuck_threshold"])
        if self.commands:
            self._apply_commands(cycle)
            self._stuck_at_clear(cycle, threshold)
        self.faults.advance(cycle)
        if cycle == self.cfg_load:
            self.cfg = dict(self.cfg_in)
            self.cfg_load = None

        frozen = self.faults.frozen
        running = bool(self.ctrl["adapt_en"]) and not any(self.ctrl["bypass"]) and not frozen
        started = running and not before["running"]
        if started:
            self.coef.adaptation_started()
        owner_change = running != before["running"] and cycle != self.segment_start
        if owner_change:
            # a change of ownership clears the spare
            self.tables.clear(cycle)
            self.owner_change = cycle
        self.running = running

        decision = self.window is not None and cycle == self.window["period"].decision
        dropped, clear = self.tloop.drop_check(cycle, self.excluded(), frozen, owner_change, running,
                                               decision)
        if clear and not owner_change:
            self.tables.clear(cycle)
        for job in dropped:
            if job.state == PROGRAM:
                # an aborted program leaves the spare partly written
                self.tables.known[self.tables.spare_tables()] = False
        if dropped:
            self.wakes.add(cycle + 1)

        if cycle in self.stuck_events:
            self._exclude(cycle, self.stuck_events.pop(cycle), LOG_EXCLUDE_STUCK)
        if self.hist_judge is not None and self.hist_judge[0] == cycle:
            self._judge(cycle)
        self._table_loop(cycle)

        window = self.window
        if window is not None:
            period = window["period"]
            if cycle == period.settle0:
                window["included"] = self.included()
                window["lanemap"] = tuple(self.coef.lanemap)
                window["mask"] = self.mask
            if cycle == period.slot(SNAP_READY):
                self._solve_slot(window)
            if window["program"] and not running and cycle < period.slot(PROGRAM_END):
                window["aborted"] = True
            if cycle == period.slot(self.verdict_slot):
                self._verdict(cycle, window)
            if cycle == period.slot(LIMITS_START):
                # the limits take the counts and remainders of this cycle, after an adaptation start
                window["limits_state"] = (list(self.coef.acquisition),
                                          [list(values) for values in self.coef.remainders])
            if cycle == period.slot(PROGRAM_END) and window["program"] and not window["aborted"]:
                # an exception is raised in the cycle after the program budget ends
                if window["proposal"].fault:
                    self._fault(cycle, FAULT_ARITHMETIC)
            if cycle == period.decision - 1:
                self._eligibility(cycle, period)
            if cycle == period.decision:
                self._decision(cycle, window, before)
                if self.tloop.settle(cycle):
                    self.tables.clear(cycle)
                # a confirmation shows from the decision point, and so does the free spare
                self._table_loop(cycle)

        self._software_token(cycle, before)
        if self.requests.commits() and (frozen or started):
            self._commit_ended(cycle)
            self.requests = Requests()
            self.request_cycle = None

    # exclusion mask

    def _mask_after_edges(self):
        mask = self.mask
        for edge in sorted(self.mask_edges):
            excluded, clear = self.mask_edges[edge]
            mask = (mask & ~clear) | excluded
        return mask

    def _masks_seen(self, cycles):
        # exclusion mask at the datapath input in each cycle, with the edges not yet applied
        when = np.array([change[0] for change in self.mask_changes], dtype=np.int64)
        values = np.array([change[1] for change in self.mask_changes], dtype=np.int64)
        position = np.searchsorted(when, cycles, side="right") - 1
        masks = np.where(position >= 0, values[np.maximum(position, 0)], 0)
        for edge in sorted(self.mask_edges):
            excluded, clear = self.mask_edges[edge]
            masks = np.where(cycles > edge, (masks & ~clear) | excluded, masks)
        return masks

    def _apply_mask(self, cycle):
        for edge in sorted(t for t in self.mask_edges if t < cycle):
            excluded, clear = self.mask_edges.pop(edge)
            mask = (self.mask & ~clear) | excluded
            if mask != self.mask:
                if mask & ~self.mask:
                    self._irq(edge + 1, IRQ_EXCLUDE)
                self.mask = mask
                self.mask_changes.append((edge + 1, mask))
                self.wakes.add(edge + 1)

    def _exclude(self, cycle, channels, code):
        # exclusion event in this cycle, shown by the mask from the next
        keys = self.log.keys()
        edge = self.mask_edges.setdefault(cycle, [0, 0])
        new = [chan for chan in sorted(channels) if not (self.mask >> chan) & 1]
        for chan in new:
            edge[0] |= 1 << chan
            self.log.raise_event(cycle, keys["exclusion"] + chan, code, chan)
        self.exclusions.append((cycle, code, new))
        after = (self.mask & ~edge[1]) | edge[0]
        if new and bin(after).count("1") >= 2:
            # the stuck and the dead test can exclude in one cycle, and the entry then names
            # the lowest channel of both
            fault_key = keys["fault"] + FAULT_EXCLUSION
            arrivals = self.log.arrivals.get(cycle, [])
            earlier = [arrival for arrival in arrivals if arrival[0] == fault_key]
            for arrival in earlier:
                arrivals.remove(arrival)
            self._fault(cycle, FAULT_EXCLUSION, min([new[0]] + [arrival[2] for arrival in earlier]))
        self.wakes.add(cycle + 1)
        self.wakes.add(cycle + 2)

    def _mask_changed(self, first, last):
        return any(first <= when <= last for when, _ in self.mask_changes)

    # table loop

    def _judge(self, cycle):
        _, record, run_log2 = self.hist_judge
        self.hist_judge = None
        code = run_verdict(record, run_log2, self.cfg)
        if code:
            self.log.raise_event(cycle, self.log.keys()["run"], code, record.chan)
        if record.capture:
            return
        if record.abandoned:
            self.tloop.abandoned(cycle - 1)
        else:
            self.tloop.judged(cycle, code == 0)
            self.wakes.add(cycle + 1)

    def _spare_free(self, cycle):
        return not self._spare_locked(cycle)

    def _table_loop(self, cycle):
        if self.program_start == cycle:
            self.program_start = None
            self._table_program(cycle)
        job = self.tloop.spare_free(cycle, self._spare_free(cycle))
        if job is not None:
            self.program_start = cycle + 1
            self.wakes.add(cycle + 1)

    def _table_program(self, cycle):
        self._apply_upsets(cycle)
        job = self.tloop.job
        if job is None or job.started:
            return
        build = self.build
        per_channel = build.lanes_per_channel
        if not self.hist.known.all():
            raise AssertionError(f"table program at cycle {cycle} on histogram RAMs the model does not know")
        lanes = [self.hist.rams[ram] for ram in range(per_channel)]
        pairs, trace = table_pairs(build, lanes, self.hist.rams[per_channel],
                                   TableJob(chan=job.chan, run_log2=job.run_log2, exc_min=job.exc_min,
                                            ens_min=job.ens_min, smooth_shift=job.smooth_shift))
        self.tables.locked = False
        for pair in range(build.pairs):
            self.tables.write(cycle, WRITER_SOLVER, pair, (int(pairs[pair][0]), int(pairs[pair][1])))
        job.result = self.tables.verify(cycle)
        # the program's own pass is not a software pass, and its timing is free
        self.tables.busy_until = None
        self.hist.known[:] = False
        job.started = True
        self.table_programs.append((cycle, job.chan, trace))

    def _eligibility(self, cycle, period):
        self._apply_upsets(cycle)
        job = self.tloop.decision_ahead(period.decision, period.window_log2)
        if job is None:
            return
        tables = self.tables
        if job.started and tables.tag == WRITER_SOLVER:
            job.result = tables.verify(cycle)
            tables.busy_until = None
        passed = (job.started and job.result == VERIFY_PASS and tables.verified
                  and tables.tag == WRITER_SOLVER)
        self.tloop.eligible(job, cycle, passed)
        if not passed:
            self._fault(cycle, FAULT_VERIFY, job.chan)

    # verdict

    def _verdict(self, cycle, window):
        build = self.build
        period = window["period"]
        events = window["events"]
        events.token = any(period.settle0 <= tap < cycle for tap in self.sw_token_taps)
        events.exclusion = self._mask_changed(period.settle0 + 1, cycle - 1)
        verdict = window_verdict(build, window["cfg"], window["snapshot"], window["included"],
                                 period.window_log2, events, lanemap=window["lanemap"])
        window["verdict"] = verdict
        self.verdicts.append((cycle, verdict.valid))
        self._irq(cycle, IRQ_WINDOW)
        if verdict.dead:
            self._exclude(cycle, verdict.dead, LOG_EXCLUDE_DEAD)

    def _solve_slot(self, window):
        build = self.build
        period = window["period"]
        snapshot = window_snapshot(build, window["samples"], window["valid"], window["overrange"],
                                   period.window_log2, window["included"], window["previous"],
                                   var_k=window["cfg"]["var_k"])
        window["snapshot"] = self.snapshot = snapshot
        window["metric"] = coef_unit.residual_spread(build, snapshot.full, window["included"])
        window["bypass"] = self._bypass_at(period.settle0)
        window["events"] = WindowEvents(gap=window["gap"], bypass=window["bypass"],
                                        parity_chan=window["parity_chan"])
        if not self.running:
            return
        window["program"] = True
        cfg = dict(window["cfg"])
        cfg["window_log2"] = period.window_log2
        proposal = solver.window_program(build, snapshot.full, snapshot.half, snapshot.flags,
                                         window["included"], self.coef.lanemap,
                                         list(self.coef.active.gain), cfg)
        window["proposal"] = proposal


    def _bypass_at(self, cycle):
        # bypass bits of the newest token as they are in this cycle
        generation = self.reset_generation
        for when, token, _ in self.tokens:
            if when <= cycle and when >= self.segment_start:
                generation = token
        return generation.bypass_lut or generation.bypass_ogain or generation.bypass_skew

    def _commit_ended(self, cycle):
        # a shadow commit request waits from the cycle it is seen until the cycle before its
        # token or cancellation
        if self.requests.commit:
            self.commit_waits.append((self.commit_seen, cycle - 1))
            self.commit_seen = None

    def _limiters_taken(self, cycle, period):
        # a shadow commit that waited in solve slot cycles 3584 to d - 1 has the limiters, so
        # the decision point has no proposal
        first = period.slot(LIMITS_START)
        waits = list(self.commit_waits)
        if self.requests.commit:
            waits.append((self.commit_seen, cycle - 1))
        self.commit_waits = [wait for wait in self.commit_waits if wait[1] >= first]
        return any(begin <= cycle - 1 and end >= first for begin, end in waits)

    def _follow_check(self, cycle, before):
        # a table swap under check keeps its channel served for the refresh queue
        after = self.coef.check
        if after is before:
            return
        self.tloop.release(self.check_span, cycle)
        self.check_span = None
        if after is not None and after.table:
            self.check_span = self.tloop.serve(after.chan, cycle)

    def _decision(self, cycle, window, before):
        build = self.build
        if self.requests.commit:
            # a decision point restarts the limits of a waiting shadow commit
            self.commit_start = cycle + 1
        period = window["period"]
        verdict = window["verdict"]
        late = any(period.slot(self.verdict_slot) <= tap < cycle for tap in self.sw_token_taps)
        if late and verdict.reason != LOG_WINDOW_GAP:
            verdict = Verdict(False, LOG_WINDOW_TOKEN)
        proposal = window["proposal"]
        if proposal is not None and (proposal.fault or window["aborted"]):
            proposal = None

        retire = set()
        kept = []
        for when, mask in self.parity_events:
            if when <= cycle - 1:
                retire.update(chan for chan in range(build.channels) if (mask >> chan) & 1)
            else:
                kept.append((when, mask))
        self.parity_events = kept

        stale = any(period.window_last < token < cycle for token in self.token_cycles)
        counts, remainders = window["limits_state"]
        table_check = self.coef.check is not None and self.coef.check.table
        self.table_check_before = table_check
        check_before = self.coef.check
        queue_before = self.tloop.queue
        outcome = self.coef.decide(window["cfg"], before["running"], before["frozen"], verdict.valid,
                                   proposal, window["metric"], retire=sorted(retire),
                                   exclusion_changed=self._exclusion_seen(cycle),
                                   excluded=self.excluded(self.mask_at(period.slot(LIMITS_START))),
                                   table_chan=self.tloop.table_ready(cycle - 1),
                                   token_since_window_end=stale,
                                   limits_taken=self._limiters_taken(cycle, period),
                                   degraded_mask=self.excluded(self.mask_at(cycle - 1)),
                                   window_included=window["included"], counts=counts, remainders=remainders)
        event = outcome.event
        if table_check and event.confirm:
            self.lock_changes.append(cycle)
        self._coef_outcome(cycle, outcome)
        self._follow_check(cycle, check_before)
        job = self.tloop.arm(cycle, self.cfg, before["running"], before["frozen"],
                             self.excluded(self.mask_at(cycle - 1)), queue=queue_before)
        if job is not None:
            self.hist_start = (cycle, job.start())
        self._event(cycle - 1, "verdict", f"{int(verdict.valid)} {verdict.reason:02x} {verdict.chan:x}")
        self._event(cycle, "decision", f"{event.row} {event.action} {int(event.confirm)}")
        if outcome.generation is not None:
            self._token(cycle, outcome.generation, software=False)

        if not verdict.valid and verdict.reason != self.previous_reason:
            self.log.window(cycle, verdict.reason, verdict.chan)
        self.previous_reason = verdict.reason
        self.log.coef_events(cycle, event)
        if event.fault_rollbacks:
            self._fault(cycle, FAULT_ROLLBACKS)
        if event.fault_bound:
            self._fault(cycle, FAULT_BOUND, event.fault_bound_kind)

        # the configuration in effect loads at the edge that ends the decision point
        self.cfg = dict(self.cfg_in)
        record = WindowRecord(period=period, verdict=verdict, metric=window["metric"],
                              proposal=window["proposal"], outcome=outcome,
                              snapshot=window["snapshot"], active=self.coef.active.copy())
        if self.measuring:
            record.spur = self._measure_record()
        self.windows.append(record)
        self.sequencer.close()
        self.last_decision = cycle
        self.window = None
        self._event(cycle, "status", f"{PHASE_SOLVE} {(period.index + 1) & 0xFFFF} {int(self.running)} "
                                     f"{int(self.faults.frozen)} {int(self.coef.check_pending)} "
                                     f"{self.faults.bits:02x}")
        for which, bank in ((0, self.coef.shadow), (2, self.coef.lastgood)):
            for chan in range(build.channels):
                self._event(cycle, "bank", f"{which} {chan:x} {bank.offset[chan]} {bank.gain[chan]} "
                                           f"{bank.skew[chan]}")
        if self._snapshots_enabled(cycle):
            self._snap_reads(cycle + 1)

    def _exclusion_seen(self, cycle):
        # mask changes seen up to cycle - 1 since the previous decision or software token
        changed = self._mask_changed(self.mask_checked, cycle - 1)
        self.mask_checked = cycle
        return changed

    def _coef_outcome(self, cycle, outcome):
        event = outcome.event
        if event.action in (coef_unit.ACTION_COMMIT, coef_unit.ACTION_TABLE):
            self._irq(cycle, IRQ_COMMIT)
        if event.rollback:
            self._irq(cycle, IRQ_ROLLBACK)
        if event.confirm:
            self._irq(cycle, IRQ_CONFIRM)
        if outcome.table_committed is not None and event.action == coef_unit.ACTION_TABLE:
            self.tloop.swapped(outcome.table_committed, cycle)
        if outcome.table_confirmed is not None:
            self.tloop.confirmed(outcome.table_confirmed)
        retired = [chan for chan, flag in enumerate(event.retire or []) if flag]
        self.tloop.retired(retired)
        self.wakes.add(cycle + 1)

    def _event(self, cycle, kind, text):
        self.events.append((cycle, kind, text))

    def _fault(self, cycle, bit, chan=0):
        self.faults.event(cycle, bit)
        self.log.fault(cycle, bit, chan)
        self.wakes.add(cycle + 1)

    def _token(self, cycle, generation, software):
        generation.check(self.build)
        moved = generation.spare != self.generation.spare
        self._apply_upsets(cycle)
        if moved and self.upsets:
            raise StimulusError(f"token at cycle {cycle} moves a spare that later flips upset")
        if moved and self.tables.busy(cycle):
            raise StimulusError(f"token at cycle {cycle} moves the spare during a verify pass")
        if moved:
            self.tables.change_spare(generation.spare)
        self.token_moved_spare = moved
        self.lock_held_at_token = moved and self.table_check_before
        self.table_check_before = False
        if moved:
            self.lock_changes.append(cycle)
            if self.coef.check is None or not self.coef.check.table:
                # a rollback, or a swap confirmed at its token, holds the lock until it has passed
                self.lock_until = cycle + LOCK_HOLD
                self.lock_changes.append(self.lock_until)
                self.wakes.add(self.lock_until)
        self.generation = generation
        self.last_token = cycle
        self.token_cycles.append(cycle)
        self.tokens.append((cycle, generation, software))
        if software:
            self.sw_token_taps.append(cycle + TAP_LATENCY)
        self._event(cycle, "token", f"{int(software)} " + generation.line(self.build)[4:])

    def _software_token(self, cycle, before):
        # decided from what waited in cycle - 1
        waiting = before["requests"]
        if before["request_cycle"] is not None and before["request_cycle"] > cycle - 1:
            waiting = Requests()
        bypass = tuple(int(bit) for bit in before["ctrl"]["bypass"])
        differs = bypass != tuple(int(bit) for bit in self.coef.bypass)
        if not (waiting.any() or differs) or cycle == self.segment_start:
            return
        earliest = cycle
        if waiting.commit:
            # no software token issues while the limits of a shadow commit run
            earliest = max(earliest, self.commit_start + self.shadow_limit_cycles + 1)
        if self.last_token is not None:
            earliest = max(earliest, self.last_token + SW_GUARD + 1)
        decisions = [self.last_decision]
        if self.window is not None:
            decisions.append(self.window["period"].decision)
        for decision in decisions:
            if decision is not None and earliest <= decision <= earliest + SW_GUARD:
                earliest = decision + 1
        if earliest > cycle:
            self.wakes.add(earliest)
            return
        if self._exclusion_seen(cycle) and self.coef.check is not None:
            self.coef.check.cancel = True
        self.table_check_before = (waiting.spare_commit
                                   or (self.coef.check is not None and self.coef.check.table))
        check_before = self.coef.check
        if waiting.commit:
            self._commit_ended(cycle)
        outcome = self.coef.software_token(self.cfg, bypass, excluded=self.excluded(self.mask_at(cycle - 1)),
                                           map_apply=waiting.map_apply, lanemap=waiting.lanemap,
                                           commit=waiting.commit, spare_commit=waiting.spare_commit,
                                           spare_chan=waiting.spare_chan)
        self._token(cycle, outcome.generation, software=True)
        self._irq(cycle, IRQ_APPLIED)
        if waiting.commits():
            self._irq(cycle, IRQ_COMMIT)
        if outcome.event.confirm:
            self._irq(cycle, IRQ_CONFIRM)
        if outcome.table_confirmed is not None:
            self.tloop.confirmed(outcome.table_confirmed)
        self._follow_check(cycle, check_before)
        self.wakes.add(cycle + 1)
        if waiting.any():
            self.requests = Requests()
            self.request_cycle = None

    def _snapshots_enabled(self, cycle):
        enabled = False
        for when, value in self.snapshot_changes:
            if when <= cycle:
                enabled = value
        return enabled

    def _snap_reads(self, first):
        build = self.build
        at = first
        for half in (0, 1):
            for slot in range(build.channels):
                for stat in range(NUM_SUMS + (0 if half else 1)):
                    value = self.snapshot.read(half, slot, stat) & STAT_MASK
                    self._event(at, "snap", f"{half} {slot:x} {stat:x} {value:012x}")
                    at += 1

    def _measure_record(self):
        from .spur import measure
        if self.history is None:
            return None
        z, valid = self.history
        if len(valid) < RECORD_FRAMES or not valid.all():
            return None
        return measure(z.ravel(), self.build.channels, tone=self.measure_tone)

    # end

    def finish(self):
        self._apply_upsets(self.cycle)
        done = self.stream.flush()
        if done is not None:
            self._taken(done)
        self.log.run_until(self.cycle + 64)
        self.faults.advance(self.cycle + 64)
        return self.expected()

    def expected(self):
        if not self.keep_output:
            return None
        count = len(self.frame_cycles)
        shown = np.array(self.frame_shown, dtype=bool)
        z = np.concatenate(self.out_z) if self.out_z else np.zeros((0, self.build.lanes), np.int16)
        cycles = np.array(self.frame_cycles, dtype=np.int64)
        change_cycles = np.array([cycle for cycle, _ in self.ready_changes], dtype=np.int64)
        change_values = np.array([ready for _, ready in self.ready_changes], dtype=bool)
        ready = change_values[np.searchsorted(change_cycles, cycles + LATENCY, side="right") - 1]
        overrun = shown & ~ready
        tuser = [word if keep else 0 for word, keep in zip(self.out_tuser[:count], shown.tolist())]
        data = np.zeros((len(shown), self.build.lanes), dtype=np.int64)
        np.copyto(data, z[:count], where=shown[:, None])
        return Expected(valid=shown, tuser=tuser, data=data, overrun=overrun)

    def fifo(self):
        return log_fifo(self.log.written, self.pops, self.overflow_clears, self.resets)

    def irq_events(self):
        irq = dict(self.irq)

        def add(cycle, bit):
            irq[cycle] = irq.get(cycle, 0) | (1 << bit)

        for cycle in self.faults.rises:
            add(cycle, IRQ_FAULT)
        _, lost, kept = self.fifo()
        for cycle in kept:
            add(cycle, IRQ_LOG)
        for cycle in lost:
            add(cycle, IRQ_LOG_OVERFLOW)
        return irq

    def event_lines(self):
        lines = list(self.events)
        for cycle, code, chan, index in self.log.written:
            lines.append((cycle, "log", f"{code:02x} {chan:x} {index}"))
        for cycle, record in self.run_lines:
            lines.append((cycle, "run", f"{int(record.capture)} {int(record.abandoned)} {record.cause:02x} "
                                        f"{record.chan:x} {record.samples:x} {record.rail_low:x} "
                                        f"{record.rail_high:x} {record.overrange:x} {record.distinct:x}"))
        changes, lost, _ = self.fifo()
        fifo_state = {}
        for cycle, count, overflow, head in changes:
            fifo_state[cycle] = (count, overflow, head)
        for first, released in [(0, 0)] + self.resets:
            fifo_state.setdefault(released, (0, False, None))
        for cycle, (count, overflow, head) in sorted(fifo_state.items()):
            text = f"{count} {int(overflow)}"
            if head is not None:
                code, chan, window = head
                text += f" {code:02x} {chan:x} {window}"
            lines.append((cycle, "fifo", text))
        for cycle in lost:
            lines.append((cycle, "lost", ""))
        masks = {}
        for cycle, mask in self.mask_changes:
            masks[cycle] = mask
        previous = None
        for cycle, mask in sorted(masks.items()):
            if mask != previous or any(released == cycle for _, released in self.resets) or cycle == 0:
                lines.append((cycle, "exclude", f"{mask:x}"))
            previous = mask
        for cycle, mask in sorted(self.irq_events().items()):
            if (mask >> IRQ_WINDOW) & 1:
                lines.append((cycle, "done", ""))
            mask &= ~(1 << IRQ_WINDOW)
            if mask:
                lines.append((cycle, "irq", f"{mask:x}"))
        lines.sort(key=lambda line: (line[0], EVENT_ORDER[line[1]]))
        return [f"{kind} {cycle} {text}".rstrip() for cycle, kind, text in lines]


def drive(core, convert, frames, chunk=4096):
    """Feed frames of a converter function (first sample, count) -> (codes, overrange) to the core."""
    lanes = core.build.lanes
    sample = getattr(core, "sample", 0)
    done = 0
    while done < frames:
        count = min(chunk, frames - done)
        codes, overrange = convert(sample, count * lanes)
        core.advance(codes.reshape(count, lanes), np.ones(count, bool), overrange.reshape(count, lanes))
        sample += count * lanes
        done += count
    core.sample = sample


def closed_loop(build, plant, analog, window_log2, windows, cfg=None, measuring=False, tone=None,
                after_window=None):
    """Adaptation on from reset, until the given number of decision points have passed."""
    core = CoreModel(build, keep_output=False)
    core.measuring = measuring
    core.measure_tone = tone
    core.command(CfgSet("window_log2", window_log2))
    for name, value in (cfg or {}).items():
        core.command(CfgSet(name, value))
    core.command(Ctrl(True, False, False, False))
    period = (1 << window_log2) + 4096 + 29

    def convert(first, count):
        return plant.convert(analog, first, count)

    seen = 0
    drive(core, convert, 30 + period - 29)
    while len(core.windows) < windows:
        drive(core, convert, period)
        if after_window is not None:
            for record in core.windows[seen:]:
                after_window(core, record)
        seen = len(core.windows)
    return core
