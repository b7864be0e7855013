import numpy as np
import pytest

from sco_model.build import Build
from sco_model.generation import StimulusError
from sco_model.hist import (COUNT_MAX, LOG_RUN_ABANDONED, LOG_RUN_EXCLUSION, LOG_RUN_GAP,
                            CodeFrame, HistUnit, Request, Start)


def idle_frame(build):
    return CodeFrame.make(build, 0, valid=False)


def write_word(unit, ram, pair, value):
    return unit.step(req=Request(ram, pair, write=True, wdata=value))


def read_word(unit, ram, pair):
    unit.step(req=Request(ram, pair))
    unit.step()
    return unit.step().rsp


def start_run(unit, chan, run_log2, capture=False):
    unit.step(start=Start(chan, run_log2, capture))
    for _ in range(unit.build.pairs):
        assert unit.step(frame=idle_frame(unit.build), ahead_accum=True).busy


def count_frames(unit, frames, accum, lanemap=None):
    outputs = []
    for frame, ahead in zip(frames, accum):
        outputs.append(unit.step(frame=frame, ahead_accum=ahead, lanemap=lanemap))
    return outputs


def random_frames(build, rng, count, lanemap=None, valid=None):
    frames = []
    for index in range(count):
        codes = rng.integers(0, build.codes, build.lanes)
        codes[rng.random(build.lanes) < 0.05] = 0
        codes[rng.random(build.lanes) < 0.05] = build.codes - 1
        overrange = int(rng.integers(0, 1 << build.lanes))
        ok = True if valid is None else valid[index]
        frames.append(CodeFrame.make(build, codes, ok, overrange, lanemap))
    return frames


def expected_counts(build, frames, accum, chan, target):
    lanes = build.lanes_per_channel
    rams = np.zeros((lanes + 1, build.codes), dtype=np.int64)
    totals = dict(samples=0, rail_low=0, rail_high=0, overrange=0)
    counted = 0
    finish = None
    for index, (frame, ahead) in enumerate(zip(frames, accum)):
        if not (frame.valid and ahead) or totals["samples"] >= target:
            continue
        slot = int(np.flatnonzero(frame.chan[:build.channels] == chan)[0])
        chosen = slot + build.channels * np.arange(lanes)
        for copy, lane in enumerate(chosen):
            rams[copy, frame.codes[lane]] += 1
        rams[lanes, frame.codes[counted % build.lanes]] += 1
        codes = frame.codes[chosen]
        totals["samples"] += lanes
        totals["rail_low"] += int((codes == 0).sum())
        totals["rail_high"] += int((codes == build.codes - 1).sum())
        totals["overrange"] += int(frame.overrange[chosen].sum())
        counted += 1
        if totals["samples"] == target:
            finish = index
    totals["distinct"] = int(np.count_nonzero(rams[0]))
    return rams, totals, finish


@pytest.mark.parametrize("build", [Build(16, 12), Build(4, 10), Build(8, 12)])
def test_run_counts_every_lane_once(build):
    rng = np.random.default_rng(1)
    unit = HistUnit(build)
    lanemap = [int(c) for c in rng.permutation(build.channels)]
    chan = int(rng.integers(build.channels))
    run_log2 = build.code_width + 4
    target = 1 << run_log2

    # random content before the run, removed by the clear
    for pair in range(0, build.pairs, 7):
        write_word(unit, int(rng.integers(build.lanes_per_channel + 1)), pair, int(rng.integers(1 << 63)))
    start_run(unit, chan, run_log2)
    assert unit.known.all() and not unit.rams.any()

    count = target // build.lanes_per_channel * 5 // 4 + 500
    frames = random_frames(build, rng, count, lanemap)
    accum = rng.random(count) < 0.8
    outputs = count_frames(unit, frames, accum, lanemap)
    outputs += [unit.step() for _ in range(8)]
    rams, totals, finish = expected_counts(build, frames, accum, chan, target)
    assert finish is not None
    done = [index for index, out in enumerate(outputs) if out.run.done]
    assert done == [finish + 4]
    record = outputs[finish + 4].run
    assert not record.abandoned and record.chan == chan and not record.capture
    for name, value in totals.items():
        assert getattr(record, name) == value, name
    assert all(out.busy for out in outputs[:finish + 1])
    assert not any(out.busy for out in outputs[finish + 1:])
    assert (unit.rams == rams).all()

    # records before the done pulse are those of the previous run
    assert outputs[finish + 3].run.samples == 0
    for ram in range(build.lanes_per_channel + 1):
        for pair in (0, build.pairs - 1, int(rng.integers(build.pairs))):
            word = read_word(unit, ram, pair)
            assert word == ("read", int(rams[ram, 2 * pair]) | int(rams[ram, 2 * pair + 1]) << 32)


