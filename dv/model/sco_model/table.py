from dataclasses import dataclass

import numpy as np

from .fixed import make_entry

DELTA_MIN = -128
DELTA_MAX = 127
MONOTONE_STEP = 16
THETA_MIN = -(1 << 16)
THETA_MAX = 1 << 17
CENTER_MIN = -(1 << 15)
CENTER_MAX = (1 << 15) - 1
BETA_MIN = -(1 << 31)
BETA_MAX = (1 << 31) - 1


@dataclass(frozen=True)
class TableJob:
    chan: int
    run_log2: int
    exc_min: int = 64
    ens_min: int = 8
    smooth_shift: int = 2


@dataclass
class TableTrace:
    fy: list
    fu: list
    excited: list
    theta: list
    trend: list
    detrended: list
    center: list
    weight: list
    s0: int
    s1: int
    t0: int
    xm: int
    cm: int
    sxx: int
    sxc: int
    beta: int
    raw: list
    delta: list


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def clamp(value, low, high):
    return max(low, min(high, value))


def divround(a, b):
    return (2 * a + b) // (2 * b)


def smooth(fy, shift):
    codes = len(fy)
    a = [0] * codes
    a[0] = fy[0] << 8
    for k in range(1, codes):
        a[k] = a[k - 1] + rnd((fy[k] << 8) - a[k - 1], shift)
    fu = [0] * codes
    fu[-1] = a[-1]
    for k in range(codes - 2, -1, -1):
        fu[k] = fu[k + 1] + rnd(a[k] - fu[k + 1], shift)
    return fu


def table_program(build, lane_counts, ensemble, job):
    """The table of one valid run, as the trace of every step. ``lane_counts`` holds the P lane
    RAMs and ``ensemble`` the ensemble RAM, as counts by code."""
    codes = build.codes
    width = build.code_width
    fy = [sum(int(ram[k]) for ram in lane_counts) for k in range(codes)]
    ens = [int(v) for v in ensemble]
    fu = smooth(fy, job.smooth_shift)

    # width errors, 2^-16 LSB
    excited = [0 < k < codes - 1 and fu[k] >= job.exc_min << 8 and fu[k] > 0
               and ens[k] >= job.ens_min for k in range(codes)]
    theta = [clamp((fy[k] << 24) // fu[k] - (1 << 16), THETA_MIN, THETA_MAX) if excited[k] else 0
             for k in range(codes)]

    # width trend, smoothed down from the top code with a quarter of the pole of fU
    trend = [0] * codes
    trend[-1] = theta[-1]
    for k in range(codes - 2, -1, -1):
        trend[k] = trend[k + 1] + rnd(theta[k] - trend[k + 1], job.smooth_shift + 2)
    detrended = [t - s for t, s in zip(theta, trend)]

    # centers, 2^-8 LSB
    center = [0] * codes
    edge = 0
    for k in range(codes):
        if k:
            edge += detrended[k - 1]
        center[k] = clamp(rnd(edge + (detrended[k] >> 1), 8), CENTER_MIN, CENTER_MAX)

    # weighted mean and slope
    shift = job.run_log2 - width - 4
    weight = [v >> shift for v in fy]
    x = [k - (1 << (width - 1)) for k in range(codes)]
    s0 = sum(weight)
    s1 = sum(w * xk for w, xk in zip(weight, x))
    t0 = sum(w * c for w, c in zip(weight, center))
    if s0 <= 0:
        raise ValueError("no weight: the run cannot be valid")
    xm = divround(s1, s0)
    cm = divround(t0, s0)
    xs = [xk - xm for xk in x]
    cs = [c - cm for c in center]
    sxx = sum(w * xk * xk for w, xk in zip(weight, xs))
    sxc = sum(w * xk * ck for w, xk, ck in zip(weight, xs, cs))
    beta = clamp((sxc << 16) // sxx, BETA_MIN, BETA_MAX) if sxx else 0

    # deltas, 1/16 LSB, then the monotone rule
    raw = [clamp(rnd((ck << 16) - beta * xk, 20), DELTA_MIN, DELTA_MAX) for xk, ck in zip(xs, cs)]
    delta = list(raw)
    for k in range(1, codes):
        delta[k] = max(delta[k], delta[k - 1] - MONOTONE_STEP)

    return TableTrace(fy=fy, fu=fu, excited=excited, theta=theta, trend=trend,
                      detrended=detrended, center=center, weight=weight,
                      s0=s0, s1=s1, t0=t0, xm=xm, cm=cm, sxx=sxx, sxc=sxc, beta=beta, raw=raw,
                      delta=delta)


def table_entries(build, lane_counts, ensemble, job):
    """Entries {parity, delta} by code, as the program writes them to every copy."""
    trace = table_program(build, lane_counts, ensemble, job)
    return make_entry(np.asarray(trace.delta, dtype=np.int64)), trace


def table_pairs(build, lane_counts, ensemble, job):
    entries, trace = table_entries(build, lane_counts, ensemble, job)
    return entries.reshape(build.pairs, 2), trace
