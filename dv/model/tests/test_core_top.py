import numpy as np
import pytest

from sco_model.build import Build
from sco_model.core_stimulus import Capture, ExcludeClear, HistRead, HistWrite, LogOverflowClear, LogPop
from sco_model.core_top import (CMD, COEF_DATA, COEF_SEL, CONFIG_OFFSET, COUNT_FIRST, CTRL, EXCLUDE, FAULT,
                                HIST_ADDR, HIST_CTRL, HIST_DATA, LOG_POP, LOG_STATUS, MAP_APPLY,
                                MAP_SHADOW0, MAP_SHADOW1, PARITY, SNAP_LO, SNAP_WINDOW, SPARE_ADDR,
                                SPARE_CMD, SPARE_RDATA, SPARE_STATUS, SPARE_WDATA, STATUS, STUCK,
                                ApbTimeline, TopAccess, TopTranslator, build_top_case, unread_registers)
from sco_model.generation import StimulusError
from sco_model.regs import FULL, register_map
from sco_model.stimulus import (CfgSet, Ctrl, FaultClear, Frame, Ready, Reset, ShadowWrite, SwReq,
                                TableRead, TableVerify, TableWrite)
from sco_model.tables import WRITER_APB, WRITER_SOLVER


@pytest.fixture
def build():
    return Build.parse("16,12")


def idle(build):
    return Frame(False, np.zeros(build.lanes, dtype=np.int64))


def run(build, commands, frames=40):
    translator = TopTranslator(build)
    for command in commands:
        translator.feed(command)
    for _ in range(frames):
        translator.feed(idle(build))
    return translator, translator.finish()


def placed(out):
    """(cycle, command) of every non-frame line, the cycle being that of the next frame."""
    cycle = 0
    lines = []
    for command in out:
        if isinstance(command, Frame):
            cycle += 1
        elif isinstance(command, Reset):
            cycle += command.cycles + 2
        else:
            lines.append((cycle, command))
    return lines


def accesses(out):
    return [(cycle, command.write, command.address, None if callable(command.data) else command.data)
            for cycle, command in placed(out) if isinstance(command, TopAccess)]


def effects(out):
    return [(cycle, command) for cycle, command in placed(out) if not isinstance(command, TopAccess)]


def test_timeline_runs_back_to_back():
    timeline = ApbTimeline()
    assert timeline.place(3, 0) == 3
    assert timeline.place(3, 0) == 5
    assert timeline.place(4, 1) == 7
    assert timeline.place(20, 0) == 20
    assert timeline.free == 22


def test_register_write_shows_from_the_access_cycle(build):
    _, out = run(build, [CfgSet("window_log2", 10)])
    assert accesses(out) == [(0, True, CONFIG_OFFSET["window_log2"], 10)]
    assert [(cycle, type(command)) for cycle, command in effects(out)] == [(1, CfgSet)]


def test_ctrl_word(build):
    _, out = run(build, [Ctrl(True, False, True, False)])
    assert accesses(out) == [(0, True, CTRL, 0x21)]
    assert effects(out)[0][0] == 1


def test_pulses_show_in_the_setup_cycle(build):
    commands = [FaultClear(0x5), ExcludeClear(0x30), LogPop(), LogOverflowClear()]
    _, out = run(build, commands)
    assert accesses(out) == [(0, True, FAULT, 0x5), (2, True, EXCLUDE, 0x30), (4, True, LOG_POP, 1),
                             (6, True, LOG_STATUS, 0x100)]
    assert [cycle for cycle, _ in effects(out)] == [0, 2, 4, 6]


def test_shadow_write_selects_the_channel_once(build):
    commands = [ShadowWrite(0, 3, -5), ShadowWrite(2, 3, 7)]
    _, out = run(build, commands)
    assert accesses(out) == [(0, True, COEF_SEL, 3), (2, True, COEF_DATA[0], 0xFFFFFFFB),
                             (4, True, COEF_DATA[2], 7)]
    assert [cycle for cycle, _ in effects(out)] == [2, 4]


