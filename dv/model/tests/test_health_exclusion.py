from types import SimpleNamespace

import numpy as np
import pytest

from sco_model.build import Build
from sco_model.coef import cfg_reset
from sco_model.core import CoreModel
from sco_model.core_stimulus import ExcludeClear
from sco_model.health import (FAULT_EXCLUSION, LOG_DEPTH, LOG_EXCLUDE_DEAD, LOG_EXCLUDE_STUCK,
                              LOG_FAULT_EXCLUSION, LOG_RUN_FEW_CODES, LOG_RUN_RAIL,
                              LOG_WINDOW_EXCLUSION, LOG_WINDOW_SPREAD, dead_test, log_fifo,
                              WindowEvents, run_verdict, stuck_channels, window_verdict)
from sco_model.hist import LOG_RUN_GAP, RunRecord
from sco_model.stats import STAT_SQUARE, STAT_SUM
from sco_model.period import SNAP_READY, VERDICT_BUDGET
from sco_model.stimulus import CfgSet, Ctrl

from test_core import TRAFFIC, draw_plant

THRESHOLD = 1024


def drive(core, plant, frames, stuck=None, first_stuck=0):
    """Plant frames, with the lanes of the channels in ``stuck`` held at a code from frame
    ``first_stuck`` of this call on."""
    build = core.build
    lanes = build.lanes
    sample = getattr(core, "sample", 0)
    done = 0
    while done < frames:
        count = min(4096, frames - done)
        codes, overrange = plant.convert(TRAFFIC, sample, count * lanes)
        codes = codes.reshape(count, lanes)
        overrange = overrange.reshape(count, lanes)
        for chan, code in (stuck or {}).items():
            rows = np.arange(done, done + count) >= first_stuck
            lane = np.arange(lanes) % build.channels == chan
            codes[np.ix_(rows, lane)] = code
        core.advance(codes, np.ones(count, bool), overrange)
        sample += count * lanes
        done += count
    core.sample = sample


def start(build, window_log2, cfg=None, adapt=True, strict=False):
    core = CoreModel(build, keep_output=False)
    core.strict_timing = strict
    core.command(CfgSet("window_log2", window_log2))
    for name, value in (cfg or {}).items():
        core.command(CfgSet(name, value))
    core.command(Ctrl(adapt, False, False, False))
    return core


def written(core, code):
    core.log.run_until(core.cycle)
    return [(cycle, chan) for cycle, entry, chan, _ in core.log.written if entry == code]


# unit rules

def test_stuck_rule_needs_a_healthy_lane_of_another_channel():
    chan = [0, 1, 2, 3] * 8
    stuck = [c == 2 for c in chan]
    assert stuck_channels(stuck, chan, [False] * 4, 4) == [2]
    assert stuck_channels([True] * 32, chan, [False] * 4, 4) == []
    partly = list(stuck)
    partly[6] = False
    assert stuck_channels(partly, chan, [False] * 4, 4) == []
    # the only other healthy channel is excluded
    others = [c in (1, 2) for c in chan]
    assert stuck_channels(others, chan, [True, False, False, True], 4) == []
    assert stuck_channels(stuck, chan, [False, False, True, False], 4) == [2]


def full_snapshot(build, means, powers, window_log2):
    # slot sums whose moments are exactly the given means (2^-8 LSB) and powers (2^-16)
    shift = (build.lanes_per_channel.bit_length() - 1) + window_log2 + 2
    full = []
    for mean, power in zip(means, powers):
        row = [0] * 8
        row[STAT_SUM] = mean << shift
        row[STAT_SQUARE] = power + mean * mean
        full.append(row)
    return full


