"""Window program of the solver, bit-exact in Python integers.

Readings taken where the estimator rules leave a choice:

* ``held`` is the outcome of the gating alone. ``KIND_EN`` is applied by the
  coefficient unit, which also decides whether a held kind logs.
* The residual of a held kind is reported as zero for every channel, and a
  comparison against the RTL only looks at the residuals of kinds not held.
* A nratio whose sum T is zero holds its kind, in the full view and in the
  views A and B alike.
* The noise λ is needed by the skew kind only. With two or more excluded slots
  the skew kind holds before λ is formed, so P1 or P2 can be empty without a
  divide by zero.
* The plausibility of the skew gaps is judged on the gaps after the zero-mean
  step, which are the gaps that the residual is built from.
* An empty included set starts the mean divide with a divisor of zero, which
  is an arithmetic fault. A residual that does not fit ``RESID_W`` bits is one
  as well. No other scratch width is visible at the ports.
"""
from dataclasses import dataclass, field
from math import isqrt

STAT_SUM = 0
STAT_SQUARE = 1
STAT_DIFF = 2
STAT_LAG1 = 3
STAT_LAG2 = 4
STAT_DIFF2 = 5
STAT_OVERRANGE = 6

FLAG_VAR_MEAN = 1
FLAG_VAR_POWER = 2
FLAG_SATURATED = 4

KIND_OFFSET = 0
KIND_GAIN = 1
KIND_SKEW = 2
NUM_KINDS = 3
KIND_NAMES = ("offset", "gain", "skew")

RESID_W = 52
ONE = 1 << 20


class ArithmeticFault(Exception):
    pass


class KindHeld(Exception):
    pass


@dataclass
class Proposal:
    resid: list
    held: list
    fault: bool = False
    reasons: dict = field(default_factory=dict)
    trace: dict = field(default_factory=dict)


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def shift(value, amount):
    return value << amount if amount >= 0 else rnd(value, -amount)


def floor_div(numerator, divisor):
    if divisor <= 0:
        raise ArithmeticFault(f"divide by {divisor}")
    return numerator // divisor


def root(value):
    if value < 0:
        raise ArithmeticFault(f"isqrt of {value}")
    return isqrt(value)


def bitlen(value):
    return int(value).bit_length()


def clamp(value, low, high):
    return max(low, min(high, value))


def log2(value):
    return value.bit_length() - 1


def nratio(x, total, count):
    if total == 0:
        raise KindHeld("nratio of a zero sum")
    e = max(0, bitlen(total) - 32)
    q = floor_div(1 << 56, total >> e)
    return rnd((x >> e) * q * count, 36)


def slot_sets(channels, included):
    def inside(s):
        return included[s % channels]

    slots = range(channels)
    p1 = [s for s in slots if inside(s - 1) and inside(s)]
    p2 = [s for s in slots if inside(s - 2) and inside(s)]
    p3 = [s for s in slots if inside(s - 2) and inside(s - 1) and inside(s)]
    return p1, p2, p3


def views(full, half):
    """The three views F, A = 2 half and B = 2 (F - half), as [view][slot][stat]."""
    a = [[2 * value for value in row] for row in half]
    b = [[2 * (f - h) for f, h in zip(frow, hrow)] for frow, hrow in zip(full, half)]
    return {"F": [list(row) for row in full], "A": a, "B": b}


def slot_quantities(view, channels, mean_shift):
    m = [rnd(view[s][STAT_SUM], mean_shift) for s in range(channels)]
    v = [max(0, view[s][STAT_SQUARE] - m[s] * m[s]) for s in range(channels)]
    energy = [max(0, view[s][STAT_DIFF] - (m[s] - m[s - 1]) ** 2) for s in range(channels)]
    c1 = [view[s][STAT_LAG1] - m[s] * m[s - 1] for s in range(channels)]
    c2 = [view[s][STAT_LAG2] - m[s] * m[s - 2] for s in range(channels)]
    f2 = [max(0, v[s] + v[s - 2] - 2 * c2[s]) for s in range(channels)]
    return {"m": m, "v": v, "E": energy, "c1": c1, "c2": c2, "F2": f2}


def noise(quantities, included, p1, p2, code_width, noise_cap):
    v, c1, c2 = quantities["v"], quantities["c1"], quantities["c2"]
    slots = [s for s in range(len(v)) if included[s]]
    r0 = floor_div(sum(v[s] for s in slots), len(slots))
    r1 = floor_div(sum(c1[s] for s in p1), len(p1))
    r2 = floor_div(sum(c2[s] for s in p2), len(p2))
    e = max(0, bitlen(r0) - 31)
    base = r0 >> e
    lam_q = (1 << (48 - 2 * code_width)) // 12
    lam_cap = noise_cap << (40 - 2 * code_width)
    parts = {"R0": r0, "R1": r1, "R2": r2, "e": e, "lambda_q": lam_q, "lambda_cap": lam_cap}
    if base == 0:
        parts.update(rho1=None, rho2=None, sq=None, a=None, b=None, c=None, r=None, lambda_ar=None)
        return lam_q, parts

    rho1 = clamp(floor_div((r1 >> e) << 30, base), -(1 << 30), 1 << 30)
    rho2 = clamp(floor_div((r2 >> e) << 30, base), -(1 << 30), 1 << 30)
    sq = rnd(rho1 * rho1, 30)
    a = (1 << 30) - rho2
    b = (1 << 30) + rho2 - 2 * sq
    c = (1 << 30) - sq
    r = min(floor_div(a * b, c), 1 << 30) if b > 0 and c > 0 else 0
    lam_ar = shift(base * r, e - 30)
    lam = max(lam_q, min(lam_ar, lam_cap))
    parts.update(rho1=rho1, rho2=rho2, sq=sq, a=a, b=b, c=c, r=r, lambda_ar=lam_ar)
    return lam, parts


