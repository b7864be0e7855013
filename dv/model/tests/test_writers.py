import numpy as np
import pytest

from sco_model.build import Build
from sco_model.datapath import COUNT_MAX, RUN_MAX, IngressCounters, tuser_word, tuser_words
from sco_model.stimulus import (Expected, ExpectedCounters, Frame, Ready, write_counters, write_expected,
                                write_stimulus)

BUILDS = [Build(16, 12), Build(4, 10), Build(16, 14)]


def one_by_one(header, lines):
    return "".join(f"# {text}\n" for text in header) + "".join(line + "\n" for line in lines)


def random_frames(build, rng, count):
    frames = []
    for index in range(count):
        codes = rng.integers(0, build.codes, build.lanes)
        codes[index % build.lanes] = (0, build.codes - 1)[index % 2]
        overrange = int(rng.integers(0, 1 << build.lanes)) if index % 3 else (1 << build.lanes) - 1
        frames.append(Frame(valid=bool(index % 5), codes=codes, overrange=overrange, token=index == 7))
    return frames


@pytest.mark.parametrize("build", BUILDS, ids=str)
def test_stimulus_blocks_match_lines(build, tmp_path):
    rng = np.random.default_rng(3)
    commands = random_frames(build, rng, 40) + [Ready(False)] + random_frames(build, rng, 3)
    path = tmp_path / "stim.txt"
    write_stimulus(path, build, commands, ["head"])
    assert path.read_text() == one_by_one(["head"], [command.line(build) for command in commands])


@pytest.mark.parametrize("codes", [[1, 2, 3], np.arange(32) + (1 << 16), np.arange(32) - 1,
                                   np.linspace(0, 4, 32)], ids=["list", "wide", "negative", "float"])
def test_stimulus_odd_frames_as_lines(codes, tmp_path):
    build = BUILDS[0]
    commands = random_frames(build, np.random.default_rng(4), 3)
    commands.insert(1, Frame(valid=True, codes=np.asarray(codes) if not isinstance(codes, list) else codes))
    commands.append(Frame(valid=True, codes=np.zeros(32, np.int64), overrange=1 << 40))
    path = tmp_path / "stim.txt"
    write_stimulus(path, build, commands)
    assert path.read_text() == one_by_one([], [command.line(build) for command in commands])


@pytest.mark.parametrize("whole", [True, False])
def test_expected_blocks_match_lines(whole, tmp_path):
    rng = np.random.default_rng(5)
    count = 50
    data = rng.integers(-(1 << 15), 1 << 15, (count, 32))
    tuser = [int(word) for word in rng.integers(0, 1 << 62, count)]
    tuser[3] = (1 << 64) - 1
    tuser[4] = 1 << 63
    expected = Expected(valid=rng.random(count) < 0.7, tuser=tuser,
                        data=data if whole else data.astype(float))
    path = tmp_path / "expect.txt"
    write_expected(path, expected, ["a", "b"])
    assert path.read_text() == one_by_one(["a", "b"], expected.lines())


def test_counters_blocks_match_lines(tmp_path):
    rng = np.random.default_rng(6)
    counters = ExpectedCounters(stuck=rng.random((30, 32)) < 0.3,
                                count=rng.integers(0, COUNT_MAX + 1, (30, 32)))
    path = tmp_path / "counters.txt"
    write_counters(path, counters, ["c"])
    assert path.read_text() == one_by_one(["c"], counters.lines())


def test_tuser_words_match_rows():
    rng = np.random.default_rng(7)
    overrange = rng.random((64, 32)) < 0.2
    parity = rng.random((64, 32)) < 0.2
    parity[0, 31] = True
    assert tuser_words(overrange, parity) == [tuser_word(o, p) for o, p in zip(overrange, parity)]


def test_ingress_block_update_matches_frames():
    build = BUILDS[1]
    rng = np.random.default_rng(8)
    one, block = IngressCounters(build), IngressCounters(build)
    for start in (0, RUN_MAX - 3):
        for counters in (one, block):
            counters.run_length[:] = start
            counters.overrange_count[:] = COUNT_MAX - 10
        codes = np.repeat(rng.integers(0, 3, (12, build.lanes)), 4, axis=0)
        if start:
            # lane 0 repeats through the block, so its run saturates
            codes[:, 0] = one.previous[0]
        bits = (rng.random(codes.shape) < 0.5).astype(np.int64)
        for row, row_bits in zip(codes, bits):
            one.update(True, row, row_bits)
        block.update_valid(codes, bits)
        assert one.run_length.tolist() == block.run_length.tolist()
        assert one.overrange_count.tolist() == block.overrange_count.tolist()
        assert one.previous.tolist() == block.previous.tolist()
