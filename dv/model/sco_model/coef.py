"""Coefficient unit: banks, limits, metric, decisions, checks and software tokens.

The unit owns no timing. The caller presents what the unit sees in cycle d - 1
to ``decide`` at every decision point d and the contents of a software token
to ``software_token``, and takes the token's generation from the outcome.

Readings taken where the rules leave a choice:

* The limits take the acquisition counts and the remainders as they stand in
  cycle 3584, when the limits start, so a confirmation by row 5 at the same
  decision point or an adaptation start in cycles 3585 to d - 1 does not
  change them.
* The remainders of a kind whose limits fit are written at rows 9 and 10,
  also when its update is zero, and kept at row 8 and wherever the limits do
  not run. A shadow commit limits with every remainder taken as zero.
* A kind is evaluated by the limits only when the window program is done and
  not dropped. Without a proposal no bound hit is counted.
* A solver commit also writes the committed coefficients into the shadow
  bank, which holds the proposals while the solver owns it.
* A retire clears the valid bit of the channel's set in the active and in the
  last-good table map, so a later rollback never brings back a damaged table.
* A software commit of the shadow bank counts no bound hit and raises no
  ``bound_hit``. A kind that fits no halving keeps its active values.
* The acquisition counts saturate at 65535.
* A kind's detectors clear at every decision point at which its step size shift is not above
  ``RESTART_SHIFT``, whether or not they update there.
* The degraded hold of a kind follows ``KIND_EN`` as the gating's held state does, while
  ``degraded`` (``STATUS.DEGRADED``) follows the window's included slots and the exclusion
  mask alone.
"""
from dataclasses import dataclass, field

from .generation import Generation

KIND_OFFSET = 0
KIND_GAIN = 1
KIND_SKEW = 2
NUM_KINDS = 3
KIND_TABLE_BIT = 3

ACTION_NONE = 0
ACTION_COMMIT = 1
ACTION_TABLE = 2
ACTION_ROLLBACK = 3
ACTION_RETIRE = 4
ACTION_SOFTWARE = 5

LOG_ROLLBACK_METRIC = 0x20
LOG_ROLLBACK_TIMEOUT = 0x21
LOG_ROLLBACK_CANCEL = 0x22
LOG_KIND_DEGRADED = 0x1C
LOG_RESTART = 0x1D
LOG_CHECK_REPEAT = 0x24

GAIN_CENTER = 131072
CHECK_TIMEOUT = 4
HALVINGS_MAX = 4
COUNT_MAX = 15
ACQUISITION_MAX = 65535
DETECTOR_BITS = 22
DETECTOR_UPDATE_MAX = 32767
REMAINDER_BITS = 22
REMAINDER_UNIT = 16
DEGRADED_KINDS = (1, 2)
METRIC_KINDS = (1, 2)

# these reset values are still open to the long runs that size them, and the register map
# takes them from here
LOOP_RESET = {"mu_shift_max": 0xAA7, "check_shift": 5, "restart_shift": 4,
              "restart_offset": 0, "restart_gain": 512, "restart_skew": 512}

CFG_RESET = {
    "kind_en": 0xF, "window_log2": 16, **LOOP_RESET,
    "offset_limit": 512, "offset_step": 256, "gain_limit": 8192, "gain_step": 4096,
    "skew_limit": 8192, "skew_step": 4096,
    "plaus_offset": 256, "plaus_gain": 8192, "plaus_skew": 6554,
    "half_k": 48, "var_k": 8, "noise_cap": 1024, "oob_ratio": 256, "clip_shift": 12,
    "silent_limit": 4096, "stuck_threshold": 1024, "dead_shift": 6,
    "metric_margin": 3, "metric_floor": 256, "fault_rollbacks": 4, "fault_bounds": 4,
    "exc_min": 64, "ens_min": 8, "smooth_shift": 2, "rail_shift": 6,
}


def cfg_reset(code_width):
    """Reset configuration as a dict keyed by the ``cal_cfg_t`` field names."""
    cfg = dict(CFG_RESET)
    cfg["run_log2"] = code_width + 8
    cfg["distinct_min"] = 1 << (code_width - 1)
    return cfg


