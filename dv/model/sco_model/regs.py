from dataclasses import dataclass

import numpy as np

from .build import GAIN_FRAC, LATENCY
from .coef import LOOP_RESET
from .fixed import entry_delta, entry_parity_error
from .generation import StimulusError

RW, RO, WO, W1C, RW1S = "RW", "RO", "WO", "W1C", "RW1S"
FULL = 0xFFFFFFFF

IRQ_BITS = ("FAULT", "LOG", "LOG_OVERFLOW", "WINDOW", "COMMIT", "ROLLBACK", "CONFIRM", "EXCLUDE",
            "PARITY", "VERIFY_DONE", "HIST_DONE", "APPLIED", "OVERRUN")
IRQ = {name: bit for bit, name in enumerate(IRQ_BITS)}

# bounds of the interface specification on the timing of software requests
TOKEN_LIMIT = 90
FLIGHT = LATENCY
VERIFY_NONE_LIMIT = 8
CAPTURE_DONE_LIMIT = 8
LOG_LIMIT = 40
OVERRUN_LIMIT = 4

VERDICT_LIMIT = 1100
SPARE_WAIT = 8

LOG_RUN_ABANDONED = 0x14
LOG_FAULT_OVERRUN = 0x35
FAULT_OVERRUN = 5

# writable registers whose reads the model computes rather than stores
COMPUTED = {"FAULT", "IRQ_RAW", "CMD", "SPARE_CMD", "LOG_STATUS", "COEF_OFFSET", "COEF_GAIN", "COEF_SKEW"}


@dataclass(frozen=True)
class Field:
    name: str
    msb: int
    lsb: int
    access: str
    reset: int = 0
    legal: tuple = None
    signed: bool = False

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb

    def get(self, word):
        return (word & self.mask) >> self.lsb


@dataclass
class Register:
    offset: int
    name: str
    fields: list
    ignores_writes: bool = False

    def field(self, name):
        return next(item for item in self.fields if item.name == name)

    def mask(self, *access):
        total = 0
        for item in self.fields:
            if not access or item.access in access:
                total |= item.mask
        return total

    @property
    def reset(self):
        return sum(item.reset << item.lsb for item in self.fields)

    @property
    def writable(self):
        return self.ignores_writes or any(item.access != RO for item in self.fields)

    @property
    def read_only(self):
        return not self.writable


CONFIG = (
    ("KIND_EN", 0x080, 3, 0xF, None),
    ("WINDOW_LOG2", 0x084, 4, 16, (10, 18)),
    ("MU_SHIFT_MAX", 0x088, 11, LOOP_RESET["mu_shift_max"], None),
    ("OFFSET_LIMIT", 0x08C, 15, 512, None),
    ("OFFSET_STEP", 0x090, 15, 256, None),
    ("GAIN_LIMIT", 0x094, 15, 8192, None),
    ("GAIN_STEP", 0x098, 15, 4096, None),
    ("SKEW_LIMIT", 0x09C, 14, 8192, None),
    ("SKEW_STEP", 0x0A0, 14, 4096, None),
    ("PLAUS_OFFSET", 0x0A4, 15, 256, None),
    ("PLAUS_GAIN", 0x0A8, 15, 8192, None),
    ("PLAUS_SKEW", 0x0AC, 15, 6554, None),
    ("HALF_K", 0x0B0, 7, 48, None),
    ("VAR_K", 0x0B4, 7, 8, None),
    ("NOISE_CAP", 0x0B8, 15, 1024, None),
    ("OOB_RATIO", 0x0BC, 9, 256, None),
    ("CLIP_SHIFT", 0x0C0, 4, 12, None),
    ("SILENT_LIMIT", 0x0C4, 15, 4096, None),
    ("STUCK_THRESHOLD", 0x0C8, 15, 1024, None),
    ("DEAD_SHIFT", 0x0CC, 3, 6, None),
    ("METRIC_MARGIN", 0x0D0, 3, 3, None),
    ("METRIC_FLOOR", 0x0D4, 15, 256, None),
    ("FAULT_ROLLBACKS", 0x0D8, 3, 4, (1, 15)),
    ("FAULT_BOUNDS", 0x0DC, 3, 4, (1, 15)),
    ("RUN_LOG2", 0x0E0, 4, None, None),
    ("EXC_MIN", 0x0E4, 15, 64, None),
    ("ENS_MIN", 0x0E8, 15, 8, None),
    ("SMOOTH_SHIFT", 0x0EC, 2, 2, (1, 7)),
    ("DISTINCT_MIN", 0x0F0, 14, None, None),
    ("RAIL_SHIFT", 0x0F4, 4, 6, None),
    ("CHECK_SHIFT", 0x120, 3, LOOP_RESET["check_shift"], None),
    ("RESTART_SHIFT", 0x124, 2, LOOP_RESET["restart_shift"], None),
    ("RESTART_OFFSET", 0x128, 14, LOOP_RESET["restart_offset"], None),
    ("RESTART_GAIN", 0x12C, 14, LOOP_RESET["restart_gain"], None),
    ("RESTART_SKEW", 0x130, 14, LOOP_RESET["restart_skew"], None),
)

