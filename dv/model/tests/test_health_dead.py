from types import SimpleNamespace

import numpy as np
import pytest

import sco_model.cases as cases
from sco_model.build import Build
from sco_model.coef import cfg_reset
from sco_model.generation import StimulusError
from sco_model.health import (LOG_WINDOW_CLIP, LOG_WINDOW_DC, LOG_WINDOW_EXCLUSION, LOG_WINDOW_OUT_OF_BAND,
                              LOG_WINDOW_SATURATION, LOG_WINDOW_SILENT, LOG_WINDOW_SPREAD, WindowEvents,
                              band_sets, dead_candidates, dead_test, neighbours, touched, window_verdict)
from sco_model.stats import STAT_SQUARE, STAT_SUM
from sco_model.period import TAP_LATENCY
from sco_model.stats import STAT_DIFF, STAT_DIFF2, window_snapshot

W = 10
FRAMES = 1 << W
BROADBAND = [0.0107, 0.0276, 0.0446, 0.0615, 0.0791, 0.0962, 0.113, 0.13, 0.1396]
MULTITONE = {"kind": "multitone", "level_dbfs": -22.0,
             "frequencies_mhz": [137.0, 353.0, 571.0, 787.0, 1013.0, 1231.0, 1447.0, 1663.0, 1787.0]}


def tones(build, cycles_per_sample, amplitude, phases=None):
    # samples at the statistics tap, one row per frame
    samples = np.arange(FRAMES * build.lanes, dtype=float)
    phases = np.arange(len(cycles_per_sample)) * 0.7 if phases is None else phases
    total = sum(np.cos(2 * np.pi * f * samples + phase) for f, phase in zip(cycles_per_sample, phases))
    return np.round(amplitude * total).astype(np.int64).reshape(FRAMES, build.lanes)


def kill(build, samples, slots, level=0):
    samples = samples.copy()
    rng = np.random.default_rng(5)
    for slot in slots:
        lanes = np.arange(build.lanes) % build.channels == slot
        samples[:, lanes] = np.round(level * rng.normal(size=(FRAMES, int(lanes.sum()))))
    return samples


def snapshot_of(build, samples, included=None, overrange=None):
    included = [True] * build.channels if included is None else included
    overrange = np.zeros(samples.shape, bool) if overrange is None else overrange
    return window_snapshot(build, samples, np.ones(FRAMES, bool), overrange, W, included, (0, 0, False))


def judge(build, samples, included=None, overrange=None, lanemap=None, cfg=None):
    included = [True] * build.channels if included is None else included
    snapshot = snapshot_of(build, samples, included, overrange)
    return window_verdict(build, cfg or cfg_reset(build.code_width), snapshot, included, W, WindowEvents(),
                          lanemap)


def ratio_over(full, pairs, triples):
    # the out-of-band ratio in units of OOB_RATIO
    return 256 * len(pairs) * sum(full[s][STAT_DIFF2] for s in triples) / (
        len(triples) * sum(full[s][STAT_DIFF] for s in pairs))


# candidate sets

def test_band_sets_leave_out_every_pair_and_triple_of_a_candidate():
    build = Build(16, 12)
    included = [True] * 16
    assert band_sets(build, included, []) == (list(range(16)), list(range(16)))
    pairs, triples = band_sets(build, included, [6])
    assert pairs == [s for s in range(16) if s not in (6, 7)]
    assert triples == [s for s in range(16) if s not in (6, 7, 8)]

    # slot 0 pairs with slot M - 1 across the ring
    pairs, triples = band_sets(build, included, [15])
    assert 0 not in pairs and 15 not in pairs and 1 in pairs
    assert set(range(16)) - set(triples) == {15, 0, 1}

    # two adjacent candidates
    pairs, triples = band_sets(build, included, [3, 4])
    assert set(range(16)) - set(pairs) == {3, 4, 5}
    assert set(range(16)) - set(triples) == {3, 4, 5, 6}


