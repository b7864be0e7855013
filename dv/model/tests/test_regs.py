import pytest

from sco_model.build import Build
from sco_model.coef import LOOP_RESET, cfg_reset
from sco_model.generation import StimulusError
from sco_model.regs import FULL, IRQ, InterruptState, RegisterModel, register_map
from sco_model.regs_vectors import RegsScript
from sco_model.regs_cases import HYPOTHESES, SCENARIOS
from test_regs_header import document_registers

BUILDS = [Build(16, 12), Build(8, 12), Build(4, 10)]


def offset(model, name):
    return model.by_name[name].offset


def test_map_matches_document():
    registers, legal, ovr_offset = document_registers()
    model = register_map(Build(16, 12))
    by_name = {register.name: register for register in model.values()}
    for name, (address, fields) in registers.items():
        register = by_name[name]
        assert register.offset == address, name
        reset = sum(value << lsb for msb, lsb, value in fields.values())
        assert register.reset == reset, name
        mask = sum(((1 << (msb - lsb + 1)) - 1) << lsb for msb, lsb, _ in fields.values())
        assert register.mask() == mask, name
    for name, (low, high) in legal.items():
        assert by_name[name].fields[0].legal == (low, high), name
    assert by_name["OVR_COUNT0"].offset == ovr_offset
    assert len(model) == len(registers) + 32


def test_loop_reset_values_in_one_place():
    by_name = {register.name: register for register in register_map(Build(16, 12)).values()}
    cfg = cfg_reset(12)
    for name, value in LOOP_RESET.items():
        assert by_name[name.upper()].reset == value == cfg[name], name
    for name in ("RESTART_OFFSET", "RESTART_GAIN", "RESTART_SKEW"):
        assert by_name[name].mask() == 0x7FFF, name
    assert by_name["VERSION"].reset == 0x101


@pytest.mark.parametrize("build", BUILDS, ids=str)
def test_fields_within_registers(build):
    for register in register_map(build).values():
        total = 0
        for item in register.fields:
            assert 0 <= item.lsb <= item.msb < 32
            assert not total & item.mask, register.name
            total |= item.mask
        assert register.reset & ~total == 0


def test_errors_leave_state():
    model = RegisterModel(Build(16, 12))
    limit = offset(model, "OFFSET_LIMIT")
    assert model.access(True, limit + 2, 5).error
    assert model.access(True, limit, 5, strobe=0x7).error
    assert model.access(True, 0x0300, 5).error
    assert model.access(False, 0x000C).error
    assert model.access(True, offset(model, "ID"), 0).error
    assert model.access(True, offset(model, "WINDOW_LOG2"), 19).error
    assert model.access(True, offset(model, "SNAP_SEL"), 0x1700).error
    assert model.access(True, offset(model, "COEF_SEL"), 0x300).error
    outcome = model.access(False, limit, strobe=0)
    assert (outcome.data, outcome.error) == (512, False)
    assert model.access(False, offset(model, "WINDOW_LOG2")).data == 16


def test_reserved_bits_and_signs():
    model = RegisterModel(Build(16, 12))
    assert not model.access(True, offset(model, "WINDOW_LOG2"), 0xFFFFFFEC).error
    assert model.access(False, offset(model, "WINDOW_LOG2")).data == 12
    assert not model.access(True, offset(model, "COEF_OFFSET"), 0x10000).error
    assert model.access(False, offset(model, "COEF_OFFSET")).data == FULL & -0x10000
    assert model.access(False, offset(model, "MAP_APPLY")).data == 0
    assert not model.access(True, offset(model, "IRQ_RAW"), FULL).error


def test_ownership():
    model = RegisterModel(Build(16, 12))
    model.access(True, offset(model, "CTRL"), 0x1)
    assert model.access(False, offset(model, "COEF_GAIN")).error
    assert model.access(True, offset(model, "SPARE_CMD"), 0x2).error
    assert not model.access(True, offset(model, "SPARE_CMD"), 0x300).error
    model.access(True, offset(model, "COEF_SEL"), 0x100)
    assert model.access(False, offset(model, "COEF_GAIN")).data == 1 << 17
    model.access(True, offset(model, "CTRL"), 0x11)
    assert not model.running()


def test_set_wins_over_clear():
    state = InterruptState()
    state.event(IRQ["OVERRUN"], 5, 5)
    state.clear(5, FULL)
    for edge in range(8):
        state.edge(edge)
    assert state.value()[0] >> IRQ["OVERRUN"] & 1


