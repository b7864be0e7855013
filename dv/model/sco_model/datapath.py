import numpy as np

from .build import (DERIVATIVE_SHIFT, FRAC_BITS, PASS_BITS, SAMPLE_BITS, SECOND_SHIFT, SKEW_BITS, SKEW_SHIFT,
                    SQUARE_SHIFT, TAPS)
from .fixed import SAMPLE_MAX, SAMPLE_MIN, fits, rnd, sat16

REACH = len(TAPS)
# a frame driven in cycle c is filled with the exclusion mask of cycle c + 9, one cycle before it
# enters the skew unit
MASK_LEAD = 9
# Lagrange midpoint weights of degree seven, 2^-8
FILL_WEIGHTS = (205, -102, 29, -4)
FILL_SHIFT = 8


def fine_samples(build, codes, delta):
    return (np.asarray(codes, dtype=np.int64) - build.mid_code) * (1 << FRAC_BITS) + delta


def offset_gain(build, fine, offset, gain):
    return sat16(rnd((fine - offset) * gain, build.gain_shift))


def derivative(stream):
    padded = np.concatenate([np.zeros(REACH, np.int64), stream, np.zeros(REACH, np.int64)])
    count = len(stream)
    result = np.zeros(count, dtype=np.int64)
    for k, tap in enumerate(TAPS, start=1):
        after = padded[REACH + k:REACH + k + count]
        before = padded[REACH - k:REACH - k + count]
        result += tap * (after - before)
    return result


def skew_term(tau, stream):
    return rnd(tau * rnd(derivative(stream), DERIVATIVE_SHIFT), SKEW_SHIFT)


def second_difference(stream):
    padded = np.concatenate([[0], stream, [0]]).astype(np.int64)
    return padded[:-2] - 2 * padded[1:-1] + padded[2:]


def square_coefficient(tau):
    return rnd(np.asarray(tau, dtype=np.int64) ** 2, SQUARE_SHIFT)


def square_term(sigma, stream):
    return rnd(sigma * second_difference(stream), SECOND_SHIFT)


def pass_range():
    # bounds of the first pass result, as the skew unit's package derives them
    magnitude = sum(abs(tap) for tap in TAPS) * ((1 << SAMPLE_BITS) - 1)
    deriv_lo = (-magnitude + (1 << (DERIVATIVE_SHIFT - 1))) >> DERIVATIVE_SHIFT
    deriv_hi = (magnitude + (1 << (DERIVATIVE_SHIFT - 1))) >> DERIVATIVE_SHIFT
    skew_lo, skew_hi = -(1 << (SKEW_BITS - 1)), (1 << (SKEW_BITS - 1)) - 1
    corners = [a * b for a in (skew_lo, skew_hi) for b in (deriv_lo, deriv_hi)]
    half = 1 << (SKEW_SHIFT - 1)
    corr_lo, corr_hi = (min(corners) + half) >> SKEW_SHIFT, (max(corners) + half) >> SKEW_SHIFT
    return SAMPLE_MIN - corr_hi, SAMPLE_MAX - corr_lo


def fill_excluded(v, filled, low=SAMPLE_MIN, high=SAMPLE_MAX):
    # an excluded sample takes an interpolation of its eight nearest neighbors
    reach = len(FILL_WEIGHTS)
    padded = np.concatenate([np.zeros(reach, np.int64), v, np.zeros(reach, np.int64)])
    count = len(v)
    total = np.zeros(count, dtype=np.int64)
    for k, weight in enumerate(FILL_WEIGHTS, start=1):
        total += weight * (padded[reach + k:reach + k + count] + padded[reach - k:reach - k + count])
    return np.where(filled, np.clip(rnd(total, FILL_SHIFT), low, high), v)


