import numpy as np

from sco_model.period import (PHASE_ACCUM, PHASE_SETTLE, PHASE_SOLVE, PHASE_TRANSIT, PHASE_WAIT,
                              Sequencer, decision_points, schedule)


def test_period_length_without_gaps():
    periods = schedule(np.ones(40000, bool), 10)
    decisions = [period.decision for period in periods if period.decision < 40000]
    assert periods[0].settle0 == 0
    assert np.all(np.diff(decisions) == (1 << 10) + 4096 + 29)


def test_settle_waits_for_a_valid_frame():
    valid = np.ones(20000, bool)
    first = schedule(valid, 10)[0]
    valid[first.decision + 28:first.decision + 128] = False
    periods = schedule(valid, 10)
    assert periods[1].settle0 == first.decision + 128
    # frames after settle 0 count whether or not they are valid
    valid[periods[1].settle0 + 5] = False
    assert schedule(valid, 10)[1].decision == periods[1].decision


def test_period_fields():
    sequencer = Sequencer()
    period = sequencer.start(100, 10)
    assert period.state(99)["phase"] == PHASE_WAIT
    assert period.state(100) == dict(phase=PHASE_SETTLE, count=0, settle0=True, half_last=False,
                                     window_last=False, decision=False, window_log2=10, window_index=0)
    assert period.state(102)["phase"] == PHASE_ACCUM and period.state(102)["count"] == 0
    assert period.state(102 + 511)["half_last"]
    last = period.state(102 + 1023)
    assert last["window_last"] and last["window_index"] == 0
    solve = period.state(102 + 1024)
    assert solve["phase"] == PHASE_SOLVE and solve["count"] == 0 and solve["window_index"] == 1
    assert period.state(period.decision)["decision"] and period.state(period.decision)["count"] == 4095
    transit = period.state(period.decision + 27)
    assert transit["phase"] == PHASE_TRANSIT and transit["count"] == 26
    sequencer.close()
    assert sequencer.wait_start == period.decision + 28
    assert sequencer.state(period.decision + 28)["phase"] == PHASE_WAIT


def test_decision_points_follow_resets_and_window_changes():
    cycles = list(range(30000))
    valid = [True] * 30000
    points = decision_points(cycles, valid, [[0, None]], [(0, 10)])
    assert points[0] == 28 + 2 + 1024 + 4095
    # W read at the decision point sets the next period
    changed = decision_points(cycles, valid, [[0, None]], [(0, 10), (100, 11)])
    assert changed[1] - changed[0] == 2048 + 4096 + 29
    # a reset abandons the period in progress
    reset = decision_points(cycles[:3000] + list(range(3010, 30000)), valid[:3000] + [True] * 26990,
                            [[0, 3000], [3010, None]], [(0, 10)])
    assert reset[0] == 3010 + 28 + 2 + 1024 + 4095
