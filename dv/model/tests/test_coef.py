import pytest

from sco_model.build import Build
from sco_model.coef import (ACTION_COMMIT, ACTION_NONE, ACTION_ROLLBACK, ACTION_RETIRE,
                            ACTION_SOFTWARE, ACTION_TABLE, GAIN_CENTER, KIND_GAIN, KIND_OFFSET,
                            KIND_SKEW, LOG_ROLLBACK_CANCEL, LOG_ROLLBACK_METRIC,
                            LOG_ROLLBACK_TIMEOUT, CoefUnit, cfg_reset, check_fails,
                            residual_spread)
from sco_model.solver import Proposal

BUILD = Build(16, 12)
M = 16


def config(**changes):
    cfg = cfg_reset(BUILD.code_width)
    cfg.update(changes)
    return cfg


def proposal(offset=None, gain=None, skew=None, held=(False, False, False)):
    zero = [0] * M
    return Proposal(resid=[list(offset or zero), list(gain or zero), list(skew or zero)],
                    held=list(held))


def skew_proposal(value=4 << 4):
    resid = [0] * M
    resid[3] = value
    resid[4] = -value
    return proposal(skew=resid)


# limits


def test_mean_removal_and_residue_to_lowest_channel():
    unit = CoefUnit(BUILD)
    resid = [10 * c + 3 for c in range(M)]
    result = unit.limit(KIND_SKEW, resid, [True] * M, 0, 0, config())
    mean = sum(resid) // M
    assert result.fits and result.halving == 0
    assert result.delta[1:] == [r - mean for r in resid[1:]]
    assert sum(result.delta) == 0


def test_rounding_half_up_at_k():
    unit = CoefUnit(BUILD)
    fraction = 4
    for shift in range(5):
        k = fraction + shift
        resid = [0] * M
        resid[2] = 3 << (k - 1)
        resid[3] = -(3 << (k - 1))
        result = unit.limit(KIND_SKEW, resid, [True] * M, fraction, shift, config())
        assert result.delta[2] == 2
        assert result.delta[3] == -1
        assert result.delta[0] == -1


def test_excluded_channel_keeps_value_and_residue_moves():
    unit = CoefUnit(BUILD)
    included = [c != 0 for c in range(M)]
    resid = [0] * M
    resid[0] = 1000
    resid[5] = 7
    resid[6] = 8
    result = unit.limit(KIND_OFFSET, resid, included, 0, 0, config())
    assert result.delta[0] == 0
    members = [resid[c] for c in range(M) if included[c]]
    mean = sum(members) // len(members)
    assert result.delta[5] == 7 - mean and result.delta[6] == 8 - mean
    assert sum(result.delta) == 0
    assert result.delta[1] == -sum(result.delta[2:])


@pytest.mark.parametrize("excluded", [None, 0, 7])
def test_step_limit_boundary(excluded):
    unit = CoefUnit(BUILD)
    included = [c != excluded for c in range(M)]
    cfg = config(skew_step=100)
    members = [c for c in range(M) if included[c]]
    for value, halving in ((100, 0), (101, 1)):
        resid = [0] * M
        resid[members[1]] = value << 4
        resid[members[2]] = -value << 4
        result = unit.limit(KIND_SKEW, resid, included, 4, 0, cfg)
        assert result.fits and result.halving == halving
        assert max(abs(d) for d in result.delta) <= 100


@pytest.mark.parametrize("excluded", [None, 3])
def test_bound_boundary_and_halvings(excluded):
    unit = CoefUnit(BUILD)
    included = [c != excluded for c in range(M)]
    cfg = config(offset_limit=512, offset_step=4096)
    unit.active.offset[5] = 500
    unit.active.offset[6] = -500
    resid = [0] * M
    fraction = 20 - BUILD.code_width
    resid[5] = 12 << 8
    resid[6] = -12 << 8
    result = unit.limit(KIND_OFFSET, resid, included, fraction, 0, cfg)
    assert result.fits and result.halving == 0
    resid[5] = 13 << 8
    resid[6] = -13 << 8
    result = unit.limit(KIND_OFFSET, resid, included, fraction, 0, cfg)
    assert result.fits and result.halving == 1
    assert result.delta[5] == 7 and result.delta[6] == -6
    lowest = 1 if excluded == 0 else 0
    assert result.delta[lowest] == -1 and sum(result.delta) == 0
    resid[5] = 200 << 8
    resid[6] = -200 << 8
    result = unit.limit(KIND_OFFSET, resid, included, fraction, 0, cfg)
    assert not result.fits and result.delta == [0] * M