def test_uncertain_set():
    state = InterruptState()
    state.event(IRQ["APPLIED"], 3, 6)
    for edge in range(4):
        state.edge(edge)
    ones, known = state.value()
    assert not known >> IRQ["APPLIED"] & 1
    state.clear(5, 1 << IRQ["APPLIED"])
    for edge in range(4, 9):
        state.edge(edge)
    assert not state.value()[1] >> IRQ["APPLIED"] & 1
    state.clear(9, 1 << IRQ["APPLIED"])
    state.edge(9)
    assert state.value() == (0, (1 << len(IRQ)) - 1)


def test_irq_follows_enable_one_cycle_later():
    script = RegsScript(Build(16, 12))
    script.write_name("CTRL", 0x10)
    script.settle()
    script.write_name("IRQ_ENABLE", 1 << IRQ["APPLIED"])
    script.idle(3)
    start = len(script.irq) - 5
    assert script.irq[start:] == [0, 0, 1, 1, 1]


def test_apply_waits_for_its_token():
    script = RegsScript(Build(16, 12))
    model = script.model
    rotated = sum(((slot + 1) % 8) << (4 * slot) for slot in range(8))
    script.write_name("MAP_SHADOW0", rotated)
    assert not script.write_name("MAP_APPLY", 1).error
    assert script.write_name("MAP_APPLY", 1).error
    with pytest.raises(StimulusError):
        script.write_name("MAP_APPLY", 1, gap=20)
    script.settle()
    assert model.access(False, offset(model, "MAP_ACTIVE0")).data == rotated


@pytest.mark.parametrize("build", BUILDS, ids=str)
@pytest.mark.parametrize("name", sorted(SCENARIOS))
def test_scenarios_build(build, name):
    if name in ("decision", "spare") and build != Build(4, 10):
        pytest.skip("long scenario, run on the smallest build")
    hypotheses = HYPOTHESES.get(name, [None])
    for hypothesis in (hypotheses[0], hypotheses[-1]):
        script = SCENARIOS[name](build, 7, {"accesses": 200}, hypothesis)
        assert len(script.irq) == script.frame_index
        assert script.extras


def test_set_and_clear_at_one_edge_split_hypotheses():
    from sco_model.regs_vectors import merge
    from sco_model.regs_cases import HYPOTHESES, scenario_irq
    from sco_model.stimulus import Apb
    build = Build(16, 12)
    hypotheses = HYPOTHESES["irq"]
    scripts = [scenario_irq(build, 3, {}, hypothesis) for hypothesis in hypotheses]
    script, levels = merge(build, scripts)
    accesses = [command for command in script.commands if isinstance(command, Apb)]
    split = {0x040: [], 0x01C: []}
    for command, extra in zip(accesses, script.extras):
        if extra.alternatives and not command.write and command.address in split:
            split[command.address].append(extra.alternatives)
    # a read after the clear at each offset but the last splits the hypotheses by latency
    for address, key, bit in ((0x040, "overrun_latency", IRQ["OVERRUN"]), (0x01C, "fault_latency", 5)):
        offsets = len(split[address]) // (1 if address == 0x040 else 2)
        assert offsets == 4
        for index, outcomes in enumerate(split[address]):
            offset = index % offsets + 1
            seen = [data >> bit & 1 for data, _, _ in outcomes]
            assert seen == [int(offset <= hypothesis[key]) for hypothesis in hypotheses]
    assert any(level.startswith("h") for level in levels)


def test_token_waits_for_decision_point():
    model = RegisterModel(Build(16, 12), token_delay=3)
    model.decision(1000)
    assert model._token_cycle(960) == 960
    assert model._token_cycle(971) == 1001
    model.last_token = 1001
    assert model._token_cycle(1010) == 1031


def test_commit_limits_restart_after_decision_point():
    build = Build(16, 12)
    model = RegisterModel(build, token_delay=2)
    model.decision(500)
    model.cycle = 400
    model.token_request("commit", 400)
    assert model.requests[-1].first == 501 + 11 * build.channels + 207


def test_spare_lock_after_commit():
    script = RegsScript(Build(4, 10), hypothesis={"token_delay": 3})
    model = script.model
    model.spare_tag, model.spare_verified = 2, True
    assert not script.write_name("SPARE_CMD", 0x204).error
    assert script.read_name("SPARE_CMD").data == 0x204
    assert script.write_name("SPARE_WDATA", 0).error
    script.idle(60)
    assert script.read_name("TABLE_VALID").data == 1 << 2
    assert script.read_name("SPARE_STATUS").data & 0x1D == 0
    assert not script.write_name("SPARE_WDATA", 0).error