def test_touched_slots_and_neighbours():
    build = Build(16, 12)
    included = [True] * 16
    assert touched(build, included, [6]) == [6, 7, 8]
    assert touched(build, included, [15]) == [0, 1, 15]
    assert touched(build, included, []) == []
    included[7] = False
    assert touched(build, included, [6]) == [6, 8]
    rest = [s for s in range(16) if s not in (6, 11)]
    assert neighbours(build, [6, 11], rest) == [5, 7, 10, 12]
    assert neighbours(build, [0], list(range(1, 16))) == [1, 15]
    assert neighbours(build, [3, 4], [s for s in range(16) if s not in (3, 4)]) == [2, 5]


def test_candidate_next_to_an_excluded_channel():
    build = Build(16, 12)
    included = [True] * 16
    included[9] = False
    pairs, triples = band_sets(build, included, [10])
    assert set(range(16)) - set(pairs) == {9, 10, 11}
    assert set(range(16)) - set(triples) == {9, 10, 11, 12}

    # an excluded slot more than four places from every candidate stays in the band sets
    pairs, triples = band_sets(build, included, [14])
    assert set(range(16)) - set(pairs) == {14, 15}
    assert set(range(16)) - set(triples) == {14, 15, 0}
    pairs, triples = band_sets(build, included, [13])
    assert set(range(16)) - set(pairs) == {9, 10, 13, 14}
    assert set(range(16)) - set(triples) == {9, 10, 11, 13, 14, 15}

    # the 4-way build has no triple left with one channel excluded and one candidate
    small = Build(4, 12)
    pairs, triples = band_sets(small, [True, False, True, True], [3])
    assert pairs == [] and triples == []

    # with no candidate every pair and triple of the filled stream is judged
    pairs, triples = band_sets(small, [True, False, True, True], [])
    assert pairs == [0, 1, 2, 3] and triples == [0, 1, 2, 3]
    assert band_sets(small, [True, False, True, False], []) == ([0, 1, 2, 3], [0, 1, 2, 3])


def test_two_candidates_in_the_four_way_build_leave_no_triple():
    build = Build(4, 12)
    assert band_sets(build, [True] * 4, [0, 2]) == ([], [])
    assert band_sets(build, [True] * 4, [0, 1]) == ([3], [])


def test_dead_shift_zero_turns_the_test_off():
    build = Build(16, 12)
    samples = kill(build, tones(build, BROADBAND, 1500), [6], level=0.5)
    cfg = dict(cfg_reset(12), dead_shift=0)
    assert dead_candidates(build, cfg, snapshot_of(build, samples).full, [True] * 16, W) == []
    # the dead slot's pairs and triples are then judged with the rest
    assert judge(build, samples, cfg=cfg).reason == LOG_WINDOW_OUT_OF_BAND
    assert judge(build, tones(build, BROADBAND, 1500), cfg=cfg).valid


# verdicts on the window statistics

def test_dead_slot_under_broadband_traffic_is_excluded_at_the_reset_ratio():
    build = Build(16, 12)
    samples = kill(build, tones(build, BROADBAND, 1500), [6], level=0.5)
    snapshot = snapshot_of(build, samples)
    # the pairs and triples of the dead slot alone put the window above OOB_RATIO
    every = list(range(16))
    assert ratio_over(snapshot.full, every, every) > cfg_reset(12)["oob_ratio"]
    pairs, triples = band_sets(build, [True] * 16, [6])
    assert ratio_over(snapshot.full, pairs, triples) < cfg_reset(12)["oob_ratio"] * 0.6

    verdict = judge(build, samples)
    assert (verdict.valid, verdict.reason, verdict.dead) == (False, LOG_WINDOW_EXCLUSION, [6])
    assert judge(build, tones(build, BROADBAND, 1500)).valid


def test_dead_slot_follows_the_lane_map():
    build = Build(16, 12)
    samples = kill(build, tones(build, BROADBAND, 1500), [6], level=0.5)
    lanemap = [(slot * 5 + 3) % 16 for slot in range(16)]
    assert judge(build, samples, lanemap=lanemap).dead == [lanemap[6]]