def test_gain_bound_is_centered():
    unit = CoefUnit(BUILD)
    cfg = config(gain_limit=100, gain_step=4096)
    resid = [0] * M
    resid[1] = 100 << 20
    resid[2] = -100 << 20
    result = unit.limit(KIND_GAIN, resid, [True] * M, 20, 0, cfg)
    assert result.fits and result.halving == 0
    resid[1] = 101 << 20
    resid[2] = -101 << 20
    result = unit.limit(KIND_GAIN, resid, [True] * M, 20, 0, cfg)
    assert result.halving == 1 and result.delta[1] == 51


@pytest.mark.parametrize("kind", [KIND_OFFSET, KIND_GAIN, KIND_SKEW])
@pytest.mark.parametrize("field", [0, 1, 4, 8, 15])
def test_step_shift_follows_acquisition_count(kind, field):
    unit = CoefUnit(BUILD)
    others = 0x777 & ~(0xF << (4 * kind))
    cfg = config(mu_shift_max=others | field << (4 * kind))
    fraction = unit.fraction_bits(kind)
    for count in (0, 1, 2, 3, 7, 8, 100, 1000, 65535):
        unit.acquisition[kind] = count
        want = min((count + 1).bit_length() - 1, field)
        assert unit.step_shift(kind, cfg) == want
        resid = [0] * M
        resid[1] = 1 << (fraction + want)
        resid[2] = -(1 << (fraction + want))
        result = unit.limit(kind, resid, [True] * M, fraction, want, cfg)
        assert result.delta[1] == 1 and result.delta[2] == -1


# metric


def test_metric_and_check():
    full = [[0, 0, 1000 + 10 * s, 0, 0, 0, 0] for s in range(M)]
    included = [True] * M
    energies = [1000 + 10 * s for s in range(M)]
    total = sum(energies)
    deviation = sum(abs(M * e - total) for e in energies)
    assert residual_spread(BUILD, full, included) == (deviation << 16) // (M * total)
    included[4] = False
    pairs = [s for s in range(M) if s not in (4, 5)]
    energies = [full[s][2] for s in pairs]
    total = sum(energies)
    deviation = sum(abs(len(pairs) * e - total) for e in energies)
    assert residual_spread(BUILD, full, included) == (deviation << 16) // (len(pairs) * total)
    zero = [[0] * 7 for _ in range(M)]
    assert residual_spread(BUILD, zero, [True] * M) == 0
    cfg = config(metric_margin=3, metric_floor=256)
    assert not check_fails(1000 + 125 + 256, 1000, cfg)
    assert check_fails(1000 + 125 + 257, 1000, cfg)


# decisions


def decide(unit, cfg=None, running=True, frozen=False, valid=True, prop=None, metric=100, **kw):
    return unit.decide(cfg or config(), running, frozen, valid, prop, metric, **kw)


def committed(unit, metric=100):
    out = decide(unit, prop=skew_proposal(), metric=metric)
    assert out.event.row == 9 and out.event.action == ACTION_COMMIT and out.event.token
    assert unit.check_pending
    return out


def test_row9_commit_and_generation():
    unit = CoefUnit(BUILD)
    out = committed(unit)
    assert out.generation.skew[3] == 4 and out.generation.skew[4] == -4
    assert sum(out.generation.skew) == 0
    assert unit.lastgood.skew == [0] * M
    assert unit.shadow.skew == unit.active.skew


def test_row10_nothing_when_update_is_zero():
    unit = CoefUnit(BUILD)
    out = decide(unit, prop=proposal())
    assert out.event.row == 10 and out.event.action == ACTION_NONE and not out.event.token
    assert not unit.check_pending


@pytest.mark.parametrize("running,frozen,valid", [(False, False, True), (True, True, True),
                                                  (True, False, False)])
def test_row7(running, frozen, valid):
    unit = CoefUnit(BUILD)
    out = decide(unit, running=running, frozen=frozen, valid=valid, prop=skew_proposal())
    assert out.event.row == 7 and not out.event.token


def test_row1_freeze_cancels_check_and_retires():
    unit = CoefUnit(BUILD)
    committed(unit)
    out = decide(unit, frozen=True, retire=[2])
    event = out.event
    assert event.row == 1 and event.action == ACTION_ROLLBACK and event.rollback
    assert event.rollback_code == LOG_ROLLBACK_CANCEL and event.retire[2]
    assert unit.active.skew == [0] * M and out.generation.skew == (0,) * M
    assert not unit.check_pending


def test_row2_retire_or_exclusion_cancels():
    unit = CoefUnit(BUILD)
    committed(unit)
    out = decide(unit, retire=[5])
    assert out.event.row == 2 and out.event.rollback_code == LOG_ROLLBACK_CANCEL
    assert out.event.retire[5]
    unit = CoefUnit(BUILD)
    committed(unit)
    out = decide(unit, exclusion_changed=True)
    assert out.event.row == 2 and not any(out.event.retire)
    assert unit.rollbacks == 0


