import pytest

from sco_model.coef import (ACTION_COMMIT, ACTION_NONE, ACTION_ROLLBACK, ACTION_TABLE, CHECK_TIMEOUT,
                            KIND_GAIN, KIND_SKEW, LOG_ROLLBACK_METRIC, LOG_ROLLBACK_TIMEOUT, CoefUnit)
from sco_model.health import LOG_CHECK_REPEAT, EventLog
from sco_model.solver import Proposal

from test_coef import BUILD, M, config

BASELINE = 1000
WORSE = 2000
BETTER = 900


def proposal(skew=0, gain=0):
    resid = [[0] * M for _ in range(3)]
    resid[KIND_SKEW][1], resid[KIND_SKEW][2] = skew << 4, -skew << 4
    resid[KIND_GAIN][5], resid[KIND_GAIN][6] = gain << 20, -gain << 20
    return Proposal(resid=resid, held=[False] * 3)


def decide(unit, metric, valid=True, cfg=None, table_chan=None, value=300):
    return unit.decide(cfg or config(), True, False, valid, proposal(value), metric, table_chan=table_chan)


def committed(count=31, cfg=None, **values):
    # a unit whose solver commit of this decision point is under check
    unit = CoefUnit(BUILD)
    unit.acquisition = [count] * 3
    unit.rollbacks = 2
    outcome = unit.decide(cfg or config(), True, False, True, proposal(**(values or {"skew": 300})), BASELINE)
    assert outcome.event.action == ACTION_COMMIT
    return unit


def test_first_failure_repeats_and_logs():
    unit = committed()
    assert unit.check.fine and not unit.check.failed
    active = unit.active.copy()
    outcome = decide(unit, WORSE)
    event = outcome.event
    assert event.row == 4 and event.action == ACTION_NONE and event.check_repeat
    assert not event.rollback and not event.token and outcome.generation is None
    assert unit.check is not None and unit.check.failed
    assert unit.check.baseline == BASELINE and unit.check.age == 0
    assert unit.active == active and unit.rollbacks == 2
    assert outcome.limits == {}
    log = EventLog(BUILD, lambda cycle: 7)
    log.coef_events(50, event)
    log.run_until(60)
    assert log.written == [(51, LOG_CHECK_REPEAT, 0, 7)]


def test_second_failure_rolls_back():
    unit = committed()
    lastgood = unit.lastgood.copy()
    decide(unit, WORSE)
    outcome = decide(unit, WORSE)
    event = outcome.event
    assert event.row == 4 and event.action == ACTION_ROLLBACK and event.rollback_code == LOG_ROLLBACK_METRIC
    assert not event.check_repeat and event.token
    assert unit.check is None and unit.active == lastgood and unit.rollbacks == 3


def test_confirmation_in_the_second_window():
    unit = committed()
    decide(unit, WORSE)
    outcome = decide(unit, BETTER)
    event = outcome.event
    assert event.confirm and event.row == 9 and unit.rollbacks == 0
    assert unit.acquisition[KIND_SKEW] == 32
    # the new commit has its own check, so its first failure repeats again
    assert unit.check.fine and not unit.check.failed and unit.check.baseline == BETTER
    assert decide(unit, 5000).event.check_repeat


def test_repeat_keeps_the_age_and_times_out():
    unit = committed()
    assert decide(unit, 0, valid=False).event.row == 6
    assert unit.check.age == 1
    assert decide(unit, WORSE).event.check_repeat
    assert unit.check.age == 1
    for age in range(2, CHECK_TIMEOUT):
        assert decide(unit, 0, valid=False).event.row == 6 and unit.check.age == age
    outcome = decide(unit, 0, valid=False)
    assert outcome.event.rollback_code == LOG_ROLLBACK_TIMEOUT and unit.rollbacks == 2


def test_no_commit_while_repeated():
    unit = committed()
    decide(unit, WORSE)
    table = decide(unit, 0, valid=False, table_chan=3)
    assert table.event.row == 6 and table.event.action == ACTION_NONE
    assert unit.check.failed and not unit.check.table


@pytest.mark.parametrize("count, fine", [(15, False), (31, True), (1000, True)])
def test_fine_needs_check_shift(count, fine):
    unit = committed(count)
    assert unit.check.fine == fine
    outcome = decide(unit, WORSE)
    assert outcome.event.rollback == (not fine) and outcome.event.check_repeat == fine


def test_check_shift_register_sets_the_threshold():
    assert committed(15, cfg=config(check_shift=4)).check.fine
    assert not committed(31, cfg=config(check_shift=6)).check.fine
    assert committed(0, cfg=config(check_shift=0)).check.fine


def test_every_changed_kind_must_be_fine():
    unit = CoefUnit(BUILD)
    unit.acquisition = [0, 15, 31]
    unit.decide(config(), True, False, True, proposal(skew=300, gain=300), BASELINE)
    assert unit.check.updated == [KIND_GAIN, KIND_SKEW] and not unit.check.fine
    # a kind that does not change does not count
    unit = CoefUnit(BUILD)
    unit.acquisition = [0, 0, 31]
    unit.decide(config(), True, False, True, proposal(skew=300), BASELINE)
    assert unit.check.updated == [KIND_SKEW] and unit.check.fine


def test_software_commit_is_never_fine():
    unit = CoefUnit(BUILD)
    unit.acquisition = [1000] * 3
    cfg = config()
    unit.decide(cfg, False, False, True, None, BASELINE)
    unit.shadow.skew[1], unit.shadow.skew[2] = 5, -5
    unit.software_token(cfg, (False, False, False), commit=True)
    assert unit.check is not None and not unit.check.fine
    outcome = unit.decide(cfg, False, False, True, None, WORSE)
    assert outcome.event.rollback_code == LOG_ROLLBACK_METRIC and not outcome.event.check_repeat


def test_table_swap_is_never_fine():
    unit = CoefUnit(BUILD)
    unit.acquisition = [1000] * 3
    outcome = decide(unit, BASELINE, table_chan=2)
    assert outcome.event.action == ACTION_TABLE and unit.check.table and not unit.check.fine
    outcome = decide(unit, WORSE)
    assert outcome.event.rollback_code == LOG_ROLLBACK_METRIC and outcome.event.rollback_chan == 2


def test_repeated_fine_rollbacks_count_once_each():
    unit = CoefUnit(BUILD)
    unit.acquisition = [1000] * 3
    cfg = config(fault_rollbacks=2)
    events = []
    for metric in (BASELINE, WORSE, 3000, BASELINE, 1500, 2500):
        events.append(decide(unit, metric, cfg=cfg).event)
    assert [event.row for event in events] == [9, 4, 4, 9, 4, 4]
    assert [event.check_repeat for event in events] == [False, True, False, False, True, False]
    assert unit.rollbacks == 2 and events[-1].fault_rollbacks