def test_requests(build):
    lanemap = tuple(reversed(range(16)))
    commands = [SwReq(map_apply=True, lanemap=lanemap), SwReq(commit=True),
                SwReq(spare_commit=True, spare_chan=3)]
    _, out = run(build, commands)
    assert accesses(out) == [(0, True, MAP_SHADOW0, 0x89ABCDEF), (2, True, MAP_SHADOW1, 0x01234567),
                             (4, True, MAP_APPLY, 1), (6, True, CMD, 1), (8, True, SPARE_CMD, 0x304)]
    requests = [(cycle, command) for cycle, command in effects(out)]
    assert [cycle for cycle, _ in requests] == [5, 7, 9]
    assert requests[0][1].map_apply and requests[0][1].lanemap == lanemap
    assert requests[2][1].spare_chan == 3


def test_spare_accesses(build):
    commands = [TableWrite(WRITER_APB, 0, (1, 2)), TableWrite(WRITER_APB, 1, (3, 4)),
                TableWrite(WRITER_APB, 9, (5, 6)), TableRead(1, 9), TableVerify()]
    _, out = run(build, commands)
    addresses = [(cycle, address) for cycle, _, address, _ in accesses(out)]
    # a write waits at least one cycle, a read at least three
    assert addresses == [(0, SPARE_WDATA), (3, SPARE_WDATA), (6, SPARE_ADDR), (8, SPARE_WDATA),
                         (11, SPARE_ADDR), (13, SPARE_RDATA), (18, SPARE_CMD)]
    assert accesses(out)[0][3] == 2 << 16 | 1
    assert [cycle for cycle, _ in effects(out)] == [0, 3, 8, 13, 18]


def test_solver_writes_have_no_access(build):
    with pytest.raises(StimulusError):
        run(build, [TableWrite(WRITER_SOLVER, 0, (0, 0))])


def test_capture_and_histogram_reads(build):
    _, out = run(build, [Capture(5)])
    assert accesses(out) == [(0, True, HIST_CTRL, 0x501)]
    _, out = run(build, [HistRead(2, 5), HistRead(2, 6)])
    # each word is two HIST_DATA reads, and the code moves on by itself
    assert [(cycle, address) for cycle, _, address, _ in accesses(out)] == [
        (0, HIST_ADDR), (2, HIST_DATA), (8, HIST_DATA), (14, HIST_DATA), (20, HIST_DATA)]
    assert accesses(out)[0][3] == 2 << 16 | 10
    assert [(cycle, command.pair) for cycle, command in effects(out)] == [(2, 5), (8, 5), (14, 6), (20, 6)]
    with pytest.raises(StimulusError):
        run(build, [HistWrite(0, 0, 1)])


def test_queued_accesses_never_delay_traffic(build):
    # four writes queued before frame 2 take effect two cycles apart, a Ready stays in place
    translator = TopTranslator(build)
    translator.feed(idle(build))
    translator.feed(idle(build))
    for name, value in (("window_log2", 12), ("half_k", 40), ("var_k", 9)):
        translator.feed(CfgSet(name, value))
    translator.feed(Ready(False))
    translator.feed(LogPop())
    for _ in range(20):
        translator.feed(idle(build))
    out = translator.finish()
    assert sum(isinstance(command, Frame) for command in out) == 22
    lines = effects(out)
    assert [(cycle, type(command).__name__) for cycle, command in lines] == [
        (2, "Ready"), (3, "CfgSet"), (5, "CfgSet"), (7, "CfgSet"), (8, "LogPop")]
    assert [cycle for cycle, *_ in accesses(out)] == [2, 4, 6, 8]


def test_reset_writes_the_configuration_again(build):
    translator = TopTranslator(build)
    translator.feed(CfgSet("window_log2", 10))
    translator.feed(Ctrl(True, False, False, False))
    for _ in range(10):
        translator.feed(idle(build))
    translator.feed(Reset(3))
    for _ in range(10):
        translator.feed(idle(build))
    lines = effects(translator.finish())
    after = [(cycle, command) for cycle, command in lines if cycle >= 15]
    # reset values from the first cycle after the reset, written values once the accesses land
    assert (15, CfgSet("window_log2", 16)) in after
    assert (15, Ctrl(False, False, False, False)) in after
    assert (16, CfgSet("window_log2", 10)) in after
    assert (18, Ctrl(True, False, False, False)) in after


