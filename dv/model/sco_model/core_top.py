import pathlib
from dataclasses import dataclass

import numpy as np

from .build import LATENCY
from .cases import Case, CaseBuilder, PlantCodes, check_expectations, checked_core, load_case
from .core import cfg_reset
from .core_stimulus import Capture, ExcludeClear, HistRead, HistWrite, LogOverflowClear, LogPop
from .datapath import IngressCounters
from .generation import StimulusError
from .period import PHASE_SOLVE, SOLVE_FRAMES
from .pipeline import DRAIN
from .plant import Multitone, Plant, dbfs_amplitude
from .regs import CONFIG, FULL, register_map
from .stimulus import (CfgSet, Comment, Ctrl, FaultClear, Flip, Frame, OverrangeClear, Ready, Reset,
                       ShadowWrite, SwReq, TableClear, TableRead, TableVerify, TableWrite,
                       write_expected, write_stimulus)
from .tables import VERIFY_MISMATCH, VERIFY_MONOTONE, VERIFY_PARITY, VERIFY_WRITER, WRITER_APB
from .tloop import table_bound

# register offsets
ID = 0x000
VERSION = 0x004
BUILD = 0x008
CTRL = 0x010
CMD = 0x014
STATUS = 0x018
FAULT = 0x01C
EXCLUDE = 0x020
STUCK = 0x024
PARITY = 0x028
TABLE_VALID = 0x02C
IRQ_RAW = 0x040
IRQ_ENABLE = 0x044
IRQ_STATUS = 0x048
MAP_SHADOW0 = 0x060
MAP_SHADOW1 = 0x064
MAP_ACTIVE0 = 0x068
MAP_ACTIVE1 = 0x06C
MAP_APPLY = 0x070
COUNT_FIRST = 0x100
OVR_COUNT = 0x180
COEF_SEL = 0x200
COEF_DATA = (0x204, 0x208, 0x20C)
SPARE_ADDR = 0x240
SPARE_WDATA = 0x244
SPARE_RDATA = 0x248
SPARE_CMD = 0x24C
SNAP_SEL = 0x220
SNAP_LO = 0x224
SNAP_HI = 0x228
SNAP_WINDOW = 0x22C
SPARE_STATUS = 0x250
HIST_CTRL = 0x280
HIST_STATUS = 0x284
HIST_ADDR = 0x288
HIST_DATA = 0x28C
HIST_TOTAL = 0x290
LOG_HEAD = 0x2C0
LOG_STATUS = 0x2C4
LOG_POP = 0x2C8

CONFIG_OFFSET = {name.lower(): offset for name, offset, _, _, _ in CONFIG}

# wait states of the accesses that wait for a port of the core (interface, access timing)
SPARE_WRITE_WAITS = 1
SPARE_READ_WAITS = 3
HIST_READ_WAITS = (3, 4)
# the bounds, and the waits of a read that no hardware reader delays
SNAP_READ_WAITS = (3, 4096, 4)
# the half snapshot is copied at least 28 + 2 + 512 + 127 cycles after a decision point and the
# full one at least 28 + 2 + 1024 + 128 cycles after it
SNAP_HALF_SAFE = 600
SNAP_FULL_SAFE = 1100
# reads in the solve slot start after the full copy at solve slot cycle 128, while the health
# unit and the coefficient unit still hold the port
SNAP_SOLVE_READ = 136
SNAP_SOLVE_READS = 4

CMD_COMMIT = 1 << 0
CMD_OVR_CLEAR = 1 << 3
SPARE_VERIFY = 1 << 0
SPARE_CLEAR = 1 << 1
SPARE_COMMIT = 1 << 2
LOG_OVERFLOW = 1 << 8
LOG_DEPTH = 32
WARM_UP_TONE = 211e6
COUNT_WINDOW, COUNT_INVALID, COUNT_COMMIT, COUNT_TABLE, COUNT_ROLLBACK = 0, 1, 2, 3, 4
COUNT_TOKEN, COUNT_OVERRUN, COUNT_PARITY = 5, 6, 7
IRQ_PARITY = 8
VERDICT_MARGIN = 4
# cycles around a change of state in which the readback leaves the field open
STATE_MARGIN = 4
SNAP_COPY = 128
STATUS_PHASE = 0x700
STATUS_HIST_BUSY = 1 << 7
STATUS_TABLE_BUSY = 1 << 6
STATUS_SOLVER_BUSY = 1 << 5
STATUS_TOKEN_FLIGHT = 1 << 4
STATUS_TOKEN_WAIT = 1 << 3
STATUS_CHECK_PENDING = 1 << 2

PULSES = (ShadowWrite, FaultClear, ExcludeClear, LogPop, LogOverflowClear, OverrangeClear, TableWrite,
          TableRead, TableVerify, TableClear, Capture, HistRead, HistWrite)


