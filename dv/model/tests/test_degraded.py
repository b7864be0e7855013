import pytest

from sco_model.build import Build
from sco_model.cases import build_case
from sco_model.coef import (ACTION_COMMIT, ACTION_TABLE, KIND_GAIN, KIND_OFFSET, KIND_SKEW,
                            LOG_ROLLBACK_CANCEL, CoefUnit, Event, cfg_reset)
from sco_model.health import (FAULT_BOUND, LOG_CHECK_REPEAT, LOG_FAULT_BOUND, LOG_KIND_BOUND, LOG_KIND_DEGRADED,
                              LOG_KIND_HOLD, LOG_RESTART, LOG_TABLE_RETIRE, LOG_WINDOW_GAP, EventLog)
from sco_model.core_top import status_word
from sco_model.regs import RegisterModel
from sco_model.solver import Proposal

FOUR = Build(4, 12)


def config(build=FOUR, **changes):
    cfg = cfg_reset(build.code_width)
    cfg.update(changes)
    return cfg


def proposal(build=FOUR, held=(False, False, False)):
    m = build.channels
    resid = [[0] * m for _ in range(3)]
    fraction = 20 - build.code_width
    for kind, unit in ((KIND_OFFSET, fraction), (KIND_GAIN, 20), (KIND_SKEW, 4)):
        resid[kind][0], resid[kind][2] = 50 << unit, -50 << unit
    return Proposal(resid=resid, held=list(held))


def mask(build, *channels):
    return [chan in channels for chan in range(build.channels)]


def decide(unit, excluded, build=FOUR, cfg=None, degraded_mask=None, **options):
    return unit.decide(cfg or config(build), True, False, True, options.pop("proposal", proposal(build)), 0,
                       excluded=excluded, degraded_mask=degraded_mask, **options)


def test_entry_holds_gain_and_skew_and_offsets_commit():
    unit = CoefUnit(FOUR)
    unit.acquisition = [3, 7, 9]
    outcome = decide(unit, mask(FOUR, 1))
    event = outcome.event
    assert unit.degraded and event.kind_degraded == [False, True, True]
    assert event.action == ACTION_COMMIT and unit.check.updated == [KIND_OFFSET]
    assert set(outcome.limits) == {KIND_OFFSET}
    assert unit.active.gain == [131072] * 4 and unit.active.skew == [0] * 4
    assert unit.active.offset[0] != 0
    assert event.kind_hold == [False, False, False] and unit.held == [False, False, False]


def test_log_codes_once_per_entry_and_exit():
    unit = CoefUnit(FOUR)
    unit.acquisition = [3, 7, 9]
    excluded = mask(FOUR, 1)
    events = [decide(unit, excluded).event for _ in range(3)]
    assert [event.kind_degraded for event in events] == [[False, True, True]] + [[False] * 3] * 2
    assert unit.acquisition[KIND_GAIN:] == [7, 9]
    # the hold ends at the first decision point after the mask has cleared
    outcome = decide(unit, mask(FOUR))
    assert not unit.degraded and outcome.event.kind_degraded == [False] * 3
    assert outcome.event.confirm and {KIND_GAIN, KIND_SKEW} <= set(unit.check.updated)
    assert unit.acquisition[KIND_GAIN:] == [7, 9]
    again = decide(unit, excluded).event
    assert again.kind_degraded == [False, True, True]
    log = EventLog(FOUR, lambda cycle: 0)
    log.coef_events(10, again)
    log.run_until(20)
    assert [(code, chan) for _, code, chan, _ in log.written] == [(LOG_KIND_DEGRADED, 1), (LOG_KIND_DEGRADED, 2)]


@pytest.mark.parametrize("build", [Build(16, 12), Build(8, 12)], ids=str)
def test_only_the_four_way_build(build):
    unit = CoefUnit(build)
    outcome = decide(unit, mask(build, 1), build=build)
    assert not unit.degraded and outcome.event.kind_degraded == [False] * 3
    assert {KIND_GAIN, KIND_SKEW} <= set(unit.check.updated)


def test_mask_of_cycle_before_the_decision_point():
    # included channels of cycle 3584 do not set the hold, the mask of cycle d - 1 does
    unit = CoefUnit(FOUR)
    decide(unit, mask(FOUR, 3), degraded_mask=mask(FOUR))
    assert not unit.degraded and KIND_GAIN in unit.check.updated
    unit = CoefUnit(FOUR)
    outcome = decide(unit, mask(FOUR), degraded_mask=mask(FOUR, 3))
    assert unit.degraded and outcome.event.kind_degraded == [False, True, True]
    assert unit.check.updated == [KIND_OFFSET]


