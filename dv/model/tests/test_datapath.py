import pathlib
import re

import numpy as np
import pytest

from helpers import frame, idle, run
from sco_model.build import TAPS, Build
from sco_model.datapath import derivative
from sco_model.generation import GAIN_ONE, Generation, StimulusError
from sco_model.pipeline import Pipeline
from sco_model.stimulus import Gen, Ready, Reset

REPOSITORY = pathlib.Path(__file__).resolve().parents[3]


def generation(build, **changes):
    return Generation.reset(build).with_changes(**changes)


@pytest.mark.parametrize("width, top", [(10, 32704), (12, 32752), (14, 32764)])
def test_identity_output(width, top):
    build = Build(16, width)
    mid = 1 << (width - 1)
    codes = [0, (1 << width) - 1, mid, mid + 1, mid - 1]
    expected = run(build, [frame(build, codes)], level="top")
    step = 1 << (16 - width)
    assert list(expected.data[0, :5]) == [-32768, top, 0, step, -step]
    assert expected.valid[0] and not expected.valid[1:].any()


def test_rounding_ties():
    build = Build(16, 12)
    half = GAIN_ONE // 2
    commands = [Gen(generation(build, offset=[15] * 8 + [17] * 8, gain=[half] * 16)), frame(build, 0, valid=False, token=True)]
    commands += idle(build, 2) + [frame(build, [2049, 2047] * 4 + [2049] * 8)]
    expected = run(build, commands)
    assert list(expected.data[3, :2]) == [1, -15]
    assert expected.data[3, 8] == 0


