import numpy as np

from .build import DERIVATIVE_SHIFT, FRAC_BITS, PASS_BITS, SKEW_SHIFT, TAPS
from .fixed import fits, rnd, sat16

REACH = len(TAPS)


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


def skew_correct(y, valid, tau):
    # nothing before or after the run of frames is valid
    lanes = y.shape[1]
    sample_valid = np.repeat(np.asarray(valid, dtype=bool), lanes)
    y = y.ravel()
    tau = tau.ravel()

    v = np.where(sample_valid, y, 0)
    first = np.where(sample_valid, v - skew_term(tau, v), 0)
    if not fits(first, PASS_BITS):
        raise ArithmeticError("first skew pass left its 18-bit range")

    second = sat16(y - skew_term(tau, first))
    return second.reshape(-1, lanes)


def tuser_word(overrange, parity_error):
    lanes = len(overrange)
    word = 0
    for lane in range(lanes):
        word |= int(bool(overrange[lane])) << lane
        word |= int(bool(parity_error[lane])) << (lanes + lane)
    return word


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

    def clear_overrange(self):
        self.overrange_count[:] = 0

    @property
    def stuck(self):
        return stuck_lanes(self.run_length, self.stuck_threshold)
