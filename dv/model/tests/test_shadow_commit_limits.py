import pathlib

import pytest

from sco_model.build import Build
from sco_model.cases import build_case, load_case
from sco_model.coef import ACTION_COMMIT, CoefUnit, cfg_reset
from sco_model.solver import Proposal
from sco_model.stimulus import Frame, FrameBlock, Reset, SwReq

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def commit_cycles(commands):
    cycle = 0
    found = []
    for command in commands:
        if isinstance(command, Frame):
            cycle += 1
        elif isinstance(command, FrameBlock):
            cycle += len(command)
        elif isinstance(command, Reset):
            raise AssertionError("the scenario has no reset")
        elif isinstance(command, SwReq) and command.commit:
            found.append(cycle)
    return found


@pytest.fixture(scope="module", params=["4,10", "16,12"])
def limits_case(request):
    build = Build.parse(request.param)
    return build, build_case(build, load_case(CASES / "core_shadow_commit_limits.toml"))


def test_waiting_shadow_commit_takes_the_proposal(limits_case):
    _, case = limits_case
    rows = [record.outcome.event.row for record in case.core.windows]
    # cancelled in cycle 3625, cancelled in cycle 4093, and the same stop without a commit
    assert rows[4:7] == [10, 10, 9]
    assert case.core.windows[6].outcome.event.action == ACTION_COMMIT
    assert all(record.proposal is not None for record in case.core.windows[4:7])
    assert all(record.verdict.valid for record in case.core.windows[4:7])


def test_shadow_commit_tokens_at_the_bound(limits_case):
    build, case = limits_case
    core = case.core
    limits = 11 * build.channels + 206
    decisions = [record.period.decision for record in core.windows]
    software = [cycle for cycle, _, sw in core.tokens if sw]
    commits = commit_cycles(case.commands)
    # the first commit and the ten requested with adaptation left off issue tokens
    edges = commits[3:]
    assert len(edges) == 10
    for seen in edges:
        decision = min(d for d in decisions if d >= seen)
        if seen + limits + 1 + 29 < decision:
            expected = seen + limits + 1
        else:
            # the decision point restarts the limits in the cycle after it
            expected = decision + 1 + limits + 1
        token = min(t for t in software if t > seen)
        assert token == expected, (seen, decision)


@pytest.mark.parametrize("step, row", [(256, 9), (0, 10)])
def test_no_proposal_and_no_bound_hit_when_the_limiters_are_taken(step, row):
    build = Build(4, 10)
    cfg = dict(cfg_reset(10), offset_step=step)
    resid = [[1 << 14, -(1 << 14), 0, 0], [0] * 4, [0] * 4]
    proposal = Proposal(resid=resid, held=[False, True, False])
    outcomes = []
    for taken in (False, True):
        unit = CoefUnit(build)
        outcomes.append(unit.decide(cfg, True, False, True, proposal, 100, limits_taken=taken))
    free, taken = outcomes
    assert free.event.row == row and free.event.bound_hit[0] == (row == 10)
    # the held state is still updated
    assert taken.event.row == 10 and not any(taken.event.bound_hit) and not taken.limits
    assert free.event.kind_hold[1] and taken.event.kind_hold[1]
