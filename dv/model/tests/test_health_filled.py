import numpy as np
import pytest

from sco_model.build import Build
from sco_model.coef import cfg_reset
from sco_model.datapath import fill_excluded
from sco_model.health import (LOG_WINDOW_OUT_OF_BAND, LOG_WINDOW_SATURATION, LOG_WINDOW_SPREAD, WindowEvents,
                              band_sets, clear_slots, filled_near, window_verdict)

from test_health_dead import FRAMES, W, judge, ratio_over, snapshot_of

PHASES = np.linspace(0, 2 * np.pi, 24, endpoint=False)
IN_BAND = [137.0, 571.0, 1013.0, 1447.0]


def filled_tones(build, cycles_per_sample, amplitudes, phases, excluded, level=0):
    # the stream at the statistics tap, the excluded channels holding their fill of ``level``
    samples = np.arange(FRAMES * build.lanes)
    total = sum(amplitude * np.cos(2 * np.pi * f * samples + phase)
                for f, amplitude, phase in zip(cycles_per_sample, amplitudes, phases))
    x = np.round(total).astype(np.int64)
    mask = np.isin(samples % build.channels, excluded)
    x = np.where(mask, level, x)
    return fill_excluded(x, mask).reshape(FRAMES, build.lanes)


def included_without(build, excluded):
    return [slot not in excluded for slot in range(build.channels)]


def band_ratio(build, samples, excluded):
    # the out-of-band reading of a window with no candidate, in units of the reset ratio
    included = included_without(build, excluded)
    pairs, triples = band_sets(build, included, [])
    return ratio_over(snapshot_of(build, samples, included).full, pairs, triples) / 256


# sets F and C

def test_fill_near_a_candidate_is_not_clear():
    build = Build(16, 12)
    included = included_without(build, [9])
    assert filled_near(build, included, [13]) == [9]
    assert filled_near(build, included, [14]) == []
    assert filled_near(build, included, [5]) == [9]
    assert filled_near(build, included, []) == []
    assert clear_slots(build, included, [13]) == [s for s in range(16) if s not in (9, 13)]
    # across the ring
    included = included_without(build, [1])
    assert filled_near(build, included, [13]) == [1]
    assert filled_near(build, included, [12]) == []

    small = Build(4, 12)
    assert filled_near(small, included_without(small, [1]), [3]) == [1]
    assert clear_slots(small, included_without(small, [1]), [3]) == [0, 2]


# the out-of-band test over the filled stream

@pytest.mark.parametrize("channels", [4, 8, 16])
def test_interferer_at_a_quarter_of_the_rate_reads_out_of_band_at_every_phase(channels):
    build = Build(channels, 12)
    readings = [band_ratio(build, filled_tones(build, [0.25], [20000], [phase], [1]), [1])
                for phase in PHASES]
    assert min(readings) >= 2.0


def test_three_eighths_in_the_four_way_build_reads_below_one_at_its_worst_phase():
    build = Build(4, 12)
    readings = [band_ratio(build, filled_tones(build, [0.375], [20000], [phase], [1]), [1])
                for phase in PHASES]
    assert 0.58 < min(readings) < 0.6
    wide = Build(8, 12)
    assert min(band_ratio(wide, filled_tones(wide, [0.375], [20000], [phase], [1]), [1])
               for phase in PHASES) >= 1.38


@pytest.mark.parametrize("channels", [4, 8, 16])
def test_above_a_fifth_of_the_rate_the_reading_keeps_its_margin(channels):
    build = Build(channels, 12)
    # 3fs/8 in the 4-way build is the stated exception
    for f in (0.2, 0.25, 0.3, 0.375, 0.45, 0.49):
        if channels == 4 and f == 0.375:
            continue
        readings = [band_ratio(build, filled_tones(build, [f], [20000], [phase], [1]), [1])
                    for phase in PHASES[::4]]
        assert min(readings) >= 1.38, f


@pytest.mark.parametrize("channels", [8, 16])
def test_in_band_tone_reads_its_own_ratio_with_a_channel_excluded(channels):
    build = Build(channels, 12)
    for f in (0.02, 0.08, 0.14):
        own = 4 * np.sin(np.pi * f) ** 2
        reading = band_ratio(build, filled_tones(build, [f], [20000], [0.4], [1]), [1])
        assert abs(reading / own - 1) < 0.011, f


def test_dr30_window_is_out_of_band_with_its_interferer():
    # channel 1 excluded, four in-band tones at -18 dBFS and an interferer at exactly fs/4
    # at -20 dBFS with the phase that puts no second difference into the triple clear of it
    build = Build(4, 12)
    amplitude = 32768 * 10 ** (-18 / 20) / 16
    frequencies = [f / 12800.0 for f in IN_BAND] + [0.25]
    amplitudes = [amplitude] * 4 + [32768 * 10 ** (-20 / 20) / 16]
    samples = filled_tones(build, frequencies, amplitudes, [0.3, 1.9, 4.1, 5.2, 0.0], [1], level=100 * 16)
    included = included_without(build, [1])
    assert judge(build, samples, included=included).reason == LOG_WINDOW_OUT_OF_BAND
    clean = filled_tones(build, frequencies[:4], amplitudes[:4], [0.3, 1.9, 4.1, 5.2], [1], level=100 * 16)
    assert judge(build, clean, included=included).valid

    # taken over the pairs and triples of the included slots alone it read below one
    pairs, triples = [0, 3], [0]
    assert ratio_over(snapshot_of(build, samples, included).full, pairs, triples) < 256


def test_two_neighbouring_excluded_channels_read_out_of_band():
    build = Build(4, 12)
    amplitude = 32768 * 10 ** (-22 / 20) / 16
    frequencies = [f / 12800.0 for f in (137.0, 353.0, 571.0, 787.0, 1013.0, 1231.0, 1447.0, 1663.0, 1787.0)]
    phases = np.arange(len(frequencies)) * 0.7
    samples = filled_tones(build, frequencies, [amplitude] * len(frequencies), phases, [0, 1])
    assert judge(build, samples, included=included_without(build, [0, 1])).reason == LOG_WINDOW_OUT_OF_BAND


# saturation

def test_saturation_counts_the_excluded_slots_that_the_band_test_reads():
    build = Build(16, 12)
    frequencies = [0.0107, 0.0276, 0.0446, 0.0615, 0.0791]
    samples = filled_tones(build, frequencies, [1500] * 5, np.arange(5) * 0.7, [9])
    included = included_without(build, [9])
    snapshot = snapshot_of(build, samples, included)
    cfg = cfg_reset(12)
    assert window_verdict(build, cfg, snapshot, included, W, WindowEvents()).valid
    snapshot.flags[9] |= 4
    verdict = window_verdict(build, cfg, snapshot, included, W, WindowEvents())
    assert verdict.reason == LOG_WINDOW_SATURATION

    # an excluded slot within four places of a candidate is left out like the candidate
    dead = samples.copy()
    dead[:, np.arange(build.lanes) % 16 == 12] = 0
    snapshot = snapshot_of(build, dead, included)
    verdict = window_verdict(build, cfg, snapshot, included, W, WindowEvents())
    assert not verdict.valid and verdict.reason != LOG_WINDOW_SATURATION
    snapshot.flags[9] |= 4
    assert window_verdict(build, cfg, snapshot, included, W, WindowEvents()).reason == verdict.reason
    snapshot.flags[3] |= 4
    assert window_verdict(build, cfg, snapshot, included, W, WindowEvents()).reason == LOG_WINDOW_SATURATION