def test_port_latency_and_read_after_write():
    build = Build(16, 12)
    unit = HistUnit(build)
    outputs = [write_word(unit, 2, 5, 0x1234_0000_5678), unit.step(req=Request(2, 5)),
               unit.step(), unit.step()]
    assert outputs[2].rsp == ("write", None)
    assert outputs[3].rsp == ("read", 0x1234_0000_5678)
    assert read_word(unit, 1, 5) is not None and read_word(unit, 1, 5)[1] is None


def test_counters_saturate():
    build = Build(16, 12)
    unit = HistUnit(build)
    unit.rams[0, 7] = COUNT_MAX - 1
    unit.increment(0, 7)
    unit.increment(0, 7)
    assert unit.rams[0, 7] == COUNT_MAX


CAUSES = [(cause, False) for cause in ("gap", "exclusion", "freeze", "owner", "lanemap", "all")]
CAUSES += [(cause, True) for cause in ("exclusion", "freeze", "owner", "lanemap", "all")]


@pytest.mark.parametrize("cause,during_clear", CAUSES)
def test_abandon_causes(cause, during_clear):
    build = Build(4, 10)
    rng = np.random.default_rng(2)
    unit = HistUnit(build)
    chan = 3
    identity = list(range(build.channels))
    unit.step(start=Start(chan, 14, capture=True), lanemap=identity)
    clear = build.pairs
    when = clear // 2 if during_clear else clear + 50
    frames = random_frames(build, rng, when + 20)
    outputs = []
    for index, frame in enumerate(frames):
        inputs = dict(frame=frame, ahead_accum=True, lanemap=identity)
        if index == when:
            if cause in ("gap", "all"):
                inputs["frame"] = CodeFrame.make(build, 0, valid=False)
            if cause in ("exclusion", "all"):
                inputs["excluded"] = 1 << chan
            if cause in ("freeze", "all"):
                inputs["frozen"] = True
            if cause in ("owner", "all"):
                inputs["owner_change"] = True
            if cause in ("lanemap", "all"):
                inputs["lanemap"] = identity[::-1]
        elif index > when and cause in ("lanemap", "all"):
            inputs["lanemap"] = identity[::-1]
        outputs.append(unit.step(**inputs))
    expected = {"gap": LOG_RUN_GAP, "exclusion": LOG_RUN_EXCLUSION,
                "all": LOG_RUN_GAP if not during_clear else LOG_RUN_EXCLUSION}
    done = [index for index, out in enumerate(outputs) if out.run.done]
    assert done == [when + 1]
    record = outputs[when + 1].run
    assert record.abandoned and record.capture
    assert record.cause == expected.get(cause, LOG_RUN_ABANDONED)
    counted = 0 if during_clear else when - clear
    assert record.samples == counted * build.lanes_per_channel
    assert not outputs[when + 1].busy
    if during_clear:
        assert not unit.known.any()


def test_start_while_busy_is_refused():
    build = Build(16, 10)
    unit = HistUnit(build)
    unit.step(start=Start(0, 14))
    unit.step()
    with pytest.raises(StimulusError):
        unit.step(start=Start(1, 14))
    with pytest.raises(StimulusError):
        unit.step(req=Request(0, 0))


def test_cause_before_the_clear_and_after_the_last_frame_is_ignored():
    build = Build(4, 10)
    rng = np.random.default_rng(3)
    unit = HistUnit(build)
    unit.step(start=Start(0, 14), frozen=True)
    for _ in range(build.pairs):
        unit.step()
    frames = random_frames(build, rng, (1 << 14) // build.lanes_per_channel)
    outputs = count_frames(unit, frames, [True] * len(frames))
    outputs.append(unit.step(frozen=True, excluded=1))
    outputs += [unit.step() for _ in range(4)]
    assert outputs[len(frames) + 3].run.done
    assert not outputs[len(frames) + 3].run.abandoned