def test_dead_channel_agreement_and_spread():
    build = Build(8, 12)
    cfg = cfg_reset(12)
    included = [True] * 8
    powers = [1 << 30] * 8
    powers[5] = (1 << 30) >> 8
    full = full_snapshot(build, [0] * 8, powers, 16)
    assert dead_test(build, cfg, full, included, 16) == ([5], True)

    # one slot off by more than PLAUS_GAIN disagrees
    powers[2] = (1 << 30) - ((1 << 30) >> 2)
    full = full_snapshot(build, [0] * 8, powers, 16)
    assert dead_test(build, cfg, full, included, 16) == ([5], False)

    # slot means are not compared
    powers[2] = 1 << 30
    means = [0] * 8
    means[3] = 9 * cfg["plaus_offset"] << (20 - 12)
    full = full_snapshot(build, means, powers, 16)
    assert dead_test(build, cfg, full, included, 16) == ([5], True)

    # an excluded slot is no candidate
    included[5] = False
    full = full_snapshot(build, [0] * 8, powers, 16)
    assert dead_test(build, cfg, full, included, 16) == ([], False)


def test_run_verdict_order():
    cfg = cfg_reset(10)
    good = RunRecord(samples=1 << 14, distinct=600, rail_low=100, rail_high=156)
    assert run_verdict(good, 14, cfg) == 0
    assert run_verdict(RunRecord(samples=1 << 14, distinct=511, rail_low=300), 14, cfg) == LOG_RUN_FEW_CODES
    assert run_verdict(RunRecord(samples=1 << 14, distinct=512, rail_high=257), 14, cfg) == LOG_RUN_RAIL
    abandoned = RunRecord(abandoned=True, cause=LOG_RUN_GAP, distinct=3)
    assert run_verdict(abandoned, 14, cfg) == LOG_RUN_GAP


def entry(cycle, code=0x18, chan=0):
    return (cycle, code, chan, 0)


def test_log_fifo_overflow_and_pop_at_the_same_edge():
    pushes = [entry(cycle, chan=cycle % 16) for cycle in range(LOG_DEPTH)]
    pushes.append(entry(40, 0x19))
    pushes.append(entry(41, 0x1a))
    changes, lost, kept = log_fifo(pushes, pops=[40], overflow_clears=[])
    # the push at the edge of a pop is kept and sets no overflow
    assert 40 in kept and lost == [41]
    state = {cycle: (count, overflow) for cycle, count, overflow, _ in changes}
    assert state[LOG_DEPTH] == (LOG_DEPTH, False)
    assert state[41] == (LOG_DEPTH, False)
    assert state[42] == (LOG_DEPTH, True)
    assert changes[-1][3] == (0x18, 1, 0)

    # overflow clear and a drop at the same edge: the drop wins
    changes, lost, _ = log_fifo(pushes, pops=[40], overflow_clears=[41, 50])
    state = {cycle: (count, overflow) for cycle, count, overflow, _ in changes}
    assert state[42] == (LOG_DEPTH, True)
    assert state[51] == (LOG_DEPTH, False)

    # a pop of an empty log does nothing and the push of that edge stays
    changes, lost, kept = log_fifo([entry(5)], pops=[5, 9], overflow_clears=[])
    assert kept == [5] and not lost
    assert [(c, n) for c, n, _, _ in changes] == [(6, 1), (10, 0)]


# stuck channels at the core level

def test_stuck_channel_from_power_up():
    build = Build(4, 10)
    core = start(build, 10)
    plant = draw_plant(build, 5)
    drive(core, plant, 4 * 5149, stuck={2: 700})

    # run 1024 reached by frame 1024, stuck_o from cycle 1026, registered, then excluded
    assert core.exclusions[0] == (1027, LOG_EXCLUDE_STUCK, [2])
    assert written(core, LOG_EXCLUDE_STUCK) == [(1028, 2)]
    assert (1028, 0b0100) in core.mask_changes
    assert not core.faults.bits

    # the window that saw the change is invalid, later windows leave slot 2 out
    assert core.windows[0].verdict.reason == LOG_WINDOW_EXCLUSION
    assert core.windows[1].verdict.valid
    active = core.coef.active
    assert (active.offset[2], active.gain[2], active.skew[2]) == (0, 131072, 0)
    assert any(record.outcome.event.row == 9 for record in core.windows)
    assert sum(active.skew) == 0 and sum(active.offset) == 0