def test_interferer_with_a_dead_slot_is_out_of_band():
    build = Build(16, 12)
    clean = tones(build, [0.048, 0.242], 2800)
    assert judge(build, clean).reason == LOG_WINDOW_OUT_OF_BAND
    samples = kill(build, clean, [11], level=0.5)
    snapshot = snapshot_of(build, samples)
    assert dead_candidates(build, cfg_reset(12), snapshot.full, [True] * 16, W) == [11]
    verdict = judge(build, samples)
    assert (verdict.valid, verdict.reason, verdict.dead) == (False, LOG_WINDOW_OUT_OF_BAND, None)


def test_silent_and_dc_input_come_before_the_candidates():
    build = Build(16, 12)
    quiet = kill(build, np.zeros((FRAMES, 32), np.int64), [2, 9], level=0.0)
    quiet[:, np.arange(32) % 16 == 4] = 60 * np.resize([1, -1], (FRAMES, 2))
    snapshot = snapshot_of(build, quiet)
    # every slot but one is a candidate, and the window is still silent
    assert len(dead_candidates(build, cfg_reset(12), snapshot.full, [True] * 16, W)) == 15
    assert judge(build, quiet).reason == LOG_WINDOW_SILENT
    assert judge(build, quiet + 1000).reason == LOG_WINDOW_DC


def test_saturation_and_clipping_leave_out_the_candidates():
    build = Build(16, 12)
    samples = kill(build, tones(build, BROADBAND, 1500), [6], level=0.5)

    # the dead slot's own over-range counts are not counted, those of R are
    overrange = np.zeros(samples.shape, bool)
    dead_lanes = np.flatnonzero(np.arange(32) % 16 == 6)
    overrange[:, dead_lanes] = True
    verdict = judge(build, samples, overrange=overrange)
    assert (verdict.reason, verdict.dead) == (LOG_WINDOW_EXCLUSION, [6])
    live = np.zeros(samples.shape, bool)
    live_lanes = np.flatnonzero(np.arange(32) % 16 != 6)
    limit = (15 * 2 * FRAMES) >> 12
    live[:limit, live_lanes[0]] = True
    assert judge(build, samples, overrange=overrange | live).dead == [6]
    live[limit, live_lanes[1]] = True
    assert judge(build, samples, overrange=overrange | live).reason == LOG_WINDOW_CLIP

    # a -1 dBFS tone at fs/(2M) saturates the second difference of the triple centred on a dead
    # slot whose neighbours sit near the tone's peaks; that sum touches the candidate
    tone = tones(build, [1 / 32], 29000, phases=[np.pi / 2 - 5 * np.pi / 16])
    loud = kill(build, tone, [11])
    flags = snapshot_of(build, loud).flags
    assert [s for s in range(16) if flags[s] & 4] == [12]
    verdict = judge(build, loud)
    assert (verdict.reason, verdict.chan) == (LOG_WINDOW_SPREAD, 5)

    # a saturated slot outside T still counts
    snapshot = snapshot_of(build, loud)
    snapshot.flags[2] |= 4
    verdict = window_verdict(build, cfg_reset(12), snapshot, [True] * 16, W, WindowEvents())
    assert verdict.reason == LOG_WINDOW_SATURATION
    # slots 5 and 11 are candidates, so T is 5 to 7 and 11 to 13
    snapshot.flags[2] = 0
    snapshot.flags[7] |= 4
    snapshot.flags[13] |= 4
    verdict = window_verdict(build, cfg_reset(12), snapshot, [True] * 16, W, WindowEvents())
    assert verdict.reason == LOG_WINDOW_SPREAD
    snapshot.flags[14] |= 4
    verdict = window_verdict(build, cfg_reset(12), snapshot, [True] * 16, W, WindowEvents())
    assert verdict.reason == LOG_WINDOW_SATURATION


def test_tone_at_the_sub_adc_nyquist_frequency_is_spread_not_out_of_band():
    build = Build(16, 12)
    # fs/(2M) with slot 5 on the zero crossings
    samples = tones(build, [1 / 32 + 1e-9], 29000, phases=[np.pi / 2 - 5 * np.pi / 16])
    snapshot = snapshot_of(build, samples)
    candidates, agree = dead_test(build, cfg_reset(12), snapshot.full, [True] * 16, W)
    assert candidates == [5] and not agree
    verdict = judge(build, samples)
    assert (verdict.reason, verdict.chan, verdict.dead) == (LOG_WINDOW_SPREAD, 5, None)

    # a dead channel beside the quiet slot is a second candidate, and the entry names the lower
    verdict = judge(build, kill(build, samples, [4]))
    assert (verdict.reason, verdict.chan) == (LOG_WINDOW_SPREAD, 4)


