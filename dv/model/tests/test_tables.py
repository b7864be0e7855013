import numpy as np
import pytest

from helpers import frame, idle, run
from sco_model.build import Build
from sco_model.fixed import make_entry, parity
from sco_model.generation import Generation, StimulusError
from sco_model.stimulus import Flip, Gen, TableLock, TableRead, TableWrite
from sco_model.tables import (VERIFY_MISMATCH, VERIFY_MONOTONE, VERIFY_PARITY, VERIFY_PASS,
                              VERIFY_WRITER, WRITER_APB, WRITER_MIXED, WRITER_NONE, WRITER_SOLVER,
                              TablePool)


def test_parity_is_even():
    assert make_entry(0) == 0x000
    assert make_entry(1) == 0x101
    assert make_entry(3) == 0x003
    assert make_entry(-1) == 0x0FF
    assert make_entry(-128) == 0x180
    assert parity(0x7F) == 1


def fill(pool, delta, writer=WRITER_SOLVER, cycle=0):
    entries = make_entry(delta)
    for pair in range(pool.build.pairs):
        assert pool.write(cycle, writer, pair, (int(entries[2 * pair]), int(entries[2 * pair + 1])))


def test_writes_reach_every_copy_of_the_spare():
    pool = TablePool(Build(8, 10))
    assert pool.write(0, WRITER_APB, 3, (0x101, 0x002))
    for copy in range(4):
        assert pool.read(1, copy, 3) == (0x101, 0x002)
    assert pool.entries[8 * 4:8 * 4 + 4, 6].tolist() == [0x101] * 4
    assert not pool.known[:32].any()


def test_writer_tag():
    pool = TablePool(Build(16, 10))
    assert pool.tag == WRITER_NONE
    pool.write(0, WRITER_SOLVER, 0, (0, 0))
    assert pool.tag == WRITER_SOLVER
    pool.write(1, WRITER_SOLVER, 1, (0, 0))
    assert pool.tag == WRITER_SOLVER
    pool.write(2, WRITER_APB, 1, (0, 0))
    assert pool.tag == WRITER_MIXED
    pool.clear(3)
    assert pool.tag == WRITER_NONE
    pool.write(4, WRITER_APB, 1, (0, 0))
    pool.change_spare(3)
    assert pool.tag == WRITER_NONE


def test_locked_spare_refuses_writes():
    pool = TablePool(Build(16, 10))
    pool.write(0, WRITER_APB, 5, (0x001 | 0x100, 0))
    pool.locked = True
    assert not pool.write(1, WRITER_APB, 5, (0x0FF, 0x0FF))
    assert pool.read(2, 0, 5) == (0x101, 0)
    assert pool.tag == WRITER_APB


@pytest.mark.parametrize("damage, result", [
    ("none", VERIFY_PASS),
    ("steep", VERIFY_MONOTONE),
    ("copy", VERIFY_MISMATCH),
    ("copy_and_steep", VERIFY_MISMATCH),
    ("parity", VERIFY_PARITY),
    ("parity_and_copy", VERIFY_PARITY),
])
def test_verify_priority(damage, result):
    build = Build(8, 10)
    pool = TablePool(build)
    delta = np.zeros(build.codes, dtype=np.int64)
    delta[100:] = 5
    if "steep" in damage:
        delta[300] = -12
    fill(pool, delta)
    spare = pool.spare_tables()
    if "copy" in damage:
        pool.flip(spare[2], 40, 0)
        pool.flip(spare[2], 40, 8)
    if "parity" in damage:
        pool.flip(spare[0], 900, 8)
    assert pool.verify(10) == result
    assert pool.verified == (result == VERIFY_PASS)


def test_monotone_limit_is_minus_sixteen():
    build = Build(16, 10)
    pool = TablePool(build)
    delta = np.zeros(build.codes, dtype=np.int64)
    delta[500:] = -16
    fill(pool, delta)
    assert pool.verify(0) == VERIFY_PASS


def test_verify_needs_one_writer():
    build = Build(16, 10)
    pool = TablePool(build)
    assert pool.verify(0) == VERIFY_WRITER
    fill(pool, np.zeros(build.codes, dtype=np.int64), cycle=10)
    pool.write(11, WRITER_APB, 0, (0, 0))
    assert pool.verify(20) == VERIFY_WRITER


def test_clear_during_pass_ends_with_writer():
    build = Build(16, 10)
    pool = TablePool(build)
    fill(pool, np.zeros(build.codes, dtype=np.int64))
    assert pool.verify(10) == VERIFY_PASS
    pool.clear(20)
    assert pool.result == VERIFY_WRITER
    with pytest.raises(StimulusError):
        pool.write(30, WRITER_SOLVER, 0, (0, 0))


def swap(generation, channel):
    set_of = list(generation.set_of)
    set_of[channel], spare = generation.spare, set_of[channel]
    return generation.with_changes(set_of=set_of, spare=spare, valid=generation.valid | (1 << set_of[channel]))


def test_committed_table_and_parity_error_in_traffic():
    build = Build(16, 10)
    entries = make_entry(np.full(build.codes, 3))
    commands = []
    for pair in range(build.pairs):
        commands += [TableWrite(WRITER_SOLVER, pair, (int(entries[2 * pair]), int(entries[2 * pair + 1])))]
        commands += idle(build)
    commands += idle(build, 40)
    gen = swap(Generation.reset(build), 2)
    commands += [Gen(gen), frame(build, 512, token=True)]
    commands += [Flip(16 * 2 + 1, 600, 3)] + idle(build, 20)
    commands += [frame(build, 600)]
    expected = run(build, commands)

    token = build.pairs + 40
    assert expected.data[token, 2] == 12 and expected.data[token, 18] == 12
    assert expected.data[token, 3] == 0
    after = token + 21
    assert expected.data[after, 2] == 88 * 64 + 12
    assert expected.data[after, 18] == 88 * 64
    assert expected.tuser[after] == 1 << (32 + 18)


def test_request_near_a_spare_token_is_refused():
    build = Build(16, 10)
    commands = [Gen(swap(Generation.reset(build), 0)), frame(build, 0, valid=False, token=True)]
    commands += idle(build, 5) + [TableWrite(WRITER_SOLVER, 0, (0, 0))] + idle(build, 2)
    with pytest.raises(StimulusError):
        run(build, commands)


def test_write_next_to_lock_change_is_refused():
    build = Build(16, 10)
    commands = [TableLock(True), frame(build, 0, valid=False), TableWrite(WRITER_SOLVER, 0, (0, 0))]
    with pytest.raises(StimulusError):
        run(build, commands + idle(build, 2))