def test_stuck_channel_after_convergence_keeps_neighbours():
    build = Build(4, 10)
    plant = draw_plant(build, 6)
    core = start(build, 10)
    drive(core, plant, 6 * 5149)
    converged = core.coef.active.copy()
    switch = core.cycle
    drive(core, plant, 3 * 5149, stuck={1: 300})

    assert core.exclusions[0] == (switch + 1027, LOG_EXCLUDE_STUCK, [1])
    active = core.coef.active
    assert (active.offset[1], active.gain[1], active.skew[1]) == (
        converged.offset[1], converged.gain[1], converged.skew[1])
    for chan in (0, 2, 3):
        assert abs(active.gain[chan] - converged.gain[chan]) < 512
        assert abs(active.offset[chan] - converged.offset[chan]) < 16


def test_second_exclusion_raises_the_fault():
    build = Build(4, 10)
    core = start(build, 10)
    plant = draw_plant(build, 7)
    drive(core, plant, 500, stuck={1: 100})
    drive(core, plant, 2000, stuck={1: 100, 3: 900})

    assert [event[0] for event in core.exclusions] == [1027, 1527]
    assert written(core, LOG_EXCLUDE_STUCK) == [(1028, 1), (1528, 3)]
    assert written(core, LOG_FAULT_EXCLUSION) == [(1529, 3)]
    assert core.faults.bits == 1 << FAULT_EXCLUSION
    assert core.faults.rises == [1528]
    assert not core.running

    # exclude and fault bits show from the edge, log entries in their own cycles
    irq = core.irq_events()
    exclude, log, fault = 1 << 7, 1 << 1, 1 << 0
    assert irq[1028] == exclude | log
    assert irq[1528] == exclude | fault | log
    assert irq[1529] == log


def test_exclusion_clear_while_the_channel_is_stuck():
    build = Build(4, 10)
    core = start(build, 10)
    plant = draw_plant(build, 8)
    drive(core, plant, 1100, stuck={2: 650})
    core.command(ExcludeClear(0b0100))
    drive(core, plant, 100, stuck={2: 650})
    # the stuck test excludes the channel at the edge of the clear, so the bit stays set
    assert core.mask_changes[-1] == (1028, 0b0100)
    assert len(core.exclusions) == 1


def test_exclusion_clear_at_the_last_stuck_flag():
    build = Build(4, 10)
    core = start(build, 10, cfg={"stuck_threshold": 8})
    plant = draw_plant(build, 8)
    drive(core, plant, 100)
    drive(core, plant, 12, stuck={1: 21})
    drive(core, plant, 2)
    # the flags registered in the cycle before still show the channel stuck
    core.command(ExcludeClear(0b0010))
    drive(core, plant, 10)
    clear = 114
    assert core.exclusions == [(111, LOG_EXCLUDE_STUCK, [1])]
    assert core.mask_changes[-1] == (112, 0b0010)
    core.command(ExcludeClear(0b0010))
    drive(core, plant, 10)
    assert core.mask_changes[-1] == (clear + 11, 0)
    assert len(core.exclusions) == 1


def test_two_channels_stuck_together():
    build = Build(4, 10)
    core = start(build, 10)
    plant = draw_plant(build, 9)
    drive(core, plant, 1200, stuck={3: 10, 1: 20})
    assert core.exclusions[0] == (1027, LOG_EXCLUDE_STUCK, [1, 3])
    assert written(core, LOG_FAULT_EXCLUSION) == [(1030, 1)]


# dead channels at the core level

def test_dead_channel_is_excluded_by_the_verdict():
    build = Build(4, 10)
    plant = draw_plant(build, 10)
    plant.dead = (3,)
    core = start(build, 12, cfg={"oob_ratio": 1023})
    drive(core, plant, 2 * 8221 + 64)
    first = core.windows[0]
    assert first.verdict.reason == LOG_WINDOW_EXCLUSION and first.verdict.dead == [3]
    done = first.period.slot(core.verdict_slot)
    assert core.exclusions[0] == (done, LOG_EXCLUDE_DEAD, [3])
    assert (done + 1, 0b1000) in core.mask_changes
    assert written(core, LOG_EXCLUDE_DEAD) == [(done + 1, 3)]
    assert core.windows[1].verdict.valid


