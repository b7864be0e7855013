import pathlib

import pytest

from sco_model.build import Build
from sco_model.cases import build_case, load_case
from sco_model.coef import ACTION_TABLE, cfg_reset
from sco_model.hist import LOG_RUN_GAP
from sco_model.tloop import TableLoop

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
NONE = [False] * 8


def queued_loop(channels):
    loop = TableLoop(Build(8, 12))
    loop.retired(channels)
    return loop, cfg_reset(12)


def arm(loop, cfg, decision, excluded=NONE):
    job = loop.arm(decision, cfg, True, False, excluded)
    return None if job is None else job.chan


def test_waiting_table_leaves_the_queued_choice():
    loop, cfg = queued_loop([5])
    assert arm(loop, cfg, 100) == 5
    loop.judged(200, valid=True)
    job = loop.spare_free(200, True)
    decision = 300
    while loop.decision_ahead(decision, 12) is None:
        decision += (1 << 12) + 4096 + 29
    loop.eligible(job, decision - 1, passed=True)
    # channel 5 is still queued, but its table waits, so the round robin after 5 takes 6
    assert loop.queue == 1 << 5 and loop.table_ready(decision - 1) == 5
    assert arm(loop, cfg, decision) == 6


def test_check_of_a_swap_keeps_the_channel_served():
    loop, cfg = queued_loop([3])
    span = loop.serve(3, 50)
    assert arm(loop, cfg, 100) == 0
    loop.judged(110, valid=False)
    # the swap is rolled back in cycle 200, so channel 3 is chosen from cycle 201 on
    loop.release(span, 200)
    assert arm(loop, cfg, 201) == 1
    loop.judged(205, valid=False)
    assert arm(loop, cfg, 207) == 3


@pytest.mark.parametrize("ending", ["abandoned", "invalid", "dropped", "verify fault"])
def test_channel_returns_when_its_run_or_table_ends(ending):
    loop, cfg = queued_loop([2])
    assert arm(loop, cfg, 100) == 2
    end = 150
    if ending == "abandoned":
        loop.abandoned(end)
    elif ending == "invalid":
        loop.judged(end, valid=False)
    elif ending == "dropped":
        loop.judged(140, valid=True)
        loop.drop_check(end, NONE, frozen=True, owner_change=False)
    else:
        loop.judged(140, valid=True)
        job = loop.spare_free(140, True)
        loop.eligible(job, end, passed=False)
        loop.free_rams(end)
    # served through the cycle that ends it, queued again from the next
    assert loop.served(2, end) and not loop.served(2, end + 1)
    if ending == "verify fault":
        # the RAMs are free in the cycle of the fault, which still serves the channel
        assert arm(loop, cfg, end + 1) == 3
        loop.judged(end + 5, valid=False)
        assert arm(loop, cfg, end + 7) == 2
    else:
        assert arm(loop, cfg, end + 2) == 2


def test_queue_of_the_cycle_before_the_decision_point():
    loop, cfg = queued_loop([])
    queue_before = loop.queue
    # a retire at decision point d is not seen by the run armed at d
    loop.retired([6])
    job = loop.arm(100, cfg, True, False, NONE, queue=queue_before)
    assert job.chan == 0 and loop.queue == 1 << 6


@pytest.fixture(scope="module")
def refresh_queue_case():
    return build_case(Build(4, 10), load_case(CASES / "core_refresh_queue.toml"))


def test_retired_channel_is_armed_once_per_attempt(refresh_queue_case):
    core = refresh_queue_case.core
    runs = [(cycle, record) for cycle, record in core.run_lines if not record.capture]
    chans = [record.chan for _, record in runs]
    # abandoned by the gap, dropped by the ownership change, swapped, then channel 3
    assert chans[:4] == [2, 2, 2, 3]
    assert runs[0][1].abandoned and runs[0][1].cause == LOG_RUN_GAP
    assert not runs[1][1].abandoned and not runs[2][1].abandoned
    assert [chan for _, chan in core.tloop.drops] == [2]
    assert runs[1][0] < core.tloop.drops[0][0] < runs[2][0]

    swaps = [record for record in core.windows if record.outcome.event.action == ACTION_TABLE]
    assert len(swaps) == 1 and swaps[0].outcome.table_committed == 2
    # the run armed at the eligibility decision point is channel 3's
    eligible = swaps[0].period.decision
    assert runs[3][0] > eligible and runs[2][0] < eligible
    assert core.tloop.queue == 0
