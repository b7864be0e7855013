"""Aliasing of an interferer above fs/6 with one channel excluded.

Frequencies are in units of fs, and slot c of an M-way build samples at times nM + c. A tone
a cos(2 pi v t + phi) gives slot c the sequence Re(A e^(i 2 pi v c) e^(i 2 pi v M n)) with
A = a e^(i phi). A second tone v' gives the same slot sequence only when v' = +-v + j/M. For a
general v the sequences e^(+i 2 pi v M n) and e^(-i 2 pi v M n) are independent, so the complex
weight of every included slot must agree, and A' e^(i 2 pi j c / M) = A e^(i 2 pi v c) asks for
e^(i 2 pi j / M) = 1 across two neighboring included slots. Every build with one channel
excluded has such a pair, so only j = 0 mod M is left, which is the tone itself.

The two sequences coincide only where 2vM is an integer, on v = k/(2M). Each slot sequence is
then a real weight times (+-1)^n, and the weights of a tone span a space of dimension 1 or 2 over
the included slots. The weights of all the multiples k/(2M), 0 <= k <= M, span R^M. Restricting
them to the M - 1 included slots leaves one linear relation, which is the excluded unit vector
split over every multiple of its parity, since a unit vector has energy at every frequency. A
set of tones can therefore give the same samples as one in-band tone only when it holds every
other multiple of the same parity. In the 4-way build the odd multiples are fs/8 and 3fs/8
alone, so one interferer at 3fs/8 mimics a tone at fs/8 at one phase. In the 8-way and 16-way
builds there are four and eight odd multiples and five and nine even ones, including DC, so no
single interferer does, and no set of interferers without an in-band part either.

The window sums are second order. The square of a tone on k/(2M) gives slot c the power
(a^2 / 2) (1 + cos(2 pi k c / M + 2 phi)), and the tone on (M - k)/(2M) = 1/2 - k/(2M) gives
the same family of patterns in every build, with or without an excluded channel. The power sums
therefore never separate an in-band tone on k/(2M) from its mirror about fs/4. What separates
them is the difference energy, which the out-of-band test reads over the filled stream, and the
runs of the model below check that this is enough in the 8-way and 16-way builds.
"""
import itertools
import pathlib

import numpy as np
import pytest

from sco_model.build import Build
from sco_model.cases import build_case, load_case

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
BAND_EDGE = 1 / 6
FRAMES = 8


def weights(ways, included, frequency):
    """Sample sequences of the two quadratures of a tone over the included slots."""
    times = (np.arange(FRAMES)[:, None] * ways + np.asarray(included)[None, :]).ravel()
    basis = np.stack([np.cos(2 * np.pi * frequency * times), np.sin(2 * np.pi * frequency * times)])
    rank = np.linalg.matrix_rank(basis, tol=1e-9)
    return basis[:rank] if rank < 2 else basis


def shared_dimension(ways, included, first, second):
    """Dimension of the sample sequences that two tones can both produce."""
    one = weights(ways, included, first)
    two = weights(ways, included, second)
    joint = np.linalg.matrix_rank(np.vstack([one, two]), tol=1e-9)
    return len(one) + len(two) - joint


def aliases(ways, excluded):
    """Pairs (in-band, interferer) of tones on a grid of 1/(64M) whose samples coincide on
    the included slots, with every candidate v' = +-v + j/M above fs/6."""
    included = [chan for chan in range(ways) if chan != excluded]
    found = set()
    for step in range(1, 64 * ways // 6 + 1):
        inband = step / (64 * ways)
        if inband >= BAND_EDGE:
            break
        candidates = {round(sign * inband + shift / ways, 12)
                      for sign, shift in itertools.product((1, -1), range(-ways, ways + 1))}
        for other in sorted(candidates):
            if BAND_EDGE < other <= 0.5 and shared_dimension(ways, included, inband, other):
                found.add((inband, other))
    return sorted(found)


@pytest.mark.parametrize("excluded", range(4))
def test_four_way_alias(excluded):
    assert aliases(4, excluded) == [(1 / 8, 3 / 8)]


@pytest.mark.parametrize("ways", [8, 16])
def test_no_single_interferer_alias(ways):
    for excluded in range(ways):
        assert aliases(ways, excluded) == []


@pytest.mark.parametrize("ways", [8, 16])
def test_alias_needs_every_other_multiple(ways):
    # the relation left by the excluded slot holds every multiple of its parity
    excluded = 1
    included = [chan for chan in range(ways) if chan != excluded]
    for parity in (0, 1):
        multiples = [k / (2 * ways) for k in range(parity, ways + 1, 2)]
        rows = np.vstack([weights(ways, included, frequency) for frequency in multiples])
        total = sum(len(weights(ways, included, frequency)) for frequency in multiples)
        assert total - np.linalg.matrix_rank(rows, tol=1e-9) == 1
        for left_out in range(len(multiples)):
            rest = [frequency for index, frequency in enumerate(multiples) if index != left_out]
            rows = np.vstack([weights(ways, included, frequency) for frequency in rest])
            assert np.linalg.matrix_rank(rows, tol=1e-9) == len(rows)


@pytest.mark.parametrize("ways", [4, 8, 16])
def test_power_pattern_of_the_mirror(ways):
    # slot powers of the tone on k/(2M) at phase phi and of its mirror at phase -phi
    slots = np.arange(ways)
    times = (np.arange(FRAMES)[:, None] * ways + slots[None, :])
    for k in range(1, ways):
        phase = 0.7
        tone = np.cos(2 * np.pi * k / (2 * ways) * times + phase) ** 2
        mirror = np.cos(2 * np.pi * (ways - k) / (2 * ways) * times - phase) ** 2
        np.testing.assert_allclose(tone.mean(axis=0), mirror.mean(axis=0), atol=1e-12)


@pytest.mark.parametrize("ways", [8, 16])
def test_mirror_interferer_refused(ways):
    # the mirror of fs/(2M) about fs/4 over in-band tones, with channel 1 stuck and excluded
    spec = load_case(CASES / "core_eighth_tone_excluded.toml")
    step = spec["step"][5]
    step["signal"]["frequencies_mhz"][4] = 6400.0 - 6400.0 / ways
    step["signal"]["phases"][4] = 0.7854
    step["interferer"] = True
    spec["expect"]["interferer_invalid"] = True
    spec["expect"].pop("degraded_hold", None)
    case = build_case(Build(ways, 12), spec)
    held = [record for record in case.core.windows if not record.verdict.valid]
    assert len(held) >= 3
    before = case.core.windows[4].active
    for record in case.core.windows[5:8]:
        assert list(record.active.gain) == list(before.gain)
        assert list(record.active.skew) == list(before.skew)
