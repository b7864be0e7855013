from dataclasses import dataclass

from .stats import FLAG_SATURATED, STAT_DIFF, STAT_DIFF2, STAT_OVERRANGE, STAT_SQUARE, STAT_SUM, rnd

LOG_WINDOW_OUT_OF_BAND = 0x01
LOG_WINDOW_CLIP = 0x02
LOG_WINDOW_SILENT = 0x03
LOG_WINDOW_DC = 0x04
LOG_WINDOW_SATURATION = 0x05
LOG_WINDOW_PARITY = 0x06
LOG_WINDOW_GAP = 0x07
LOG_WINDOW_BYPASS = 0x08
LOG_WINDOW_TOKEN = 0x09
LOG_WINDOW_EXCLUSION = 0x0A
LOG_WINDOW_SPREAD = 0x0B
LOG_RUN_FEW_CODES = 0x10
LOG_RUN_RAIL = 0x11
LOG_EXCLUDE_STUCK = 0x18
LOG_EXCLUDE_DEAD = 0x19
LOG_KIND_HOLD = 0x1A
LOG_KIND_BOUND = 0x1B
LOG_KIND_DEGRADED = 0x1C
LOG_RESTART = 0x1D
LOG_ROLLBACK_METRIC = 0x20
LOG_ROLLBACK_TIMEOUT = 0x21
LOG_ROLLBACK_CANCEL = 0x22
LOG_TABLE_RETIRE = 0x23
LOG_CHECK_REPEAT = 0x24
LOG_FAULT_ROLLBACKS = 0x30
LOG_FAULT_BOUND = 0x31
LOG_FAULT_ARITHMETIC = 0x32
LOG_FAULT_VERIFY = 0x33
LOG_FAULT_EXCLUSION = 0x34
LOG_FAULT_OVERRUN = 0x35

FAULT_ROLLBACKS = 0
FAULT_BOUND = 1
FAULT_ARITHMETIC = 2
FAULT_VERIFY = 3
FAULT_EXCLUSION = 4
FAULT_OVERRUN = 5
NUM_FAULTS = 6
FAULT_CODES = (LOG_FAULT_ROLLBACKS, LOG_FAULT_BOUND, LOG_FAULT_ARITHMETIC, LOG_FAULT_VERIFY,
               LOG_FAULT_EXCLUSION, LOG_FAULT_OVERRUN)

NUM_KINDS = 3


@dataclass
class Verdict:
    valid: bool
    reason: int = 0
    chan: int = 0
    dead: list = None


@dataclass
class WindowEvents:
    gap: bool = False
    token: bool = False
    bypass: bool = False
    parity_chan: int = None
    exclusion: bool = False


def slot_moments(build, full, window_log2):
    shift = (build.lanes_per_channel.bit_length() - 1) + window_log2 + 2
    means = [rnd(full[s][STAT_SUM], shift) for s in range(build.channels)]
    variances = [max(0, full[s][STAT_SQUARE] - means[s] * means[s]) for s in range(build.channels)]
    return means, variances


def dead_candidates(build, cfg, full, included, window_log2):
    """D: the included slots whose variance is below the largest one by DEAD_SHIFT. A shift of 0
    turns the test off."""
    members = [s for s in range(build.channels) if included[s]]
    if not members or not cfg["dead_shift"]:
        return []
    _, variances = slot_moments(build, full, window_log2)
    largest = max(variances[s] for s in members)
    return [s for s in members if variances[s] << cfg["dead_shift"] < largest]


def touched(build, included, candidates):
    """T: the included slots whose sums touch a candidate (s, s - 1 or s - 2 in D)."""
    channels = build.channels
    dead = set(candidates)
    return [s for s in range(channels)
            if included[s] and {s, (s - 1) % channels, (s - 2) % channels} & dead]


def filled_near(build, included, candidates):
    """F: the excluded slots within four places of a candidate on the slot ring, whose fill
    reads the candidate's samples."""
    channels = build.channels
    near = set()
    for d in candidates:
        near |= {(d + k) % channels for k in range(-4, 5)}
    return [s for s in range(channels) if not included[s] and s in near]


