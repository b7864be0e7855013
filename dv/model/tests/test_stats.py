import numpy as np
import pytest

from sco_model.build import Build
from sco_model.stats import KNOTS, STAT_MAX, product_shift, window_snapshot


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def reference(build, frames, valid, overrange, window_log2, included, previous, var_k=8):
    # plain per-sample loop, written from the statistics rules
    channels = build.channels
    lanes = build.lanes
    per = build.lanes_per_channel
    count = 1 << window_log2
    block_frames = count // 128
    sh = product_shift(build, window_log2)

    stream = [previous[0] if previous[2] else 0, previous[1] if previous[2] else 0]
    bits = []
    for f in range(count):
        for lane in range(lanes):
            stream.append(int(frames[f][lane]) if valid[f] else 0)
            bits.append(int(overrange[f][lane]) if valid[f] else 0)

    def value(stat, m):
        y, y1, y2 = stream[m + 2], stream[m + 1], stream[m]
        if stat == 0:
            return y
        if stat == 1:
            return rnd(y * y, sh)
        if stat == 2:
            return rnd((y - y1) ** 2, sh)
        if stat == 3:
            return rnd(y * y1, sh)
        if stat == 4:
            return rnd(y * y2, sh)
        if stat == 5:
            return rnd((y - 2 * y1 + y2) ** 2, sh)
        return bits[m]

    full = [[0] * 7 for _ in range(channels)]
    half = [[0] * 7 for _ in range(channels)]
    saturated = [False] * channels
    block0 = [[[0] * 7 for _ in range(channels)] for _ in range(128)]
    for s in range(channels):
        for stat in range(7):
            total = 0
            for b in range(128):
                j = b % 64
                sum0 = 0
                sum1 = 0
                for f in range(block_frames):
                    frame = b * block_frames + f
                    x = sum(value(stat, frame * lanes + s + r * channels) for r in range(per))
                    sum0 += x
                    sum1 += f * x
                block0[b][s][stat] = sum0
                if stat == 6:
                    term = sum0
                else:
                    term = KNOTS[j] * sum0 + rnd((KNOTS[j + 1] - KNOTS[j]) * (2 * sum1 + sum0),
                                                 window_log2 - 6)
                total += term
                if abs(total) > STAT_MAX:
                    saturated[s] = True
                    total = STAT_MAX if total > 0 else -STAT_MAX
                if b == 63:
                    half[s][stat] = total
            full[s][stat] = total

    members = [s for s in range(channels) if included[s]]
    m_i = len(members)
    t1 = [sum(block0[b][s][0] for s in members) for b in range(128)]
    t2 = [sum(block0[b][s][1] for s in members) for b in range(128)]
    beta = t2[0].bit_length()
    e_p = max(0, beta - 14)
    e_m = max(0, (beta + sh) // 2 - 7)
    u = sum(t2)
    u_bar = rnd(u, 7 + e_p)
    flags = [4 if saturated[s] else 0 for s in range(channels)]
    for s in members:
        q1 = r1 = q2 = r2 = 0
        for b in range(128):
            p1 = min(max(rnd(m_i * block0[b][s][0] - t1[b], e_m), -32768), 32767)
            p2 = min(max(rnd(m_i * block0[b][s][1] - t2[b], e_p), -32768), 32767)
            q1 += p1
            r1 += p1 * p1
            q2 += p2
            r2 += p2 * p2
        v1 = r1 - rnd(q1 * q1, 7)
        v2 = r2 - rnd(q2 * q2, 7)
        if v1 * 2 ** (2 * e_m) > var_k * (m_i - 1) * u * 2 ** sh:
            flags[s] |= 1
        if v2 * m_i * per * 2 ** window_log2 > var_k * (m_i - 1) * u_bar ** 2 * 2 ** 15:
            flags[s] |= 2
    return full, half, flags


def random_window(build, rng, window_log2, scale, invalid=0.0, overrange=0.0):
    count = 1 << window_log2
    frames = rng.integers(-scale, scale, size=(count, build.lanes))
    valid = rng.random(count) >= invalid
    ovr = (rng.random((count, build.lanes)) < overrange).astype(np.int64)
    return frames, valid, ovr


@pytest.mark.parametrize("channels, seed", [(16, 1), (4, 2), (8, 3)])
def test_window_matches_plain_loop(channels, seed):
    build = Build(channels, 12)
    rng = np.random.default_rng(seed)
    frames, valid, ovr = random_window(build, rng, 10, 30000, invalid=0.05, overrange=0.01)
    # a slow ramp on one slot sets its mean flag
    frames[:, 3::channels] += (np.arange(1 << 10)[:, None] * 2)
    included = [s != channels - 1 for s in range(channels)]
    previous = (1234, -4321, True)
    snap = window_snapshot(build, frames, valid, ovr, 10, included, previous)
    full, half, flags = reference(build, frames, valid, ovr, 10, included, previous)
    assert snap.full == full
    assert snap.half == half
    assert snap.flags == flags


def test_saturation_sets_flag():
    build = Build(4, 12)
    count = 1 << 10
    # alternating full-scale lanes put every difference far out of band
    frames = np.tile(np.array([32767, -32768] * 16), (count, 1))
    snap = window_snapshot(build, frames, np.ones(count, bool), np.zeros((count, 32), int), 10,
                           [True] * 4)
    full, half, flags = reference(build, frames, np.ones(count, bool), np.zeros((count, 32), int),
                                  10, [True] * 4, (0, 0, False))
    assert snap.full == full and snap.flags == flags
    assert all(flag & 4 for flag in snap.flags)
    assert snap.full[0][2] == STAT_MAX


def test_sums_are_window_means():
    build = Build(16, 12)
    window_log2 = 12
    count = 1 << window_log2
    frames = np.full((count, 32), 128)
    snap = window_snapshot(build, frames, np.ones(count, bool), np.zeros(count, int), window_log2,
                           [True] * 16, (128, 128, True))
    weight = build.lanes_per_channel << (window_log2 + 10)
    for slot in range(16):
        assert snap.full[slot][0] == 128 * weight
        assert snap.half[slot][0] == 64 * weight
        assert snap.full[slot][1] == 128 * 128 * 65536
        assert snap.full[slot][2] == 0
        assert snap.flags[slot] == 0


def test_knots_follow_cosine():
    import math
    assert KNOTS == tuple(math.floor(1024 * (1 - math.cos(2 * math.pi * j / 64)) + 0.5)
                          for j in range(65))
