import numpy as np
import pytest

from sco_model.build import Build
from sco_model.cases import CaseBuilder, RefusedAccess, SoftwarePlan, build_case, check_ramp, ramp_starts
from sco_model.coef import LOOP_RESET
from sco_model.core_stimulus import ExcludeClear
from sco_model.core_top import build_top_case
from sco_model.stimulus import (CfgSet, Comment, Ctrl, Expected, FaultClear, Flip, Frame, Ready, Reset,
                                ShadowWrite, SwReq)

BUILD = Build(16, 12)
SMALL = Build(4, 10)


def commands(build, steps, **spec):
    builder = CaseBuilder(build, dict(spec, name="scenario", level="core", step=steps))
    for step in steps:
        builder._run_step(step)
    return builder, builder.commands


def frame_index(commands, kind):
    # frames driven before each command of a kind
    frames, found = 0, []
    for command in commands:
        if isinstance(command, Frame):
            frames += 1
        elif isinstance(command, kind):
            found.append(frames)
    return found


# shadow bank writes

def test_bank_writes_every_entry_once_a_few_frames_apart_then_commits():
    _, listed = commands(BUILD, [{"do": "bank", "coef": "random", "every": 6, "commit": True, "frames": 10}])
    writes = [command for command in listed if isinstance(command, ShadowWrite)]
    assert [(write.kind, write.chan) for write in writes] == [(kind, chan) for kind in range(3)
                                                              for chan in range(16)]
    assert np.all(np.diff(frame_index(listed, ShadowWrite)) == 6)
    requests = [command for command in listed if isinstance(command, SwReq)]
    assert len(requests) == 1 and requests[0].commit and not requests[0].map_apply
    assert frame_index(listed, SwReq)[0] == 48 * 6
    assert sum(isinstance(command, Frame) for command in listed) == 48 * 6 + 10


def test_bank_random_values_stay_in_their_ranges():
    _, listed = commands(BUILD, [{"do": "bank", "coef": "random", "offset_lsb": 8.0, "gain_error": 0.02,
                                  "skew_range": 3355}])
    values = {kind: [w.value for w in listed if isinstance(w, ShadowWrite) and w.kind == kind]
              for kind in range(3)}
    assert max(abs(value) for value in values[0]) <= 128
    assert max(abs(value - 131072) for value in values[1]) <= 2622
    assert max(abs(value) for value in values[2]) <= 3355


