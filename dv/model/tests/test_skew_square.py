import numpy as np

from helpers import frame, idle, run
from sco_model.build import TAPS, Build
from sco_model.datapath import square_coefficient, square_term
from sco_model.generation import Generation
from sco_model.pipeline import Exclude
from sco_model.stimulus import Gen

FILL = (205, -102, 29, -4)


def generation(build, **changes):
    return Generation.reset(build).with_changes(**changes)


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def reference(y, valid, tau, excluded):
    # both passes written out sample by sample, with the fill of excluded samples
    count = len(y)

    def at(stream, m):
        return stream[m] if 0 <= m < count else 0

    def fill(stream, m, low, high):
        total = sum(weight * (at(stream, m - k) + at(stream, m + k)) for k, weight in enumerate(FILL, start=1))
        return max(low, min(high, rnd(total, 8)))

    def first_order(stream, m):
        d = sum(tap * (at(stream, m + k) - at(stream, m - k)) for k, tap in enumerate(TAPS, start=1))
        return rnd(tau[m] * rnd(d, 10), 20)

    def second_order(stream, m):
        sigma = rnd(tau[m] * tau[m], 15)
        return rnd(sigma * (at(stream, m - 1) - 2 * at(stream, m) + at(stream, m + 1)), 18)

    filled = [valid[m] and excluded[m] for m in range(count)]
    v = [y[m] if valid[m] else 0 for m in range(count)]
    w = [fill(v, m, -32768, 32767) if filled[m] else v[m] for m in range(count)]
    z1 = [w[m] - first_order(w, m) if valid[m] else 0 for m in range(count)]
    w1 = [fill(z1, m, -83129, 83128) if filled[m] else z1[m] for m in range(count)]
    x = [w[m] if filled[m] else y[m] for m in range(count)]
    return [max(-32768, min(32767, x[m] - first_order(w1, m) - second_order(w1, m))) for m in range(count)]


def compare(build, commands, codes, valid, tau, excluded):
    expected = run(build, commands)
    stream = ((np.asarray(codes).ravel() - build.mid_code) * build.output_lsb).tolist()
    sample_valid = np.repeat(valid, build.lanes).tolist()
    result = reference(stream, sample_valid, tau, excluded)
    for index in range(len(valid)):
        if valid[index]:
            assert expected.data[1 + index].tolist() == result[build.lanes * index:build.lanes * (index + 1)]


def test_square_coefficient_at_the_skew_limits():
    # 3355^2 = 11,256,025 and 32768^2 = 2^30
    assert square_coefficient([3355, -3355, -32768, 0, 1, 181, 182]).tolist() == [344, 344, 32768, 0, 0, 1, 1]


def test_square_term_rounds_half_up_at_negative_products():
    sigma = np.full(3, 32768)
    assert square_term(sigma, np.array([0, 2, 0])).tolist() == [0, 0, 0]
    assert square_term(sigma, np.array([0, 6, 0])).tolist() == [1, -1, 1]
    assert square_term(sigma, np.array([0, 6, -1])).tolist() == [1, -2, 1]


def test_pulse_at_the_largest_skew():
    # the square term at sigma = 32768 is an eighth of the second difference
    build = Build(16, 12)
    commands = [Gen(generation(build, skew=[-32768] * 16)), frame(build, 0, valid=False, token=True)]
    commands += idle(build, 3) + [frame(build, [2048] * 16 + [2048 + 64] + [2048] * 15)] + idle(build, 3)
    expected = run(build, commands)
    codes = np.full((7, 32), 2048)
    codes[3, 16] += 64
    stream = ((codes.ravel() - 2048) * 16).tolist()
    tau = [-32768] * len(stream)
    result = reference(stream, [False] * 96 + [True] * 32 + [False] * 96, tau, [False] * len(stream))
    assert expected.data[4].tolist() == result[96:128]
    assert expected.data[4, 16] != 1024


def test_random_streams_at_the_skew_corners():
    build = Build(4, 12)
    rng = np.random.default_rng(21)
    skew = [3355, -3355, -32768, 3355]
    codes = rng.integers(0, 4096, size=(12, 32))
    valid = [index != 6 for index in range(12)]
    commands = [Gen(generation(build, skew=skew)), frame(build, 0, valid=False, token=True)]
    commands += [frame(build, codes[index], valid=valid[index]) for index in range(12)]
    tau = [skew[m % 4] for m in range(codes.size)]
    compare(build, commands, codes, valid, tau, [False] * codes.size)


def test_token_into_bypass_clears_the_square_term():
    build = Build(4, 12)
    rng = np.random.default_rng(22)
    skew = [3355, -3355, 3355, -3355]
    codes = rng.integers(1024, 3072, size=(48, 32))
    commands = [Gen(generation(build, skew=skew)), frame(build, 0, valid=False, token=True)]
    commands += [frame(build, codes[index]) for index in range(40)]
    commands += [Gen(generation(build, skew=skew, bypass_skew=True))]
    commands += [frame(build, codes[40], token=True)] + [frame(build, codes[index]) for index in range(41, 48)]
    tau = [skew[m % 4] if m < 40 * 32 else 0 for m in range(codes.size)]
    compare(build, commands, codes, [True] * 48, tau, [False] * codes.size)


def test_excluded_channel_takes_the_square_term_of_its_own_skew():
    build = Build(8, 12)
    rng = np.random.default_rng(23)
    skew = [3355, -3355, -32768, 0, -3355, 3355, 1200, -2400]
    codes = rng.integers(512, 3584, size=(10, 32))
    commands = [Exclude(0b00000100), Gen(generation(build, skew=skew)), frame(build, 0, valid=False, token=True)]
    commands += [frame(build, codes[index]) for index in range(10)]
    tau = [skew[m % 8] for m in range(codes.size)]
    excluded = [m % 8 == 2 for m in range(codes.size)]
    compare(build, commands, codes, [True] * 10, tau, excluded)