def clear_slots(build, included, candidates):
    """C: every slot, excluded ones included, that is neither a candidate nor in F."""
    out = set(candidates) | set(filled_near(build, included, candidates))
    return [s for s in range(build.channels) if s not in out]


def band_sets(build, included, candidates):
    """P1D and P3D: the pairs and triples of the filled stream whose slots are all clear, taken
    over every slot and not over P1 and P3 alone."""
    channels = build.channels
    clear = set(clear_slots(build, included, candidates))
    pairs = [s for s in range(channels) if s in clear and (s - 1) % channels in clear]
    triples = [s for s in pairs if (s - 2) % channels in clear]
    return pairs, triples


def snapshot_reason(build, cfg, full, flags, included, window_log2, candidates=()):
    """Reasons 6 to 10, from the full snapshot and its flags."""
    channels = build.channels
    members = [s for s in range(channels) if included[s]]
    rest = [s for s in members if s not in candidates]
    count = len(members)

    outside = set(members) - set(touched(build, included, candidates))
    outside |= {s for s in clear_slots(build, included, candidates) if not included[s]}
    if any(flags[s] & FLAG_SATURATED for s in outside):
        return LOG_WINDOW_SATURATION

    clipped = sum(full[s][STAT_OVERRANGE] for s in rest)
    if clipped > (len(rest) * build.lanes_per_channel << window_log2) >> cfg["clip_shift"]:
        return LOG_WINDOW_CLIP

    means, variances = slot_moments(build, full, window_log2)
    limit = count * cfg["silent_limit"] << (40 - 2 * build.code_width)
    power = sum(variances[s] for s in members)
    level = sum(means[s] * means[s] for s in members)
    if power < limit:
        return LOG_WINDOW_SILENT if level < limit else LOG_WINDOW_DC

    # with a candidate and no pair or triple clear of it, this reads 0 > 0
    pairs, triples = band_sets(build, included, candidates)
    second = sum(full[s][STAT_DIFF2] for s in triples)
    first = sum(full[s][STAT_DIFF] for s in pairs)
    if 256 * len(pairs) * second > cfg["oob_ratio"] * len(triples) * first:
        return LOG_WINDOW_OUT_OF_BAND
    return 0


def neighbours(build, candidates, rest):
    """B: the slots of R next to a candidate on the slot ring."""
    channels = build.channels
    dead = set(candidates)
    return [s for s in rest if (s - 1) % channels in dead or (s + 1) % channels in dead]


def dead_test(build, cfg, full, included, window_log2):
    """Dead candidate slots and whether the slots of R agree. Returns (candidates, agree);
    candidates is empty for a valid window. The band sets are not looked at here."""
    candidates = dead_candidates(build, cfg, full, included, window_log2)
    if not candidates:
        return [], False
    members = [s for s in range(build.channels) if included[s]]
    _, variances = slot_moments(build, full, window_log2)
    rest = [s for s in members if s not in candidates]
    near = neighbours(build, candidates, rest)
    others = [s for s in rest if s not in near]
    if not others:
        return candidates, False
    reference = max(variances[s] for s in others)
    agree = all((reference - variances[s]) << 16 <= cfg["plaus_gain"] * reference for s in others)
    agree = agree and all(abs(variances[s] - reference) << 16 <= 2 * cfg["plaus_gain"] * reference
                          for s in near)
    return candidates, agree