def offsets(quantities, included):
    m = quantities["m"]
    slots = [s for s in range(len(m)) if included[s]]
    mean = floor_div(sum(m[s] for s in slots), len(slots))
    return [m[s] - mean if included[s] else 0 for s in range(len(m))], mean


def powers(quantities, included):
    v = quantities["v"]
    slots = [s for s in range(len(v)) if included[s]]
    total = sum(v[s] for s in slots)
    return [nratio(v[s], total, len(slots)) if included[s] else 0 for s in range(len(v))]


def gaps(quantities, lam, p1):
    energy = quantities["E"]
    reduced = {s: energy[s] - 2 * lam for s in p1}
    if any(value <= 0 for value in reduced.values()):
        raise KindHeld("non-positive E'")
    total = sum(reduced.values())
    return {s: nratio(reduced[s], total, len(p1)) for s in p1}, reduced


class Program:
    def __init__(self, build, full, half, flags, included_slots, lanemap, active_gain, cfg):
        self.build = build
        self.channels = build.channels
        self.code_width = build.code_width
        self.lanes_log2 = log2(build.lanes_per_channel)
        self.window_log2 = int(cfg["window_log2"])
        self.cfg = cfg
        self.flags = [int(f) for f in flags]
        self.included = [bool(x) for x in included_slots]
        self.lanemap = [int(c) for c in lanemap]
        self.gain = [int(g) for g in active_gain]
        self.views = views(full, half)
        self.trace = {}
        self.reasons = {}

    def run(self):
        channels = self.channels
        mean_shift = self.lanes_log2 + self.window_log2 + 2
        self.quantities = {name: slot_quantities(view, channels, mean_shift)
                           for name, view in self.views.items()}
        self.trace["quantities"] = self.quantities
        self.sets = slot_sets(channels, self.included)
        self.trace["P1"], self.trace["P2"], self.trace["P3"] = self.sets

        resid = [[0] * channels for _ in range(NUM_KINDS)]
        held = [False] * NUM_KINDS
        for kind, method in ((KIND_OFFSET, self.offset_kind), (KIND_GAIN, self.gain_kind),
                             (KIND_SKEW, self.skew_kind)):
            try:
                by_slot, reasons = method()
            except KindHeld as hold:
                by_slot, reasons = None, [str(hold)]
            self.reasons[KIND_NAMES[kind]] = reasons
            if reasons:
                held[kind] = True
                continue
            for s in range(channels):
                if self.included[s]:
                    resid[kind][self.lanemap[s]] = by_slot[s]

        limit = 1 << (RESID_W - 1)
        for kind in range(NUM_KINDS):
            if any(not -limit <= value < limit for value in resid[kind]):
                raise ArithmeticFault(f"{KIND_NAMES[kind]} residual exceeds {RESID_W} bits")
        return resid, held

    def included_slots(self):
        return [s for s in range(self.channels) if self.included[s]]

    def offset_kind(self):
        cfg = self.cfg
        o = {}
        for name in "FAB":
            o[name], mean = offsets(self.quantities[name], self.included)
            self.trace[f"m_I_{name}"] = mean
        self.trace["o"] = o
        v = self.quantities["F"]["v"]
        reasons = []
        for s in self.included_slots():
            limit = (cfg["half_k"] * v[s]) >> (self.lanes_log2 + self.window_log2 - 1)
            if (o["A"][s] - o["B"][s]) ** 2 > limit:
                reasons.append(f"halves slot {s}")
            if self.flags[s] & FLAG_VAR_MEAN:
                reasons.append(f"mean flag slot {s}")
            if abs(o["F"][s]) > cfg["plaus_offset"] << (20 - self.code_width):
                reasons.append(f"plausibility slot {s}")
        return o["F"], reasons

    def half_limit(self):
        return self.cfg["half_k"] << (42 - self.window_log2 - self.lanes_log2)

    def gain_kind(self):
        cfg = self.cfg
        u = {}
        for name in "FAB":
            u[name] = powers(self.quantities[name], self.included)
        self.trace["u"] = u
        reasons = []
        for s in self.included_slots():
            if (u["A"][s] - u["B"][s]) ** 2 > self.half_limit():
                reasons.append(f"halves slot {s}")
            if self.flags[s] & FLAG_VAR_POWER:
                reasons.append(f"power flag slot {s}")
            if abs(u["F"][s] - ONE) > 16 * cfg["plaus_gain"]:
                reasons.append(f"plausibility slot {s}")
        if any(u["F"][s] == 0 for s in self.included_slots()):
            raise KindHeld("zero slot power")
        if reasons:
            return None, reasons

        g = [0] * self.channels
        by_slot = [0] * self.channels
        for s in self.included_slots():
            g[s] = root(floor_div(1 << 60, u["F"][s]))
            by_slot[s] = self.gain[self.lanemap[s]] * (g[s] - ONE)
        self.trace["g"] = g
        return by_slot, reasons

    def skew_kind(self):
        cfg = self.cfg
        channels = self.channels
        excluded = [s for s in range(channels) if not self.included[s]]
        if len(excluded) >= 2:
            raise KindHeld("two or more excluded slots")
        p1, p2, p3 = self.sets

        lam, parts = noise(self.quantities["F"], self.included, p1, p2, self.code_width,
                           cfg["noise_cap"])
        self.trace["lambda"] = lam
        self.trace["lambda_parts"] = parts

        reasons = []
        eps = {}
        reduced = {}
        for name in "AB":
            try:
                eps[name], reduced[name] = gaps(self.quantities[name], lam, p1)
            except KindHeld as hold:
                reasons.append(f"{hold} in view {name}")
        eps["F"], reduced["F"] = gaps(self.quantities["F"], lam, p1)
        self.trace["E_reduced"] = reduced
        self.trace["eps"] = eps
        if not reasons:
            for s in p1:
                if (eps["A"][s] - eps["B"][s]) ** 2 > self.half_limit():
                    reasons.append(f"halves slot {s}")
        for s in self.included_slots():
            if self.flags[s] & FLAG_VAR_POWER:
                reasons.append(f"power flag slot {s}")

        ell = {s: root(eps["F"][s] << 20) - ONE for s in p1}
        double = 0
        if excluded:
            x = excluded[0]
            d = (x + 1) % channels
            f2 = self.quantities["F"]["F2"]
            if not p3:
                raise KindHeld("P3 empty")
            reduced2 = {j: f2[j] - 2 * lam for j in [d] + p3}
            self.trace["E2_reduced"] = reduced2
            if any(value <= 0 for value in reduced2.values()):
                raise KindHeld("non-positive E2'")
            eps_d = nratio(reduced2[d], sum(reduced2[j] for j in p3), len(p3))
            self.trace["eps_d"] = eps_d
            double = 2 * root(eps_d << 20) - (ONE << 1)
        self.trace["ell_raw"] = dict(ell)
        self.trace["ell_d_raw"] = double

        mu = (sum(ell.values()) + double) >> log2(channels)
        ell = {s: value - mu for s, value in ell.items()}
        if excluded:
            double -= 2 * mu
        self.trace["mu"] = mu
        self.trace["ell"] = ell
        self.trace["ell_d"] = double

        for s in p1:
            if abs(ell[s]) > 16 * cfg["plaus_skew"]:
                reasons.append(f"plausibility gap {s}")
        if excluded and abs(double) > 32 * cfg["plaus_skew"]:
            reasons.append("plausibility double gap")

        start = (excluded[0] + 1) % channels if excluded else 0
        tau = [0] * channels
        for step in range(1, channels):
            s = (start + step) % channels
            if excluded and s == excluded[0]:
                break
            tau[s] = tau[s - 1] + ell[s]
        slots = self.included_slots()
        tau_mean = floor_div(sum(tau[s] for s in slots), len(slots))
        self.trace["tau"] = tau
        self.trace["tau_mean"] = tau_mean
        return [tau[s] - tau_mean if self.included[s] else 0 for s in range(channels)], reasons