def test_dead_channel_in_vectors():
    build = Build(4, 10)
    plant = draw_plant(build, 10)
    plant.dead = (3,)
    core = start(build, 12, cfg={"oob_ratio": 1023}, strict=True)
    drive(core, plant, 2 * 8221 + 64)
    first = core.windows[0]
    done = first.period.slot(VERDICT_BUDGET - 1)
    core.log.run_until(core.cycle)
    lines = core.event_lines()
    assert f"done {done}" in lines
    assert f"log {done + 1} {LOG_EXCLUDE_DEAD:02x} 3 1" in lines
    assert f"exclude {done + 1} 8" in lines
    # the interrupt of the verdict goes on its own line, the exclusion's stays on the irq line
    assert f"irq {done + 1} 82" in lines
    assert sum(line.startswith("done ") for line in lines) == len(core.windows)


def test_mask_change_just_before_the_verdict():
    build = Build(4, 10)
    plant = draw_plant(build, 11)
    core = start(build, 10, cfg={"stuck_threshold": 8}, strict=True)
    # the first solve slot starts at cycle 1026, and channel 2 is stuck 13 cycles before its verdict
    drive(core, plant, 1026 + 1000)
    drive(core, plant, 40, stuck={2: 77})
    drive(core, plant, 3200)
    first = core.windows[0]
    done = first.period.slot(VERDICT_BUDGET - 1)
    shown = core.mask_changes[-1][0]
    assert first.period.slot(SNAP_READY) < shown < done
    assert first.verdict.reason == LOG_WINDOW_EXCLUSION and not first.verdict.dead


def test_tone_near_nyquist_gives_spread_not_exclusion():
    build = Build(16, 12)
    cfg = cfg_reset(12)
    powers = [int((1 << 30) * (0.3 + 0.7 * abs(np.cos(0.21 * s)))) for s in range(16)]
    powers[7] = (1 << 30) >> 10
    full = full_snapshot(build, [0] * 16, powers, 16)
    candidates, agree = dead_test(build, cfg, full, [True] * 16, 16)
    assert candidates == [7] and not agree

    # the spread entry names the channel of the candidate slot, and the mask is left alone
    snapshot = SimpleNamespace(full=full, flags=[0] * 16)
    lanemap = list(range(15, -1, -1))
    verdict = window_verdict(build, cfg, snapshot, [True] * 16, 16, WindowEvents(), lanemap)
    assert (verdict.valid, verdict.reason, verdict.chan, verdict.dead) == (False, LOG_WINDOW_SPREAD, 8, None)
    powers[3] = powers[7]
    snapshot = SimpleNamespace(full=full_snapshot(build, [0] * 16, [1 << 30] * 3 + powers[3:4] + [1 << 30] * 12, 16),
                               flags=[0] * 16)
    verdict = window_verdict(build, cfg, snapshot, [True] * 16, 16, WindowEvents(), lanemap)
    assert (verdict.reason, verdict.dead) == (LOG_WINDOW_EXCLUSION, [12])


def test_software_commit_interrupts():
    from sco_model.stimulus import ShadowWrite, SwReq
    build = Build(4, 10)
    core = start(build, 10, adapt=False)
    plant = draw_plant(build, 12)
    drive(core, plant, 200)
    core.command(ShadowWrite(0, 1, 16))
    drive(core, plant, 1)
    core.command(ShadowWrite(0, 2, -16))
    drive(core, plant, 1)
    core.command(SwReq(commit=True))
    drive(core, plant, 400)
    token = core.tokens[-1][0]
    applied, commit, confirm = 1 << 11, 1 << 4, 1 << 6
    # no valid window since the last token, so the commit is confirmed at its token
    assert core.irq_events()[token] == applied | commit | confirm
    assert core.coef.active.offset[1:3] == [16, -16]