def test_row3_retire_clears_valid_bit():
    unit = CoefUnit(BUILD)
    unit.tblmap.valid = 0x1FFFF
    unit.tblmap_lastgood.valid = 0x1FFFF
    out = decide(unit, retire=[6, 2], prop=skew_proposal())
    assert out.event.row == 3 and out.event.action == ACTION_RETIRE and out.event.token
    assert out.generation.valid == 0x1FFFF & ~(1 << 6) & ~(1 << 2)
    assert not unit.check_pending


def test_row4_rollback_count_and_fault():
    unit = CoefUnit(BUILD)
    cfg = config(fault_rollbacks=3)
    faults = []
    for _ in range(4):
        committed(unit, metric=100)
        out = decide(unit, cfg=cfg, metric=100 + 12 + 257)
        assert out.event.row == 4 and out.event.rollback_code == LOG_ROLLBACK_METRIC
        assert out.generation.skew == (0,) * M
        faults.append(out.event.fault_rollbacks)
    assert faults == [False, False, True, False]
    assert unit.rollbacks == 4
    committed(unit, metric=100)
    out = decide(unit, cfg=cfg, metric=100, prop=proposal())
    assert out.event.confirm and unit.rollbacks == 0


def test_rollback_count_saturates():
    unit = CoefUnit(BUILD)
    for _ in range(20):
        committed(unit, metric=100)
        decide(unit, metric=10000)
    assert unit.rollbacks == 15


def test_row5_confirm_then_commit_with_old_count():
    unit = CoefUnit(BUILD)
    committed(unit)
    assert unit.acquisition == [0, 0, 0]
    out = decide(unit, prop=skew_proposal(4 << 5))
    assert out.event.confirm and out.event.row == 9
    assert unit.acquisition == [0, 0, 1]
    # the limits of this decision ran with u = 0
    assert out.limits[KIND_SKEW].shift == 0
    assert unit.active.skew[3] == 4 + 8
    out = decide(unit, prop=skew_proposal(4 << 5))
    assert out.limits[KIND_SKEW].shift == 1
    assert unit.acquisition == [0, 0, 2]


def test_row5_then_row7_and_row10():
    unit = CoefUnit(BUILD)
    committed(unit)
    out = decide(unit, running=False, prop=None)
    assert out.event.confirm and out.event.row == 7 and not out.event.token
    assert unit.lastgood.skew == unit.active.skew
    unit = CoefUnit(BUILD)
    committed(unit)
    out = decide(unit, prop=proposal())
    assert out.event.confirm and out.event.row == 10


def test_row6_ages_then_times_out():
    unit = CoefUnit(BUILD)
    committed(unit)
    rows = []
    for _ in range(4):
        out = decide(unit, valid=False)
        rows.append((out.event.row, out.event.action, out.event.rollback_code))
    assert rows[:3] == [(6, ACTION_NONE, 0)] * 3
    assert rows[3] == (6, ACTION_ROLLBACK, LOG_ROLLBACK_TIMEOUT)
    assert unit.rollbacks == 0 and not unit.check_pending


def test_row6_age_keeps_through_valid_confirm():
    unit = CoefUnit(BUILD)
    committed(unit)
    decide(unit, valid=False)
    decide(unit, valid=False)
    out = decide(unit, valid=True, prop=proposal())
    assert out.event.confirm


def test_row8_tables_and_coefficients_take_turns():
    unit = CoefUnit(BUILD)
    out = decide(unit, prop=skew_proposal(), table_chan=4)
    assert out.event.row == 8 and out.event.action == ACTION_TABLE
    assert out.generation.set_of[4] == 16 and out.generation.spare == 4
    assert out.generation.valid == 1 << 16
    out = decide(unit, prop=skew_proposal(), table_chan=5)
    assert out.event.confirm and out.event.row == 9
    assert out.table_committed is None
    out = decide(unit, prop=skew_proposal(), table_chan=5)
    assert out.event.confirm and out.event.row == 8
    out = decide(unit, prop=proposal(), table_chan=7)
    assert out.event.row == 8 or out.event.row == 9


def test_row8_table_after_table_without_proposal():
    unit = CoefUnit(BUILD)
    decide(unit, table_chan=4)
    out = decide(unit, prop=proposal(), table_chan=5)
    assert out.event.confirm and out.event.row == 8
    assert out.table_confirmed == 4 and out.table_committed == 5


def test_table_rollback_restores_map():
    unit = CoefUnit(BUILD)
    decide(unit, table_chan=4)
    out = decide(unit, metric=5000)
    assert out.event.row == 4 and out.event.rollback_chan == 4
    assert out.generation.set_of == tuple(range(M)) and out.generation.spare == M