def window_program(build, full, half, flags, included_slots, lanemap, active_gain, cfg):
    """Run the window program on one pair of snapshots.

    ``full`` and ``half`` are indexed [slot][stat] with stat 0 to 6 as ``stat_e``,
    ``flags`` holds ``STAT_FLAGS`` of each slot, ``included_slots`` is the
    included set as at settle 0, ``lanemap`` the channel of each slot,
    ``active_gain`` the active gain of each channel and ``cfg`` the configuration
    in effect, keyed by the lower-case ``cal_cfg_t`` field names. Returns a
    ``Proposal`` with ``resid[kind][channel]``, ``held[kind]``, ``fault`` and a
    ``trace`` of the intermediate values (``reasons`` names every failed check).
    A fault drops the proposal: its residuals are zero and no kind is held.
    """
    program = Program(build, full, half, flags, included_slots, lanemap, active_gain, cfg)
    try:
        resid, held = program.run()
    except ArithmeticFault as fault:
        program.trace["fault"] = str(fault)
        return Proposal(resid=[[0] * build.channels for _ in range(NUM_KINDS)],
                        held=[False] * NUM_KINDS, fault=True, reasons=program.reasons,
                        trace=program.trace)
    return Proposal(resid=resid, held=held, fault=False, reasons=program.reasons,
                    trace=program.trace)
