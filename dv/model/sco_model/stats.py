from dataclasses import dataclass, field

import numpy as np

STAT_SUM = 0
STAT_SQUARE = 1
STAT_DIFF = 2
STAT_LAG1 = 3
STAT_LAG2 = 4
STAT_DIFF2 = 5
STAT_OVERRANGE = 6
STAT_FLAGS = 7
NUM_SUMS = 7
TAPERED_SUMS = 6

FLAG_VAR_MEAN = 1
FLAG_VAR_POWER = 2
FLAG_SATURATED = 4

STAT_W = 48
STAT_MAX = (1 << (STAT_W - 1)) - 1
BLOCKS = 128
HALF_BLOCKS = 64
VAR_K_RESET = 8

KNOTS = (
    0, 5, 20, 44, 78, 121, 173, 232, 300, 374, 455, 541, 632, 727,
    824, 924, 1024, 1124, 1224, 1321, 1416, 1507, 1593, 1674, 1748, 1816, 1875, 1927,
    1970, 2004, 2028, 2043, 2048, 2043, 2028, 2004, 1970, 1927, 1875, 1816, 1748, 1674,
    1593, 1507, 1416, 1321, 1224, 1124, 1024, 924, 824, 727, 632, 541, 455, 374,
    300, 232, 173, 121, 78, 44, 20, 5, 0,
)
assert sum(KNOTS[1:64]) == 65536


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def bitlen(value):
    return int(value).bit_length()


def product_shift(build, window_log2):
    return (build.lanes_per_channel.bit_length() - 1) + window_log2 - 6


@dataclass
class Snapshot:
    full: list
    half: list
    flags: list
    saturated: list = field(default_factory=list)
    blocks: object = None

    def read(self, half, slot, stat):
        if stat == STAT_FLAGS:
            return 0 if half else self.flags[slot]
        return (self.half if half else self.full)[slot][stat]

    @classmethod
    def zero(cls, channels):
        return cls(full=[[0] * NUM_SUMS for _ in range(channels)],
                   half=[[0] * NUM_SUMS for _ in range(channels)],
                   flags=[0] * channels,
                   saturated=[[False] * NUM_SUMS for _ in range(channels)])


def overrange_bits(overrange, frames_count, lanes):
    overrange = np.asarray(overrange)
    if overrange.ndim == 2:
        return overrange.astype(np.int64) & 1
    words = overrange.astype(np.int64).reshape(frames_count, 1)
    return (words >> np.arange(lanes, dtype=np.int64)) & 1


def lane_values(build, samples, tail, sh):
    # samples [F, L] with invalid frames zeroed, tail holds lanes 30 and 31 of the frame before
    frames_count = samples.shape[0]
    stream = np.concatenate([np.asarray(tail, dtype=np.int64), samples.reshape(-1)])
    y = stream[2:]
    y1 = stream[1:-1]
    y2 = stream[:-2]
    diff = y - y1
    diff2 = y - 2 * y1 + y2
    values = np.empty((y.size, TAPERED_SUMS), dtype=np.int64)
    values[:, STAT_SUM] = y
    values[:, STAT_SQUARE] = rnd(y * y, sh)
    values[:, STAT_DIFF] = rnd(diff * diff, sh)
    values[:, STAT_LAG1] = rnd(y * y1, sh)
    values[:, STAT_LAG2] = rnd(y * y2, sh)
    values[:, STAT_DIFF2] = rnd(diff2 * diff2, sh)
    return values.reshape(frames_count, build.lanes, TAPERED_SUMS)