def test_reset_with_queued_accesses_is_refused(build):
    translator = TopTranslator(build)
    for name in ("half_k", "var_k", "noise_cap"):
        translator.feed(CfgSet(name, 1))
    translator.feed(idle(build))
    with pytest.raises(StimulusError):
        translator.feed(Reset(2))


def test_scenario_moves_the_first_window(build):
    spec = {"name": "short", "level": "core", "seed": 3,
            "step": [{"do": "cfg", "window_log2": 10}, {"do": "ctrl", "adapt_en": True},
                     {"do": "windows", "count": 2,
                      "signal": {"kind": "tone", "frequency_mhz": 211.0, "level_dbfs": -1.0}}]}
    case = build_top_case(build, spec, warm_up=False)
    decisions = [record.period.decision for record in case.core.windows]
    # the configuration loaded after reset is the reset one, so the first window has 2^16 frames
    assert decisions[0] == 28 + 2 + (1 << 16) + 4096 - 1
    assert decisions[1] - decisions[0] == 27 + 2 + (1 << 10) + 4096
    reads = [access for access in case.accesses if not access.write]
    assert all(access.start > decisions[-1] for access in reads)

    # with the warm-up period both windows of the scenario have the written length
    case = build_top_case(build, spec)
    records = case.core.windows
    assert len(records) == 3 and records[0].verdict.valid
    assert records[2].period.decision - records[1].period.decision == 27 + 2 + (1 << 10) + 4096


def test_refused_request_ends_with_an_error(build):
    _, out = run(build, [SwReq(commit=True), ShadowWrite(1, 2, 5)])
    commit, select, shadow = [command for _, command in placed(out) if isinstance(command, TopAccess)]
    assert not commit.refused() and not shadow.refused()
    request = [command for _, command in effects(out) if isinstance(command, SwReq)][0]
    request.refused = True
    assert commit.refused() and commit.line(build).endswith(" 1")
    assert select.address == COEF_SEL and not select.refused()


@pytest.mark.parametrize("shape", ["16,12", "4,10"])
def test_readback_reads_every_register(shape):
    build = Build.parse(shape)
    spec = {"name": "short", "level": "core", "seed": 3,
            "step": [{"do": "windows", "count": 1,
                      "signal": {"kind": "tone", "frequency_mhz": 211.0, "level_dbfs": -1.0}}]}
    case = build_top_case(build, spec, warm_up=False)
    decision = case.core.windows[-1].period.decision
    reads = {access.address for access in case.accesses if not access.write and access.start > decision}
    left_out = set(unread_registers(build))
    assert left_out == {SNAP_LO, SPARE_RDATA, HIST_DATA}
    assert reads == set(register_map(build)) - left_out


def test_readback_after_one_window(build):
    spec = {"name": "short", "level": "core", "seed": 3,
            "step": [{"do": "windows", "count": 1,
                      "signal": {"kind": "tone", "frequency_mhz": 211.0, "level_dbfs": -1.0}}]}
    case = build_top_case(build, spec, warm_up=False)
    decision = case.core.windows[-1].period.decision
    last = {}
    for access in case.accesses:
        if not access.write and access.start > decision:
            last.setdefault(access.address, access.expected())
    # the next period has started before the drain, so its window accumulates over the gap, and
    # the snapshots are those of the first window
    assert last[STATUS] == (3 << 8, FULL)
    assert last[SNAP_WINDOW] == (3 << 30 | 1, FULL)
    assert last[COUNT_FIRST] == (1, FULL)
    assert last[SPARE_STATUS] == (0, FULL)
    assert last[CMD] == (0, FULL) and last[STUCK] == (0, FULL) and last[PARITY] == (0, FULL)