def test_two_candidates_that_agree_are_both_excluded():
    build = Build(16, 12)
    samples = kill(build, tones(build, BROADBAND, 1500), [3, 12], level=0.5)
    verdict = judge(build, samples)
    assert (verdict.reason, verdict.dead) == (LOG_WINDOW_EXCLUSION, [3, 12])
    samples = kill(build, tones(build, BROADBAND, 1500), [3, 4], level=0.5)
    assert judge(build, samples).dead == [3, 4]


def test_two_candidates_of_four_ways_are_spread():
    build = Build(4, 12)
    samples = kill(build, tones(build, [0.011, 0.029, 0.047], 2500), [0, 2], level=0.5)
    verdict = judge(build, samples)
    assert (verdict.reason, verdict.chan, verdict.dead) == (LOG_WINDOW_SPREAD, 0, None)


def test_candidate_beside_an_excluded_channel():
    build = Build(16, 12)
    included = [True] * 16
    included[9] = False
    samples = kill(build, tones(build, BROADBAND, 1500), [9, 10], level=0.5)
    verdict = judge(build, samples, included=included)
    assert (verdict.reason, verdict.dead) == (LOG_WINDOW_EXCLUSION, [10])

    # the 4-way build has no triple clear of the candidate, and the entry names its channel
    small = Build(4, 12)
    samples = kill(small, tones(small, [0.011, 0.029, 0.047], 2500), [1, 3], level=0.5)
    lanemap = [2, 0, 3, 1]
    verdict = judge(small, samples, included=[True, False, True, True], lanemap=lanemap)
    assert (verdict.reason, verdict.chan, verdict.dead) == (LOG_WINDOW_SPREAD, 1, None)


def test_empty_included_set_has_no_candidate():
    build = Build(4, 12)
    full = [[0] * 8 for _ in range(4)]
    assert dead_candidates(build, cfg_reset(12), full, [False] * 4, W) == []
    # the band sets then hold every pair and triple of the filled stream
    assert band_sets(build, [False] * 4, []) == ([0, 1, 2, 3], [0, 1, 2, 3])


def test_disagreeing_slots_keep_the_mask():
    build = Build(16, 12)
    samples = kill(build, tones(build, BROADBAND, 1500), [6], level=0.5)
    # one slot of Q 20% low is outside PLAUS_GAIN
    lanes = np.arange(32) % 16 == 13
    samples[:, lanes] = np.round(samples[:, lanes] * 0.89)
    verdict = judge(build, samples)
    assert (verdict.reason, verdict.chan, verdict.dead) == (LOG_WINDOW_SPREAD, 6, None)


def moments_snapshot(build, means, powers, window_log2=W):
    # slot sums whose moments are exactly the given means (2^-8 LSB) and powers (2^-16)
    shift = (build.lanes_per_channel.bit_length() - 1) + window_log2 + 2
    full = []
    for mean, power in zip(means, powers):
        row = [0] * 8
        row[STAT_SUM] = mean << shift
        row[STAT_SQUARE] = power + mean * mean
        full.append(row)
    return SimpleNamespace(full=full, flags=[0] * build.channels)


def agreement(build, means, powers):
    snapshot = moments_snapshot(build, means, powers)
    return window_verdict(build, cfg_reset(12), snapshot, [True] * build.channels, W, WindowEvents())