def window_verdict(build, cfg, snapshot, included, window_log2, events, lanemap=None):
    """Verdict of a window. ``events.exclusion`` marks reason 5. A verdict that excludes dead
    channels lists them in ``dead`` (channels, not slots)."""
    if events.gap:
        return Verdict(False, LOG_WINDOW_GAP)
    if events.token:
        return Verdict(False, LOG_WINDOW_TOKEN)
    if events.bypass:
        return Verdict(False, LOG_WINDOW_BYPASS)
    if events.parity_chan is not None:
        return Verdict(False, LOG_WINDOW_PARITY, events.parity_chan)
    if events.exclusion:
        return Verdict(False, LOG_WINDOW_EXCLUSION)
    candidates = dead_candidates(build, cfg, snapshot.full, included, window_log2)
    reason = snapshot_reason(build, cfg, snapshot.full, snapshot.flags, included, window_log2,
                             candidates)
    if reason:
        return Verdict(False, reason)
    if not candidates:
        return Verdict(True)
    lanemap = list(range(build.channels)) if lanemap is None else list(lanemap)
    pairs, triples = band_sets(build, included, candidates)
    _, agree = dead_test(build, cfg, snapshot.full, included, window_log2)
    if not pairs or not triples or not agree:
        return Verdict(False, LOG_WINDOW_SPREAD, lanemap[candidates[0]])
    return Verdict(False, LOG_WINDOW_EXCLUSION, 0, dead=sorted(lanemap[s] for s in candidates))


def run_verdict(record, run_log2, cfg):
    """Log code of a run at its judgement, 0 for a valid run."""
    if record.abandoned:
        return record.cause
    if record.distinct < cfg["distinct_min"]:
        return LOG_RUN_FEW_CODES
    shift = run_log2 - cfg["rail_shift"]
    if record.rail_low + record.rail_high > (1 << shift if shift >= 0 else 0):
        return LOG_RUN_RAIL
    return 0


def stuck_channels(stuck, lane_chan, excluded, channels):
    """Channels that the stuck rule excludes, from one registered cycle of stuck flags and the
    channel field of every lane, whether or not they are excluded already. ``excluded`` is a
    bool per channel."""
    stuck = [bool(s) for s in stuck]
    found = []
    for chan in range(channels):
        lanes = [lane for lane, c in enumerate(lane_chan) if c == chan]
        if not lanes or not all(stuck[lane] for lane in lanes):
            continue
        if any(not stuck[lane] for lane, c in enumerate(lane_chan) if c != chan and not excluded[c]):
            found.append(chan)
    return found


class FaultRegister:
    """FAULT bits. Events and clears of cycle t act at the edge that ends t."""

    def __init__(self):
        # cycles in which a bit first reads 1, kept through resets
        self.rises = []
        self.reset()

    def reset(self):
        self.bits = 0
        self.edges = {}

    def event(self, cycle, bit):
        self.edges.setdefault(cycle, [0, 0])[0] |= 1 << bit

    def clear(self, cycle, mask):
        self.edges.setdefault(cycle, [0, 0])[1] |= mask

    def advance(self, cycle):
        # bits as seen in cycle
        for edge in sorted(t for t in self.edges if t < cycle):
            events, clear = self.edges.pop(edge)
            before = self.bits
            self.bits = (self.bits & ~clear) | events
            if self.bits & ~before:
                self.rises.append(edge + 1)
        return self.bits

    @property
    def frozen(self):
        return self.bits != 0