@pytest.mark.parametrize("build, bound", [(BUILD, 65535), (SMALL, 16383), (Build(16, 14), 65535)])
def test_bank_offset_bound_is_the_largest_offset_a_commit_reaches(build, bound):
    _, listed = commands(build, [{"do": "bank", "offset_bound": [1, -1], "kinds": ["offset"]}])
    offsets = [w.value for w in listed if isinstance(w, ShadowWrite)]
    assert offsets == [bound, -bound] * (build.channels // 2)


def test_bank_kinds_and_plant_skew_delta():
    builder, listed = commands(SMALL, [{"do": "bank", "coef": "plant", "skew_delta": [3, -3], "kinds": ["skew"]}],
                               plant={"skew_ps": [4.0, -4.0]})
    writes = [w for w in listed if isinstance(w, ShadowWrite)]
    assert {w.kind for w in writes} == {2}
    _, _, skew = builder.plant.oracle()
    assert [w.value for w in writes] == list(skew + np.array([3, -3, 3, -3]))


def test_bank_commit_reaches_the_active_bank_through_the_limits():
    spec = {"name": "bank", "level": "core", "step": [
        {"do": "cfg", "skew_limit": 32767, "skew_step": 32767},
        {"do": "traffic", "frames": 8},
        {"do": "bank", "skew": [20000, -20000], "kinds": ["skew"], "every": 2, "commit": True, "frames": 300}]}
    case = build_case(SMALL, spec)
    assert list(case.core.coef.active.skew) == [20000, -20000, 20000, -20000]


# refused accesses

def test_refused_access_leaves_the_core_ports_alone():
    _, listed = commands(BUILD, [{"do": "refused", "address": "CMD", "data": 1},
                                 {"do": "refused", "address": "SPARE_RDATA", "write": 0}])
    assert all(isinstance(command, RefusedAccess) and isinstance(command, Comment) for command in listed)
    assert listed[0].address == 0x014 and listed[0].data == 1 and listed[0].write
    assert listed[1].address == 0x248 and not listed[1].write
    assert listed[0].line(BUILD).startswith("# refused apb 1 0014 00000001")


def test_refused_access_at_the_top_ends_with_pslverr_in_file_order():
    spec = {"name": "refused", "level": "core", "step": [
        {"do": "traffic", "frames": 4},
        {"do": "ctrl", "adapt_en": True},
        {"do": "refused", "address": "CMD", "data": 1},
        {"do": "traffic", "frames": 20}]}
    case = build_top_case(SMALL, spec)
    accesses = [access for access in case.accesses if access.write and access.address in (0x010, 0x014)]
    assert [(access.address, access.error) for access in accesses] == [(0x010, False), (0x014, True)]
    assert accesses[1].start >= accesses[0].start + 2


# lane maps

def test_map_rotates_the_last_map_applied():
    _, listed = commands(SMALL, [{"do": "map", "rotate": 1}, {"do": "map", "rotate": 1}, {"do": "map"}])
    maps = [command.lanemap for command in listed if isinstance(command, SwReq)]
    assert maps == [(3, 0, 1, 2), (2, 3, 0, 1), (0, 1, 2, 3)]
    assert all(command.map_apply for command in listed if isinstance(command, SwReq))


# flips by set

def test_flip_by_set_counts_from_the_last_set():
    _, listed = commands(SMALL, [{"do": "flip", "set": -1, "copy": 1, "entry": 5, "bit": 8},
                                 {"do": "flip", "set": 1, "copy": 0, "entry": 5, "bit": 0}])
    flips = [command for command in listed if isinstance(command, Flip)]
    assert [flip.table for flip in flips] == [4 * 8 + 1, 8]


# converter drift

def test_drift_changes_the_plant_from_the_next_frame():
    builder, _ = commands(SMALL, [{"do": "drift", "skew_ps": [1.0, -1.0], "gain_error": 0.01, "offset_lsb": [2.0]}])
    assert np.allclose(builder.plant.skew, [1e-12, -1e-12, 1e-12, -1e-12])
    assert np.allclose(builder.plant.gain, 1.01)
    assert np.allclose(builder.plant.offset, 2.0)


# random software sequence

def plan_steps(seed, count=40, build=BUILD):
    plan = SoftwarePlan(build, np.random.default_rng(seed), {"count": count, "cfg": {"window_log2": 10}})
    return list(plan.steps())


def test_software_plan_repeats_from_its_seed():
    assert plan_steps(7) == plan_steps(7)
    assert plan_steps(7) != plan_steps(8)


def test_software_plan_commits_only_where_the_register_file_takes_them():
    for seed in range(5):
        steps = plan_steps(seed)
        assert steps[0] == {"do": "cfg", "window_log2": 10}
        for index, step in enumerate(steps):
            if step.get("do") == "bank":
                assert step["commit"] and step["frames"] >= 300
                ctrl, fclear, clean = steps[index - 3:index]
                assert ctrl["do"] == "ctrl" and not any(value for key, value in ctrl.items() if key != "do")
                assert fclear == {"do": "fclear", "mask": 0x3F}
                assert clean["do"] == "windows" and clean["count"] == 2 and "gaps" not in clean
                assert steps[index + 1]["do"] == "windows"


def test_software_plan_writes_the_configuration_again_after_a_reset():
    found = 0
    for seed in range(10):
        steps = plan_steps(seed)
        for index, step in enumerate(steps):
            if step.get("do") == "reset":
                found += 1
                assert steps[index - 1]["do"] == "traffic"
                assert steps[index + 1] == {"do": "ctrl", "adapt_en": False, "bypass_lut": False,
                                            "bypass_ogain": False, "bypass_skew": False}
                assert steps[index + 2]["do"] == "cfg" and steps[index + 2]["window_log2"] == 10
    assert found


def test_software_plan_draws_every_field_of_mu_shift_max():
    # the restores after a reset write the reset value, which lies outside the drawn ranges
    drawn = [step["mu_shift_max"] for seed in range(40) for step in plan_steps(seed)
             if step.get("do") == "cfg" and step.get("mu_shift_max", LOOP_RESET["mu_shift_max"])
             != LOOP_RESET["mu_shift_max"]]
    fields = [[value >> (4 * index) & 0xF for value in drawn] for index in range(3)]
    assert drawn and all(value >> 12 == 0 for value in drawn)
    assert max(fields[0]) <= 4 and max(fields[1]) <= 8 and max(fields[2]) <= 8
    assert all(len(set(values)) >= 4 for values in fields)


def test_software_step_emits_commands_of_the_existing_kinds():
    _, listed = commands(SMALL, [{"do": "software", "seed": 3, "count": 12}],
                         plant={"noise_lsb": 0.3})
    kinds = {type(command) for command in listed}
    assert kinds <= {Frame, CfgSet, Ctrl, FaultClear, ShadowWrite, SwReq, Reset, Ready, ExcludeClear}


# monotone ramp

def ramp_case(build):
    return [Frame(True, np.zeros(build.lanes, dtype=np.int64)), Comment("ramp of every code")] + \
        [Frame(True, np.zeros(build.lanes, dtype=np.int64)) for _ in range(build.codes)]


def ramp_expected(build, data):
    count = len(data)
    return Expected(valid=np.ones(count, dtype=bool), tuser=[0] * count, data=np.asarray(data))


def test_ramp_check_passes_a_rising_output_and_names_a_falling_lane():
    build = SMALL
    listed = ramp_case(build)
    assert ramp_starts(listed) == [1]
    rising = np.repeat(np.arange(build.codes + 1)[:, None] * 16, build.lanes, axis=1)
    assert check_ramp(build, listed, ramp_expected(build, rising)) == []
    falling = rising.copy()
    falling[500, 6] -= 40
    problems = check_ramp(build, listed, ramp_expected(build, falling))
    assert len(problems) == 1 and "lane 6 (channel 2)" in problems[0]


def test_ramp_check_leaves_out_the_ends_of_the_ramp():
    build = SMALL
    listed = ramp_case(build)
    data = np.repeat(np.arange(build.codes + 1)[:, None] * 16, build.lanes, axis=1)
    data[2, 0] = 10000
    assert check_ramp(build, listed, ramp_expected(build, data)) == []
    assert check_ramp(build, listed, ramp_expected(build, data), margin=0)


def test_ramp_check_needs_a_ramp():
    assert check_ramp(SMALL, [Frame(True, np.zeros(32, dtype=np.int64))],
                      ramp_expected(SMALL, np.zeros((1, 32)))) == ["no ramp in the scenario"]


def test_ramp_check_takes_only_the_chosen_ramps():
    build = SMALL
    listed = ramp_case(build) + ramp_case(build)[1:]
    starts = ramp_starts(listed)
    assert starts == [1, 1 + build.codes]
    data = np.concatenate([np.repeat(np.arange(build.codes + 1)[:, None], build.lanes, axis=1),
                           np.repeat(np.arange(build.codes)[::-1, None], build.lanes, axis=1)])
    expected = ramp_expected(build, data)
    assert check_ramp(build, listed, expected, chosen=[0]) == []
    assert len(check_ramp(build, listed, expected, chosen=[1])) == build.lanes