COUNTERS = ("WINDOW_COUNT", "INVALID_COUNT", "COMMIT_COUNT", "TABLE_COUNT", "ROLLBACK_COUNT",
            "TOKEN_COUNT", "OVERRUN_COUNT", "PARITY_COUNT")


def register_map(build):
    m, n, p = build.channels, build.code_width, build.lanes_per_channel
    chan_bits = m - 1
    slots0 = min(m, 8)
    slots1 = max(0, m - 8)
    identity = [sum(slot << (4 * slot) for slot in range(slots0)),
                sum((8 + slot) << (4 * slot) for slot in range(slots1))]
    below_m = (0, m - 1)

    def one(offset, name, msb, lsb, access, reset=0, legal=None, signed=False, field_name=None):
        return Register(offset, name, [Field(field_name or name, msb, lsb, access, reset, legal, signed)])

    def slots(count, reset):
        return [Field(f"SLOT{slot}", 4 * slot + 3, 4 * slot, None, (reset >> (4 * slot)) & 0xF)
                for slot in range(count)]

    registers = [
        one(0x000, "ID", 31, 0, RO, 0x53434F52),
        Register(0x004, "VERSION", [Field("MAJOR", 15, 8, RO, 1), Field("MINOR", 7, 0, RO, 1)]),
        Register(0x008, "BUILD", [Field("LATENCY", 31, 24, RO, LATENCY), Field("CODE_WIDTH", 23, 16, RO, n),
                                  Field("CHANNELS", 15, 8, RO, m), Field("LANES", 7, 0, RO, build.lanes)]),
        Register(0x010, "CTRL", [Field("BYPASS_SKEW", 6, 6, RW), Field("BYPASS_OGAIN", 5, 5, RW),
                                 Field("BYPASS_LUT", 4, 4, RW), Field("ADAPT_EN", 0, 0, RW)]),
        Register(0x014, "CMD", [Field("OVR_CLEAR", 3, 3, WO), Field("COUNT_CLEAR", 2, 2, WO),
                                Field("FAULT_CLEAR", 1, 1, WO), Field("COMMIT", 0, 0, RW1S)]),
        Register(0x018, "STATUS", [Field("BYPASS", 14, 12, RO), Field("DEGRADED", 11, 11, RO),
                                   Field("PHASE", 10, 8, RO, 1),
                                   Field("HIST_BUSY", 7, 7, RO), Field("TABLE_BUSY", 6, 6, RO),
                                   Field("SOLVER_BUSY", 5, 5, RO), Field("TOKEN_FLIGHT", 4, 4, RO),
                                   Field("TOKEN_WAIT", 3, 3, RO), Field("CHECK_PENDING", 2, 2, RO),
                                   Field("FROZEN", 1, 1, RO), Field("RUNNING", 0, 0, RO)]),
        one(0x01C, "FAULT", 5, 0, W1C),
        one(0x020, "EXCLUDE", chan_bits, 0, W1C),
        one(0x024, "STUCK", 31, 0, RO),
        one(0x028, "PARITY", chan_bits, 0, W1C),
        one(0x02C, "TABLE_VALID", chan_bits, 0, RO),
        one(0x040, "IRQ_RAW", 12, 0, W1C),
        one(0x044, "IRQ_ENABLE", 12, 0, RW),
        one(0x048, "IRQ_STATUS", 12, 0, RO),
        Register(0x060, "MAP_SHADOW0", [f.__class__(f.name, f.msb, f.lsb, RW, f.reset) for f in slots(slots0, identity[0])]),
        Register(0x064, "MAP_SHADOW1", [f.__class__(f.name, f.msb, f.lsb, RW, f.reset) for f in slots(slots1, identity[1])]),
        Register(0x068, "MAP_ACTIVE0", [f.__class__(f.name, f.msb, f.lsb, RO, f.reset) for f in slots(slots0, identity[0])]),
        Register(0x06C, "MAP_ACTIVE1", [f.__class__(f.name, f.msb, f.lsb, RO, f.reset) for f in slots(slots1, identity[1])]),
        one(0x070, "MAP_APPLY", 0, 0, WO, field_name="APPLY"),
    ]
    for name, offset, msb, reset, legal in CONFIG:
        if name == "RUN_LOG2":
            reset, legal = n + 8, (n + 4, 22)
        elif name == "DISTINCT_MIN":
            reset = 1 << (n - 1)
        if name == "MU_SHIFT_MAX":
            registers.append(Register(offset, name, [Field(kind, 4 * index + 3, 4 * index, RW, reset >> (4 * index) & 0xF)
                                                     for index, kind in enumerate(("OFFSET", "GAIN", "SKEW"))]))
            continue
        registers.append(one(offset, name, msb, 0, RW, reset, legal))
    for index, name in enumerate(COUNTERS):
        registers.append(one(0x100 + 4 * index, name, 31, 0, RO))
    for lane in range(build.lanes):
        registers.append(one(0x180 + 4 * lane, f"OVR_COUNT{lane}", 31, 0, RO, field_name="COUNT"))
    registers += [
        Register(0x200, "COEF_SEL", [Field("BANK", 9, 8, RW, 0, (0, 2)), Field("CHAN", 3, 0, RW, 0, below_m)]),
        one(0x204, "COEF_OFFSET", n + 4, 0, RW, signed=True),
        one(0x208, "COEF_GAIN", 17, 0, RW, 1 << GAIN_FRAC),
        one(0x20C, "COEF_SKEW", 15, 0, RW, signed=True),
        Register(0x220, "SNAP_SEL", [Field("HALF", 12, 12, RW), Field("STAT", 11, 8, RW, 0, (0, 7)),
                                     Field("SLOT", 3, 0, RW, 0, below_m)]),
        one(0x224, "SNAP_LO", 31, 0, RO),
        one(0x228, "SNAP_HI", 31, 0, RO),
        Register(0x22C, "SNAP_WINDOW", [Field("FULL_VALID", 31, 31, RO), Field("HALF_VALID", 30, 30, RO),
                                        Field("INDEX", 15, 0, RO)]),
        Register(0x240, "SPARE_ADDR", [Field("COPY", 18, 16, RW, 0, (0, p - 1)), Field("PAIR", n - 2, 0, RW)]),
        Register(0x244, "SPARE_WDATA", [Field("ENTRY1", 24, 16, WO), Field("ENTRY0", 8, 0, WO)]),
        Register(0x248, "SPARE_RDATA", [Field("ENTRY1", 24, 16, RO), Field("ENTRY0", 8, 0, RO)]),
        Register(0x24C, "SPARE_CMD", [Field("CHAN", 11, 8, RW, 0, below_m), Field("COMMIT", 2, 2, RW1S),
                                      Field("CLEAR", 1, 1, WO), Field("VERIFY", 0, 0, WO)]),
        Register(0x250, "SPARE_STATUS", [Field("RESULT", 10, 8, RO), Field("VERIFIED", 4, 4, RO),
                                         Field("TAG", 3, 2, RO), Field("BUSY", 1, 1, RO),
                                         Field("LOCKED", 0, 0, RO)]),
        Register(0x280, "HIST_CTRL", [Field("CHAN", 11, 8, RW, 0, below_m), Field("START", 0, 0, WO)]),
        Register(0x284, "HIST_STATUS", [Field("SOURCE", 16, 16, RO), Field("CHAN", 11, 8, RO),
                                        Field("ABANDONED", 2, 2, RO), Field("DONE", 1, 1, RO),
                                        Field("BUSY", 0, 0, RO)]),
        Register(0x288, "HIST_ADDR", [Field("RAM", 19, 16, RW, 0, (0, p)), Field("CODE", n - 1, 0, RW)]),
        one(0x28C, "HIST_DATA", 31, 0, RO),
        one(0x290, "HIST_TOTAL", 31, 0, RO),
        one(0x294, "HIST_RAIL_LOW", 31, 0, RO),
        one(0x298, "HIST_RAIL_HIGH", 31, 0, RO),
        one(0x29C, "HIST_OVR", 31, 0, RO),
        one(0x2A0, "HIST_DISTINCT", 31, 0, RO),
        Register(0x2C0, "LOG_HEAD", [Field("VALID", 31, 31, RO), Field("CODE", 29, 24, RO),
                                     Field("CHAN", 19, 16, RO), Field("WINDOW", 15, 0, RO)]),
        Register(0x2C4, "LOG_STATUS", [Field("OVERFLOW", 8, 8, W1C), Field("COUNT", 5, 0, RO)]),
        one(0x2C8, "LOG_POP", 0, 0, WO, field_name="POP"),
    ]
    for register in registers:
        register.fields = [item for item in register.fields if item.msb >= item.lsb]
    # the shadow slots above M ignore writes, so the register still takes them without an error
    registers[[register.name for register in registers].index("MAP_SHADOW1")].ignores_writes = True
    return {register.offset: register for register in registers}