def test_saturation():
    build = Build(16, 12)
    commands = [Gen(generation(build, gain=[GAIN_ONE * 3 // 2] * 16)), frame(build, 0, valid=False, token=True)]
    commands += idle(build, 2) + [frame(build, [4095, 0, 3414, 3413])]
    expected = run(build, commands)
    assert list(expected.data[3, :4]) == [32767, -32768, 32767, 32760]


def test_largest_gain():
    build = Build(16, 12)
    commands = [Gen(generation(build, gain=[(1 << 18) - 1] * 16)), frame(build, 0, valid=False, token=True)]
    commands += idle(build, 2) + [frame(build, [2049])]
    assert run(build, commands).data[3, 0] == 32


def test_tap_sum():
    assert sum(TAPS) == 11027
    assert 2 * sum(k * tap for k, tap in enumerate(TAPS, start=1)) == 16388
    ramp = 3 * np.arange(64, dtype=np.int64)
    assert (derivative(ramp)[7:-7] == 3 * 16388).all()


def test_taps_match_package_and_spec():
    package = (REPOSITORY / "rtl" / "sco_taps_pkg.sv").read_text()
    body = package[package.index("'{"):package.index("};")]
    assert tuple(int(value) for value in re.findall(r"-?\d+", body)) == TAPS
    spec = (REPOSITORY / "doc" / "datapath.rst").read_text().replace("\u2212", "-")
    row = spec[spec.index("* - h[k]"):].split("\n\n")[0]
    assert tuple(int(value) for value in re.findall(r"-?\d+", row.split("h[k]")[1])) == TAPS


def test_gap_neighbors_are_zero():
    build = Build(16, 12)
    commands = [Gen(generation(build, skew=[3355] * 16)), frame(build, 0, valid=False, token=True)]
    commands += idle(build, 3) + [frame(build, [2048 + 64])] + idle(build, 3)
    expected = run(build, commands)
    assert expected.data[4, 0] == 989
    assert list(expected.data[4]) == [989, 1036, 1019, 1026] + [1024] * 23 + [1025, 1021, 1031, 1010, 1060]


def test_bypass_skew_is_identity():
    build = Build(16, 12)
    gen = generation(build, skew=[3355] * 16, bypass_skew=True)
    commands = [Gen(gen), frame(build, 0, valid=False, token=True)] + idle(build, 3)
    commands += [frame(build, [2048 + 64])]
    assert (run(build, commands).data[4] == 1024).all()


def scalar_reference(y, valid, tau):
    # direct loops over the skew formulas
    count = len(y)
    pad = [0] * 7

    def rnd(value, shift):
        return (value + (1 << (shift - 1))) >> shift

    def term(stream, m, t):
        d = sum(tap * (stream[m + 7 + k] - stream[m + 7 - k]) for k, tap in enumerate(TAPS, start=1))
        return rnd(t * rnd(d, 10), 20)

    def square(stream, m, t):
        e = stream[m + 6] - 2 * stream[m + 7] + stream[m + 8]
        return rnd(rnd(t * t, 15) * e, 18)

    v = pad + [y[m] if valid[m] else 0 for m in range(count)] + pad
    first = pad + [(v[m + 7] - term(v, m, tau[m])) if valid[m] else 0 for m in range(count)] + pad
    return [max(-32768, min(32767, y[m] - term(first, m, tau[m]) - square(first, m, tau[m])))
            for m in range(count)]


def test_token_boundary_uses_own_generation():
    build = Build(4, 12)
    rng = np.random.default_rng(5)
    skew_a = [3000, -2000, 1500, -2500]
    skew_b = [-3000, 2500, 500, 1000]
    commands = [Gen(generation(build, skew=skew_a)), frame(build, 0, valid=False, token=True)]
    codes = rng.integers(1024, 3072, size=(80, 32))
    commands += [frame(build, codes[index]) for index in range(40)]
    commands += [Gen(generation(build, skew=skew_b))]
    commands += [frame(build, codes[40], token=True)] + [frame(build, codes[index]) for index in range(41, 80)]
    expected = run(build, commands)

    stream = ((codes.ravel() - 2048) * 16).tolist()
    tau = [skew_a[m % 4] if m < 40 * 32 else skew_b[m % 4] for m in range(len(stream))]
    reference = scalar_reference(stream, [True] * len(stream), tau)
    assert expected.data[1:81].ravel().tolist() == reference


def test_gap_inside_stream_matches_reference():
    build = Build(8, 10)
    rng = np.random.default_rng(9)
    skew = rng.integers(-8000, 8000, 8).tolist()
    codes = rng.integers(0, 1024, size=(30, 32))
    valid = [index not in (10, 20, 21) for index in range(30)]
    commands = [Gen(generation(build, skew=skew)), frame(build, 0, valid=False, token=True)]
    commands += [frame(build, codes[index], valid=valid[index]) for index in range(30)]
    expected = run(build, commands)

    stream = ((codes.ravel() - 512) * 64).tolist()
    sample_valid = np.repeat(valid, 32).tolist()
    reference = scalar_reference(stream, sample_valid, [skew[m % 8] for m in range(len(stream))])
    for index in range(30):
        if valid[index]:
            assert expected.data[1 + index].tolist() == reference[32 * index:32 * index + 32]
        else:
            assert not expected.valid[1 + index] and not expected.data[1 + index].any()


def test_lane_map_picks_channel_coefficients():
    build = Build(4, 12)
    gen = generation(build, lanemap=[2, 0, 3, 1], offset=[0, 16, 32, 48])
    commands = [Gen(gen), frame(build, 0, valid=False, token=True), frame(build, [2048])]
    data = run(build, commands).data[1]
    assert list(data[:8]) == [-32, 0, -48, -16] * 2


def test_egress_flags_and_invalid_frames():
    build = Build(16, 12)
    commands = [frame(build, [100], overrange=0x80000001), frame(build, [200], valid=False, overrange=0xFFFFFFFF)]
    expected = run(build, commands, level="top")
    assert expected.tuser[0] == 0x80000001
    assert expected.tuser[1] == 0 and not expected.data[1].any()


def test_overrun_follows_ready_at_output():
    build = Build(16, 12)
    commands = [frame(build, [2048]) for _ in range(5)] + idle(build, 25)
    commands += [Ready(False)] + idle(build, 1) + [Ready(True)]
    expected = run(build, commands, level="top")
    assert list(np.flatnonzero(expected.overrun)) == [1]


def test_reset_drops_frames_in_flight():
    build = Build(16, 12)
    rng = np.random.default_rng(3)
    gen = generation(build, skew=[2000] * 16)
    before = [frame(build, rng.integers(0, 4096, 32)) for _ in range(40)]
    after = [frame(build, rng.integers(0, 4096, 32)) for _ in range(5)]
    commands = [Gen(gen), frame(build, 0, valid=False, token=True)] + before + [Reset(3)] + after
    expected = run(build, commands)
    valid = expected.valid
    assert valid[1:12].all() and not valid[12:41].any() and valid[41:46].all()

    # the reset generation applies after the reset, and the frames before it are not neighbors
    identity = run(build, after, level="top")
    assert (expected.data[41:46] == identity.data[:5]).all()


def test_pending_change_while_token_in_flight_is_refused():
    build = Build(16, 12)
    commands = [Gen(generation(build, skew=[1] * 16)), frame(build, 0, token=True)] + idle(build, 10)
    commands += [Gen(generation(build, skew=[2] * 16))]
    with pytest.raises(StimulusError):
        run(build, commands)


def test_sample_frames_match_the_output_stream():
    build = Build(8, 12)
    rng = np.random.default_rng(11)
    pipeline = Pipeline(build)
    commands = [Gen(generation(build, skew=rng.integers(-5000, 5000, 8).tolist())),
                frame(build, 0, valid=False, token=True)]
    commands += [frame(build, rng.integers(0, 4096, 32), valid=bool(index % 7)) for index in range(30)]
    for command in commands:
        pipeline.step(command)
    window = pipeline.sample_frames(5, 20)
    expected = pipeline.run(idle(build, 40))
    shown = expected.valid[5:20]
    assert (window[shown] == expected.data[5:20][shown]).all()
