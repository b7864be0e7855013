import pytest

from sco_model.coef import DETECTOR_BITS, KIND_GAIN, KIND_OFFSET, KIND_SKEW, CoefUnit, detector_step
from sco_model.health import LOG_RESTART, EventLog
from sco_model.solver import Proposal

from test_coef import BUILD, M, config


def skew_proposal(value):
    resid = [0] * M
    resid[1] = value << 4
    resid[2] = -value << 4
    zero = [0] * M
    return Proposal(resid=[list(zero), list(zero), resid], held=[False] * 3)


def decide(unit, cfg, proposal, metric=0, valid=True, excluded=None):
    return unit.decide(cfg, True, False, valid, proposal, metric, excluded=excluded)


def settled(count=31):
    unit = CoefUnit(BUILD)
    unit.acquisition = [count] * 3
    return unit


def by_hand(value, update, shift):
    # floor division is the arithmetic shift
    return value + update - value // (1 << shift)


# detector arithmetic

def test_arithmetic_shift_of_negative_values():
    assert detector_step(-1, 0, 4) == 0
    assert detector_step(-17, 0, 4) == -15
    assert detector_step(-16, 0, 4) == -15
    assert detector_step(17, 0, 4) == 16
    assert detector_step(-100, -3, 0) == -3


def test_no_saturation_and_bound_below_two_to_22():
    assert detector_step(1 << 20, 32767, 0) == 32767
    # the largest update at the largest shift stops one step short of 2^22
    value = 0
    for _ in range(4000):
        value = detector_step(value, 32767, 7)
    assert value == 32767 * 128 < 1 << DETECTOR_BITS
    assert detector_step(value, 32767, 7) == value
    value = 0
    for _ in range(4000):
        value = detector_step(value, -32767, 7)
    assert value == -32767 * 128 + 127
    # a value moved in from a larger shift falls back without wrapping
    assert detector_step(value, -32767, 0) == -32767
    # only an update beyond the clamp could leave the bound
    with pytest.raises(AssertionError):
        detector_step(32767 * 128, 40000, 7)


@pytest.mark.parametrize("shift", [0, 1, 4, 7])
@pytest.mark.parametrize("update", [1, 40, 32767])
def test_constant_positive_update_reaches_d_times_two_to_s(shift, update):
    value = 0
    for _ in range(200 << shift):
        value = detector_step(value, update, shift)
    assert value == update << shift
    assert detector_step(value, update, shift) == value


@pytest.mark.parametrize("shift", [1, 4, 7])
def test_constant_negative_update_settles_one_unit_short(shift):
    # the floor of the arithmetic shift stops a falling value at d * 2^S + 2^S - 1
    value = 0
    for _ in range(200 << shift):
        value = detector_step(value, -40, shift)
    assert value == (-40 << shift) + (1 << shift) - 1


def test_updates_clamp_to_16_bits():
    unit = settled()
    cfg = config(restart_skew=0)
    decide(unit, cfg, skew_proposal(100000))
    assert unit.detectors[KIND_SKEW][1] == 32767
    assert unit.detectors[KIND_SKEW][2] == -32767


def test_full_step_update_of_mean_removed_residual():
    unit = settled()
    cfg = config(restart_offset=0, restart_gain=0, restart_skew=0, mu_shift_max=0x888)
    resid = [[0] * M for _ in range(3)]
    fraction = 20 - BUILD.code_width
    resid[KIND_OFFSET] = [(c << fraction) + (5 << fraction) for c in range(M)]
    resid[KIND_GAIN][4] = 3 << 19
    decide(unit, cfg, Proposal(resid=resid, held=[False] * 3))
    mean = sum(resid[KIND_OFFSET]) // M
    assert unit.detectors[KIND_OFFSET] == [(r - mean + (1 << (fraction - 1))) >> fraction
                                           for r in resid[KIND_OFFSET]]
    gain_mean = (3 << 19) // M
    assert unit.detectors[KIND_GAIN][4] == (((3 << 19) - gain_mean) + (1 << 19)) >> 20
    assert unit.detectors[KIND_GAIN][0] == ((-gain_mean) + (1 << 19)) >> 20


