import numpy as np
import pytest

from sco_model.build import Build
from sco_model.cases import build_case
from sco_model.coef import (ACTION_COMMIT, GAIN_CENTER, KIND_GAIN, KIND_OFFSET, KIND_SKEW, CoefUnit,
                            check_remainders, remainder_bound)
from sco_model.solver import Proposal

from test_coef import BUILD, M, config

UNIT = 1 << 16


def resid_of(kind, values):
    resid = [[0] * M for _ in range(3)]
    for chan, value in values.items():
        resid[kind][chan] = value
    return Proposal(resid=resid, held=[False] * 3)


def decide(unit, cfg, proposal, metric=0, **options):
    return unit.decide(cfg, True, False, True, proposal, metric, **options)


def settled(count=1000):
    unit = CoefUnit(BUILD)
    unit.acquisition = [count] * 3
    return unit


# carry of the unit's fraction

def test_quarter_unit_a_window_commits_one_unit_every_four_windows():
    # at u = 8 a gain residual of 2^26 in 2^-20 is a quarter of a unit after the step
    unit = settled()
    cfg = config(mu_shift_max=0x884)
    proposal = resid_of(KIND_GAIN, {1: 1 << 26, 2: -(1 << 26)})
    rows = []
    for window in range(1, 17):
        outcome = decide(unit, cfg, proposal)
        rows.append(outcome.event.row)
        assert outcome.limits[KIND_GAIN].shift == 8
        if window % 4 == 0:
            gains = [value - GAIN_CENTER for value in unit.active.gain]
            assert gains[1] == window // 4 and gains[2] == -(window // 4)
            assert gains[0] == 0 and gains[3:] == [0] * (M - 3)
    assert rows == [10, 9, 9, 10] * 4
    assert unit.remainders[KIND_GAIN] == [0] * M


