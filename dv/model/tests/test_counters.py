import pathlib

import numpy as np
import pytest

from helpers import frame, idle, run
from sco_model.build import Build
from sco_model.cases import build_case, load_case
from sco_model.datapath import COUNT_MAX, RUN_MAX, IngressCounters
from sco_model.generation import StimulusError
from sco_model.stimulus import OverrangeClear, Reset, StuckThreshold, read_counters, read_stimulus
from sco_model.vectors import write_vectors

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
BUILD = Build(16, 12)


def lane_frame(code, index, valid=True, overrange=0):
    # lane 0 carries the code under test, the other lanes change every frame
    return frame(BUILD, [code] + [100 + index] * 31, valid=valid, overrange=overrange)


def counters(commands):
    return run(BUILD, commands).counters


def test_run_length_against_threshold():
    codes = [5, 5, 5, 5, 7, 7, 7]
    commands = [StuckThreshold(2)] + [lane_frame(code, index) for index, code in enumerate(codes)]
    stuck = counters(commands).stuck
    assert stuck[:7, 0].tolist() == [0, 0, 1, 1, 0, 0, 1]
    assert not stuck[:, 1:].any()


def test_invalid_frames_keep_run_and_count():
    commands = [StuckThreshold(2), lane_frame(9, 0, overrange=1), lane_frame(9, 1),
                lane_frame(3, 2, valid=False, overrange=1), lane_frame(9, 3, valid=False, overrange=1),
                lane_frame(9, 4), lane_frame(4, 5, overrange=1)]
    result = counters(commands)
    assert result.stuck[:6, 0].tolist() == [0, 0, 0, 0, 1, 0]
    assert result.count[:6, 0].tolist() == [1, 1, 1, 1, 1, 2]


def test_first_valid_frame_clears():
    commands = [StuckThreshold(1), lane_frame(0, 0), lane_frame(0, 1), lane_frame(0, 2)]
    assert counters(commands).stuck[:3, 0].tolist() == [0, 1, 1]


def test_reset_clears_and_first_frame_after_it():
    # lines seen in a reset window read zero, and code 0 after a reset starts a new run
    commands = [StuckThreshold(1)] + [lane_frame(0, index, overrange=1) for index in range(4)]
    commands += [Reset(2), lane_frame(0, 4), lane_frame(0, 5, overrange=1), lane_frame(0, 6), lane_frame(0, 7)]
    commands += [Reset(1)] + idle(BUILD, 2) + [lane_frame(0, 8), lane_frame(0, 9, overrange=1)]
    result = counters(commands)
    assert result.stuck[:12, 0].tolist() == [0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1]
    assert result.count[:12, 0].tolist() == [1, 2, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1]


def test_threshold_follows_in_the_same_cycle():
    # a threshold set for frame line 4 is seen by the counters line of frame 2
    commands = [lane_frame(8, index) for index in range(4)] + [StuckThreshold(1)]
    commands += [lane_frame(8, index) for index in range(4, 6)]
    assert counters(commands).stuck[:6, 0].tolist() == [0, 0, 1, 1, 1, 1]


def test_threshold_zero_disables():
    commands = [StuckThreshold(0)] + [lane_frame(8, index) for index in range(5)]
    commands += [StuckThreshold(65535), lane_frame(8, 5)]
    assert not counters(commands).stuck.any()


def test_clear_timing():
    commands = [lane_frame(index, index, overrange=1) for index in range(3)] + [OverrangeClear()]
    commands += [lane_frame(index, index, overrange=1) for index in range(3, 6)]
    assert counters(commands).count[:6, 0].tolist() == [1, 2, 0, 1, 2, 3]


