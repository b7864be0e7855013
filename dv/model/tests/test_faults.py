import pathlib

import numpy as np
import pytest

from sco_model.build import Build
from sco_model.cases import CaseBuilder, Upset, build_case, load_case, ruler
from sco_model.core_stimulus import ExcludeClear
from sco_model.stimulus import Frame, SwReq, TableWrite
from sco_model.tables import VERIFY_PASS, WRITER_SOLVER, TablePool

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
LOG_FAULT_ARITHMETIC = 0x32
LOG_FAULT_VERIFY = 0x33


def command_cycles(commands, kind):
    cycle = 0
    found = []
    for command in commands:
        if isinstance(command, Frame):
            cycle += 1
        elif isinstance(command, kind):
            found.append((cycle, command))
    return found


def decisions(core):
    return {cycle: tuple(int(field) for field in text.split())
            for cycle, kind, text in core.events if kind == "decision"}


def test_at_decision_places_steps_around_the_next_decision_point():
    build = Build(4, 10)
    steps = [{"do": "cfg", "window_log2": 10},
             {"do": "windows", "count": 1, "signal": {"kind": "random", "span": 100}}]
    for offset in (-1, 0, 1, -400):
        steps.append({"do": "at_decision", "offset": offset, "steps": [{"do": "swreq", "commit": True}]})
    builder = CaseBuilder(build, {"name": "placed", "level": "core", "step": steps})
    case = builder.build_case()
    points = builder.decisions()
    requests = [cycle for cycle, _ in command_cycles(case.commands, SwReq)]
    assert [cycle for cycle, _, _ in builder.placed] == requests
    for cycle, decision, offset in builder.placed:
        assert decision in points and cycle == decision + offset

    # every placement takes the first decision point at or after the cycle it starts in
    first = points[0]
    assert [decision for _, decision, _ in builder.placed] == [points[1], points[1], points[1], points[2]]
    assert first < builder.placed[0][0]


def test_at_decision_refuses_a_cycle_already_past():
    build = Build(4, 10)
    steps = [{"do": "cfg", "window_log2": 10},
             {"do": "traffic", "frames": 1100, "signal": {"kind": "random", "span": 100}},
             {"do": "at_decision", "offset": -5000, "steps": []}]
    with pytest.raises(Exception, match="already past"):
        CaseBuilder(build, {"name": "past", "level": "core", "step": steps}).build_case()


def test_gray_flips_never_return_a_pair_to_an_earlier_value():
    bits = 18
    state = 0
    seen = {0}
    for step in range(1, 1 << 12):
        state ^= 1 << ruler(step)
        assert state not in seen
        seen.add(state)
    assert state < 1 << bits