def skew_correct(y, valid, tau, excluded=None):
    # nothing before or after the run of frames is valid
    lanes = y.shape[1]
    sample_valid = np.repeat(np.asarray(valid, dtype=bool), lanes)
    y = y.ravel()
    tau = tau.ravel()

    v = np.where(sample_valid, y, 0)
    base = y
    if excluded is not None:
        filled = sample_valid & np.asarray(excluded, dtype=bool).ravel()
        v = fill_excluded(v, filled)
        base = np.where(filled, v, y)
    first = np.where(sample_valid, v - skew_term(tau, v), 0)
    if not fits(first, PASS_BITS):
        raise ArithmeticError("first skew pass left its 18-bit range")

    if excluded is not None:
        first = fill_excluded(first, filled, *PASS_RANGE)
    second = sat16(base - skew_term(tau, first) - square_term(square_coefficient(tau), first))
    return second.reshape(-1, lanes)


PASS_RANGE = pass_range()


def tuser_word(overrange, parity_error):
    lanes = len(overrange)
    word = 0
    for lane in np.flatnonzero(overrange).tolist():
        word |= 1 << lane
    for lane in np.flatnonzero(parity_error).tolist():
        word |= 1 << (lanes + lane)
    return word


def tuser_words(overrange, parity_error):
    """tuser_word of every row, as Python integers."""
    overrange = np.asarray(overrange) != 0
    parity_error = np.asarray(parity_error) != 0
    bits = np.concatenate([overrange, parity_error], axis=1)
    if bits.shape[1] > 64:
        return [tuser_word(row, parity) for row, parity in zip(overrange, parity_error)]
    weights = np.left_shift(np.uint64(1), np.arange(bits.shape[1], dtype=np.uint64))
    words = np.bitwise_or.reduce(np.where(bits, weights, np.uint64(0)), axis=1)
    return words.tolist()


RUN_MAX = (1 << 16) - 1
COUNT_MAX = (1 << 32) - 1


def stuck_lanes(run_length, threshold):
    threshold = np.asarray(threshold, dtype=np.int64)
    if threshold.ndim:
        threshold = threshold[:, None]
    return (threshold != 0) & (np.asarray(run_length) >= threshold)


class IngressCounters:
    RUN_MAX = RUN_MAX
    COUNT_MAX = COUNT_MAX

    def __init__(self, build, stuck_threshold=0):
        self.build = build
        self.stuck_threshold = stuck_threshold
        self.reset()

    def reset(self):
        lanes = self.build.lanes
        self.run_length = np.zeros(lanes, dtype=np.int64)
        self.previous = np.zeros(lanes, dtype=np.int64)
        self.seen_valid = False
        self.overrange_count = np.zeros(lanes, dtype=np.int64)

    def update(self, valid, codes, overrange_bits):
        if not valid:
            return
        codes = np.asarray(codes, dtype=np.int64)
        if self.seen_valid:
            repeat = codes == self.previous
            self.run_length = np.where(repeat, np.minimum(self.run_length + 1, self.RUN_MAX), 0)
        else:
            self.run_length[:] = 0
            self.seen_valid = True
        self.previous = codes
        self.overrange_count = np.minimum(self.overrange_count + overrange_bits, self.COUNT_MAX)

    def update_valid(self, codes, overrange_bits):
        """The same as update for every row in turn, where every row is a valid frame."""
        codes = np.asarray(codes, dtype=np.int64)
        count = len(codes)
        if not count:
            return
        repeat = codes == np.vstack([self.previous[None, :], codes[:-1]])
        if not self.seen_valid:
            repeat[0] = False
            self.seen_valid = True
        index = np.arange(count)[:, None]
        last_break = np.where(repeat, -1, index).max(axis=0)
        self.run_length = np.where(last_break >= 0, np.minimum(count - 1 - last_break, self.RUN_MAX),
                                   np.minimum(self.run_length + count, self.RUN_MAX))
        self.previous = codes[-1]
        total = np.asarray(overrange_bits, dtype=np.int64).sum(axis=0)
        self.overrange_count = np.minimum(self.overrange_count + total, self.COUNT_MAX)

    def clear_overrange(self):
        self.overrange_count[:] = 0

    @property
    def stuck(self):
        return stuck_lanes(self.run_length, self.stuck_threshold)