def test_clear_in_a_gap_and_back_to_back():
    commands = [lane_frame(1, 0, overrange=1), lane_frame(1, 1, overrange=1), OverrangeClear()]
    commands += [lane_frame(1, 2, valid=False, overrange=1), OverrangeClear(), lane_frame(1, 3, overrange=1)]
    commands += [OverrangeClear(), lane_frame(1, 4, overrange=1), lane_frame(1, 5, overrange=1)]
    assert counters(commands).count[:6, 0].tolist() == [1, 0, 0, 0, 1, 2]


def test_run_counter_saturates():
    ingress = IngressCounters(BUILD, stuck_threshold=RUN_MAX)
    codes = np.full(BUILD.lanes, 77)
    no_overrange = np.zeros(BUILD.lanes, dtype=np.int64)
    for _ in range(65535):
        ingress.update(True, codes, no_overrange)
    assert ingress.run_length[0] == 65534 and not ingress.stuck.any()
    ingress.update(True, codes, no_overrange)
    assert ingress.run_length[0] == 65535 and ingress.stuck.all()
    for _ in range(3):
        ingress.update(True, codes, no_overrange)
    assert (ingress.run_length == 65535).all() and ingress.stuck.all()


def test_overrange_counter_saturates():
    ingress = IngressCounters(BUILD)
    ingress.overrange_count[:] = COUNT_MAX - 1
    ones = np.ones(BUILD.lanes, dtype=np.int64)
    codes = np.zeros(BUILD.lanes, dtype=np.int64)
    ingress.update(True, codes, ones)
    ingress.update(True, codes, ones)
    assert (ingress.overrange_count == 0xFFFFFFFF).all()


def test_threshold_out_of_range_is_refused():
    with pytest.raises(StimulusError):
        counters([StuckThreshold(65536), lane_frame(1, 0)])


def test_counter_lines_are_refused_at_top_level():
    for command in (StuckThreshold(3), OverrangeClear()):
        with pytest.raises(StimulusError):
            run(BUILD, [command, lane_frame(1, 0)], level="top")


def test_counters_file(tmp_path):
    case = tmp_path / "small.toml"
    case.write_text('level = "datapath"\n'
                    '[[step]]\ndo = "stuck"\nthreshold = 3\n'
                    '[[step]]\ndo = "traffic"\nframes = 12\n'
                    'signal = { kind = "runs", lengths = [1, 6], codes = [0, 700] }\n'
                    '[[step]]\ndo = "oclear"\nframes = 2\noverrange = 1.0\n')
    write_vectors(BUILD, case, tmp_path)
    lines = [line for line in (tmp_path / "counters.txt").read_text().splitlines() if not line.startswith("#")]
    frames = [line for line in read_stimulus(tmp_path / "stim.txt") if line[0] == "frame"]
    assert len(lines) == len(frames)
    assert all(len(line.split()) == 33 and all(len(word) == 8 for word in line.split()) for line in lines)
    assert ["stuck", "3"] in read_stimulus(tmp_path / "stim.txt")
    stuck, count = read_counters(tmp_path / "counters.txt")
    # lanes with runs of 6 reach the threshold on the fourth and later frames of each run
    assert stuck[:12, 1].tolist() == [0, 0, 0, 1, 1, 1, 0, 0, 0, 1, 1, 1]
    assert not stuck[:, 0].any()
    assert count[12:14].tolist() == [[1] * 32, [2] * 32]


@pytest.fixture(scope="module")
def counters_case():
    return build_case(BUILD, load_case(CASES / "dp_counters.toml"))


def test_counters_case_coverage(counters_case):
    pipeline = counters_case.pipeline
    result = counters_case.expected.counters
    run_length = np.array(pipeline.run_history)
    thresholds = {value for _, value in pipeline.threshold_changes}
    assert {0, 1, 65535} <= thresholds and len(thresholds) >= 12
    assert (run_length[:, 31] == RUN_MAX).sum() > 100
    assert result.stuck[:, 31].sum() > 1000
    assert len(pipeline.reset_windows) >= 2 and len(pipeline.clear_cycles) >= 5
    assert result.count.max() > 0