def rnd(value, shift):
    if shift == 0:
        return value
    if shift < 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def mu_shift_max(cfg, kind):
    return (cfg["mu_shift_max"] >> (4 * kind)) & 0xF


def restart_limit(cfg, kind):
    return (cfg["restart_offset"], cfg["restart_gain"], cfg["restart_skew"])[kind]


def detector_step(value, update, shift):
    """One detector update, a + d - (a >>> S), which never leaves 22 bits of magnitude."""
    value = value + update - (value >> shift)
    assert abs(value) < 1 << DETECTOR_BITS, f"detector value {value} out of range"
    return value


def remainder_bound(channels):
    return (channels // 2 + 1) << REMAINDER_UNIT


def check_remainders(remainders, members, channels):
    """Bound of the specification on the remainders of one kind after a fitting update."""
    total = sum(remainders[c] for c in members)
    assert 0 <= total <= max(0, len(members) - 1), f"remainders sum to {total} over {len(members)} channels"
    bound = remainder_bound(channels)
    assert all(abs(value) <= bound for value in remainders), f"remainder beyond {bound}: {remainders}"
    assert all(-(1 << (REMAINDER_BITS - 1)) <= value < 1 << (REMAINDER_BITS - 1) for value in remainders)


def residual_spread(build, full, included_slots):
    """Metric of a full snapshot ([slot][stat]) over the pairs of included slots."""
    channels = build.channels
    pairs = [s for s in range(channels) if included_slots[s] and included_slots[s - 1]]
    count = len(pairs)
    energies = [full[s][2] for s in pairs]
    total = sum(energies)
    if total == 0:
        return 0
    deviation = sum(abs(count * e - total) for e in energies)
    return (deviation << 16) // (count * total)


def check_fails(check_metric, baseline, cfg):
    return check_metric > baseline + (baseline >> cfg["metric_margin"]) + cfg["metric_floor"]


@dataclass
class Bank:
    offset: list
    gain: list
    skew: list

    @classmethod
    def identity(cls, channels):
        return cls([0] * channels, [GAIN_CENTER] * channels, [0] * channels)

    def copy(self):
        return Bank(list(self.offset), list(self.gain), list(self.skew))

    def kind(self, kind):
        return (self.offset, self.gain, self.skew)[kind]


@dataclass
class TableMap:
    set_of: list
    spare: int
    valid: int

    @classmethod
    def reset(cls, channels):
        return cls(list(range(channels)), channels, 0)

    def copy(self):
        return TableMap(list(self.set_of), self.spare, self.valid)

    def swap(self, chan):
        """Swap the channel's set with the spare and mark its new set valid."""
        old = self.set_of[chan]
        self.set_of[chan] = self.spare
        self.spare = old
        self.valid |= 1 << self.set_of[chan]

    def retire(self, chan):
        self.valid &= ~(1 << self.set_of[chan])


@dataclass
class LimitResult:
    delta: list
    halving: int
    fits: bool
    shift: int
    centered: list
    remainders: list = None

    @property
    def changes(self):
        return self.fits and any(self.delta)


@dataclass
class Check:
    table: bool
    chan: int
    baseline: int
    solver: bool
    updated: list
    age: int = 0
    cancel: bool = False
    fine: bool = False
    failed: bool = False


@dataclass
class Event:
    """Fields of ``coef_event_t``."""
    decision: bool = False
    row: int = 0
    action: int = ACTION_NONE
    token: bool = False
    token_sw: bool = False
    confirm: bool = False
    kind_hold: list = field(default_factory=lambda: [False] * NUM_KINDS)
    bound_hit: list = field(default_factory=lambda: [False] * NUM_KINDS)
    rollback: bool = False
    rollback_code: int = 0
    rollback_chan: int = 0
    retire: list = field(default_factory=list)
    fault_rollbacks: bool = False
    fault_bound: bool = False
    fault_bound_kind: int = 0
    kind_degraded: list = field(default_factory=lambda: [False] * NUM_KINDS)
    restart: list = field(default_factory=lambda: [False] * NUM_KINDS)
    check_repeat: bool = False


@dataclass
class Outcome:
    event: Event
    generation: Generation = None
    limits: dict = field(default_factory=dict)
    table_confirmed: int = None
    table_committed: int = None


class CoefUnit:
    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        """State after reset: identity banks, reset table maps, no check."""
        channels = self.build.channels
        self.shadow = Bank.identity(channels)
        self.active = Bank.identity(channels)
        self.lastgood = Bank.identity(channels)
        self.tblmap = TableMap.reset(channels)
        self.tblmap_lastgood = TableMap.reset(channels)
        self.lanemap = list(range(channels))
        self.bypass = (False, False, False)
        self.check = None
        self.last_commit_table = False
        self.acquisition = [0] * NUM_KINDS
        self.bound_hits = [0] * NUM_KINDS
        self.rollbacks = 0
        self.held = [False] * NUM_KINDS
        self.baseline_candidate = None
        self.detectors = [[0] * channels for _ in range(NUM_KINDS)]
        self.degraded = False
        self.degraded_held = [False] * NUM_KINDS
        self.remainders = [[0] * channels for _ in range(NUM_KINDS)]

    def clear_remainders(self, kinds=range(NUM_KINDS)):
        for kind in kinds:
            self.remainders[kind] = [0] * self.build.channels

    # reference values

    def fraction_bits(self, kind):
        return (20 - self.build.code_width, 20, 4)[kind]

    def step_shift(self, kind, cfg, counts=None):
        count = (self.acquisition if counts is None else counts)[kind]
        return min((count + 1).bit_length() - 1, mu_shift_max(cfg, kind))

    def generation(self):
        """The newest token's generation as the datapath model takes it."""
        return Generation(lanemap=tuple(self.lanemap), set_of=tuple(self.tblmap.set_of),
                          spare=self.tblmap.spare, valid=self.tblmap.valid,
                          offset=tuple(self.active.offset), gain=tuple(self.active.gain),
                          skew=tuple(self.active.skew), bypass_lut=self.bypass[0],
                          bypass_ogain=self.bypass[1], bypass_skew=self.bypass[2])

    @property
    def check_pending(self):
        return self.check is not None

    def bound_ok(self, kind, value, cfg):
        if kind == KIND_OFFSET:
            return abs(value) <= cfg["offset_limit"]
        if kind == KIND_GAIN:
            return abs(value - GAIN_CENTER) <= cfg["gain_limit"]
        return abs(value) <= cfg["skew_limit"]

    def step_limit(self, kind, cfg):
        return (cfg["offset_step"], cfg["gain_step"], cfg["skew_step"])[kind]

    def limit(self, kind, resid, included, fraction, shift, cfg, remainders=None):
        """Limited update of one kind.

        ``resid`` is indexed by channel, ``included`` is a bool per channel (not
        excluded), ``fraction`` is F, ``shift`` is u and ``remainders`` the kind's
        remainders in units of 2^-16 (zeros when not given). Returns a LimitResult
        whose ``delta`` is the update of the first fitting halving (zeros when none
        fits) and whose ``remainders`` are those the update leaves when it commits.
        """
        channels = self.build.channels
        members = [c for c in range(channels) if included[c]]
        remainders = list(remainders) if remainders is not None else [0] * channels
        centered = [0] * channels
        if members:
            mean = sum(resid[c] for c in members) // len(members)
            for c in members:
                centered[c] = resid[c] - mean

        current = self.active.kind(kind)
        step = self.step_limit(kind, cfg)
        for halving in range(HALVINGS_MAX + 1):
            k = fraction + shift + halving
            scaled = [rnd(centered[c], k - REMAINDER_UNIT) + remainders[c] if included[c] else 0
                      for c in range(channels)]
            if members:
                mean = sum(scaled[c] for c in members) // len(members)
                for c in members:
                    scaled[c] -= mean
            delta = [rnd(scaled[c], REMAINDER_UNIT) if included[c] else 0 for c in range(channels)]
            if members:
                delta[members[0]] -= sum(delta)
            fits = all(abs(delta[c]) <= step and self.bound_ok(kind, current[c] + delta[c], cfg)
                       for c in members)
            if fits:
                kept = list(remainders)
                for c in members:
                    kept[c] = scaled[c] - (delta[c] << REMAINDER_UNIT)
                check_remainders(kept, members, channels)
                return LimitResult(delta, halving, True, shift, centered, kept)
        return LimitResult([0] * channels, HALVINGS_MAX, False, shift, centered, remainders)

    # decision point

    def decide(self, cfg, running, frozen, window_valid, proposal, metric, retire=(),
               exclusion_changed=False, excluded=None, table_chan=None,
               token_since_window_end=False, limits_taken=False, degraded_mask=None,
               window_included=None, counts=None, remainders=None):
        """Decision of one decision point, from the inputs of cycle d - 1.

        cfg: configuration in effect. running, frozen: adaptation runs, freeze.
        window_valid: the verdict is done and valid. proposal: the solver's
        Proposal when its program is done and not dropped, else None. metric:
        this window's metric (``residual_spread``). retire: channels with a
        retire request. exclusion_changed: the exclusion mask changed since the
        previous call to ``decide`` or ``software_token``. excluded: bool per
        channel. table_chan: channel of a table that is eligible and verified,
        else None. token_since_window_end: a token issued after the window's
        last accumulation frame and before cycle d. limits_taken: a shadow commit request
        waited in solve slot cycles 3584 to d - 1 and took the limiters, so rows 8 and 9 see no
        proposal and no kind counts a bound hit. degraded_mask: bool per channel, the exclusion
        mask in cycle d - 1, ``excluded`` when not given. window_included: bool per slot, the
        window's included slots latched at settle 0, every slot when not given. counts,
        remainders: the acquisition counts and remainders in cycle 3584, the present ones when
        not given.

        Returns an Outcome: ``event`` (coef_event_t fields), ``generation`` of
        the token when one issues, ``limits`` per evaluated kind, and the
        channel of a confirmed or committed table.
        """
        channels = self.build.channels
        excluded = list(excluded) if excluded is not None else [False] * channels
        included = [not x for x in excluded]
        retire = sorted(set(int(c) for c in retire))
        event = Event(decision=True)
        outcome = Outcome(event=event)
        shifts = [self.step_shift(kind, cfg, counts) for kind in range(NUM_KINDS)]
        remainders = self.remainders if remainders is None else remainders
        self.window = (window_valid, metric, token_since_window_end)
        for kind in range(NUM_KINDS):
            if shifts[kind] <= cfg["restart_shift"]:
                self.detectors[kind] = [0] * channels
        slot_left_out = window_included is not None and not all(window_included)
        self.degraded_hold(cfg, slot_left_out, excluded if degraded_mask is None else degraded_mask, event)

        if self.check is not None and exclusion_changed:
            self.check.cancel = True

        # held state
        if window_valid and proposal is not None:
            for kind in range(NUM_KINDS):
                now = bool((cfg["kind_en"] >> kind) & 1) and bool(proposal.held[kind])
                event.kind_hold[kind] = now and not self.held[kind]
                self.held[kind] = now

        check = self.check
        row = None
        if check is not None and frozen:
            row = 1
        elif check is not None and (retire or check.cancel):
            row = 2
        if row is not None:
            self.rollback(event, LOG_ROLLBACK_CANCEL)
            if retire:
                self.apply_retire(event, retire)
            event.row = row
            return self.finish(outcome, token=True)

        if retire:
            self.apply_retire(event, retire)
            event.row = 3
            event.action = ACTION_RETIRE
            return self.finish(outcome, token=True)

        if check is not None:
            if window_valid and check_fails(metric, check.baseline, cfg):
                if check.fine and not check.failed:
                    check.failed = True
                    event.check_repeat = True
                    event.row = 4
                    return self.finish(outcome, token=False)
                self.rollback(event, LOG_ROLLBACK_METRIC)
                before = self.rollbacks
                self.rollbacks = min(COUNT_MAX, before + 1)
                if self.rollbacks != before and self.rollbacks == cfg["fault_rollbacks"]:
                    event.fault_rollbacks = True
                event.row = 4
                return self.finish(outcome, token=True)
            if window_valid:
                self.confirm(event, outcome)
            else:
                check.age += 1
                if check.age >= CHECK_TIMEOUT:
                    self.rollback(event, LOG_ROLLBACK_TIMEOUT)
                    event.row = 6
                    return self.finish(outcome, token=True)
                event.row = 6
                return self.finish(outcome, token=False)

        if frozen or not running or not window_valid:
            event.row = 7
            return self.finish(outcome, token=False)

        updates = {}
        restarts = []
        if proposal is not None and not limits_taken:
            for kind in range(NUM_KINDS):
                if not (cfg["kind_en"] >> kind) & 1 or self.held[kind] or self.degraded_held[kind]:
                    continue
                result = self.limit(kind, proposal.resid[kind], included,
                                    self.fraction_bits(kind), shifts[kind], cfg, remainders[kind])
                outcome.limits[kind] = result
                if result.fits:
                    self.bound_hits[kind] = 0
                else:
                    event.bound_hit[kind] = True
                    before = self.bound_hits[kind]
                    self.bound_hits[kind] = min(COUNT_MAX, before + 1)
                    reached = self.bound_hits[kind] != before
                    if reached and self.bound_hits[kind] == cfg["fault_bounds"] and not event.fault_bound:
                        event.fault_bound = True
                        event.fault_bound_kind = kind
                if result.changes:
                    updates[kind] = result.delta
                if self.detect(kind, result.centered, included, shifts[kind], cfg):
                    restarts.append(kind)
        has_proposal = bool(updates)

        if table_chan is not None and (not self.last_commit_table or not has_proposal):
            self.commit_table(table_chan, baseline=metric, solver=True)
            outcome.table_committed = table_chan
            event.row = 8
            event.action = ACTION_TABLE
        else:
            if has_proposal:
                fine = all(shifts[kind] >= cfg["check_shift"] for kind in METRIC_KINDS if kind in updates)
                self.commit_coefficients(updates, baseline=metric, solver=True, fine=fine)
                event.row = 9
                event.action = ACTION_COMMIT
            else:
                event.row = 10
            # an excluded channel keeps the remainder it has now
            for kind, result in outcome.limits.items():
                if result.fits:
                    self.remainders[kind] = [value if included[c] else self.remainders[kind][c]
                                             for c, value in enumerate(result.remainders)]

        # a restart follows the decision point's own action
        for kind in restarts:
            self.acquisition[kind] = 0
            self.detectors[kind] = [0] * channels
            self.clear_remainders([kind])
            event.restart[kind] = True
        return self.finish(outcome, token=event.row != 10)

    def degraded_hold(self, cfg, slot_left_out, mask, event):
        self.degraded = self.build.channels == 4 and (slot_left_out or any(mask))
        for kind in DEGRADED_KINDS:
            now = self.degraded and bool((cfg["kind_en"] >> kind) & 1)
            event.kind_degraded[kind] = now and not self.degraded_held[kind]
            self.degraded_held[kind] = now

    def detect(self, kind, centered, included, shift, cfg):
        """Updates the detectors of one kind, True when the kind restarts."""
        restart_shift = cfg["restart_shift"]
        if shift <= restart_shift:
            return False
        fraction = self.fraction_bits(kind)
        values = self.detectors[kind]
        for chan in range(self.build.channels):
            update = 0
            if included[chan]:
                update = max(-DETECTOR_UPDATE_MAX, min(DETECTOR_UPDATE_MAX, rnd(centered[chan], fraction)))
            values[chan] = detector_step(values[chan], update, restart_shift)
        limit = restart_limit(cfg, kind)
        return limit != 0 and any(abs(value) > limit << restart_shift for value in values)

    def finish(self, outcome, token):
        outcome.event.token = token
        if token:
            outcome.generation = self.generation()
        window_valid, metric, stale = self.window
        usable = window_valid and not token and not stale
        self.baseline_candidate = metric if usable else None
        return outcome

    def apply_retire(self, event, channels):
        mask = [False] * self.build.channels
        for chan in channels:
            self.tblmap.retire(chan)
            self.tblmap_lastgood.retire(chan)
            mask[chan] = True
        event.retire = mask

    def rollback(self, event, code):
        check = self.check
        self.active = self.lastgood.copy()
        self.tblmap = self.tblmap_lastgood.copy()
        event.action = ACTION_ROLLBACK
        event.rollback = True
        event.rollback_code = code
        event.rollback_chan = check.chan if check.table else 0
        self.check = None
        self.clear_remainders()

    def confirm(self, event, outcome):
        check = self.check
        self.lastgood = self.active.copy()
        self.tblmap_lastgood = self.tblmap.copy()
        self.rollbacks = 0
        if check.solver and not check.table:
            for kind in check.updated:
                self.acquisition[kind] = min(ACQUISITION_MAX, self.acquisition[kind] + 1)
        if check.table:
            outcome.table_confirmed = check.chan
        event.confirm = True
        self.check = None

    def commit_coefficients(self, updates, baseline, solver, fine=False):
        # a commit that replaces a pending check keeps what is active now as last-good
        self.lastgood = self.active.copy()
        self.tblmap_lastgood = self.tblmap.copy()
        for kind, delta in updates.items():
            values = self.active.kind(kind)
            for chan, step in enumerate(delta):
                values[chan] += step
        if solver:
            self.shadow = self.active.copy()
        self.last_commit_table = False
        self.check = Check(table=False, chan=0, baseline=baseline, solver=solver,
                           updated=sorted(k for k, d in updates.items() if any(d)), fine=fine)

    def commit_table(self, chan, baseline, solver):
        self.lastgood = self.active.copy()
        self.tblmap_lastgood = self.tblmap.copy()
        self.tblmap.swap(chan)
        self.last_commit_table = True
        self.check = Check(table=True, chan=chan, baseline=baseline, solver=solver, updated=[])

    # software side

    def adaptation_started(self):
        """Adaptation starts to run in this cycle: the acquisition counts and remainders clear."""
        self.acquisition = [0] * NUM_KINDS
        self.detectors = [[0] * self.build.channels for _ in range(NUM_KINDS)]
        self.clear_remainders()

    def shadow_write(self, kind, chan, value):
        """Write of one shadow entry, value in the low bits of a 32-bit word."""
        if kind == KIND_OFFSET:
            bits = self.build.code_width + 5
            value &= (1 << bits) - 1
            value -= (value >> (bits - 1)) << bits
            self.shadow.offset[chan] = value
        elif kind == KIND_GAIN:
            self.shadow.gain[chan] = value & ((1 << 18) - 1)
        elif kind == KIND_SKEW:
            value &= 0xFFFF
            self.shadow.skew[chan] = value - ((value >> 15) << 16)

    def software_token(self, cfg, bypass, excluded=None, map_apply=False, lanemap=None,
                       commit=False, spare_commit=False, spare_chan=0):
        """Contents of a software token issued in cycle t, from cycle t - 1.

        bypass: (lut, ogain, skew) bits of ``ctrl_i``. A lane map apply takes
        ``lanemap``. ``commit`` passes the shadow bank through the limits with
        F = 0, u = 0 and no remainders, ``spare_commit`` swaps the spare with the set of
        ``spare_chan``. The caller leaves out requests that were cancelled.
        Either commit is checked against the baseline candidate, or confirmed
        at its token when there is none. Returns an Outcome with the event and
        the token's generation.
        """
        channels = self.build.channels
        excluded = list(excluded) if excluded is not None else [False] * channels
        included = [not x for x in excluded]
        event = Event(token=True, token_sw=True, action=ACTION_SOFTWARE)
        outcome = Outcome(event=event)

        self.bypass = tuple(bool(b) for b in bypass)
        if map_apply:
            self.lanemap = [int(c) for c in lanemap]

        baseline = self.baseline_candidate
        if commit:
            updates = {}
            for kind in range(NUM_KINDS):
                resid = [s - a for s, a in zip(self.shadow.kind(kind), self.active.kind(kind))]
                result = self.limit(kind, resid, included, 0, 0, cfg)
                outcome.limits[kind] = result
                if result.fits:
                    updates[kind] = result.delta
            self.commit_coefficients(updates, baseline=baseline, solver=False)
        elif spare_commit:
            self.commit_table(spare_chan, baseline=baseline, solver=False)
            outcome.table_committed = spare_chan

        if commit or spare_commit:
            self.clear_remainders()
        if (commit or spare_commit) and baseline is None:
            self.confirm(event, outcome)

        self.baseline_candidate = None
        outcome.generation = self.generation()
        return outcome
