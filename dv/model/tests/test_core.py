import numpy as np
import pytest

from sco_model.build import Build
from sco_model.cases import CaseBuilder, build_case
from sco_model.core import closed_loop
from sco_model.pipeline import Pipeline
from sco_model.plant import Multitone, Plant, dbfs_amplitude
from sco_model.stimulus import Frame, Gen

GAIN_ONE = 131072
TRAFFIC = Multitone(np.array([258.8e6, 718.3e6, 975.4e6, 1147.1e6]), dbfs_amplitude(-13.0),
                    [0.1, 1.3, 2.2, 4.0])


def draw_plant(build, seed):
    rng = np.random.default_rng(seed)
    channels = build.channels
    return Plant(build, skew=rng.uniform(-4, 4, channels) * 1e-12,
                 gain=1 + rng.uniform(-0.02, 0.02, channels),
                 offset=rng.uniform(-8, 8, channels), noise=0.3, seed=seed + 1)


def centered(values):
    values = np.asarray(values, dtype=float)
    return values - values.mean()


def check_invariants(generation, cfg):
    channels = len(generation.skew)
    assert sum(generation.skew) == 0
    assert sum(generation.gain) == channels * GAIN_ONE
    assert sum(generation.offset) == 0
    assert all(abs(value) <= cfg["offset_limit"] for value in generation.offset)
    assert all(abs(value - GAIN_ONE) <= cfg["gain_limit"] for value in generation.gain)
    assert all(abs(value) <= cfg["skew_limit"] for value in generation.skew)


@pytest.mark.parametrize("channels, seed", [(16, 1), (8, 2)])
def test_closed_loop_converges(channels, seed):
    build = Build(channels, 12)
    plant = draw_plant(build, seed)
    core = closed_loop(build, plant, TRAFFIC, 12, 6)
    offset, gain, skew = plant.oracle()
    active = core.coef.active
    assert np.std(centered(active.offset) - centered(offset)) < 2
    assert np.std(centered(active.gain) - centered(gain)) < 24
    assert np.std(centered(active.skew) - centered(skew)) < 16
    assert core.tokens and all(not software for _, _, software in core.tokens)
    for _, generation, _ in core.tokens:
        check_invariants(generation, core.cfg)
    assert core.windows[-1].metric < 50


def test_stream_matches_datapath_model():
    build = Build(16, 12)
    spec = {"name": "stream", "level": "core", "seed": 4,
            "plant": {"skew_ps": [3.0, -3.0, 1.0], "gain_error": [0.01, -0.02], "offset_lsb": [5.0, -6.0]},
            "step": [{"do": "cfg", "window_log2": 10}, {"do": "ctrl", "adapt_en": True},
                     {"do": "windows", "count": 2,
                      "signal": {"kind": "multitone", "frequencies_mhz": [258.8, 718.3, 975.4],
                                 "level_dbfs": -12.0}, "gaps": [[3000, 2]]}]}
    case = build_case(build, spec)
    assert len(case.core.tokens) == 2

    # the same frames at the datapath level, with the core's tokens
    commands = []
    tokens = {cycle: generation for cycle, generation, _ in case.core.tokens}
    cycle = 0
    for command in case.commands:
        if isinstance(command, Frame):
            if cycle in tokens:
                commands.append(Gen(tokens[cycle]))
            commands.append(Frame(command.valid, command.codes, command.overrange, token=cycle in tokens))
            cycle += 1
        elif type(command).__name__ in ("CfgSet", "Ctrl"):
            continue
        else:
            commands.append(command)
    expected = Pipeline(build, "datapath").run(commands)
    assert np.array_equal(expected.valid, case.expected.valid)
    assert np.array_equal(expected.data, case.expected.data)
    assert expected.tuser == case.expected.tuser


def test_decision_points_match_the_scenario_builder():
    build = Build(8, 12)
    spec = {"name": "points", "level": "core", "seed": 5,
            "step": [{"do": "cfg", "window_log2": 10},
                     {"do": "traffic", "signal": {"kind": "random", "span": 300}, "frames": 6000,
                      "gaps": {"count": 40, "length": [1, 200]}},
                     {"do": "cfg", "window_log2": 11},
                     {"do": "reset", "cycles": 3},
                     {"do": "windows", "count": 2}]}
    builder = CaseBuilder(build, spec)
    builder.build_case()
    case = build_case(build, spec)
    passed = [point for point in builder.decisions() if point < case.core.cycle]
    assert [record.period.decision for record in case.core.windows] == passed
    assert len(passed) == 3


def test_software_tokens_and_snapshot_reads():
    build = Build(4, 12)
    spec = {"name": "software", "level": "core", "seed": 6,
            "step": [{"do": "cfg", "window_log2": 10},
                     {"do": "snapshots", "enable": True},
                     {"do": "windows", "count": 1,
                      "signal": {"kind": "tone", "frequency_mhz": 211.7, "level_dbfs": -3.0}},
                     {"do": "traffic", "frames": 400},
                     {"do": "shadow", "kind": "offset", "chan": 1, "value": 40},
                     {"do": "idle", "frames": 1},
                     {"do": "shadow", "kind": "offset", "chan": 2, "value": -40},
                     {"do": "swreq", "commit": True, "map_apply": [1, 0, 2, 3]},
                     {"do": "traffic", "frames": 300}]}
    case = build_case(build, spec)
    core = case.core
    decision = core.windows[0].period.decision
    # the request follows the second shadow write, one idle frame after the first
    request = decision + 1 + 400 + 1
    cycle, generation, software = core.tokens[-1]
    # the shadow commit waits for its limits, 11M + 206 cycles from its request
    assert software and cycle == request + 11 * build.channels + 207
    assert generation.lanemap == (1, 0, 2, 3)
    assert generation.offset == (0, 40, -40, 0)

    snaps = [line.split() for line in core.event_lines() if line.startswith("snap")]
    assert len(snaps) == 4 * 8 + 4 * 7
    assert int(snaps[0][1]) == decision + 1
    snapshot = core.windows[0].snapshot
    for _, _, half, slot, stat, value in snaps:
        expected = snapshot.read(int(half), int(slot, 16), int(stat, 16)) & ((1 << 48) - 1)
        assert int(value, 16) == expected


def test_software_token_waits_for_the_decision_guard_and_cancels_under_freeze():
    build = Build(4, 12)
    tone = {"kind": "tone", "frequency_mhz": 211.7, "level_dbfs": -3.0}
    points = [28 + 2 + 1024 + 4095]
    spec = {"name": "guard", "level": "core", "seed": 8,
            "step": [{"do": "cfg", "window_log2": 10},
                     {"do": "traffic", "signal": tone, "frames": points[0] - 10},
                     {"do": "ctrl", "bypass_lut": True},
                     {"do": "traffic", "frames": 300},
                     {"do": "ctrl", "bypass_lut": False},
                     {"do": "traffic", "frames": 100, "ready": [[10, 2]]},
                     {"do": "swreq", "commit": True},
                     {"do": "traffic", "frames": 100}]}
    case = build_case(build, spec)
    core = case.core
    decision = core.windows[0].period.decision
    assert decision == points[0]
    cycles = [cycle for cycle, _, software in core.tokens if software]
    # the change waits from decision - 10, inside the guard before the decision point
    assert cycles[0] == decision + 1
    assert cycles[1] == decision - 10 + 300 + 1
    # the overrun freezes the core, so the commit request is cancelled and carried by no token
    assert len(cycles) == 2
    assert core.faults.frozen
