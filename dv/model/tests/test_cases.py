import pathlib

import numpy as np
import pytest

from sco_model.build import LATENCY, Build
from sco_model.cases import build_case, load_case
from sco_model.spur import capture_stream, measure
from sco_model.stimulus import Frame, Gen, Reset, read_counters, read_expected, read_stimulus
from sco_model.vectors import write_vectors

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
NAMES = sorted(path.stem for path in CASES.glob("*.toml")
               if load_case(path).get("level", "datapath") in ("datapath", "top"))
BUILDS = ["16,12", "8,12", "4,12", "16,10", "16,14", "4,10"]


def case_path(name):
    return CASES / f"{name}.toml"


def test_required_cases_exist():
    required = {"top_identity", "top_overrange", "top_overrun", "top_reset_midtraffic", "dp_random_coef",
                "dp_skew_boundary", "dp_tables", "dp_parity", "dp_bypass", "dp_lanemap", "dp_skew_spur",
                "dp_counters"}
    assert required <= set(NAMES)


@pytest.mark.parametrize("name", NAMES)
@pytest.mark.parametrize("build_text", ["16,12", "4,10"])
def test_vector_files(name, build_text, tmp_path):
    build = Build.parse(build_text)
    case = write_vectors(build, case_path(name), tmp_path)
    lines = read_stimulus(tmp_path / "stim.txt")
    frames = [line for line in lines if line[0] == "frame"]
    valid, tuser, data = read_expected(tmp_path / "expect.txt")
    assert len(frames) == len(valid)
    assert (data == case.expected.data).all() and (valid == case.expected.valid).all()
    stuck, count = read_counters(tmp_path / "counters.txt")
    assert (stuck == case.expected.counters.stuck).all() and (count == case.expected.counters.count).all()
    assert len(stuck) == len(frames)
    assert all(len(line) == 4 + build.lanes for line in frames)
    assert all(not valid[index] for index in range(len(valid) - 40, len(valid)))
    for line in lines:
        if line[0] == "gen":
            assert len(line) == 1 + 5 * build.channels + 5
        if line[0] == "tread":
            assert len(line) == 5
        if line[0] == "twrite":
            assert len(line) in (5, 6)
    if case.level == "top":
        assert all(line[2] == "0" for line in frames)
        assert not any(line[0] in ("gen", "twrite", "tread", "tverify", "tclear", "tlock", "flip", "stuck",
                                   "oclear") for line in lines)
    for index, line in enumerate(frames):
        if not valid[index]:
            assert tuser[index] == 0 and not data[index].any()


@pytest.mark.parametrize("name", [name for name in NAMES if name.startswith("top_")])
def test_top_cases_are_identity(name):
    build = Build(16, 12)
    case = build_case(build, load_case(case_path(name)))
    frames = [command for command in case.commands if isinstance(command, Frame)]
    codes = np.array([frame.codes for frame in frames])
    valid = case.expected.valid
    assert (case.expected.data[valid] == (codes[valid] - 2048) * 16).all()
    overrange = np.array([frame.overrange for frame in frames])
    assert all(case.expected.tuser[index] == overrange[index] for index in np.flatnonzero(valid))


def test_reset_case_shape():
    case = build_case(Build(16, 12), load_case(case_path("top_reset_midtraffic")))
    frames, resets = [], []
    for command in case.commands:
        if isinstance(command, Reset):
            resets.append(len(frames))
        elif isinstance(command, Frame):
            frames.append(command)
    driven = np.array([frame.valid for frame in frames])
    valid = case.expected.valid
    assert len(resets) >= 5
    assert all(driven[index] for index in resets)
    in_flight = np.zeros(len(frames), dtype=bool)
    for index in resets:
        in_flight[max(0, index - LATENCY):index] = True
    assert (valid == (driven & ~in_flight)).all()


def test_overrun_case_has_overruns():
    case = build_case(Build(16, 12), load_case(case_path("top_overrun")))
    assert case.expected.overrun.sum() > 100
    assert (case.expected.valid[case.expected.overrun]).all()


def test_token_cases_have_tokens_and_generations():
    for name in ("dp_random_coef", "dp_skew_boundary", "dp_tables", "dp_bypass", "dp_lanemap"):
        case = build_case(Build(16, 12), load_case(case_path(name)))
        tokens = sum(command.token for command in case.commands if isinstance(command, Frame))
        generations = sum(isinstance(command, Gen) for command in case.commands)
        assert tokens >= 5 and generations == tokens, name


@pytest.mark.parametrize("build_text", BUILDS)
def test_oracle_skew_spur_target(build_text):
    build = Build.parse(build_text)
    case = build_case(build, load_case(case_path("dp_skew_spur")))
    levels = {}
    for window in case.measures:
        samples = capture_stream(case.expected.valid, case.expected.data, window["first"], window["count"])
        levels[window["name"]] = measure(samples, build.channels, tone=window["tone"]).worst[2]
    assert len(levels) == 6
    assert max(levels.values()) < -70.0, levels
