import bisect
from dataclasses import dataclass

import numpy as np

from . import coef as coef_unit
from . import solver
from .build import LATENCY
from .datapath import fine_samples, offset_gain, skew_correct, tuser_word
from .generation import StimulusError
from .health import (FAULT_ARITHMETIC, FAULT_BOUND, FAULT_OVERRUN, FAULT_ROLLBACKS, EventLog,
                     FaultRegister, Verdict, WindowEvents, window_verdict)
from .period import PHASE_SOLVE, PROGRAM_END, SNAP_READY, SW_GUARD, TAP_LATENCY, Sequencer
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
STAT_MASK = (1 << 48) - 1
TABLE_REQUESTS = (TableWrite, TableRead, TableClear, TableVerify)
EVENT_ORDER = {"verdict": 0, "decision": 1, "token": 2, "bank": 3, "status": 4, "log": 5, "snap": 6}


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
    """Datapath up to the statistics tap. A frame is finished once the frame after it is known."""

    def __init__(self, build, tables):
        self.build = build
        self.tables = tables
        self.restart()

    def restart(self):
        lanes = self.build.lanes
        self.context = dict(y=np.zeros((0, lanes), np.int64), tau=np.zeros((0, lanes), np.int64),
                            valid=np.zeros(0, bool))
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
        return self._finish(chunk, keep=1)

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
        z = skew_correct(y, valid, tau)[context:context + ready]

        done = {key: (value if key == "cycle" else value[:ready]) for key, value in joined.items()}
        done["z"] = z
        self.held = None
        if keep:
            self.held = {key: (value + ready if key == "cycle" else value[ready:])
                         for key, value in joined.items()}
        end = context + ready
        self.context = dict(y=y[max(0, end - 2):end], tau=tau[max(0, end - 2):end],
                            valid=valid[max(0, end - 2):end])
        return done