@dataclass
class Outcome:
    data: int
    error: bool
    mask: int = FULL
    min_wait: int = 0
    max_wait: int = 0


@dataclass
class Request:
    """A software change that waits for its token, issued at an unknown cycle within a bound."""
    kind: str
    first: int
    last: int
    lanemap: tuple = None
    bypass: int = 0
    chan: int = 0


class EventCounter:
    """A counter whose increments land at an edge known only within a window."""

    def __init__(self):
        self.windows = []
        self.cleared = -1

    def add(self, first, last):
        self.windows.append((first, last))

    def clear(self, edge):
        # a clear wins over an increment at the same edge
        self.cleared = edge
        self.windows = [window for window in self.windows if window[1] > edge]

    def value(self, edge):
        """The count in the cycle that ends with edge, and whether it is known."""
        count, known = 0, True
        for first, last in self.windows:
            if first > self.cleared and last < edge:
                count += 1
            elif first <= self.cleared < last or first < edge <= last:
                known = False
        return count, known


class InterruptState:
    """IRQ_RAW as 0, 1 or unknown (None), edge by edge, for events whose cycle is known only
    within a window."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.raw = [0] * len(IRQ_BITS)
        self.events = []
        self.clears = {}

    def event(self, bit, first, last, certain=True):
        self.events.append({"bit": bit, "first": first, "last": last, "certain": certain, "cleared": False})

    def clear(self, edge, mask):
        self.clears[edge] = self.clears.get(edge, 0) | mask

    def edge(self, edge):
        clear = self.clears.pop(edge, 0)
        live = [event for event in self.events if event["first"] <= edge <= event["last"]]
        for bit in range(len(IRQ_BITS)):
            state = self.raw[bit]
            if clear >> bit & 1:
                state = 0
                for event in live:
                    if event["bit"] == bit and event["first"] < edge:
                        event["cleared"] = True
            for event in live:
                if event["bit"] != bit:
                    continue
                if edge == event["last"] and event["certain"] and not event["cleared"]:
                    state = 1
                elif state != 1:
                    state = None
            self.raw[bit] = state
        self.events = [event for event in self.events if event["last"] > edge]

    def value(self):
        known = sum(1 << bit for bit, state in enumerate(self.raw) if state is not None)
        ones = sum(1 << bit for bit, state in enumerate(self.raw) if state == 1)
        return ones, known


class RegisterModel:
    def __init__(self, build, overrun_latency=None, token_delay=None, overrange_latency=None,
                 overrun_count_latency=None, fault_latency=None):
        self.build = build
        self.overrun_latency = overrun_latency
        self.fault_latency = fault_latency
        self.token_delay = token_delay
        self.overrange_window = self._window(overrange_latency)
        self.overrun_window = self._window(overrun_count_latency)
        self.map = register_map(build)
        self.by_name = {register.name: register for register in self.map.values()}
        self.irq = InterruptState()
        self.faults = InterruptState()
        self.reset()

    @staticmethod
    def _window(latency):
        return (0, OVERRUN_LIMIT) if latency is None else (latency, latency)

    def reset(self):
        build = self.build
        self.values = {register.name: register.reset for register in self.map.values()}
        self.irq.reset()
        self.faults.reset()
        self.cycle = 0
        self.enable = 0
        self.enable_next = {}
        self.shadow = {kind: [0] * build.channels for kind in ("COEF_OFFSET", "COEF_GAIN", "COEF_SKEW")}
        self.shadow["COEF_GAIN"] = [1 << GAIN_FRAC] * build.channels
        self.active = {kind: list(values) for kind, values in self.shadow.items()}
        self.lastgood = {kind: list(values) for kind, values in self.shadow.items()}
        self.active_unknown = False
        self.lanemap = tuple(range(build.channels))
        self.requests = []
        self.waits = []
        self.flights = []
        self.decisions = []
        self.last_token = -FLIGHT - 1
        self.unknown = []
        self.valid_seen = False
        self.capture = False
        self.commit_waiting = False
        self.check_pending = False
        self.frozen = False
        self.fault = 0
        self.token_bypass = 0
        self.log_entries = []
        self.log_overflow = False
        self.spare_tag = 0
        self.spare_result = 0
        self.spare_verified = False
        self.spare_pairs = {}
        self.spare_busy = (-100, -100)
        self.spare_lock = None
        self.spare_waiting = False
        self.table_valid = 0
        self.counts = {name: 0 for name in COUNTERS}
        self.overruns = EventCounter()
        self.overrange = [EventCounter() for _ in range(build.lanes)]

    # cycle bookkeeping

    def advance(self):
        """Ends the current cycle."""
        edge = self.cycle
        self.irq.edge(edge)
        self.faults.edge(edge)
        if edge in self.enable_next:
            self.enable = self.enable_next.pop(edge)
        for request in self.requests:
            if request.last == edge:
                self._issue(request)
        self.requests = [request for request in self.requests if request.last > edge]
        self.unknown = [item for item in self.unknown if item[1] >= self.cycle + 1]
        self.cycle += 1

    def irq_level(self):
        """Expected irq_o in the next cycle: 0, 1 or None."""
        ones, known = self.irq.value()
        if ones & self.enable:
            return 1
        if ~known & self.enable & 0x1FFF:
            return None
        return 0

    def hide(self, name, mask, first, last):
        self.unknown.append((first, last, name, mask))

    def hidden(self, name, cycle):
        mask = 0
        for first, last, register, bits in self.unknown:
            if register == name and first <= cycle <= last:
                mask |= bits
        return mask

    def waiting(self, kind, cycle):
        """True, False or None while the token of a waiting request may or may not have issued."""
        state = False
        for request in self.requests:
            if request.kind != kind:
                continue
            if cycle <= request.first:
                return True
            state = None
        return state

    # hardware events

    def token_request(self, kind, edge, **changes):
        build = self.build
        if kind == "commit":
            first, last = edge + 11 * build.channels + 207, edge + 11 * build.channels + 296
        elif self.token_delay is None:
            first, last = edge + 2, edge + TOKEN_LIMIT
        else:
            # the core sees the request token_delay cycles after the write and issues in the first
            # cycle after that with no token in the 29 before and no decision point in the 29
            # after; a token still to issue carries it
            seen = edge + self.token_delay
            waiting = [request.first for request in self.requests if request.first > seen]
            first = min(waiting) if waiting else self._token_cycle(seen + 1)
            self.last_token = max(self.last_token, first)
            last = first
        if kind == "commit" and self.token_delay is not None:
            # the limits restart after every decision point that falls while the commit waits
            start = edge + self.token_delay
            while True:
                first = self._token_cycle(start + 11 * build.channels + 207)
                restart = [point for point in self.decisions if start <= point < first]
                if not restart:
                    break
                start = restart[0] + 1
            self.last_token = max(self.last_token, first)
            last = first
        request = Request(kind, first, last, **changes)
        self.requests.append(request)
        if first == last:
            # known issue cycle: the wait and flight bits are checked away from their edges
            self.waits.append((edge + 1, first))
            self.flights.append(first)
            for start, end in ((edge + 1, edge + 2), (first - 1, first + 2), (first + FLIGHT - 2, first + FLIGHT + 2)):
                self.hide("STATUS", 0x18, start, end)
        else:
            self.hide("STATUS", 0x18, edge + 1, last + FLIGHT + 2)
        self.hide("TOKEN_COUNT", FULL, edge + 1, last + 2)
        self.irq.event(IRQ["APPLIED"], first, last + 2)
        if kind == "map":
            self.hide("MAP_ACTIVE0", FULL, first, last + 2)
            self.hide("MAP_ACTIVE1", FULL, first, last + 2)
            if self.capture and tuple(changes["lanemap"]) != self.lanemap:
                self._abandon_capture(first, last)
        elif kind == "bypass":
            self.hide("STATUS", 0x7000, first, last + 2)
        elif kind == "spare":
            for register, bits in (("SPARE_CMD", 0x4), ("TABLE_VALID", FULL), ("TABLE_COUNT", FULL),
                                   ("SPARE_STATUS", 0x1C)):
                self.hide(register, bits, first, last + 2)
            self.irq.event(IRQ["COMMIT"], first, last + 2)
            self.irq.event(IRQ["CONFIRM"], first, last + 2)
        elif kind == "commit":
            self.hide("CMD", 0x1, first, last + 2)
            self.hide("COMMIT_COUNT", FULL, first, last + 2)
            self.irq.event(IRQ["COMMIT"], first, last)
            self.irq.event(IRQ["CONFIRM"], first, last)
            self.commit_waiting = True

    def _token_cycle(self, cycle):
        cycle = max(cycle, self.last_token + FLIGHT + 1)
        while any(cycle <= point <= cycle + FLIGHT for point in self.decisions):
            cycle += 1
        return cycle

    def decision(self, point):
        """A decision point whose window the model does not judge."""
        self.decisions.append(point)
        start = point - VERDICT_LIMIT
        forever = 1 << 40
        for bit in ("WINDOW", "LOG", "LOG_OVERFLOW", "CONFIRM", "ROLLBACK", "EXCLUDE"):
            self.irq.event(IRQ[bit], start, forever, certain=False)
        for name in ("WINDOW_COUNT", "INVALID_COUNT", "ROLLBACK_COUNT", "LOG_HEAD", "LOG_STATUS",
                     "SNAP_LO", "SNAP_HI", "SNAP_WINDOW", "EXCLUDE", "FAULT"):
            self.hide(name, FULL, start, forever)
        self.hide("STATUS", FULL & ~0x7018, start, forever)

    def _issue(self, request):
        self.counts["TOKEN_COUNT"] += 1
        if request.kind == "spare":
            # a swap confirmed as its token issues keeps the lock for 32 more cycles
            self.spare_waiting = False
            self.table_valid |= 1 << request.chan
            self.counts["TABLE_COUNT"] += 1
            self.spare_lock = (self.spare_lock[0], request.first + 32)
            self._spare_unwritten()
        elif request.kind == "map":
            self.lanemap = tuple(request.lanemap)
        elif request.kind == "bypass":
            self.token_bypass = request.bypass
        elif request.kind == "commit":
            # no decision point has judged a valid window in these scenarios, so the commit is
            # confirmed as its token issues and last-good follows the active bank
            self.commit_waiting = False
            self.counts["COMMIT_COUNT"] += 1
            for kind in self.active:
                if self.active[kind] != self.shadow[kind]:
                    self.active_unknown = True

    def _abandon_capture(self, first, last):
        # a capture abandoned by a lane map token is logged as abandoned in the cycle after done
        self.capture = False
        self.hide("HIST_STATUS", FULL, first, last + CAPTURE_DONE_LIMIT)
        self.hide("STATUS", 0x80, first, last + CAPTURE_DONE_LIMIT)
        self.irq.event(IRQ["HIST_DONE"], first, last + CAPTURE_DONE_LIMIT)
        self.irq.event(IRQ["LOG"], first, last + LOG_LIMIT)
        for name in ("LOG_HEAD", "LOG_STATUS"):
            self.hide(name, FULL, first, last + LOG_LIMIT)
        self.values["HIST_STATUS"] = (self.values["HIST_CTRL"] & 0xF00) | 0x4
        self._log(LOG_RUN_ABANDONED, self.values["HIST_CTRL"] >> 8 & 0xF)

    def _log(self, code, chan):
        if len(self.log_entries) < 32:
            self.log_entries.append((code, chan, 0))
        else:
            self.log_overflow = True

    def overrun(self, cycle):
        """A frame lost at the stream port in cycle."""
        last = cycle + OVERRUN_LIMIT
        self.overruns.add(cycle + self.overrun_window[0], cycle + self.overrun_window[1])
        if self.overrun_latency is None:
            self.irq.event(IRQ["OVERRUN"], cycle, last)
        else:
            self.irq.event(IRQ["OVERRUN"], cycle + self.overrun_latency, cycle + self.overrun_latency)
        if not self.fault >> FAULT_OVERRUN & 1:
            self.irq.event(IRQ["FAULT"], cycle, last + 2)
            self.irq.event(IRQ["LOG"], cycle, last + LOG_LIMIT)
            self._log(LOG_FAULT_OVERRUN, 0)
            for name in ("LOG_HEAD", "LOG_STATUS"):
                self.hide(name, FULL, cycle, last + LOG_LIMIT)
        self.fault |= 1 << FAULT_OVERRUN
        if self.fault_latency is None:
            self.faults.event(FAULT_OVERRUN, cycle, last)
        else:
            self.faults.event(FAULT_OVERRUN, cycle + self.fault_latency, cycle + self.fault_latency)
        self.hide("STATUS", 0x3, cycle, last + 3)
        self.frozen = True

    def overrange_frame(self, cycle, mask):
        for lane in range(self.build.lanes):
            if mask >> lane & 1:
                self.overrange[lane].add(cycle + self.overrange_window[0], cycle + self.overrange_window[1])

    # register reads

    def running(self):
        ctrl = self.values["CTRL"]
        return bool(ctrl & 1) and not ctrl & 0x70 and not self.frozen

    def _read_value(self, register):
        name = register.name
        values = self.values
        if name not in COMPUTED and register.mask(RW, W1C):
            return values[name] & register.mask(RW, W1C, RW1S), FULL
        if name in ("ID", "VERSION", "BUILD"):
            return register.reset, FULL
        if name == "CMD":
            return int(self.commit_waiting), FULL
        if name == "TABLE_VALID":
            return self.table_valid, FULL
        if name == "STATUS":
            word = (self.token_bypass << 12) | (1 << 8) | (int(self.capture) << 7)
            word |= int(self.check_pending) << 2 | int(self.frozen) << 1 | int(self.running())
            cycle = self.cycle
            word |= int(any(start <= cycle <= end for start, end in self.waits)) << 3
            word |= int(any(issue <= cycle < issue + FLIGHT for issue in self.flights)) << 4
            mask = FULL
            if self.valid_seen:
                mask &= ~0x700
            if self.running():
                mask &= ~0xE0
            return word, mask
        if name == "FAULT":
            ones, known = self.faults.value()
            return ones & 0x3F, known | ~0x3F & FULL
        if name == "IRQ_RAW":
            ones, known = self.irq.value()
            return ones, known | ~0x1FFF & FULL
        if name == "IRQ_STATUS":
            ones, known = self.irq.value()
            return ones & self.enable, (known | ~self.enable) & FULL
        if name in ("MAP_ACTIVE0", "MAP_ACTIVE1"):
            half = 0 if name.endswith("0") else 1
            slots = self.lanemap[8 * half:8 * half + 8]
            return sum(chan << (4 * slot) for slot, chan in enumerate(slots)), FULL
        if name == "OVERRUN_COUNT":
            count, known = self.overruns.value(self.cycle)
            return count, FULL if known else 0
        if name.startswith("OVR_COUNT"):
            count, known = self.overrange[int(name[len("OVR_COUNT"):])].value(self.cycle)
            return count, FULL if known else 0
        if name in self.counts:
            return self.counts[name], FULL
        if name in ("COEF_OFFSET", "COEF_GAIN", "COEF_SKEW"):
            return self._coef_read(register)
        if name == "SPARE_CMD":
            return values["SPARE_CMD"] & 0xF00 | int(self.spare_waiting) << 2, FULL
        if name == "SPARE_STATUS":
            word = self.spare_result << 8 | int(self.spare_verified) << 4 | self.spare_tag << 2
            word |= int(self.spare_busy[0] <= self.cycle <= self.spare_busy[1]) << 1
            locked = self.locked(self.cycle)
            if locked is None:
                return word, FULL & ~1
            return word | int(locked), FULL
        if name == "HIST_STATUS":
            return values["HIST_STATUS"] | int(self.capture), FULL
        if name == "LOG_HEAD":
            if not self.log_entries:
                return 0, FULL
            code, chan, window = self.log_entries[0]
            return 1 << 31 | code << 24 | chan << 16 | window, FULL
        if name == "LOG_STATUS":
            return int(self.log_overflow) << 8 | len(self.log_entries), FULL
        if name == "HIST_DATA":
            return 0, 0
        return 0, FULL

    def _coef_read(self, register):
        select = self.values["COEF_SEL"]
        bank, chan = select >> 8 & 3, select & 0xF
        source = (self.shadow, self.active, self.lastgood)[bank]
        field_ = register.fields[0]
        value = source[register.name][chan]
        if field_.signed:
            value &= FULL
        mask = FULL
        if bank != 0 and self.active_unknown:
            mask = 0
        return value & FULL, mask

    def read_word(self, name, cycle=None):
        register = self.by_name[name]
        value, mask = self._read_value(register)
        cycle = self.cycle if cycle is None else cycle
        mask &= ~self.hidden(name, cycle)
        return value & mask, mask

    # accesses

    def access(self, write, address, data=0, strobe=0xF):
        """An access taken at the edge that ends the current cycle."""
        edge = self.cycle
        register = self.map.get(address) if address % 4 == 0 else None
        if register is None:
            return Outcome(0, True)
        if not write:
            return self._read(register, edge)
        if strobe != 0xF or register.read_only:
            return Outcome(0, True)
        return self._write(register, data & FULL, edge)

    def _owned(self, name, data=None):
        if not self.running():
            return False
        if name in ("COEF_OFFSET", "COEF_GAIN", "COEF_SKEW"):
            return self.values["COEF_SEL"] >> 8 & 3 == 0
        if name in ("SPARE_WDATA", "SPARE_RDATA", "HIST_DATA"):
            return True
        if name == "SPARE_CMD":
            return data is not None and data & 0x7 != 0
        if name == "HIST_CTRL":
            return data is not None and data & 1
        return False

    def _read(self, register, edge):
        name = register.name
        if self._owned(name):
            return Outcome(0, True)
        if name == "HIST_DATA":
            if self.capture:
                return Outcome(0, True)
            ram_code = self.values["HIST_ADDR"]
            code = (ram_code + 1) & ((1 << self.build.code_width) - 1)
            self.values["HIST_ADDR"] = (ram_code & ~((1 << self.build.code_width) - 1)) | code
            return Outcome(0, False, 0, 1, 4)
        value, mask = self.read_word(name, edge)
        outcome = Outcome(value, False, mask)
        if name == "SNAP_LO":
            outcome.min_wait, outcome.max_wait = 1, 60
        elif name == "SPARE_RDATA":
            if self._spare_check(edge):
                return Outcome(0, True)
            pair = self._next_pair()
            if pair not in self.spare_pairs:
                return Outcome(0, False, 0, 3, SPARE_WAIT + 2)
            entry0, entry1 = self.spare_pairs[pair]
            return Outcome(entry1 << 16 | entry0, False, FULL, 3, SPARE_WAIT + 2)
        return outcome

    def _next_pair(self):
        address = self.values["SPARE_ADDR"]
        pair_mask = (1 << (self.build.code_width - 1)) - 1
        pair = address & pair_mask
        self.values["SPARE_ADDR"] = (address & ~pair_mask) | ((pair + 1) & pair_mask)
        return pair

    def _spare_unwritten(self):
        self.spare_tag = 0
        self.spare_verified = False
        self.spare_pairs = {}

    def locked(self, cycle):
        """True, False, or None near the end of the lock that follows a swap."""
        if self.spare_lock is None:
            return False
        start, end = self.spare_lock
        if start <= cycle < end - 1:
            return True
        if end - 1 <= cycle <= end + 1:
            return None
        return False

    def _spare_check(self, edge, waits=True):
        locked = self.locked(edge)
        if locked is None:
            raise StimulusError(f"spare access at cycle {edge} at the end of its lock")
        if waits and self.spare_busy[0] <= edge <= self.spare_busy[1] + 1:
            raise StimulusError(f"spare access at cycle {edge} during a verify pass")
        return locked

    def _verify_result(self):
        if self.spare_tag not in (1, 2):
            return 1
        pairs = self.build.pairs
        if len(self.spare_pairs) < pairs:
            raise StimulusError("verify pass over a spare with pairs that were never written")
        entries = np.array([self.spare_pairs[pair][half] for pair in range(pairs) for half in (0, 1)])
        if entry_parity_error(entries).any():
            return 2
        if (np.diff(entry_delta(entries)) < -16).any():
            return 4
        return 0

    def _legal(self, register, data):
        for item in register.fields:
            if item.legal is not None and item.access in (RW, RW1S):
                low, high = item.legal
                if not low <= item.get(data) <= high:
                    return False
        if register.name == "SNAP_SEL" and (data >> 8 & 0xF) == 7 and data >> 12 & 1:
            return False
        return True

    def _write(self, register, data, edge):
        name = register.name
        values = self.values
        if not self._legal(register, data):
            return Outcome(0, True)
        if self._owned(name, data):
            return Outcome(0, True)
        stored = data & register.mask(RW, RW1S)

        if name == "CTRL":
            before = values["CTRL"]
            values["CTRL"] = stored
            if (before ^ stored) & 0x70:
                self.token_request("bypass", edge, bypass=self._bypass_code(stored))
            if self.running() != self._running_with(before):
                self._spare_unwritten()
                if self.capture:
                    self._abandon_capture(edge + 1, edge + 3)
            return Outcome(0, False)
        if name == "CMD":
            if data & 1:
                if self.running() or self.frozen or self.check_pending or self.commit_waiting or self.spare_waiting:
                    return Outcome(0, True)
                self.token_request("commit", edge)
            if data & 2:
                self.fault = 0
                self.faults.clear(edge, 0x3F)
                self.frozen = False
            if data & 4:
                for counter in COUNTERS:
                    self.counts[counter] = 0
                self.overruns.clear(edge)
            if data & 8:
                for counter in self.overrange:
                    counter.clear(edge)
            return Outcome(0, False)
        if name == "FAULT":
            self.fault &= ~data
            self.faults.clear(edge, data & 0x3F)
            self.frozen = self.fault != 0
            return Outcome(0, False)
        if name == "IRQ_RAW":
            self.irq.clear(edge, data & 0x1FFF)
            return Outcome(0, False)
        if name == "IRQ_ENABLE":
            values[name] = stored
            self.enable_next[edge] = stored
            return Outcome(0, False)
        if name in ("EXCLUDE", "PARITY"):
            return Outcome(0, False)
        if name == "MAP_APPLY":
            if data & 1:
                waiting = self.waiting("map", edge)
                if waiting is None:
                    raise StimulusError(f"map apply at cycle {edge} while the earlier one may still wait")
                lanemap = self.shadow_map()
                legal = all(chan < self.build.channels for chan in lanemap) and len(set(lanemap)) == len(lanemap)
                if waiting or not legal:
                    return Outcome(0, True)
                self.token_request("map", edge, lanemap=lanemap)
            return Outcome(0, False)
        if name in ("COEF_OFFSET", "COEF_GAIN", "COEF_SKEW"):
            select = values["COEF_SEL"]
            if select >> 8 & 3 != 0 or self.commit_waiting:
                return Outcome(0, True)
            value = register.fields[0].get(data)
            if register.fields[0].signed:
                width = register.fields[0].msb + 1
                value = value - (1 << width) if value >> (width - 1) else value
            self.shadow[name][select & 0xF] = value
            return Outcome(0, False)
        if name == "SPARE_CMD":
            actions = data & 0x7
            if bin(actions).count("1") > 1:
                return Outcome(0, True)
            if actions and self._spare_check(edge, waits=False):
                return Outcome(0, True)
            busy = self.spare_busy[0] - 1 <= edge <= self.spare_busy[1] + 1
            if actions & 1 and busy:
                if not self.spare_busy[0] + 2 <= edge <= self.spare_busy[1] - 2:
                    raise StimulusError(f"verify request at cycle {edge} at the edge of a pass")
                return Outcome(0, True)
            if actions & 4:
                if (self.frozen or not self.spare_verified or self.commit_waiting or self.spare_waiting
                        or self.check_pending):
                    return Outcome(0, True)
                self.spare_waiting = True
                self.spare_lock = (edge + 1, 1 << 40)
                self.token_request("spare", edge, chan=data >> 8 & 0xF)
            values[name] = stored & 0xF00
            if actions & 2:
                self.spare_tag = 0
                self.spare_verified = False
            if actions & 1:
                self.spare_result = self._verify_result()
                if self.spare_result == 1:
                    last = edge + VERIFY_NONE_LIMIT
                else:
                    self.spare_busy = (edge + 1, edge + self.build.pairs + 3)
                    last = edge + self.build.pairs + 8
                self.spare_verified = self.spare_result == 0
                self.irq.event(IRQ["VERIFY_DONE"], edge + 1, last)
                self.hide("SPARE_STATUS", 0x710, edge + 1, last + 1)
                self.hide("SPARE_STATUS", 0x2, edge + 1, edge + 3)
                self.hide("SPARE_STATUS", 0x2, last - 8, last + 1)
            return Outcome(0, False)
        if name == "HIST_CTRL":
            if data & 1 and self.capture:
                return Outcome(0, True)
            values[name] = stored
            if data & 1:
                self.capture = True
                values["HIST_STATUS"] = 0
                self.hide("HIST_STATUS", FULL, edge + 1, edge + 2)
                self.hide("STATUS", 0x80, edge + 1, edge + 3)
            return Outcome(0, False)
        if name == "LOG_STATUS":
            if data & 0x100:
                self.log_overflow = False
            return Outcome(0, False)
        if name == "LOG_POP":
            if data & 1 and self.log_entries:
                self.log_entries.pop(0)
            return Outcome(0, False)
        if name == "SPARE_WDATA":
            if self._spare_check(edge):
                return Outcome(0, True)
            self.spare_verified = False
            pair = self._next_pair()
            self.spare_pairs[pair] = (data & 0x1FF, data >> 16 & 0x1FF)
            self.spare_tag = {0: 2, 1: 3}.get(self.spare_tag, self.spare_tag)
            return Outcome(0, False, FULL, 1, SPARE_WAIT)
        values[name] = stored
        return Outcome(0, False)

    def _running_with(self, ctrl):
        return bool(ctrl & 1) and not ctrl & 0x70 and not self.frozen

    @staticmethod
    def _bypass_code(ctrl):
        # STATUS.BYPASS reads skew, ogain, lut from bit 14 down
        return (ctrl >> 6 & 1) << 2 | (ctrl >> 5 & 1) << 1 | (ctrl >> 4 & 1)

    def shadow_map(self):
        words = (self.values["MAP_SHADOW0"], self.values["MAP_SHADOW1"])
        return tuple(words[slot // 8] >> (4 * (slot % 8)) & 0xF for slot in range(self.build.channels))