class EventLog:
    """Pending bits in the order of the event table, one entry written per cycle."""

    def __init__(self, build, window_index):
        self.build = build
        self.window_index = window_index
        self.reset()

    def reset(self):
        self.pending = {}
        self.arrivals = {}
        self.cursor = 0
        self.written = []
        self.lost = 0

    def keys(self):
        channels = self.build.channels
        window = 0
        exclusion = 1
        hold = exclusion + channels
        degraded = hold + NUM_KINDS
        bound = degraded + NUM_KINDS
        restart = bound + NUM_KINDS
        rollback = restart + NUM_KINDS
        repeat = rollback + 1
        retire = repeat + 1
        run = retire + channels
        fault = run + 1
        return dict(window=window, exclusion=exclusion, hold=hold, degraded=degraded, bound=bound,
                    restart=restart, rollback=rollback, repeat=repeat, retire=retire, run=run,
                    fault=fault)

    def raise_event(self, cycle, key, code, chan=0):
        self.arrivals.setdefault(cycle, []).append((key, code, chan))

    def window(self, cycle, code, chan=0):
        self.raise_event(cycle, self.keys()["window"], code, chan)

    def coef_events(self, cycle, event):
        keys = self.keys()
        for kind in range(NUM_KINDS):
            if event.kind_hold[kind]:
                self.raise_event(cycle, keys["hold"] + kind, LOG_KIND_HOLD, kind)
        for kind in range(NUM_KINDS):
            if event.kind_degraded[kind]:
                self.raise_event(cycle, keys["degraded"] + kind, LOG_KIND_DEGRADED, kind)
        for kind in range(NUM_KINDS):
            if event.bound_hit[kind]:
                self.raise_event(cycle, keys["bound"] + kind, LOG_KIND_BOUND, kind)
        for kind in range(NUM_KINDS):
            if event.restart[kind]:
                self.raise_event(cycle, keys["restart"] + kind, LOG_RESTART, kind)
        if event.rollback:
            self.raise_event(cycle, keys["rollback"], event.rollback_code, event.rollback_chan)
        if event.check_repeat:
            self.raise_event(cycle, keys["repeat"], LOG_CHECK_REPEAT, 0)
        for chan, retired in enumerate(event.retire or []):
            if retired:
                self.raise_event(cycle, keys["retire"] + chan, LOG_TABLE_RETIRE, chan)

    def fault(self, cycle, bit, chan=0):
        self.raise_event(cycle, self.keys()["fault"] + bit, FAULT_CODES[bit], chan)

    def run_until(self, end):
        # write every entry due before cycle end; arrivals in cycle c are pending from c + 1
        while True:
            due = [c for c in self.arrivals if c < end]
            if not self.pending and not due:
                self.cursor = max(self.cursor, end)
                return
            if not self.pending:
                self.cursor = max(self.cursor, min(due) + 1)
            if self.cursor >= end:
                return
            cycle = self.cursor
            for arrival in sorted(c for c in self.arrivals if c < cycle):
                for key, code, chan in self.arrivals.pop(arrival):
                    if key in self.pending:
                        self.lost += 1
                    else:
                        self.pending[key] = (code, chan)
            if self.pending:
                key = min(self.pending)
                code, chan = self.pending.pop(key)
                self.written.append((cycle, code, chan, self.window_index(cycle)))
            self.cursor = cycle + 1


LOG_DEPTH = 32


def log_fifo(pushes, pops, overflow_clears, resets=()):
    """The fault log FIFO from the entries written (cycle, code, chan, window), the cycles of
    log_pop_i and log_overflow_clear_i and the reset spans (first, released).

    Returns the state changes (cycle, count, overflow, head) as seen from that cycle on, the
    cycles of log_lost_o and the cycles of the pushes that were kept.
    """
    events = {}
    for cycle, code, chan, window in pushes:
        events.setdefault(cycle, [None, False, False])[0] = (code, chan, window)
    for cycle in pops:
        events.setdefault(cycle, [None, False, False])[1] = True
    for cycle in overflow_clears:
        events.setdefault(cycle, [None, False, False])[2] = True
    resets = sorted(resets)

    entries = []
    overflow = False
    changes = []
    lost = []
    kept = []
    state = (0, False, None)
    reset_index = 0
    for cycle in sorted(events):
        while reset_index < len(resets) and resets[reset_index][0] <= cycle:
            entries, overflow = [], False
            released = resets[reset_index][1]
            changes.append((released, 0, False, None))
            state = (0, False, None)
            reset_index += 1
        push, pop, clear = events[cycle]
        popped = pop and len(entries) > 0
        dropped = False
        if push is not None:
            if len(entries) < LOG_DEPTH or popped:
                entries.append(push)
                kept.append(cycle)
            else:
                dropped = True
                lost.append(cycle)
        if popped:
            entries.pop(0)
        if dropped:
            overflow = True
        elif clear:
            overflow = False
        now = (len(entries), overflow, entries[0] if entries else None)
        if now != state:
            changes.append((cycle + 1, *now))
            state = now
    return changes, lost, kept