class CoreModel:
    def __init__(self, build, keep_output=True):
        self.build = build
        self.keep_output = keep_output
        self.snapshot_changes = []
        self.measuring = False
        self.measure_tone = None
        self.tables = TablePool(build)
        self.stream = Stream(build, self.tables)
        self.coef = coef_unit.CoefUnit(build)
        # the coefficient unit limits a shadow commit, one channel at a time, before its token
        self.shadow_limit_cycles = 6 * build.channels + 69
        self.sequencer = Sequencer()
        self.faults = FaultRegister()
        self.log = EventLog(build, self.window_index)
        self.events = []
        self.windows = []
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
        self.running = False
        self.last_token = None
        self.token_moved_spare = False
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

    def window_index(self, cycle):
        position = bisect.bisect_right(self.index_changes, (cycle, 1 << 20)) - 1
        return self.index_changes[position][1] & 0xFFFF

    def included(self):
        return [True] * self.build.channels

    # commands

    def run(self, commands):
        frames = []
        for command in commands:
            if isinstance(command, Frame):
                frames.append(command)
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
        return self.finish()

    def _frames_of(self, frames):
        lanes = self.build.lanes
        if any(frame.token for frame in frames):
            raise StimulusError("the core issues its own tokens")
        codes = np.array([frame.codes for frame in frames], dtype=np.int64)
        valid = np.array([frame.valid for frame in frames], dtype=bool)
        overrange = np.array([[(int(frame.overrange) >> lane) & 1 for lane in range(lanes)]
                              for frame in frames], dtype=bool).reshape(-1, lanes)
        self.advance(codes, valid, overrange)

    def command(self, command):
        # every command acts from the next frame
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
            elif isinstance(command, Flip):
                self.tables.flip(command.table, command.entry, command.bit)
            else:
                raise StimulusError(f"{type(command).__name__} is not available at the core level")
        self.commands = []

    def _raise_requests(self, command, cycle):
        requests = self.requests
        if command.map_apply:
            requests.map_apply = True
            requests.lanemap = tuple(int(chan) for chan in command.lanemap)
        if command.commit:
            if not requests.commit:
                self.commit_start = cycle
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

    def _table_request(self, request, cycle):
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

    def _reset(self, cycles):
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
                # settle 0 shows up at the tap, far ahead of the first solve slot event
                step = min(step, WAIT_CHUNK)
            if not self.ready:
                step = self._overrun(cycle, min(step, LATENCY))
            rows = slice(index, index + step)
            self._present(cycle, codes[rows], valid[rows], overrange[rows])
            index += step
            self.cycle += step

    def _overrun(self, cycle, step):
        # an overrun raises a fault, and freeze follows in the next cycle
        for offset in range(step):
            shown = self._shown(cycle + offset - LATENCY)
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
            self.out_z.append(done["z"])
            for overrange, parity in zip(done["overrange"], done["parity"]):
                self.out_tuser.append(tuser_word(overrange, parity))
        if self.measuring:
            self._keep_history(done)

        rows = np.flatnonzero(done["parity"].any(axis=1))
        for row in rows:
            lanes = np.flatnonzero(done["parity"][row])
            mask = 0
            for lane in lanes:
                mask |= 1 << int(done["channels"][row, lane])
            self.parity_events.append((first + int(row) + PARITY_LATENCY, mask))

        if first >= self.segment_start:
            self._collect(done)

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
        self.wakes.update({period.slot(SNAP_READY), period.slot(PROGRAM_END), period.decision})
        return dict(period=period, samples=np.zeros((period.frames, lanes), np.int64),
                    valid=np.zeros(period.frames, bool),
                    overrange=np.zeros((period.frames, lanes), bool),
                    previous=(0, 0, False), gap=False, parity_chan=None,
                    bypass=False, included=self.included(),
                    cfg=dict(self.cfg), snapshot=None, proposal=None, program=False,
                    aborted=False, metric=0, events=None)

    # cycle events

    def _wake(self, cycle):
        self.wakes.discard(cycle)
        before = dict(running=self.running, frozen=self.faults.frozen, ctrl=dict(self.ctrl),
                      requests=self.requests.copy(), request_cycle=self.request_cycle)

        if self.commands:
            self._apply_commands(cycle)
        self.faults.advance(cycle)
        if cycle == self.cfg_load:
            self.cfg = dict(self.cfg_in)
            self.cfg_load = None

        frozen = self.faults.frozen
        running = bool(self.ctrl["adapt_en"]) and not any(self.ctrl["bypass"]) and not frozen
        started = running and not before["running"]
        if started:
            self.coef.adaptation_started()
        if running != before["running"] and cycle != self.segment_start:
            # a change of ownership clears the spare
            self.tables.clear(cycle)
        self.running = running

        window = self.window
        if window is not None:
            period = window["period"]
            if cycle == period.slot(SNAP_READY):
                self._solve_slot(window)
            if window["program"] and not running and cycle < period.slot(PROGRAM_END):
                window["aborted"] = True
            if cycle == period.slot(PROGRAM_END) and window["program"] and not window["aborted"]:
                # an exception is raised in the cycle after the program budget ends
                if window["proposal"].fault:
                    self._fault(cycle, FAULT_ARITHMETIC)
            if cycle == period.decision:
                self._decision(cycle, window, before)

        self._software_token(cycle, before)
        if self.requests.commits() and (frozen or started):
            self.requests = Requests()
            self.request_cycle = None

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

    def _decision(self, cycle, window, before):
        build = self.build
        if self.requests.commit:
            # a decision point restarts the limits of a waiting shadow commit
            self.commit_start = cycle + 1
        period = window["period"]
        events = window["events"]
        events.token = any(period.settle0 <= tap < cycle for tap in self.sw_token_taps)
        verdict = window_verdict(build, window["cfg"], window["snapshot"], window["included"],
                                 period.window_log2, events)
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
        table_check = self.coef.check is not None and self.coef.check.table
        outcome = self.coef.decide(window["cfg"], before["running"], before["frozen"], verdict.valid,
                                   proposal, window["metric"], retire=sorted(retire),
                                   excluded=[False] * build.channels, token_since_window_end=stale)
        event = outcome.event
        if table_check and event.confirm:
            self.lock_changes.append(cycle)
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

    def _event(self, cycle, kind, text):
        self.events.append((cycle, kind, text))

    def _fault(self, cycle, bit, chan=0):
        self.faults.event(cycle, bit)
        self.log.fault(cycle, bit, chan)
        self.wakes.add(cycle + 1)

    def _token(self, cycle, generation, software):
        generation.check(self.build)
        moved = generation.spare != self.generation.spare
        if moved and self.tables.busy(cycle):
            raise StimulusError(f"token at cycle {cycle} moves the spare during a verify pass")
        if moved:
            self.tables.change_spare(generation.spare)
        self.token_moved_spare = moved
        if moved:
            self.lock_changes.append(cycle)
            if self.coef.check is None or not self.coef.check.table:
                # a rollback, or a swap confirmed at its token, holds the lock until it has passed
                self.lock_until = cycle + LOCK_HOLD
                self.lock_changes.append(self.lock_until)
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
        outcome = self.coef.software_token(self.cfg, bypass, excluded=[False] * self.build.channels,
                                           map_apply=waiting.map_apply, lanemap=waiting.lanemap,
                                           commit=waiting.commit, spare_commit=waiting.spare_commit,
                                           spare_chan=waiting.spare_chan)
        self._token(cycle, outcome.generation, software=True)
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
        done = self.stream.flush()
        if done is not None:
            self._taken(done)
        self.log.run_until(self.cycle + 64)
        return self.expected()

    def expected(self):
        if not self.keep_output:
            return None
        count = len(self.frame_cycles)
        shown = np.array(self.frame_shown, dtype=bool)
        z = np.concatenate(self.out_z) if self.out_z else np.zeros((0, self.build.lanes), np.int64)
        cycles = np.array(self.frame_cycles, dtype=np.int64)
        change_cycles = np.array([cycle for cycle, _ in self.ready_changes], dtype=np.int64)
        change_values = np.array([ready for _, ready in self.ready_changes], dtype=bool)
        ready = change_values[np.searchsorted(change_cycles, cycles + LATENCY, side="right") - 1]
        overrun = shown & ~ready
        tuser = [word if shown[index] else 0 for index, word in enumerate(self.out_tuser[:count])]
        data = np.where(shown[:, None], z[:count], 0)
        return Expected(valid=shown, tuser=tuser, data=data, overrun=overrun)

    def event_lines(self):
        lines = list(self.events)
        for cycle, code, chan, index in self.log.written:
            lines.append((cycle, "log", f"{code:02x} {chan:x} {index}"))
        lines.sort(key=lambda line: (line[0], EVENT_ORDER[line[1]]))
        return [f"{kind} {cycle} {text}" for cycle, kind, text in lines]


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