def test_row_10_carries_the_remainder_without_a_token():
    unit = settled()
    outcome = decide(unit, config(mu_shift_max=0x884), resid_of(KIND_GAIN, {1: 1 << 26, 2: -(1 << 26)}))
    assert outcome.event.row == 10 and not outcome.event.token
    assert unit.remainders[KIND_GAIN][:3] == [0, UNIT // 4, -UNIT // 4]
    assert unit.remainders[KIND_SKEW] == [0] * M


def test_row_8_keeps_the_remainders():
    unit = settled()
    unit.last_commit_table = False
    outcome = decide(unit, config(), resid_of(KIND_GAIN, {1: 1 << 26, 2: -(1 << 26)}), table_chan=3)
    assert outcome.event.row == 8 and unit.remainders[KIND_GAIN] == [0] * M


def test_no_fit_keeps_values_and_remainders():
    unit = settled()
    unit.remainders[KIND_SKEW][1], unit.remainders[KIND_SKEW][2] = 1000, -1000
    outcome = decide(unit, config(skew_step=0, restart_skew=0), resid_of(KIND_SKEW, {1: 1 << 20, 2: -(1 << 20)}))
    assert outcome.event.bound_hit[KIND_SKEW]
    assert unit.remainders[KIND_SKEW][1:3] == [1000, -1000] and unit.active.skew == [0] * M


def test_remainder_after_a_halving():
    # 5 units fail a step limit of 3, so h = 1 takes 2.5 units and the remainders of that halving
    unit = CoefUnit(BUILD)
    unit.remainders[KIND_SKEW][1] = 16384
    result = unit.limit(KIND_SKEW, [0, 80, -80] + [0] * (M - 3), [True] * M, 4, 0, config(skew_step=3),
                        unit.remainders[KIND_SKEW])
    assert result.fits and result.halving == 1
    # x = 2.5 units + rho, less the floor mean 1024 of the carried 16384
    assert result.delta[:3] == [0, 3, -3] and sum(result.delta) == 0
    assert result.remainders[:3] == [-1024, 163840 + 16384 - 1024 - 3 * UNIT, -163840 - 1024 + 3 * UNIT]
    assert result.remainders[3:] == [-1024] * (M - 3)
    assert sum(result.remainders) == 0


def test_halving_without_remainders_leaves_the_rounding_in_them():
    unit = CoefUnit(BUILD)
    result = unit.limit(KIND_SKEW, [0, 80, -80] + [0] * (M - 3), [True] * M, 4, 0, config(skew_step=3))
    assert result.halving == 1 and result.delta[:3] == [-1, 3, -2]
    assert result.remainders[:3] == [UNIT, -UNIT // 2, -UNIT // 2]


def test_residue_channel_and_excluded_channel():
    # channel 0 is excluded, so channel 1 takes the residue and its remainder holds seven units
    unit = CoefUnit(BUILD)
    unit.remainders[KIND_SKEW][0] = 12345
    included = [chan != 0 for chan in range(M)]
    resid = [0, -112] + [8] * (M - 2)
    result = unit.limit(KIND_SKEW, resid, included, 4, 0, config(), unit.remainders[KIND_SKEW])
    assert result.delta[0] == 0 and result.delta[1] == -14 and result.delta[2:] == [1] * (M - 2)
    assert result.remainders[0] == 12345
    assert result.remainders[1] == 7 * UNIT and result.remainders[2:] == [-UNIT // 2] * (M - 2)

    # through a decision point the excluded channel keeps its remainder and value
    unit = settled(0)
    unit.remainders[KIND_SKEW][0] = 12345
    excluded = [chan == 0 for chan in range(M)]
    resid = [0, -112] + [8] * (M - 2)
    outcome = decide(unit, config(), resid_of(KIND_SKEW, dict(enumerate(resid))), excluded=excluded)
    assert outcome.event.row == 9
    assert unit.remainders[KIND_SKEW][:2] == [12345, 7 * UNIT] and unit.active.skew[0] == 0


@pytest.mark.parametrize("included_count", [16, 15])
def test_sum_bound_over_a_random_run(included_count):
    rng = np.random.default_rng(included_count)
    unit = CoefUnit(BUILD)
    included = [chan < included_count for chan in range(M)]
    members = [chan for chan in range(M) if included[chan]]
    cfg = config(gain_step=65535, gain_limit=65535)
    sums = set()
    largest = 0
    remainders = [0] * M
    for _ in range(3000):
        resid = [int(value) for value in rng.integers(-1 << 24, 1 << 24, M)]
        shift = int(rng.integers(0, 9))
        result = unit.limit(KIND_GAIN, resid, included, 20, shift, cfg, remainders)
        assert result.fits
        remainders = result.remainders
        sums.add(sum(remainders[chan] for chan in members))
        largest = max(largest, max(abs(value) for value in remainders))
    assert sums <= set(range(included_count)) and {0, included_count - 1} <= sums
    assert UNIT // 2 < largest <= remainder_bound(M) < 1 << 21


def test_bound_assertion_catches_a_sum_outside_the_range():
    members = list(range(15))
    check_remainders([14] + [0] * 15, members, M)
    with pytest.raises(AssertionError):
        check_remainders([15] + [0] * 15, members, M)
    with pytest.raises(AssertionError):
        check_remainders([-1] + [0] * 15, members, M)
    with pytest.raises(AssertionError):
        check_remainders([remainder_bound(M) + 1, -remainder_bound(M) - 1] + [0] * 14, members, M)


# clearing

def with_remainders(count=1000):
    unit = settled(count)
    decide(unit, config(), resid_of(KIND_GAIN, {1: 1 << 26, 2: -(1 << 26)}))
    decide(unit, config(), resid_of(KIND_SKEW, {4: 3 << 9, 5: -(3 << 9)}))
    assert any(unit.remainders[KIND_GAIN]) and any(unit.remainders[KIND_SKEW])
    return unit


def test_rollback_clears_every_remainder():
    unit = settled(1)
    cfg = config()
    outcome = decide(unit, cfg, resid_of(KIND_SKEW, {4: 3 << 4, 5: -(3 << 4)}), metric=1000)
    assert outcome.event.action == ACTION_COMMIT and any(unit.remainders[KIND_SKEW])
    outcome = decide(unit, cfg, resid_of(KIND_SKEW, {4: 3 << 4, 5: -(3 << 4)}), metric=5000)
    assert outcome.event.rollback and unit.remainders == [[0] * M] * 3


@pytest.mark.parametrize("request_name", ["commit", "spare_commit"])
def test_software_commit_clears_every_remainder(request_name):
    unit = with_remainders()
    unit.software_token(config(), (False, False, False), **{request_name: True})
    assert unit.remainders == [[0] * M] * 3


def test_other_software_tokens_keep_the_remainders():
    unit = with_remainders()
    kept = [list(values) for values in unit.remainders]
    unit.software_token(config(), (False, True, False))
    assert unit.remainders == kept


def test_shadow_commit_limits_without_the_remainders():
    unit = with_remainders()
    unit.shadow.gain[1] = unit.active.gain[1] + 1
    unit.shadow.gain[2] = unit.active.gain[2] - 1
    outcome = unit.software_token(config(), (False, False, False), commit=True)
    assert outcome.limits[KIND_GAIN].delta[:3] == [0, 1, -1]
    assert unit.active.gain == unit.shadow.gain


def test_shadow_commit_spreads_a_residual_that_does_not_sum_to_zero():
    # nine channels one unit up: the floor mean of x (9/16 of a unit) rounds the other seven
    # channels down, and the lowest channel takes the residue
    unit = CoefUnit(BUILD)
    unit.shadow.skew[1:10] = [1] * 9
    outcome = unit.software_token(config(), (False, False, False), commit=True)
    assert outcome.limits[KIND_SKEW].delta == [6] + [0] * 9 + [-1] * 6
    assert unit.active.skew == [6] + [0] * 9 + [-1] * 6
    # a shadow bank that sums to zero is taken as written
    unit = CoefUnit(BUILD)
    unit.shadow.skew[1:4] = [5, -2, -3]
    unit.software_token(config(), (False, False, False), commit=True)
    assert unit.active.skew == unit.shadow.skew


def test_adaptation_start_and_reset_clear_every_remainder():
    unit = with_remainders()
    unit.adaptation_started()
    assert unit.remainders == [[0] * M] * 3
    unit = with_remainders()
    unit.reset()
    assert unit.remainders == [[0] * M] * 3


def test_restart_clears_the_remainders_of_its_kind_only():
    unit = with_remainders()
    gains = list(unit.remainders[KIND_GAIN])
    unit.detectors[KIND_SKEW][4] = 1 << 20
    outcome = decide(unit, config(restart_skew=16), resid_of(KIND_SKEW, {4: 3 << 9, 5: -(3 << 9)}))
    assert outcome.event.restart[KIND_SKEW]
    assert unit.remainders[KIND_SKEW] == [0] * M and unit.remainders[KIND_GAIN] == gains


# fine commits

FINE = 100
COARSE = 3


@pytest.mark.parametrize("counts, kinds, fine", [
    ([COARSE, COARSE, FINE], (KIND_OFFSET, KIND_SKEW), True),
    ([COARSE, FINE, FINE], (KIND_OFFSET, KIND_GAIN, KIND_SKEW), True),
    ([FINE, COARSE, FINE], (KIND_GAIN, KIND_SKEW), False),
    ([FINE, FINE, COARSE], (KIND_OFFSET, KIND_SKEW), False),
    ([COARSE, COARSE, COARSE], (KIND_OFFSET,), True),
    ([COARSE, COARSE, COARSE], (KIND_OFFSET, KIND_GAIN), False),
], ids=["offset-skew", "all", "coarse-gain", "coarse-skew", "offset-only", "offset-gain"])
def test_fine_is_judged_by_gain_and_skew(counts, kinds, fine):
    unit = CoefUnit(BUILD)
    unit.acquisition = list(counts)
    resid = [[0] * M for _ in range(3)]
    for kind, fraction in ((KIND_OFFSET, 8), (KIND_GAIN, 20), (KIND_SKEW, 4)):
        if kind in kinds:
            resid[kind][1], resid[kind][2] = 200 << fraction, -200 << fraction
    outcome = decide(unit, config(), Proposal(resid=resid, held=[False] * 3), metric=1000)
    assert outcome.event.action == ACTION_COMMIT and unit.check.updated == sorted(kinds)
    assert unit.check.fine == fine
    outcome = decide(unit, config(), None, metric=5000)
    assert outcome.event.check_repeat == fine and outcome.event.rollback == (not fine)


# counts and remainders of cycle 3584

def test_limits_take_the_counts_given_for_cycle_3584():
    unit = CoefUnit(BUILD)
    outcome = decide(unit, config(), resid_of(KIND_SKEW, {1: 64 << 4, 2: -64 << 4}), counts=[0, 0, 100])
    result = outcome.limits[KIND_SKEW]
    assert result.shift == 6 and result.delta[1:3] == [1, -1]
    assert unit.check.fine and unit.acquisition == [0, 0, 0]


def test_limits_take_the_remainders_given_for_cycle_3584():
    unit = CoefUnit(BUILD)
    excluded = [chan == 7 for chan in range(M)]
    unit.remainders[KIND_SKEW][7] = 555
    taken = [0] * M
    taken[1], taken[2], taken[7] = UNIT // 2, -UNIT // 2, 999
    remainders = [[0] * M, [0] * M, taken]
    outcome = decide(unit, config(), resid_of(KIND_SKEW, {}), excluded=excluded, remainders=remainders)
    assert outcome.limits[KIND_SKEW].delta[1:3] == [1, 0] and outcome.limits[KIND_SKEW].delta[0] == -1
    # the excluded channel keeps the remainder it has at the decision point
    assert unit.remainders[KIND_SKEW][7] == 555 and unit.remainders[KIND_SKEW][1] == -UNIT // 2


def test_adaptation_restarted_after_cycle_3584_keeps_the_limits_of_its_counts():
    build = Build(16, 12)
    steps = [{"do": "cfg", "window_log2": 10}, {"do": "ctrl", "adapt_en": True},
             {"do": "windows", "count": 6, "signal": {"kind": "multitone", "frequencies_mhz": [137.0, 571.0, 1013.0],
                                                      "level_dbfs": -12.0, "phases": [0.3, 1.9, 4.1]}},
             {"do": "at_decision", "offset": -300, "steps": [{"do": "ctrl", "adapt_en": False}]},
             {"do": "at_decision", "offset": -200, "steps": [{"do": "ctrl", "adapt_en": True}]},
             {"do": "windows", "count": 2}]
    spec = {"name": "restart_in_the_limits", "level": "core", "seed": 5, "step": steps,
            "plant": {"skew_ps": [0.4, -0.3, 0.2, -0.1], "gain_error": [0.002, -0.001], "noise_lsb": 0.3}}
    core = build_case(build, spec).core
    # the seventh decision point sees adaptation stop and start again after cycle 3584
    record, after = core.windows[6], core.windows[7]
    assert record.verdict.valid and record.outcome.event.row == 9
    assert all(result.shift >= 2 for result in record.outcome.limits.values())
    assert all(result.shift <= 1 for result in after.outcome.limits.values())


# known issue: the residue channel takes the sum of the other channels' carries, and its
# remainder pays back what the next residual corrects as well, so on a noise-free residual it
# swings by several units while the other channels dither by one
@pytest.mark.xfail(reason="lowest included channel swings by up to M/2 units on a noise-free residual",
                   strict=False)
@pytest.mark.parametrize("seed", range(5))
def test_noise_free_loop_settles_every_channel(seed):
    rng = np.random.default_rng(seed)
    unit = CoefUnit(BUILD)
    cfg = config(restart_skew=0)
    target = rng.integers(-400, 400, M)
    target -= int(target.mean())
    target[0] -= target.sum()
    worst = [0.0] * M
    for window in range(60):
        resid = [int(value - 16 * active) for value, active in zip(target, unit.active.skew)]
        decide(unit, cfg, resid_of(KIND_SKEW, dict(enumerate(resid))))
        if window >= 30:
            worst = [max(w, abs(value / 16 - active)) for w, value, active in zip(worst, target, unit.active.skew)]
    assert max(worst[1:]) <= 2
    assert worst[0] <= 2