def test_neighbours_are_held_to_twice_the_power_limit_both_ways():
    build = Build(16, 12)
    base = 1 << 30
    powers = [base] * 16
    powers[6] = base >> 8
    # PLAUS_GAIN is 8192 / 2^16, 12.5 %, and a neighbour may differ by 25 % either way
    for neighbour, ratio, excluded in ((5, 0.76, True), (7, 1.24, True), (7, 0.74, False), (5, 1.26, False)):
        trial = list(powers)
        trial[neighbour] = int(base * ratio)
        verdict = agreement(build, [0] * 16, trial)
        assert (verdict.dead == [6]) == excluded, (neighbour, ratio)
        if not excluded:
            assert verdict.reason == LOG_WINDOW_SPREAD

    # the reference is the largest slot of Q, not a louder neighbour
    trial = list(powers)
    trial[7] = int(base * 1.2)
    trial[9] = int(base * 0.88)
    assert agreement(build, [0] * 16, trial).dead == [6]
    trial[9] = int(base * 0.87)
    assert agreement(build, [0] * 16, trial).reason == LOG_WINDOW_SPREAD


def test_slot_means_are_not_compared():
    build = Build(16, 12)
    powers = [1 << 30] * 16
    powers[6] = 1 << 20
    limit = cfg_reset(12)["plaus_offset"] << (20 - 12)
    # means far apart, in a neighbour and in a slot of Q, as a dead level away from mid-scale
    # leaves them after convergence
    means = [0] * 16
    means[5] = 40 * limit
    means[9] = -8 * limit
    means[3] = 3 * limit
    assert agreement(build, means, powers).dead == [6]


def test_empty_q_disagrees():
    build = Build(4, 12)
    # slots 1 and 3 dead leave 0 and 2, both neighbours
    powers = [1 << 30, 1 << 10, 1 << 30, 1 << 10]
    snapshot = moments_snapshot(build, [0] * 4, powers)
    assert dead_test(build, cfg_reset(12), snapshot.full, [True] * 4, W) == ([1, 3], False)


# scenario checks

def core_spec(steps, plant=None, expect=None):
    return {"name": "dead", "level": "core", "seed": 21, "plant": dict(noise_lsb=0.3, **(plant or {})),
            "step": steps, "expect": expect or {}}


def test_dead_from_power_up_is_excluded_at_the_bound():
    build = Build(16, 12)
    steps = [{"do": "cfg", "window_log2": W}, {"do": "ctrl", "adapt_en": True},
             {"do": "windows", "count": 2, "signal": MULTITONE}]
    case = cases.build_case(build, core_spec(steps, {"dead_channels": [6]},
                                             {"excluded": [6], "dead_bound": True}))
    core = case.core
    bound = TAP_LATENCY + (1 << W) + 1025
    assert core.exclusions == [(bound, 0x19, [6])]
    assert [record.verdict.reason for record in core.windows] == [LOG_WINDOW_EXCLUSION, 0]


def test_dead_bound_check_fails_late():
    build = Build(16, 12)
    steps = [{"do": "cfg", "window_log2": W}, {"do": "ctrl", "adapt_en": True},
             {"do": "windows", "count": 2, "signal": {"kind": "multitone", "frequencies_mhz": [613.0, 3100.0],
                                                      "level_dbfs": -7.0}},
             {"do": "windows", "count": 2, "signal": MULTITONE}]
    spec = core_spec(steps, {"dead_channels": [11]}, {"excluded": [11], "dead_bound": True})
    case = cases.build_case(build, spec)
    assert [record.verdict.reason for record in case.core.windows][:3] == [LOG_WINDOW_OUT_OF_BAND] * 2 + [
        LOG_WINDOW_EXCLUSION]

    # counted from power-up instead of from the interferer's end, the exclusion is late
    builder = cases.CaseBuilder(build, spec)
    builder.build_case()
    builder.signal_marks = []
    problems = cases.check_dead_bound(builder, case.core)
    assert problems and "after the bound" in problems[0]


def test_no_exclusion_option_fails_on_an_exclusion():
    build = Build(16, 12)
    steps = [{"do": "cfg", "window_log2": W}, {"do": "windows", "count": 1, "signal": MULTITONE}]
    with pytest.raises(StimulusError, match="excluded"):
        cases.build_case(build, core_spec(steps, {"dead_channels": [2]}, {"no_exclusion": True}))
    cases.build_case(build, core_spec(steps, {}, {"no_exclusion": True}))