@pytest.mark.parametrize("written,read", [(0, 1), (3, 4), (5, 700), (1000, 1001), (17, 4000)])
def test_upset_fails_the_pass_whenever_the_pair_was_written(written, read):
    build = Build(4, 10)
    pool = TablePool(build)
    pair = 256
    entries = [(0, 0)] * build.pairs
    for step in range(1, read + 1):
        if step == written:
            for index, value in enumerate(entries):
                pool.write(step, WRITER_SOLVER, index, value)
        if step > written:
            bit = ruler(step)
            flip = Upset(32, 2 * pair + bit // 9, bit % 9)
            pool.flip(flip.table, flip.entry, flip.bit)
    assert pool.verify(read) != VERIFY_PASS


def test_exclude_clear_at_the_edge_of_a_new_exclusion():
    build = Build(4, 10)
    case = build_case(build, load_case(CASES / "core_w1c_races.toml"))
    core = case.core
    clears = command_cycles(case.commands, ExcludeClear)
    exclusions = {cycle: channels for cycle, _, channels in core.exclusions}

    # channel 1 cleared at its own exclusion edge stays excluded
    cycle, clear = clears[0]
    assert exclusions[cycle] == [1] and clear.mask == 2
    assert core.mask_at(cycle + 1) == 2

    # channel 2 cleared at the edge that excludes channel 3 leaves one channel and no fault
    cycle, clear = clears[2]
    assert exclusions[cycle] == [3] and clear.mask == 4
    assert core.mask_at(cycle) == 4 and core.mask_at(cycle + 1) == 8
    assert not any(code in range(0x30, 0x36) for _, code, _, _ in core.log.written)


def test_writes_after_a_rollback_token_meet_the_lock():
    build = Build(4, 10)
    case = build_case(build, load_case(CASES / "core_lock_after_rollback.toml"))
    core = case.core
    rollback = [cycle for cycle, fields in decisions(core).items() if fields[0] == 2]
    assert len(rollback) == 1
    token = rollback[0]
    writes = command_cycles(case.commands, TableWrite)
    refused = [cycle for cycle, write in writes if not write.accepted]
    assert refused == list(range(token + 1, token + 29))
    later = [cycle for cycle, write in writes if cycle > token]
    assert all(write.accepted for cycle, write in writes if cycle > token + 36)
    assert len(later) == 28 + build.pairs


def test_commits_meet_the_decision_points_that_confirm_and_roll_back():
    build = Build(4, 10)
    spec = load_case(CASES / "core_commit_decision.toml")
    builder = CaseBuilder(build, spec)
    builder.build_case()
    core = build_case(build, spec).core
    outcome = decisions(core)
    rows = [(offset, outcome[decision]) for _, decision, offset in builder.placed]
    confirmed = [offset for offset, (row, _, confirm) in rows if confirm and row in (7, 8, 9, 10)]
    rolled_back = [offset for offset, (row, _, _) in rows if row == 4]
    assert confirmed == [-1, 0, 1]
    assert rolled_back == [-1, 0, 1]


def test_empty_included_set_raises_the_arithmetic_fault():
    build = Build(4, 10)
    core = build_case(build, load_case(CASES / "core_fault_arith.toml")).core
    same_edge = {}
    for cycle, _, channels in core.exclusions:
        same_edge.setdefault(cycle, []).extend(channels)
    assert sorted(max(same_edge.values(), key=len)) == [0, 1, 2, 3]
    codes = [code for _, code, _, _ in core.log.written]
    assert LOG_FAULT_ARITHMETIC in codes
    assert any(record.proposal is not None and record.proposal.fault for record in core.windows)

    # the exclusion fault of that edge names the lowest of the four channels
    faults = [(code, chan) for _, code, chan, _ in core.log.written if code == 0x34]
    assert faults[-1] == (0x34, 0)


def test_upset_spare_fails_the_solver_verify_pass():
    build = Build(4, 10)
    core = build_case(build, load_case(CASES / "core_fault_verify.toml")).core
    faults = [(code, chan) for _, code, chan, _ in core.log.written if code in range(0x30, 0x36)]
    assert faults == [(LOG_FAULT_VERIFY, 0)]
    assert core.tloop.verify_faults and core.tloop.verify_faults[0][1] == 0
    assert not core.upsets


class RecordingTranslator:
    def __init__(self):
        self.accesses = []

    def feed_all(self, commands):
        self.fed = len(commands)

    def access(self, access):
        self.accesses.append(access)


def test_at_decision_takes_the_top_steps_when_the_register_file_is_in_front():
    build = Build(4, 10)
    steps = [{"do": "cfg", "window_log2": 10},
             {"do": "windows", "count": 1, "signal": {"kind": "random", "span": 100}},
             {"do": "at_decision", "offset": -1, "steps": [{"do": "swreq", "commit": True}],
              "top_steps": [{"do": "refused", "address": "CMD", "data": 1}]}]
    core_builder = CaseBuilder(build, {"name": "core", "level": "core", "step": steps})
    core_case = core_builder.build_case()
    assert len(command_cycles(core_case.commands, SwReq)) == 1

    top_builder = CaseBuilder(build, {"name": "top", "level": "core", "step": steps})
    top_builder.translator = RecordingTranslator()
    top_case = top_builder.build_case()
    assert not command_cycles(top_case.commands, SwReq)
    assert len(top_builder.translator.accesses) == 1
    assert top_builder.placed == core_builder.placed
