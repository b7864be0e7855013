import numpy as np
import pytest

from sco_model.build import Build
from sco_model.coef import ACTION_TABLE, cfg_reset
from sco_model.core import closed_loop
from sco_model.core_stimulus import Capture, HistRead, LogPop
from sco_model.health import FAULT_VERIFY, LOG_EXCLUDE_STUCK, LOG_FAULT_VERIFY
from sco_model.stimulus import Flip
from sco_model.hist import LOG_RUN_ABANDONED
from sco_model.period import PHASE_ACCUM, Sequencer
from sco_model.stimulus import Ctrl
from sco_model.tables import WRITER_NONE, WRITER_SOLVER
from sco_model.tloop import PROGRAM, TableLoop, eligibility_count, table_bound

from test_core import TRAFFIC, draw_plant
from test_health_exclusion import drive, start

# E of the table loop by N (rows) and W = 10, 12, 16, 18 (columns)
ELIGIBILITY = {10: (64, 18, 3, 2), 12: (252, 66, 6, 3), 14: (1005, 258, 18, 6)}
WINDOWS = (10, 12, 16, 18)


@pytest.mark.parametrize("code_width", sorted(ELIGIBILITY))
def test_eligibility_count_matches_the_table(code_width):
    counted = tuple(eligibility_count(code_width, w) for w in WINDOWS)
    assert counted == ELIGIBILITY[code_width]
    for w, count in zip(WINDOWS, counted):
        exact = 1 + -(-table_bound(code_width) // ((1 << w) + 29))
        assert count == exact


@pytest.mark.parametrize("code_width", sorted(ELIGIBILITY))
@pytest.mark.parametrize("window_log2", WINDOWS)
def test_credit_gives_the_eligibility_decision_point(code_width, window_log2):
    build = Build(16, code_width)
    loop = TableLoop(build)
    cfg = cfg_reset(code_width)
    job = loop.arm(1000, cfg, running=True, frozen=False, excluded=[False] * 16)
    loop.judged(2000, valid=True)
    assert loop.spare_free(2000, True) is job and job.d0 == 2000
    period = (1 << window_log2) + 4096 + 29
    decision = 1000 + period
    count = 0
    while True:
        count += 1
        if loop.decision_ahead(decision, window_log2) is not None:
            break
        decision += period
    assert count == ELIGIBILITY[code_width][WINDOWS.index(window_log2)]
    assert loop.free_at(decision - 1) and not loop.free_at(decision - 2)


def test_credit_follows_the_window_of_each_period():
    build = Build(16, 12)
    loop = TableLoop(build)
    loop.arm(10, cfg_reset(12), True, False, [False] * 16)
    loop.judged(20, True)
    loop.spare_free(20, True)
    # d1 adds nothing, then 2^18 + 29 is enough at N = 12 with one W = 16 period before it
    assert loop.decision_ahead(100, 18) is None
    assert loop.decision_ahead(200, 16) is None
    assert loop.decision_ahead(300, 18) is not None


def test_run_arming_order_with_a_retire_queue():
    build = Build(8, 12)
    loop = TableLoop(build)
    cfg = cfg_reset(12)
    none = [False] * 8
    order = []

    def arm_and_finish(decision, excluded=none):
        job = loop.arm(decision, cfg, True, False, excluded)
        order.append(job.chan)
        loop.judged(decision + 10, valid=False)

    arm_and_finish(100)
    loop.retired([5, 2])
    arm_and_finish(200)
    arm_and_finish(300)
    loop.confirmed(2)
    arm_and_finish(400)
    excluded = list(none)
    excluded[5] = excluded[3] = True
    arm_and_finish(500, excluded)
    loop.confirmed(5)
    arm_and_finish(600)
    # queued channels first, lowest first, then round robin after the previous run
    assert order == [0, 2, 2, 5, 6, 7]
    assert loop.queue == 0


def test_arming_conditions():
    build = Build(8, 12)
    cfg = cfg_reset(12)
    none = [False] * 8
    loop = TableLoop(build)
    assert loop.arm(10, cfg, running=False, frozen=False, excluded=none) is None
    assert loop.arm(10, cfg, running=True, frozen=True, excluded=none) is None
    assert loop.arm(10, dict(cfg, kind_en=7), running=True, frozen=False, excluded=none) is None
    assert loop.arm(10, cfg, True, False, [True, False] + [False] * 6).chan == 1
    # the RAMs stay with a valid run until its eligibility
    loop.judged(20, valid=True)
    assert loop.arm(30, cfg, True, False, none) is None


def test_ahead_accum_is_the_tap_phase_26_cycles_later():
    sequencer = Sequencer()
    period = sequencer.start(100, 10)
    for cycle in range(60, period.decision - 30):
        expected = period.state(cycle + 26)["phase"] == PHASE_ACCUM
        assert period.ahead_accum(cycle) == expected


# core level, (4, 10) build: a run of 2^14 samples is 2048 frames, E = 3 at W = 16

TABLE_CFG = {"run_log2": 14, "distinct_min": 64}


@pytest.fixture(scope="module")
def table_loop_run():
    build = Build(4, 10)
    plant = draw_plant(build, 3)
    return closed_loop(build, plant, TRAFFIC, 16, 5, cfg=TABLE_CFG)


def test_table_swap_at_the_eligibility_decision_point(table_loop_run):
    core = table_loop_run
    decisions = [record.period.decision for record in core.windows]
    armed = decisions[0]

    # start in the decision point's cycle, 512 clear cycles, then 2048 counted frames
    first_done, record = core.run_lines[0]
    assert record.chan == 0 and not record.abandoned and record.samples == 1 << 14
    assert first_done == armed + 512 + 1 + 2047 + 4
    program, chan, _ = core.table_programs[0]
    assert (program, chan) == (first_done + 2, 0)

    # d1 is the next decision point, and the credit reaches the bound at the third
    rows = [(record.outcome.event.row, record.outcome.event.action) for record in core.windows]
    assert rows[3] == (8, ACTION_TABLE)
    assert all(action != ACTION_TABLE for _, action in rows[:3])
    assert eligibility_count(10, 16) == 3

    # the next run takes channel 1, armed at the swap, and waits for the swap's confirmation
    second_done, second = core.run_lines[1]
    assert second.chan == 1
    assert second_done == decisions[3] + 512 + 1 + 2047 + 4


def test_table_content_is_in_the_swapped_set(table_loop_run):
    core = table_loop_run
    _, _, trace = core.table_programs[0]
    generation = core.tokens[-1][1]
    build = core.build
    table = generation.set_of[0] * build.lanes_per_channel
    deltas = core.tables.entries[table] & 0xFF
    deltas = np.where(deltas >= 128, deltas - 256, deltas)
    assert list(deltas) == list(trace.delta)
    assert (generation.valid >> generation.set_of[0]) & 1


def test_drop_on_exclusion():
    build = Build(4, 10)
    plant = draw_plant(build, 3)
    core = start(build, 16, cfg=TABLE_CFG)
    drive(core, plant, 72500)
    job = core.tloop.job
    assert job is not None and job.chan == 0 and job.state == PROGRAM
    assert core.tables.tag == WRITER_SOLVER

    # channel 0 sticks, and the exclusion drops the table in the cycle the mask shows it
    switch = core.cycle
    drive(core, plant, 3000, stuck={0: 511})
    event = switch + 1027
    assert core.exclusions[0] == (event, LOG_EXCLUDE_STUCK, [0])
    assert core.tloop.drops == [(event + 1, 0)]
    assert core.tables.tag == WRITER_NONE and not core.tables.verified
    assert core.tloop.job is None and core.tloop.free_at(event + 2)
    drive(core, plant, 2 * 69661)
    assert all(record.outcome.event.action != ACTION_TABLE for record in core.windows)


def test_ownership_change_abandons_the_run():
    build = Build(4, 10)
    plant = draw_plant(build, 3)
    core = start(build, 16, cfg=TABLE_CFG)
    drive(core, plant, 69661 + 600)
    assert core.hist.busy
    core.command(Ctrl(False, False, False, False))
    stop = core.cycle
    drive(core, plant, 100)
    done, record = core.run_lines[0]
    assert done == stop + 1 and record.abandoned and record.cause == LOG_RUN_ABANDONED
    assert core.tloop.job is None and core.tloop.free_at(done + 1)
    core.log.run_until(core.cycle)
    assert (done + 2, LOG_RUN_ABANDONED, 0) in [(c, code, chan) for c, code, chan, _ in core.log.written]


def test_capture_and_readback():
    build = Build(4, 10)
    plant = draw_plant(build, 4)
    core = start(build, 12, cfg={"run_log2": 14}, adapt=False)
    drive(core, plant, 100)
    core.command(Capture(2))
    drive(core, plant, 8221 * 2)
    done, record = core.run_lines[0]
    assert record.capture and record.chan == 2 and record.samples == 1 << 14
    assert core.irq_events().get(done, 0) & (1 << 10)

    counts = core.hist.rams[0]
    read = HistRead(0, 300)
    core.command(read)
    drive(core, plant, 4)
    assert read.expected == int(counts[600]) | int(counts[601]) << 32
    assert sum(core.hist.rams[0]) == 1 << 11


def test_vectors_lines_of_a_capture():
    build = Build(4, 10)
    plant = draw_plant(build, 4)
    core = start(build, 12, cfg={"run_log2": 14}, adapt=False)
    drive(core, plant, 100)
    core.command(Capture(1))
    drive(core, plant, 8221)
    core.command(LogPop())
    drive(core, plant, 100)
    core.finish()
    lines = core.event_lines()
    assert any(line.startswith("run ") for line in lines)
    assert lines[0].startswith("exclude 0") or any(line == "exclude 0 0" for line in lines)


def test_verify_fault_of_a_solver_table():
    build = Build(4, 10)
    plant = draw_plant(build, 3)
    core = start(build, 16, cfg=TABLE_CFG)
    drive(core, plant, 72500)
    job = core.tloop.job
    assert job.state == PROGRAM and job.started
    # a parity flip in the written spare fails its pass, judged before the eligibility point
    core.command(Flip(core.tables.spare * build.lanes_per_channel, 700, 8))
    drive(core, plant, 3 * 69661)
    eligible = core.windows[3].period.decision
    assert core.tloop.verify_faults == [(eligible - 1, 0)]
    core.log.run_until(core.cycle)
    faults = [(c, chan) for c, code, chan, _ in core.log.written if code == LOG_FAULT_VERIFY]
    assert faults == [(eligible, 0)]
    assert eligible in core.faults.rises and core.faults.bits == 1 << FAULT_VERIFY
    assert core.windows[3].outcome.event.row != 8
    assert not core.running and core.tloop.waiting is None


@pytest.mark.parametrize("window_log2, gaps", [(10, False), (12, True)])
def test_block_counting_matches_the_cycle_model(window_log2, gaps):
    build = Build(4, 10)
    results = []
    for fast in (True, False):
        plant = draw_plant(build, 11)
        core = start(build, window_log2, cfg={"run_log2": 15, "distinct_min": 64})
        core.hist_fast = fast
        drive(core, plant, 9000 if gaps else 6000)
        if gaps:
            lanes = build.lanes
            codes, overrange = plant.convert(TRAFFIC, core.sample, 40 * lanes)
            valid = np.ones(40, bool)
            valid[17] = False
            core.advance(codes.reshape(40, lanes), valid, overrange.reshape(40, lanes))
            core.sample += 40 * lanes
        drive(core, plant, 4 * (1 << window_log2) + 20000)
        results.append((core.run_lines, core.hist.rams.copy(), core.hist.known.copy()))
    (lines_fast, rams_fast, known_fast), (lines_step, rams_step, known_step) = results
    assert lines_fast == lines_step
    assert [record.abandoned for _, record in lines_fast][:2] == ([True, False] if gaps else [False])
    assert (known_fast == known_step).all()
    assert (rams_fast[known_fast] == rams_step[known_step]).all()