def test_excluded_channel_takes_zero():
    unit = settled()
    cfg = config(restart_skew=0)
    unit.detectors[KIND_SKEW][2] = 160
    excluded = [c == 2 for c in range(M)]
    decide(unit, cfg, skew_proposal(40), excluded=excluded)
    assert unit.detectors[KIND_SKEW][2] == 160 - 10
    assert unit.detectors[KIND_SKEW][1] > 0


@pytest.mark.parametrize("count, runs", [(15, False), (31, True), (0, False)])
def test_detectors_run_only_above_restart_shift(count, runs):
    unit = settled(count)
    cfg = config(restart_skew=0)
    unit.detectors[KIND_SKEW] = [7] * M
    decide(unit, cfg, skew_proposal(40))
    if runs:
        assert unit.detectors[KIND_SKEW][1] == by_hand(7, 40, 4)
    else:
        assert unit.detectors[KIND_SKEW] == [0] * M


def test_held_or_disabled_kind_keeps_its_detectors():
    cfg = config(restart_skew=0)
    unit = settled()
    unit.detectors[KIND_SKEW] = [7] * M
    proposal = skew_proposal(40)
    proposal.held[KIND_SKEW] = True
    decide(unit, cfg, proposal)
    assert unit.detectors[KIND_SKEW] == [7] * M
    unit = settled()
    unit.detectors[KIND_SKEW] = [7] * M
    decide(unit, config(restart_skew=0, kind_en=0xB), skew_proposal(40))
    assert unit.detectors[KIND_SKEW] == [7] * M


def test_no_update_without_rows_8_to_10():
    cfg = config(restart_skew=0)
    unit = settled()
    decide(unit, cfg, skew_proposal(40), valid=False)
    assert unit.detectors[KIND_SKEW] == [0] * M
    decide(unit, cfg, skew_proposal(40))
    first = list(unit.detectors[KIND_SKEW])
    # the check window fails: row 4 takes no limits
    outcome = decide(unit, cfg, skew_proposal(40), metric=5000)
    assert outcome.event.row == 4
    assert unit.detectors[KIND_SKEW] == first


def test_adaptation_start_clears_the_detectors():
    unit = settled()
    decide(unit, config(restart_skew=0), skew_proposal(40))
    unit.adaptation_started()
    assert unit.detectors[KIND_SKEW] == [0] * M and unit.acquisition == [0, 0, 0]


# restart

def run_until_restart(unit, cfg, value, limit=40):
    values = []
    for _ in range(limit):
        outcome = decide(unit, cfg, skew_proposal(value))
        values.append(outcome)
        if outcome.event.restart[KIND_SKEW]:
            break
    return values


def test_restart_then_full_step():
    unit = settled()
    cfg = config(restart_skew=16, check_shift=15)
    expected = 0
    total = 0
    outcomes = run_until_restart(unit, cfg, 40)
    for index, outcome in enumerate(outcomes[:-1]):
        expected = by_hand(expected, 40, 4)
        result = outcome.limits[KIND_SKEW]
        total += result.delta[1]
        # 40 units at u = 5 are 1.25 units a window, carried exactly by the remainder
        assert outcome.event.row == 9 and result.delta[1] in (1, 2)
        assert (total << 16) + result.remainders[1] == (index + 1) * 5 << 14
    assert by_hand(expected, 40, 4) > 16 << 4 >= expected
    assert len(outcomes) == 8
    last = outcomes[-1].event
    assert last.restart == [False, False, True] and last.row == 9 and last.confirm
    assert unit.acquisition == [31, 31, 0]
    assert unit.detectors[KIND_SKEW] == [0] * M and unit.remainders[KIND_SKEW] == [0] * M

    # the check window of the restart's commit limits with a count of zero
    outcome = decide(unit, cfg, skew_proposal(40))
    assert outcome.event.confirm and outcome.limits[KIND_SKEW].shift == 0
    assert outcome.limits[KIND_SKEW].delta[1] == 40 and outcome.limits[KIND_SKEW].delta[2] == -40
    assert unit.acquisition[KIND_SKEW] == 1
    outcome = decide(unit, cfg, skew_proposal(40))
    assert outcome.limits[KIND_SKEW].shift == 1 and outcome.limits[KIND_SKEW].delta[1] == 20