def test_window_that_left_a_slot_out_holds_with_the_mask_clear():
    unit = CoefUnit(FOUR)
    outcome = decide(unit, mask(FOUR), window_included=[True, False, True, True])
    assert unit.degraded and outcome.event.kind_degraded == [False, True, True]
    assert unit.check.updated == [KIND_OFFSET]
    # the hold ends at the first window with every slot included and the mask clear
    outcome = decide(unit, mask(FOUR), window_included=[True] * 4)
    assert not unit.degraded and outcome.event.kind_degraded == [False] * 3
    assert {KIND_GAIN, KIND_SKEW} <= set(unit.check.updated)
    # every slot included is not enough while the mask has a bit set
    decide(unit, mask(FOUR), degraded_mask=mask(FOUR, 2), window_included=[True] * 4)
    assert unit.degraded


def test_slot_left_out_in_the_other_builds():
    build = Build(8, 12)
    unit = CoefUnit(build)
    decide(unit, mask(build), build=build, window_included=[slot != 5 for slot in range(8)])
    assert not unit.degraded and {KIND_GAIN, KIND_SKEW} <= set(unit.check.updated)


def test_hold_at_every_decision_point():
    unit = CoefUnit(FOUR)
    outcome = unit.decide(config(), False, False, False, None, 0, excluded=mask(FOUR, 2))
    assert outcome.event.row == 7 and unit.degraded and outcome.event.kind_degraded == [False, True, True]
    outcome = unit.decide(config(), False, False, False, None, 0, excluded=mask(FOUR))
    assert not unit.degraded


def test_kind_en_gates_the_hold():
    unit = CoefUnit(FOUR)
    outcome = decide(unit, mask(FOUR, 1), cfg=config(kind_en=0xB))
    assert unit.degraded and outcome.event.kind_degraded == [False, True, False]


def test_gating_state_kept_apart():
    unit = CoefUnit(FOUR)
    outcome = decide(unit, mask(FOUR, 1), proposal=proposal(held=(False, True, False)))
    event = outcome.event
    assert event.kind_hold == [False, True, False] and event.kind_degraded == [False, True, True]
    assert unit.held == [False, True, False] and unit.degraded_held == [False, True, True]
    outcome = decide(unit, mask(FOUR), proposal=proposal())
    assert outcome.event.confirm and unit.held == [False, False, False]
    assert unit.check.updated == [KIND_OFFSET, KIND_GAIN, KIND_SKEW]


def test_no_bound_hit_and_no_detector_under_the_hold():
    unit = CoefUnit(FOUR)
    unit.acquisition = [0, 1000, 1000]
    unit.detectors[KIND_SKEW] = [500] * 4
    outcome = decide(unit, mask(FOUR, 1), cfg=config(gain_step=0, skew_step=0, restart_skew=1))
    assert outcome.event.bound_hit == [False, False, False] and unit.bound_hits == [0, 0, 0]
    assert not outcome.event.restart[KIND_SKEW] and unit.detectors[KIND_SKEW] == [500] * 4


def test_tables_go_on():
    unit = CoefUnit(FOUR)
    outcome = decide(unit, mask(FOUR, 1), table_chan=0)
    assert outcome.event.action == ACTION_TABLE and unit.degraded


def test_reset_clears_the_hold():
    unit = CoefUnit(FOUR)
    decide(unit, mask(FOUR, 1))
    unit.reset()
    assert not unit.degraded and unit.degraded_held == [False] * 3


@pytest.mark.parametrize("build", [FOUR, Build(16, 12)], ids=str)
def test_status_degraded_field(build):
    model = RegisterModel(build)
    field = model.by_name["STATUS"].field("DEGRADED")
    assert (field.msb, field.lsb, field.access, field.reset) == (11, 11, "RO", 0)
    value, known = model.read_word("STATUS")
    assert known >> 11 & 1 and not value >> 11 & 1


def test_log_order_with_the_new_codes():
    event = Event(decision=True, kind_hold=[True, False, False], kind_degraded=[False, True, True],
                  bound_hit=[True, False, False], restart=[True, False, True], rollback=True,
                  rollback_code=LOG_ROLLBACK_CANCEL, check_repeat=True, retire=[False, True, False, False])
    log = EventLog(FOUR, lambda cycle: 0)
    log.fault(30, FAULT_BOUND)
    log.coef_events(30, event)
    log.window(30, LOG_WINDOW_GAP)
    log.run_until(60)
    assert [(cycle, code, chan) for cycle, code, chan, _ in log.written] == [
        (31, LOG_WINDOW_GAP, 0), (32, LOG_KIND_HOLD, 0), (33, LOG_KIND_DEGRADED, 1), (34, LOG_KIND_DEGRADED, 2),
        (35, LOG_KIND_BOUND, 0), (36, LOG_RESTART, 0), (37, LOG_RESTART, 2), (38, LOG_ROLLBACK_CANCEL, 0),
        (39, LOG_CHECK_REPEAT, 0), (40, LOG_TABLE_RETIRE, 1), (41, LOG_FAULT_BOUND, 0)]
    assert (LOG_KIND_DEGRADED, LOG_RESTART, LOG_CHECK_REPEAT) == (0x1C, 0x1D, 0x24)


