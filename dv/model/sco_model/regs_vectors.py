import argparse
import pathlib
import sys
import tomllib
from dataclasses import dataclass, field

import numpy as np

from .build import LATENCY, Build
from .generation import StimulusError
from .pipeline import DRAIN, Pipeline
from .regs import FLIGHT, FULL, LOG_LIMIT, TOKEN_LIMIT, RegisterModel
from .stimulus import Apb, Frame, Ready, Reset, write_expected, write_stimulus


@dataclass
class AccessExtra:
    strobe: int
    mask: int
    min_wait: int
    max_wait: int
    early: bool = False
    data: int = 0
    error: bool = False
    alternatives: list = field(default_factory=list)

    def line(self):
        text = f"{self.strobe:x} {self.mask:08x} {self.min_wait} {self.max_wait} {int(self.early)}"
        for data, mask, error in self.alternatives:
            text += f" {data:08x}/{mask:08x}/{int(error)}"
        return text


class RegsScript:
    """Builds a top-level scenario one cycle at a time and keeps the register model in step."""

    def __init__(self, build, seed=1, hypothesis=None):
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.model = RegisterModel(build, **(hypothesis or {}))
        self.ready_changes = {}
        self.overrange = 0
        self.constant = np.full(build.lanes, build.mid_code + 100, dtype=np.int64)
        self.commands = []
        self.extras = []
        self.irq = []
        self.traffic = "idle"
        self.ready = True
        self.pending_irq = 0
        self.frame_index = 0
        self.valid_at = {}

    # frames

    def frame(self, count=1):
        build = self.build
        for _ in range(count):
            cycle = self.model.cycle
            if cycle in self.ready_changes:
                self.set_ready(self.ready_changes.pop(cycle))
            if self.traffic == "idle":
                frame = Frame(False, np.zeros(build.lanes, dtype=np.int64))
            elif self.traffic == "constant":
                frame = Frame(True, self.constant)
                self.model.valid_seen = True
            else:
                frame = Frame(True, self.rng.integers(0, build.codes, size=build.lanes), self.overrange)
                self.model.valid_seen = True
                self.model.overrange_frame(cycle, self.overrange)
            self.valid_at[cycle] = frame.valid
            if self.valid_at.get(cycle - LATENCY) and not self.ready:
                self.model.overrun(cycle)
            self.commands.append(frame)
            self.irq.append(self.pending_irq)
            level = self.model.irq_level()
            self.model.advance()
            self.pending_irq = level
            self.frame_index += 1

    def set_ready(self, value):
        # TREADY follows from the next frame line on
        self.commands.append(Ready(bool(value)))
        self.ready = bool(value)

    def idle(self, count):
        self.frame(count)

    def reset(self, cycles):
        self.commands.append(Reset(cycles))
        self.model.reset()
        self.valid_at = {}
        self.pending_irq = 0

    # accesses

    def access(self, write, address, data=0, strobe=0xF, gap=0, early=False):
        self.frame(gap)
        outcome = self.model.access(write, address, data, strobe)
        expected = data if write else outcome.data
        mask = outcome.mask if not write else FULL
        self.commands.append(Apb(bool(write), address, expected & FULL, outcome.error))
        self.extras.append(AccessExtra(strobe, mask, outcome.min_wait, outcome.max_wait, early,
                                       expected & mask, outcome.error))
        self.frame(2 + outcome.max_wait)
        return outcome

    def cut(self, write, address, data, cycles):
        """An access whose completion cycle falls in a reset."""
        self.model.access(write, address, data)
        self.commands.append(Apb(bool(write), address, data & FULL, False))
        self.extras.append(AccessExtra(0xF, FULL, 0, 0))
        self.frame(1)
        self.reset(cycles)

    def write(self, address, data, **options):
        return self.access(True, address, data, **options)

    def read(self, address, **options):
        return self.access(False, address, 0, **options)

    def write_name(self, name, data, **options):
        return self.write(self.model.by_name[name].offset, data, **options)

    def read_name(self, name, **options):
        return self.read(self.model.by_name[name].offset, **options)

    def settle(self, cycles=TOKEN_LIMIT + FLIGHT + LOG_LIMIT + 8):
        self.idle(cycles)


def expected_stream(build, commands):
    pipeline = Pipeline(build, "top")
    stream = [command for command in commands if isinstance(command, (Frame, Ready, Reset))]
    return pipeline.run(stream)


def level_text(level):
    return "x" if level is None else str(level)


def merge(build, scripts):
    """One set of vectors for scenarios that differ only in a timing the specification leaves
    open. Where they disagree, apb.txt lists every outcome and irq.txt every level, one per
    hypothesis in order, and the testbench keeps the hypotheses that every check allows."""
    def stimulus(script):
        return [(command.write, command.address, command.data if command.write else 0)
                if isinstance(command, Apb) else command.line(build) for command in script.commands]

    first = scripts[0]
    lines = stimulus(first)
    for other in scripts[1:]:
        if stimulus(other) != lines:
            raise StimulusError("hypotheses differ in their stimulus")
    for index, extra in enumerate(first.extras):
        outcomes = [(other.extras[index].data, other.extras[index].mask, other.extras[index].error)
                    for other in scripts]
        if len(set(outcomes)) > 1:
            extra.alternatives = outcomes
    levels = []
    for cycle, level in enumerate(first.irq):
        seen = [other.irq[cycle] for other in scripts]
        if len(set(seen)) > 1:
            levels.append("h" + "".join(level_text(value) for value in seen))
        else:
            levels.append(level_text(level))
    return first, levels


def write_folder(build, scripts, out, header):
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    for script in scripts:
        script.traffic = "idle"
        script.set_ready(True)
        script.idle(DRAIN)
    script, levels = merge(build, scripts)
    write_stimulus(out / "stim.txt", build, script.commands, header)
    write_expected(out / "expect.txt", expected_stream(build, script.commands), header)
    with open(out / "apb.txt", "w") as extras:
        for text in header:
            extras.write(f"# {text}\n")
        for extra in script.extras:
            extras.write(extra.line() + "\n")
    with open(out / "irq.txt", "w") as irq:
        for text in header:
            irq.write(f"# {text}\n")
        for level in levels:
            irq.write(level + "\n")


def main(argv=None):
    from . import regs_cases
    parser = argparse.ArgumentParser(description="write the vectors of a register scenario")
    parser.add_argument("--build", required=True, help="M,N")
    parser.add_argument("--case", required=True, help="scenario file")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args(argv)
    build = Build.parse(args.build)
    with open(args.case, "rb") as source:
        spec = tomllib.load(source)
    name = pathlib.Path(args.case).stem
    seed = spec.get("seed", 1)
    scenario = regs_cases.SCENARIOS[spec["scenario"]]
    hypotheses = regs_cases.HYPOTHESES.get(spec["scenario"], [None])
    try:
        scripts = [scenario(build, seed, spec, hypothesis) for hypothesis in hypotheses]
        header = [f"case {name} build {build} level regs seed {seed} hypotheses {len(scripts)}"]
        write_folder(build, scripts, args.out, header)
        script = scripts[0]
    except StimulusError as error:
        print(f"{args.case}: {error}", file=sys.stderr)
        return 1
    print(f"{name} [{build}]: {script.frame_index} cycles, {len(script.extras)} accesses")
    return 0


if __name__ == "__main__":
    sys.exit(main())