@dataclass
class TopAccess:
    """One APB access. The read data may be a function of the cycle that ends with the edge
    taking the access, evaluated once the core model has run."""
    write: bool
    address: int
    data: object = 0
    error: bool = False
    mask: int = FULL
    min_wait: int = 0
    max_wait: int = 0
    start: int = None

    def value(self):
        return self.data(self.start) if callable(self.data) else self.data

    def refused(self):
        return bool(self.error() if callable(self.error) else self.error)

    def expected(self):
        value = self.value()
        if isinstance(value, tuple):
            return value
        return value & FULL, self.mask

    def line(self, build):
        data, _ = self.expected()
        return f"apb {int(self.write)} {self.address:04x} {data & FULL:08x} {int(self.refused())}"

    def extra(self):
        _, mask = self.expected()
        return f"f {mask if not self.write else FULL:08x} {self.min_wait} {self.max_wait} 0"


class ApbTimeline:
    """The testbench's APB master: back to back in file order, setup then access phase."""

    def __init__(self):
        self.free = 0

    def place(self, cycle, waits):
        start = max(cycle, self.free)
        self.free = start + 2 + waits
        return start


def signed_word(value):
    return int(value) & FULL


class TopTranslator:
    """Turns core-level port commands into APB accesses and puts each port command at the cycle
    in which the register file presents it at the core's inputs."""

    def __init__(self, build):
        self.build = build
        self.timeline = ApbTimeline()
        self.cycle = 0
        self.out = []
        self.pending = {}
        self.accesses = []
        self.effects = []
        self.fed = 0
        self.snap_points = set()
        self.snap_done = set()
        self.solve_points = set()
        self.solve_done = set()
        self.snap_values = {}
        self.snap_accesses = []
        self._registers_reset()

    def _registers_reset(self):
        self.coef_sel = 0
        self.spare_pair = 0
        self.spare_copy = 0
        self.hist_addr = None
        self.cfg = {}
        self.ctrl = None
        registers = register_map(self.build)
        self.map_shadow = [registers[MAP_SHADOW0].reset, registers[MAP_SHADOW1].reset]
        self.snap_sel = 0
        self.snap_high = None
        self.spare_cmd = []
        self.hist_chan = 0

    def _at(self, cycle, command):
        self.pending.setdefault(cycle, []).append(command)

    def feed_all(self, commands):
        while self.fed < len(commands):
            self.feed(commands[self.fed])
            self.fed += 1

    def feed(self, command):
        if isinstance(command, Frame):
            decision = self.cycle - 1
            if decision in self.snap_points and decision not in self.snap_done:
                self.snap_done.add(decision)
                self._snap_reads(decision)
            for point in self.solve_points - self.solve_done:
                if self.cycle == point - SOLVE_FRAMES + 1 + SNAP_SOLVE_READ:
                    self.solve_done.add(point)
                    self._snap_reads(point, SNAP_SOLVE_READS)
            self.out += self.pending.pop(self.cycle, [])
            self.out.append(command)
            self.cycle += 1
        elif isinstance(command, Reset):
            self._reset(command)
        elif isinstance(command, (Ready, Flip, Comment)):
            self._at(self.cycle, command)
        else:
            self._translate(command)

    def _reset(self, command):
        if self.timeline.free > self.cycle or any(cycle > self.cycle for cycle in self.pending):
            raise StimulusError(f"reset at cycle {self.cycle} while APB accesses are queued")
        self.out += self.pending.pop(self.cycle, [])
        self.out.append(command)
        self.cycle += command.cycles + 2
        self.timeline.free = self.cycle
        cfg, ctrl = self.cfg, self.ctrl
        self._registers_reset()

        # the register file resets with the core, so the written values are written again
        for name in cfg:
            self._at(self.cycle, CfgSet(name, cfg_reset(self.build)[name]))
        if ctrl is not None:
            self._at(self.cycle, Ctrl(False, False, False, False))
        for name, value in cfg.items():
            self._translate(CfgSet(name, value))
        if ctrl is not None and any(vars(ctrl).values()):
            self._translate(ctrl)

    def access(self, access, effect=None, waits=None):
        waits = access.min_wait if waits is None else waits
        access.start = self.timeline.place(self.cycle, waits)
        self._at(access.start, access)
        self.accesses.append(access)
        if effect is None:
            return None
        # a register shows a write from the first access cycle, while a pulse or request is
        # presented in the setup cycle so that it acts at the edge that takes the access
        cycle = access.start if isinstance(effect, PULSES) else access.start + 1
        self._at(cycle, effect)
        self.effects.append((cycle, effect))
        return cycle

    def write(self, address, data, effect=None, waits=0, max_wait=None):
        # a request that the register file may refuse ends with PSLVERR when the model refuses it
        error = False
        if isinstance(effect, (SwReq, ShadowWrite)):
            error = lambda effect=effect: getattr(effect, "refused", False)
        access = TopAccess(True, address, data & FULL, error, min_wait=waits,
                           max_wait=waits if max_wait is None else max_wait)
        return self.access(access, effect, waits)

    def read(self, address, data, mask=FULL, waits=0, max_wait=None, error=False):
        access = TopAccess(False, address, 0 if error else data, error, mask=mask, min_wait=waits,
                           max_wait=waits if max_wait is None else max_wait)
        return self.access(access, None, waits)

    def _translate(self, command):
        build = self.build
        if isinstance(command, CfgSet):
            if command.name not in CONFIG_OFFSET:
                raise StimulusError(f"no register for configuration field {command.name}")
            self.cfg[command.name] = int(command.value)
            return self.write(CONFIG_OFFSET[command.name], int(command.value), command)
        if isinstance(command, Ctrl):
            self.ctrl = command
            word = (int(command.adapt_en) | int(command.bypass_lut) << 4 | int(command.bypass_ogain) << 5
                    | int(command.bypass_skew) << 6)
            return self.write(CTRL, word, command)
        if isinstance(command, SwReq):
            effect = None
            if command.map_apply:
                slots = [int(chan) for chan in command.lanemap]
                self.map_shadow[0] = sum(chan << (4 * slot) for slot, chan in enumerate(slots[:8]))
                self.write(MAP_SHADOW0, self.map_shadow[0])
                if build.channels > 8:
                    self.map_shadow[1] = sum(chan << (4 * slot) for slot, chan in enumerate(slots[8:]))
                    self.write(MAP_SHADOW1, self.map_shadow[1])
                effect = self.write(MAP_APPLY, 1, SwReq(map_apply=True, lanemap=command.lanemap))
            if command.commit:
                effect = self.write(CMD, CMD_COMMIT, SwReq(commit=True))
            if command.spare_commit:
                chan = int(command.spare_chan)
                effect = self.write(SPARE_CMD, chan << 8 | SPARE_COMMIT,
                                    SwReq(spare_commit=True, spare_chan=chan))
                self.spare_cmd.append(self.accesses[-1])
            return effect
        if isinstance(command, ShadowWrite):
            self._select(0, command.chan)
            return self.write(COEF_DATA[command.kind], signed_word(command.value), command)
        if isinstance(command, FaultClear):
            return self.write(FAULT, command.mask, command)
        if isinstance(command, ExcludeClear):
            return self.write(EXCLUDE, command.mask, command)
        if isinstance(command, LogPop):
            return self.write(LOG_POP, 1, command)
        if isinstance(command, LogOverflowClear):
            return self.write(LOG_STATUS, LOG_OVERFLOW, command)
        if isinstance(command, OverrangeClear):
            return self.write(CMD, CMD_OVR_CLEAR, command)
        if isinstance(command, TableWrite):
            if command.writer != WRITER_APB:
                raise StimulusError("a spare write of the solver has no APB access")
            if command.pair != self.spare_pair:
                self.write(SPARE_ADDR, self.spare_copy << 16 | command.pair)
            self.spare_pair = (command.pair + 1) % build.pairs
            word = command.entries[1] << 16 | command.entries[0]
            return self.write(SPARE_WDATA, word, command, SPARE_WRITE_WAITS, build.pairs + 8)
        if isinstance(command, TableRead):
            if command.pair != self.spare_pair or command.copy != self.spare_copy:
                self.write(SPARE_ADDR, command.copy << 16 | command.pair)
            self.spare_copy = command.copy
            self.spare_pair = (command.pair + 1) % build.pairs

            def data(_, request=command):
                return request.expected[1] << 16 | request.expected[0], FULL
            access = TopAccess(False, SPARE_RDATA, data, min_wait=SPARE_READ_WAITS,
                               max_wait=build.pairs + 10)
            return self.access(access, command)
        if isinstance(command, (TableVerify, TableClear)):
            effect = self.write(SPARE_CMD, SPARE_VERIFY if isinstance(command, TableVerify) else SPARE_CLEAR,
                                command)
            self.spare_cmd.append(self.accesses[-1])
            return effect
        if isinstance(command, Capture):
            self.hist_chan = command.chan
            return self.write(HIST_CTRL, command.chan << 8 | 1, command)
        if isinstance(command, HistRead):
            return self._hist_read(command)
        if isinstance(command, HistWrite):
            raise StimulusError("HIST_DATA is read only, so a histogram word write has no access")
        raise StimulusError(f"{type(command).__name__} has no APB access")

    def _hist_read(self, command):
        # each HIST_DATA read asks the port for the word of its code and returns one half
        code = 2 * command.pair
        if self.hist_addr != (command.ram, code):
            self.write(HIST_ADDR, command.ram << 16 | code)
        self.hist_addr = (command.ram, (code + 2) % self.build.codes)
        effect = None
        for half in range(2):
            request = HistRead(command.ram, command.pair)

            def data(_, request=request, half=half):
                if request.expected is None:
                    return 0, 0
                return (request.expected >> (32 * half)) & FULL, FULL
            access = TopAccess(False, HIST_DATA, data, min_wait=HIST_READ_WAITS[0],
                               max_wait=HIST_READ_WAITS[1])
            effect = self.access(access, request, HIST_READ_WAITS[1])
        return effect

    def _snap_reads(self, decision, count=None):
        # two entries of every slot in each snapshot, so that every stat is read in some slot
        channels = self.build.channels
        reads = [(1, slot, (slot + offset) % 7) for slot in range(channels) for offset in (0, 3)]
        reads += [(0, slot, (slot + offset) % 8) for slot in range(channels) for offset in (0, 4)]
        if count is not None:
            reads = reads[::len(reads) // count][:count]
        for half, slot, stat in reads:
            key = (decision, half, slot, stat)
            self.snap_sel = half << 12 | stat << 8 | slot
            self.snap_high = key
            self.write(SNAP_SEL, self.snap_sel)

            def low(_, key=key):
                return self.snap_values[key] & FULL, FULL

            def high(_, key=key):
                return self.snap_high_word(key), FULL
            access = TopAccess(False, SNAP_LO, low, min_wait=SNAP_READ_WAITS[0],
                               max_wait=SNAP_READ_WAITS[1])
            self.access(access, None, SNAP_READ_WAITS[2])
            self.snap_accesses.append((decision, half, access.start))
            self.read(SNAP_HI, high)

    def snap_high_word(self, key):
        if key is None:
            return 0
        value = (self.snap_values[key] >> 32) & 0xFFFF
        return value | (0xFFFF0000 if value & 0x8000 else 0)

    def _select(self, bank, chan):
        word = bank << 8 | chan
        if word != self.coef_sel:
            self.write(COEF_SEL, word)
            self.coef_sel = word

    def idle_until(self, cycle):
        frames = []
        while self.cycle < cycle:
            frame = Frame(False, np.zeros(self.build.lanes, dtype=np.int64))
            frames.append(frame)
            self.feed(frame)
        return frames

    def finish(self):
        if self.pending:
            raise StimulusError(f"commands left after the last frame at cycles {sorted(self.pending)}")
        return self.out


class TopCaseBuilder(CaseBuilder):
    """The core scenario with every port command moved to the cycle its APB access reaches
    the core, so the decision points follow WINDOW_LOG2 as the register file presents it."""

    def __init__(self, build, spec):
        super().__init__(build, spec)
        self.translator = TopTranslator(build)
        self.solve_read_changes = []

    # at the top level a snapshots step may also read in the solve slot of every period
    def _step_snapshots(self, step):
        self.solve_read_changes.append((self.cycle, bool(step.get("solve", False))))
        super()._step_snapshots(step)

    def _step_cfg(self, step):
        self._core_only(step)
        self.feed()
        for name, value in step.items():
            if name == "do":
                continue
            command = CfgSet(name, int(value))
            self.commands.append(command)
            self.feed()
            if name == "window_log2":
                effect = self.translator.effects[-1][0]
                self.window_changes.append((effect, int(value)))
                self.window_changes.sort()

    # requests that the core scenario makes once a cycle are spread to the rate of their APB
    # accesses, so the steps after them start when the accesses are done
    def _step_write(self, step):
        super()._step_write(dict(step, interval=max(step.get("interval", 1), SPARE_WRITE_WAITS + 2)))

    def _step_read(self, step):
        spacing = 4 + SPARE_READ_WAITS
        super()._step_read(dict(step, interval=max(step.get("interval", 2), spacing)))

    def _step_hread(self, step):
        spacing = 2 + 2 * (2 + HIST_READ_WAITS[1])
        super()._step_hread(dict(step, interval=max(step.get("interval", 1), spacing)))

    def _step_lpop(self, step):
        super()._step_lpop(dict(step, every=max(step.get("every", 1), 2)))

    # HIST_DATA is read only, so the words are left as counted and the traffic kept
    def _step_hwrite(self, step):
        self._core_only(step)
        interval = step.get("interval", 1)
        rams = step.get("rams", list(range(self.build.lanes_per_channel + 1)))
        writes = len(rams) * len(self._pairs(step.get("pairs", "all")))
        if "word" not in step:
            for _ in range(writes):
                self.rng.integers(0, 1 << 62)
        self.commands.append(Comment("hwrite step left out, HIST_DATA is read only"))
        self._emit(writes * interval + 2, step)

    def warm_up(self):
        # one period of a clean tone, so that the configuration written first is loaded at its
        # decision point, as the core scenario has it loaded after reset
        signal = self.signal
        plant = Plant(self.build, noise=0.3, seed=self.seed + 3)
        analog = Multitone(WARM_UP_TONE, dbfs_amplitude(-1.0), 0.0)
        self.signal = PlantCodes(self.build, plant, analog, None)
        self.commands.append(Comment("one period with the reset configuration in effect"))
        self._step_windows({"count": 1})
        self.signal = signal

    def feed(self):
        points = self.decisions()
        self.translator.snap_points |= {point for point in points
                                        if self._snapshots_on(point)}
        self.translator.solve_points |= {point for point in points
                                         if self._snapshots_on(point)
                                         and self._snapshots_on(point - SOLVE_FRAMES, self.solve_read_changes)}
        self.translator.feed_all(self.commands)

    def _snapshots_on(self, cycle, changes=None):
        enabled = False
        for when, value in self.snapshot_changes if changes is None else changes:
            if when <= cycle:
                enabled = value
        return enabled


def readback(translator, core, final, build, commands):
    """Reads after the drain of every register that a read returns without side effects. The
    reads whose value moves with time take the model that has seen the readback (final["core"]).
    While adaptation runs the solver owns the shadow bank and the spare, so those reads end with
    PSLVERR."""
    channels = build.channels
    registers = register_map(build)
    faults = core.faults.bits
    generation = core.generation
    running = bool(core.ctrl["adapt_en"] and not any(core.ctrl["bypass"]) and not faults)
    first = core.resets[-1][1] if core.resets else 0

    # constants
    for offset in (ID, VERSION, BUILD):
        translator.read(offset, registers[offset].reset)

    banks = (core.coef.shadow, core.coef.active, core.coef.lastgood)
    for bank_index, bank in enumerate(banks):
        for chan in range(channels):
            translator._select(bank_index, chan)
            offset, gain, skew = bank.offset[chan], bank.gain[chan], bank.skew[chan]
            for address, value in zip(COEF_DATA, (offset, gain, skew)):
                translator.read(address, signed_word(value), error=running and bank_index == 0)
    translator._select(0, 0)
    translator.read(COEF_SEL, 0)

    translator.read(STATUS, lambda cycle: status_word(final["core"], cycle, first))
    translator.read(CMD, int(core.requests.commit))
    translator.read(FAULT, faults)
    translator.read(EXCLUDE, core.mask)
    counters = ingress_counters(build, commands, int(core.cfg_in["stuck_threshold"]))
    translator.read(STUCK, int(sum(int(bit) << lane for lane, bit in enumerate(counters.stuck))))
    translator.read(PARITY, lambda cycle: parity_channels(final["core"], cycle, first))
    valid = sum(((generation.valid >> generation.set_of[chan]) & 1) << chan for chan in range(channels))
    translator.read(TABLE_VALID, valid)
    lanemap = [int(chan) for chan in generation.lanemap]
    translator.read(MAP_SHADOW0, translator.map_shadow[0])
    translator.read(MAP_SHADOW1, translator.map_shadow[1])
    translator.read(MAP_ACTIVE0, sum(chan << (4 * slot) for slot, chan in enumerate(lanemap[:8])))
    translator.read(MAP_ACTIVE1, sum(chan << (4 * slot) for slot, chan in enumerate(lanemap[8:])))
    translator.read(MAP_APPLY, 0)
    translator.read(CTRL, int(core.ctrl["adapt_en"]) | core.ctrl["bypass"][0] << 4
                    | core.ctrl["bypass"][1] << 5 | core.ctrl["bypass"][2] << 6)
    for name, offset in CONFIG_OFFSET.items():
        translator.read(offset, int(core.cfg_in[name]))

    # counters and the raw interrupt bits since the last reset
    irq = 0
    for cycle, mask in core.irq_events().items():
        if cycle >= first:
            irq |= mask
    tokens = sum(cycle >= first for cycle, _, _ in core.tokens)
    parity = sum(cycle >= first and (mask >> IRQ_PARITY) & 1 for cycle, mask in core.irq_events().items())
    translator.read(IRQ_RAW, irq)
    translator.read(IRQ_ENABLE, 0)
    translator.read(IRQ_STATUS, 0)
    translator.read(COUNT_FIRST + 4 * COUNT_WINDOW, lambda cycle: verdict_count(final["core"], cycle, False))
    translator.read(COUNT_FIRST + 4 * COUNT_INVALID, lambda cycle: verdict_count(final["core"], cycle, True))
    for index, kind in ((COUNT_COMMIT, "commit"), (COUNT_TABLE, "table"), (COUNT_ROLLBACK, "rollback")):
        translator.read(COUNT_FIRST + 4 * index,
                        lambda cycle, kind=kind: commit_count(final["core"], cycle, first, kind))
    translator.read(COUNT_FIRST + 4 * COUNT_TOKEN, tokens)
    expected = core.expected()
    lost = expected.overrun & (np.asarray(core.frame_cycles) + LATENCY >= first)
    translator.read(COUNT_FIRST + 4 * COUNT_OVERRUN, int(lost.sum()))
    translator.read(COUNT_FIRST + 4 * COUNT_PARITY, parity)
    for lane in range(build.lanes):
        translator.read(OVR_COUNT + 4 * lane, int(counters.overrange_count[lane]))

    # snapshot, spare and histogram state; SNAP_LO, SPARE_RDATA and HIST_DATA are port reads
    translator.read(SNAP_SEL, translator.snap_sel)
    translator.read(SNAP_HI, lambda cycle, key=translator.snap_high: (translator.snap_high_word(key), FULL))
    translator.read(SNAP_WINDOW, lambda cycle: snap_window(final["core"], cycle, first))
    translator.read(SPARE_ADDR, translator.spare_copy << 16 | translator.spare_pair)
    translator.read(SPARE_WDATA, 0, error=running)
    translator.read(SPARE_CMD, lambda cycle, writes=list(translator.spare_cmd):
                    spare_cmd_word(final["core"], writes))
    translator.read(SPARE_STATUS, lambda cycle: spare_status(final["core"], cycle, build))
    translator.read(HIST_CTRL, translator.hist_chan << 8)
    ram, code = translator.hist_addr or (0, 0)
    translator.read(HIST_ADDR, ram << 16 | code)

    # the last histogram run since the reset, whose records reset to zero
    runs = [record for cycle, record in core.run_lines if cycle >= first]
    hist = 0
    totals = (0, 0, 0, 0, 0)
    if runs:
        record = runs[-1]
        hist = (int(not record.capture) << 16 | record.chan << 8 | int(record.abandoned) << 2
                | int(not record.abandoned) << 1)
        totals = (record.samples, record.rail_low, record.rail_high, record.overrange, record.distinct)
    translator.read(HIST_STATUS, hist)
    for index, value in enumerate(totals):
        translator.read(HIST_TOTAL + 4 * index, value)

    # the fault log, emptied through LOG_POP; a pop of an empty log does nothing
    def log_status(cycle):
        count, overflow, _ = fifo_at(final["core"], cycle)
        return count | int(overflow) << 8, FULL

    def log_head(cycle):
        count, _, head = fifo_at(final["core"], cycle)
        if not count:
            return 0, 1 << 31
        code, chan, window = head
        return 1 << 31 | code << 24 | chan << 16 | window, FULL

    translator.read(LOG_POP, 0)
    translator.read(LOG_STATUS, log_status)
    for _ in range(LOG_DEPTH):
        translator.read(LOG_HEAD, log_head)
        translator.write(LOG_POP, 1, LogPop())
    translator.read(LOG_HEAD, log_head)
    translator.read(LOG_STATUS, log_status)


def unread_registers(build):
    """Registers the readback leaves out, each with its reason."""
    return {SNAP_LO: "a read requests the snapshot port and replaces the word that SNAP_HI returns",
            SPARE_RDATA: "a read requests the table port and advances SPARE_ADDR.PAIR",
            HIST_DATA: "a read requests the histogram port and advances HIST_ADDR.CODE"}


def near(cycle, edges, margin=STATE_MARGIN):
    return any(abs(cycle - edge) <= margin for edge in edges)


def status_word(core, cycle, first):
    """STATUS as a read in this cycle sees it. A field that changes within STATE_MARGIN cycles of
    the read is left open, because the register stage behind it is not pinned."""
    generation = core.generation
    faults = core.faults.bits
    running = bool(core.ctrl["adapt_en"] and not any(core.ctrl["bypass"]) and not faults)
    bypass = generation.bypass_skew << 2 | generation.bypass_ogain << 1 | generation.bypass_lut
    mask = FULL

    # phase of the tap frame, from the period in progress or the last one
    sequencer = core.sequencer
    phase = sequencer.state(cycle)["phase"]
    edges = []
    for period in ([sequencer.current] if sequencer.current else []) + ([sequencer.last] if sequencer.last else []):
        edges += [period.wait_start, period.settle0, period.accum_first, period.solve_start,
                  period.decision + 1, period.transit_last + 1]
    if near(cycle, edges):
        mask &= ~STATUS_PHASE

    # the window program runs in the solve slot while adaptation runs, at a time it chooses
    solver = 0
    if running and phase == PHASE_SOLVE:
        mask &= ~STATUS_SOLVER_BUSY

    # a run of the table loop or a capture, from its start to its done pulse
    hist_busy = 0
    hist_edges = []
    for run, done, _ in core.hist.runs:
        if run.start_cycle >= first:
            hist_edges += [run.start_cycle, done]
            hist_busy |= run.start_cycle <= cycle < done
    current = core.hist.run
    if core.hist.busy and current is not None and current.start_cycle >= first:
        hist_edges.append(current.start_cycle)
        hist_busy |= current.start_cycle <= cycle
    if near(cycle, hist_edges):
        mask &= ~STATUS_HIST_BUSY

    # a table program from its start until its table is swapped or dropped
    loop = core.tloop
    table_busy = int((loop.job is not None and loop.job.started) or loop.waiting is not None)
    starts = [start for start, _, _ in core.table_programs if start >= first]
    if near(cycle, starts) or (loop.job is not None and not loop.job.started):
        mask &= ~STATUS_TABLE_BUSY

    # a token in the datapath, and software changes that wait for one
    token_cycles = [token for token, _, _ in core.tokens if token >= first]
    flight = any(token < cycle <= token + LATENCY for token in token_cycles)
    if near(cycle, token_cycles + [token + LATENCY for token in token_cycles]):
        mask &= ~(STATUS_TOKEN_FLIGHT | STATUS_TOKEN_WAIT | STATUS_CHECK_PENDING)
    waiting = core.requests.any() or tuple(int(bit) for bit in core.ctrl["bypass"]) != tuple(
        int(bit) for bit in core.coef.bypass)

    word = (bypass << 12 | int(core.coef.degraded) << 11 | phase << 8 | int(hist_busy) << 7 | table_busy << 6 | solver << 5
            | int(flight) << 4 | int(waiting) << 3 | int(core.coef.check_pending) << 2
            | int(bool(faults)) << 1 | int(running))
    return word & mask, mask


def ingress_counters(build, commands, threshold):
    """Run lengths and over-range counts after the last frame, from the frames presented."""
    counters = IngressCounters(build, threshold)
    frames = []

    def flush():
        if frames:
            codes = np.array([frame.codes for frame in frames], dtype=np.int64)
            words = np.array([int(frame.overrange) for frame in frames], dtype=np.int64)
            counters.update_valid(codes, (words[:, None] >> np.arange(build.lanes)) & 1)
            frames.clear()

    for command in commands:
        if isinstance(command, Reset):
            flush()
            counters.reset()
        elif isinstance(command, OverrangeClear):
            # a clear in cycle c + 1 removes the frame of cycle c
            flush()
            counters.clear_overrange()
        elif isinstance(command, Frame) and command.valid:
            frames.append(command)
            if len(frames) == 1 << 16:
                flush()
    flush()
    return counters


def parity_channels(core, cycle, first):
    channels = 0
    edges = []
    for when, mask in core.parity_masks:
        if when >= first:
            edges.append(when)
            if when < cycle:
                channels |= mask
    return channels, 0 if near(cycle, edges) else FULL


def commit_count(core, cycle, first, kind):
    moments = [when for when, what in core.commit_log if what == kind and when >= first]
    if near(cycle, moments):
        return 0, 0
    return sum(when < cycle for when in moments), FULL


def snap_window(core, cycle, first):
    """The half snapshot is complete at accumulation frame 2^(W-1) + 127 and the full one at solve
    slot cycle 128, and the full one carries the window index of that cycle."""
    full = half = False
    index = 0
    edges = []
    for period in core.sequencer.periods:
        if period.settle0 < first:
            continue
        half_copy = period.accum_first + period.frames // 2 + SNAP_COPY - 1
        full_copy = period.solve_start + SNAP_COPY
        edges += [half_copy, full_copy]
        half |= half_copy < cycle
        if full_copy < cycle:
            full = True
            index = (period.index + 1) & 0xFFFF
    if near(cycle, edges):
        return 0, 0
    return int(full) << 31 | int(half) << 30 | index, FULL


def spare_cmd_word(core, writes):
    chan = 0
    for access in writes:
        if not access.refused():
            chan = (access.data >> 8) & 0xF
    return chan << 8 | int(core.requests.spare_commit) << 2, FULL


def spare_status(core, cycle, build):
    """SPARE_STATUS from the spare set's state. The solver's table program writes and verifies the
    spare at a pace the model does not follow, so those fields are open until its bound has
    passed."""
    tables = core.tables
    result = {VERIFY_WRITER: 1, VERIFY_PARITY: 2, VERIFY_MISMATCH: 3, VERIFY_MONOTONE: 4}.get(tables.result, 0)
    word = (result << 8 | int(tables.verified) << 4 | tables.tag << 2 | int(tables.busy(cycle)) << 1
            | int(core._spare_locked(cycle) or core._held_lock(cycle)))
    mask = FULL
    bound = table_bound(build.code_width) + build.verify_cycles
    if any(start <= cycle <= start + bound for start, _, _ in core.table_programs):
        mask &= ~0x71E
    if near(cycle, core.lock_changes):
        mask &= ~0x1
    return word & mask, mask


def verdict_count(core, cycle, invalid_only):
    """Windows whose verdict was presented since the last reset, as a read in this cycle sees
    them. A later software token that turns a verdict invalid does not change the count."""
    first = core.resets[-1][1] if core.resets else 0
    presented = [(when, valid) for when, valid in core.verdicts
                 if first <= when and not (invalid_only and valid)]
    # the register stage behind the verdict is not pinned, so a verdict this close to the
    # read leaves the count open
    if any(abs(when - cycle) <= VERDICT_MARGIN for when, _ in presented):
        return 0, 0
    return sum(when < cycle for when, _ in presented), FULL


def refusing_core(build):
    """The core model behind the register file, which refuses a commit request or a shadow
    write on the state that the access meets, as the register descriptions state."""
    core = checked_core(build)
    apply_commands = core._apply_commands

    def refused(command, cycle):
        owned = core._software_owns()
        waiting = core.requests
        if isinstance(command, ShadowWrite):
            return not owned or waiting.commit
        if not isinstance(command, SwReq):
            return False
        if command.map_apply:
            return waiting.map_apply
        busy = not owned or core.coef.check_pending or waiting.commits()
        if command.spare_commit:
            return busy or not core.tables.verified or core._spare_locked(cycle)
        return busy

    def apply(cycle):
        kept = []
        for command in core.commands:
            command_refused = refused(command, cycle)
            if isinstance(command, (SwReq, ShadowWrite)):
                command.refused = command_refused
            if not command_refused:
                kept.append(command)
        core.commands = kept
        apply_commands(cycle)

    core._apply_commands = apply
    record_counts(core)
    return core


def record_counts(core):
    """Keeps what the event counters and PARITY count, since the model's own lists are trimmed at
    decision points: the channels of every parity event, and the commits, table swaps and
    rollbacks that each token carries."""
    core.parity_masks = []
    core.commit_log = []
    carried = []
    parity_seen = core.stream.parity

    def parity(first, flags, channels):
        before = len(core.parity_events)
        parity_seen(first, flags, channels)
        core.parity_masks += core.parity_events[before:]
    core.stream.parity = parity

    for name, kind in (("commit_coefficients", "commit"), ("commit_table", "table"), ("rollback", "rollback")):
        method = getattr(core.coef, name)

        def counted(*args, method=method, kind=kind, **kwargs):
            carried.append(kind)
            return method(*args, **kwargs)
        setattr(core.coef, name, counted)

    token = core._token

    def counted_token(cycle, generation, software):
        core.commit_log.extend((cycle, kind) for kind in carried)
        carried.clear()
        return token(cycle, generation, software)
    core._token = counted_token


def fifo_at(core, cycle):
    changes, _, _ = core.fifo()
    state = (0, False, None)
    for when, count, overflow, head in changes:
        if when <= cycle:
            state = (count, overflow, head)
    return state


def build_top_case(build, spec, warm_up=True):
    builder = TopCaseBuilder(build, spec)
    steps = spec.get("step", [])
    lead = 0
    while lead < len(steps) and steps[lead].get("do") == "cfg":
        lead += 1
    for step in steps[:lead]:
        builder._run_step(step)
    if lead and warm_up:
        builder.warm_up()
    for step in steps[lead:]:
        builder._run_step(step)
    builder._idle(DRAIN + 8)
    builder._guard_flips()
    translator = builder.translator
    builder.feed()
    translator.idle_until(max(translator.cycle, translator.timeline.free) + 8)

    # the final state, then the readback, whose pops the model must see as well
    first = port_commands(translator.out) + [command for cycle in sorted(translator.pending)
                                             for command in translator.pending[cycle]]
    probe = refusing_core(build)
    probe.run([command for command in first if not isinstance(command, TopAccess)])
    start = translator.cycle
    final = {}
    readback(translator, probe, final, build, first)
    translator.idle_until(translator.timeline.free + DRAIN)
    commands = translator.finish()

    core = refusing_core(build)
    core.snapshot_changes = builder.snapshot_changes
    core.run(port_commands(commands))
    final["core"] = core
    snap_values(translator, core)
    last = max((cycle for cycle, kind, _ in core.events if kind != "snap"), default=0)
    if last >= start:
        raise StimulusError(f"core event at cycle {last}, after the readback started at {start}")
    # a refused request never reaches the core's inputs
    commands = [command for command in commands
                if not (isinstance(command, (SwReq, ShadowWrite)) and getattr(command, "refused", False))]
    case = Case(name=spec["name"], build=build, level="core", seed=builder.seed, commands=commands)
    case.expected = core.expected()
    case.core = core
    problems = check_expectations(build, spec, builder, core)
    if problems:
        raise StimulusError("scenario checks failed: " + "; ".join(problems))
    case.accesses = translator.accesses
    return case


def snap_values(translator, core):
    decisions = sorted(record.period.decision for record in core.windows)
    for cycle, kind, text in core.events:
        if kind != "snap":
            continue
        half, slot, stat, value = (int(field, 16) for field in text.split())
        decision = max(point for point in decisions if point < cycle)
        value -= (value >> 47) << 48
        translator.snap_values[(decision, half, slot, stat)] = value
    for decision, half, start in translator.snap_accesses:
        if start - decision > (SNAP_HALF_SAFE if half else SNAP_FULL_SAFE):
            raise StimulusError(f"snapshot read at cycle {start} too late after decision point {decision}")


def port_commands(commands):
    return [command for command in commands if not isinstance(command, TopAccess)]


def write_top_vectors(build, case_path, out):
    spec = load_case(case_path)
    if spec.get("level") != "core":
        raise StimulusError("only core scenarios run at the top through the APB")
    case = build_top_case(build, spec)
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    header = [f"case {case.name} build {build} level core at top seed {case.seed}"]
    write_stimulus(out / "stim.txt", build, case.commands, header)
    write_expected(out / "expect.txt", case.expected, header + [f"overruns {int(case.expected.overrun.sum())}"])
    with open(out / "events.txt", "w") as events:
        for text in header:
            events.write(f"# {text}\n")
        for line in case.core.event_lines():
            if not line.startswith("snap "):
                events.write(line + "\n")
    with open(out / "apb.txt", "w") as extras:
        for text in header:
            extras.write(f"# {text}\n")
        for access in case.accesses:
            extras.write(access.extra() + "\n")
    return case