def block_sums(build, frames, valid, overrange, window_log2, previous):
    # untapered B0 and B1 of every block, slot and sum: [128, M, 7]
    channels = build.channels
    lanes = build.lanes
    frames_count = 1 << window_log2
    block_frames = frames_count // BLOCKS
    sh = product_shift(build, window_log2)

    frames = np.asarray(frames, dtype=np.int64).reshape(frames_count, lanes)
    valid = np.asarray(valid, dtype=bool).reshape(frames_count)
    samples = np.where(valid[:, None], frames, 0)
    ovr = overrange_bits(overrange, frames_count, lanes) * valid[:, None]

    lane30, lane31, previous_valid = previous if previous is not None else (0, 0, False)
    tail = [lane30, lane31] if previous_valid else [0, 0]

    b0 = np.zeros((BLOCKS, channels, NUM_SUMS), dtype=np.int64)
    b1 = np.zeros((BLOCKS, channels, NUM_SUMS), dtype=np.int64)
    weights = np.arange(block_frames, dtype=np.int64)[None, :, None, None]

    # about 64k samples per group, bounded memory at W = 18
    group = min(BLOCKS, max(1, (1 << 11) // block_frames))
    for first in range(0, BLOCKS, group):
        last = first + group
        rows = slice(first * block_frames, last * block_frames)
        values = lane_values(build, samples[rows], tail, sh)
        tail = list(samples[rows][-1, lanes - 2:])
        slot_values = np.empty((values.shape[0], channels, NUM_SUMS), dtype=np.int64)
        slot_values[:, :, :TAPERED_SUMS] = values.reshape(-1, build.lanes_per_channel, channels,
                                                          TAPERED_SUMS).sum(axis=1)
        slot_values[:, :, STAT_OVERRANGE] = ovr[rows].reshape(
            -1, build.lanes_per_channel, channels).sum(axis=1)
        blocked = slot_values.reshape(group, block_frames, channels, NUM_SUMS)
        b0[first:last] = blocked.sum(axis=1)
        b1[first:last] = (blocked * weights).sum(axis=1)
    return b0, b1


def tapered_blocks(b0, b1, window_log2):
    terms = np.empty_like(b0)
    for block in range(BLOCKS):
        j = block % HALF_BLOCKS
        slope = KNOTS[j + 1] - KNOTS[j]
        terms[block, :, :TAPERED_SUMS] = (KNOTS[j] * b0[block, :, :TAPERED_SUMS]
                                          + rnd(slope * (2 * b1[block, :, :TAPERED_SUMS]
                                                         + b0[block, :, :TAPERED_SUMS]),
                                                window_log2 - 6))
        terms[block, :, STAT_OVERRANGE] = b0[block, :, STAT_OVERRANGE]
    return terms


def accumulate(terms):
    total = np.zeros(terms.shape[1:], dtype=np.int64)
    saturated = np.zeros(terms.shape[1:], dtype=bool)
    half = None
    for block in range(BLOCKS):
        exact = total + terms[block]
        saturated |= (exact > STAT_MAX) | (exact < -STAT_MAX)
        total = np.clip(exact, -STAT_MAX, STAT_MAX)
        if block == HALF_BLOCKS - 1:
            half = total.copy()
    return total, half, saturated


def variation_flags(build, b0, window_log2, included, var_k):
    channels = build.channels
    members = [s for s in range(channels) if included[s]]
    flags = [0] * channels
    count = len(members)
    if count == 0:
        return flags
    sh = product_shift(build, window_log2)
    means = [[int(b0[b, s, STAT_SUM]) for s in members] for b in range(BLOCKS)]
    powers = [[int(b0[b, s, STAT_SQUARE]) for s in members] for b in range(BLOCKS)]
    total_means = [sum(row) for row in means]
    total_powers = [sum(row) for row in powers]

    beta = bitlen(total_powers[0])
    shift_power = max(0, beta - 14)
    shift_mean = max(0, (beta + sh) // 2 - 7)

    q1 = [0] * count
    r1 = [0] * count
    q2 = [0] * count
    r2 = [0] * count
    for b in range(BLOCKS):
        for i in range(count):
            p1 = min(max(rnd(count * means[b][i] - total_means[b], shift_mean), -32768), 32767)
            p2 = min(max(rnd(count * powers[b][i] - total_powers[b], shift_power), -32768), 32767)
            q1[i] += p1
            r1[i] += p1 * p1
            q2[i] += p2
            r2[i] += p2 * p2

    power_total = sum(total_powers)
    power_mean = rnd(power_total, 7 + shift_power)
    for i, s in enumerate(members):
        v1 = r1[i] - rnd(q1[i] * q1[i], 7)
        v2 = r2[i] - rnd(q2[i] * q2[i], 7)
        if v1 * (1 << (2 * shift_mean)) > var_k * (count - 1) * power_total * (1 << sh):
            flags[s] |= FLAG_VAR_MEAN
        if (v2 * count * build.lanes_per_channel * (1 << window_log2)
                > var_k * (count - 1) * power_mean * power_mean * (1 << 15)):
            flags[s] |= FLAG_VAR_POWER
    return flags


def window_snapshot(build, frames, valid, overrange, window_log2, included_slots, previous=None,
                    var_k=VAR_K_RESET):
    b0, b1 = block_sums(build, frames, valid, overrange, window_log2, previous)
    full, half, saturated = accumulate(tapered_blocks(b0, b1, window_log2))
    flags = variation_flags(build, b0, window_log2, included_slots, var_k)
    for s in range(build.channels):
        if saturated[s].any():
            flags[s] |= FLAG_SATURATED
    return Snapshot(full=[[int(v) for v in row] for row in full],
                    half=[[int(v) for v in row] for row in half],
                    flags=flags,
                    saturated=saturated.tolist(),
                    blocks=b0)