def test_kind_hold_event_on_rise_only():
    unit = CoefUnit(BUILD)
    held = proposal(held=(False, True, False))
    out = decide(unit, prop=held)
    assert out.event.kind_hold == [False, True, False]
    out = decide(unit, prop=held)
    assert out.event.kind_hold == [False, False, False]
    out = decide(unit, prop=proposal(held=(False, True, False)), cfg=config(kind_en=0b1101))
    assert out.event.kind_hold == [False, False, False] and unit.held == [False, False, False]
    out = decide(unit, valid=False, prop=held)
    assert out.event.kind_hold == [False, False, False] and unit.held == [False, False, False]


def test_held_kind_is_not_limited():
    unit = CoefUnit(BUILD)
    p = skew_proposal()
    p.held[KIND_SKEW] = True
    out = decide(unit, prop=p)
    assert out.event.row == 10 and KIND_SKEW not in out.limits


def test_bound_hits_count_fault_and_clear():
    unit = CoefUnit(BUILD)
    cfg = config(skew_limit=10, fault_bounds=2)
    unit.active.skew[3] = 10
    unit.active.skew[4] = -10
    unit.lastgood = unit.active.copy()
    big = skew_proposal(1000 << 4)
    first = decide(unit, cfg=cfg, prop=big)
    assert first.event.bound_hit == [False, False, True] and first.event.row == 10
    second = decide(unit, cfg=cfg, prop=big)
    assert second.event.fault_bound and second.event.fault_bound_kind == KIND_SKEW
    assert unit.bound_hits[KIND_SKEW] == 2
    for _ in range(20):
        decide(unit, cfg=cfg, prop=big)
    assert unit.bound_hits[KIND_SKEW] == 15
    decide(unit, cfg=cfg, prop=proposal())
    assert unit.bound_hits[KIND_SKEW] == 0


def test_adaptation_start_clears_counts():
    unit = CoefUnit(BUILD)
    committed(unit)
    decide(unit, prop=proposal())
    assert unit.acquisition[KIND_SKEW] == 1
    unit.adaptation_started()
    assert unit.acquisition == [0, 0, 0]


# software tokens


def test_software_commit_confirmed_without_baseline():
    unit = CoefUnit(BUILD)
    unit.shadow_write(KIND_OFFSET, 2, 0xFFFFFFF0)
    unit.shadow_write(KIND_GAIN, 2, GAIN_CENTER + 64)
    out = unit.software_token(config(), (False, False, False), commit=True)
    event = out.event
    assert event.token and event.token_sw and event.action == ACTION_SOFTWARE and event.confirm
    assert unit.active.offset[2] == -16 + 1 and unit.active.offset[0] == 1 + 0
    assert sum(unit.active.offset) == 0
    assert sum(unit.active.gain) == M * GAIN_CENTER
    assert not unit.check_pending
    assert unit.lastgood.offset == unit.active.offset


def test_software_commit_checked_against_baseline():
    unit = CoefUnit(BUILD)
    decide(unit, prop=proposal(), metric=300)
    unit.shadow_write(KIND_SKEW, 1, 50)
    out = unit.software_token(config(), (False, False, False), commit=True)
    assert not out.event.confirm and unit.check_pending and unit.check.baseline == 300
    out = decide(unit, metric=300 + 37 + 257)
    assert out.event.row == 4 and unit.active.skew == [0] * M


def test_no_baseline_after_decision_token_or_stale_window():
    unit = CoefUnit(BUILD)
    decide(unit, prop=skew_proposal(), metric=300)
    decide(unit, prop=proposal(), metric=300)
    assert unit.baseline_candidate is not None
    unit.software_token(config(), (False, True, False))
    assert unit.baseline_candidate is None
    decide(unit, prop=proposal(), metric=300, token_since_window_end=True)
    assert unit.baseline_candidate is None


def test_spare_commit_lanemap_and_bypass():
    unit = CoefUnit(BUILD)
    lanemap = list(reversed(range(M)))
    out = unit.software_token(config(), (True, False, True), map_apply=True, lanemap=lanemap,
                              spare_commit=True, spare_chan=9)
    generation = out.generation
    assert generation.lanemap == tuple(lanemap)
    assert generation.bypass_lut and not generation.bypass_ogain and generation.bypass_skew
    assert generation.set_of[9] == M and generation.spare == 9
    assert out.event.confirm and unit.last_commit_table


def test_faults_raised_once_at_saturation():
    unit = CoefUnit(BUILD)
    cfg = config(fault_rollbacks=15, fault_bounds=15, skew_limit=10)
    raised = 0
    for _ in range(20):
        committed(unit, metric=100)
        raised += decide(unit, cfg=cfg, metric=10000).event.fault_rollbacks
    assert raised == 1
    unit.active.skew[3] = 10
    unit.active.skew[4] = -10
    raised = sum(decide(unit, cfg=cfg, prop=skew_proposal(1000 << 4)).event.fault_bound
                 for _ in range(20))
    assert raised == 1