def test_offsets_never_run_at_a_largest_shift_of_restart_shift():
    # with the offsets' field at RESTART_SHIFT, u never exceeds S
    unit = settled(65535)
    unit.detectors[KIND_OFFSET] = [1000] * M
    resid = [[c << 12 for c in range(M)], [0] * M, [0] * M]
    outcome = decide(unit, config(restart_offset=1, mu_shift_max=0xAA4), Proposal(resid=resid, held=[False] * 3))
    assert unit.detectors[KIND_OFFSET] == [0] * M and not outcome.event.restart[KIND_OFFSET]


def test_offsets_never_restart_at_the_reset_values():
    # RESTART_OFFSET resets to 0, which turns the restart off while the detectors run
    unit = settled(65535)
    unit.detectors[KIND_OFFSET] = [1000] * M
    resid = [[c << 12 for c in range(M)], [0] * M, [0] * M]
    for _ in range(4):
        outcome = decide(unit, config(), Proposal(resid=resid, held=[False] * 3))
        assert not outcome.event.restart[KIND_OFFSET]
    assert any(unit.detectors[KIND_OFFSET]) and unit.acquisition[KIND_OFFSET] > 0


def test_restart_after_row_10_and_log_entry():
    unit = settled()
    cfg = config(restart_skew=1, skew_step=0)
    unit.detectors[KIND_SKEW][1] = 15 << 4
    outcome = decide(unit, cfg, skew_proposal(40))
    assert outcome.event.row == 10 and outcome.event.restart[KIND_SKEW]
    assert unit.acquisition[KIND_SKEW] == 0
    log = EventLog(BUILD, lambda cycle: 0)
    log.coef_events(100, outcome.event)
    log.run_until(200)
    assert [(cycle, code, chan) for cycle, code, chan, _ in log.written] == [(101, LOG_RESTART, 2)]


def test_limit_at_the_threshold_does_not_restart():
    # a constant update equal to the limit settles exactly at limit * 2^S
    unit = settled(1000)
    cfg = config(restart_skew=40, check_shift=15, mu_shift_max=0xF84)
    outcomes = run_until_restart(unit, cfg, 40, limit=400)
    assert not any(outcome.event.restart[KIND_SKEW] for outcome in outcomes)
    assert unit.detectors[KIND_SKEW][1] == 40 << 4
    outcome = decide(unit, cfg, skew_proposal(41))
    assert outcome.event.restart[KIND_SKEW]


def test_limit_of_zero_turns_restart_off():
    unit = settled(1000)
    cfg = config(restart_skew=0, check_shift=15)
    outcomes = run_until_restart(unit, cfg, 32767, limit=300)
    assert not any(outcome.event.restart[KIND_SKEW] for outcome in outcomes)
    assert unit.detectors[KIND_SKEW][1] == 32767 << 4


def test_each_kind_restarts_on_its_own_limit():
    unit = settled(1000)
    cfg = config(restart_offset=1, restart_gain=1, restart_skew=0, mu_shift_max=0x888)
    unit.detectors[KIND_OFFSET][3] = 100
    unit.detectors[KIND_GAIN][3] = -100
    unit.detectors[KIND_SKEW][3] = 10000
    zero = [0] * M
    outcome = decide(unit, cfg, Proposal(resid=[list(zero), list(zero), list(zero)], held=[False] * 3))
    assert outcome.event.restart == [True, True, False]
    assert unit.acquisition == [0, 0, 1000]