# closed loop

TONES = {"kind": "multitone", "frequencies_mhz": [137.0, 571.0, 1013.0, 1447.0], "level_dbfs": -18.0,
         "phases": [0.3, 1.9, 4.1, 5.2]}


def loop_case(build, release):
    steps = [{"do": "cfg", "window_log2": 10}, {"do": "ctrl", "adapt_en": True},
             {"do": "windows", "count": 3, "signal": TONES},
             {"do": "plant", "stuck": [[1, 100]]}, {"do": "windows", "count": 3}]
    if release:
        # the stuck run must leave the ingress before the clear, or the channel is excluded again
        steps += [{"do": "plant", "release": [1]}, {"do": "windows", "count": 1}, {"do": "xclear", "mask": 2},
                  {"do": "windows", "count": 3}]
    spec = {"name": "degraded", "level": "core", "seed": 11, "step": steps,
            "plant": {"gain_error": [0.0005, 0.0, -0.0004, 0.0003], "offset_lsb": [0.3, 0.0, -0.25, 0.2],
                      "noise_lsb": 0.3}}
    return build_case(build, spec).core


def test_closed_loop_entry_log_and_status():
    core = loop_case(FOUR, release=False)
    written = [(code, chan) for _, code, chan, _ in core.log.written]
    assert written.count((LOG_KIND_DEGRADED, 1)) == 1 and written.count((LOG_KIND_DEGRADED, 2)) == 1
    assert written.index((0x18, 1)) < written.index((LOG_KIND_DEGRADED, 1)) < written.index((LOG_KIND_DEGRADED, 2))
    entry = next(index for index, record in enumerate(core.windows) if record.outcome.event.kind_degraded[1])
    for record in core.windows[entry:]:
        assert set(record.outcome.limits) <= {KIND_OFFSET}
    word, known = status_word(core, core.cycle, 0)
    assert known >> 11 & 1 and word >> 11 & 1


def test_closed_loop_hold_from_the_window_after_the_mask_cleared():
    # the mask clears after the verdict, so the window stays valid with its slot left out
    steps = [{"do": "cfg", "window_log2": 10}, {"do": "ctrl", "adapt_en": True},
             {"do": "windows", "count": 3, "signal": TONES},
             {"do": "plant", "stuck": [[1, 100]]}, {"do": "windows", "count": 3},
             {"do": "plant", "release": [1]}, {"do": "windows", "count": 1},
             {"do": "at_decision", "offset": -1000, "steps": [{"do": "xclear", "mask": 2}]},
             {"do": "windows", "count": 3}]
    spec = {"name": "degraded_late_clear", "level": "core", "seed": 11, "step": steps,
            "plant": {"gain_error": [0.0005, 0.0, -0.0004, 0.0003], "offset_lsb": [0.3, 0.0, -0.25, 0.2],
                      "noise_lsb": 0.3}}
    core = build_case(FOUR, spec).core
    cleared = core.mask_changes[-1][0]
    assert core.mask_changes[-1][1] == 0
    index = next(i for i, record in enumerate(core.windows) if record.period.decision > cleared)
    late, released = core.windows[index], core.windows[index + 1]
    assert late.period.settle0 < cleared and late.verdict.valid
    assert set(late.outcome.limits) == {KIND_OFFSET}
    assert released.verdict.valid and {KIND_GAIN, KIND_SKEW} <= set(released.outcome.limits)


def test_closed_loop_exit_and_other_builds():
    core = loop_case(FOUR, release=True)
    events = [record.outcome.event for record in core.windows]
    assert sum(event.kind_degraded[1] for event in events) == 1 and not core.coef.degraded
    cleared = [index for index, record in enumerate(core.windows) if set(record.outcome.limits) >= {KIND_GAIN}]
    assert cleared and cleared[-1] == len(core.windows) - 1
    assert not status_word(core, core.cycle, 0)[0] >> 11 & 1
    core = loop_case(Build(8, 12), release=False)
    assert LOG_KIND_DEGRADED not in [code for _, code, _, _ in core.log.written] and not core.coef.degraded
