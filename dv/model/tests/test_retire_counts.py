import pathlib
from types import SimpleNamespace

from sco_model.build import Build
from sco_model.cases import build_case, load_case
from sco_model.core import IRQ_PARITY
from sco_model.core_top import verdict_count
from sco_model.regs import FULL

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def retired(record):
    return [chan for chan, flag in enumerate(record.outcome.event.retire or []) if flag]


def test_parity_event_just_before_a_decision_retires_there():
    core = build_case(Build(4, 10), load_case(CASES / "top_parity_flips.toml")).core
    first = core.windows[0].period.decision
    parity = [cycle for cycle, mask in core.irq_events().items() if (mask >> IRQ_PARITY) & 1]

    # the frame of the last event is still in flight at the tap side when the decision is made
    assert first - 3 <= max(cycle for cycle in parity if cycle < first) <= first - 1
    assert retired(core.windows[0]) == [1]
    assert all(not retired(record) for record in core.windows[1:])


def test_verdict_counts_since_reset_as_presented():
    core = SimpleNamespace(resets=[(100, 110)],
                           verdicts=[(50, False), (200, True), (300, False), (400, True)])
    assert verdict_count(core, 350, False) == (2, FULL)
    assert verdict_count(core, 350, True) == (1, FULL)
    assert verdict_count(core, 500, False) == (3, FULL)
    assert verdict_count(core, 500, True) == (1, FULL)

    # a read next to a verdict is not compared
    assert verdict_count(core, 302, True)[1] == 0
    assert verdict_count(core, 302, False)[1] == 0
