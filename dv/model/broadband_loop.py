import argparse
import copy
import os
import resource
import sys
import time
from dataclasses import dataclass, field

import numpy as np

from sco_model import coef as coef_unit
from sco_model.broadband import docsis_band, flat_band
from sco_model.build import Build
from sco_model.core import CoreModel, drive
from sco_model.spur import SWEEP_MHZ, tone_sweep
from sco_model.stimulus import CfgSet, Ctrl
from targets import PICOSECOND, draw_plant

KINDS = ("offset", "gain", "skew")
SKEW_RANGE = 4.0 * PICOSECOND
GAIN_RANGE = 0.02
SETTLED_DBFS = -73.0
TARGET_DBFS = -70.0
AVERAGE_SHIFTS = (4, 5)


def parse_cfg(items):
    cfg = {}
    for item in items:
        name, value = item.split("=")
        cfg[name.strip().lower()] = int(value, 0)
    return cfg


def fold_into(values, limit):
    # reflect a drifting value at the edges of its range, so a ramp never leaves the range
    period = 4 * limit
    phase = np.mod(values + limit, period)
    return np.where(phase > 2 * limit, period - phase, phase) - limit


@dataclass
class Drift:
    ramp_from: int = None
    ramp_skew_ps: float = 0.0
    ramp_gain: float = 0.0
    step_at: int = None
    step_skew_ps: float = 1.0
    step_gain: float = 0.005

    @classmethod
    def parse(cls, text):
        # "ramp FROM SKEW_PS GAIN" or "step AT SKEW_PS GAIN" or "none"
        fields = text.split()
        if fields[0] == "ramp":
            return cls(ramp_from=int(fields[1]), ramp_skew_ps=float(fields[2]), ramp_gain=float(fields[3]))
        if fields[0] == "step":
            return cls(step_at=int(fields[1]), step_skew_ps=float(fields[2]), step_gain=float(fields[3]))
        return cls()

    def apply(self, plant, window, rng, direction):
        if self.ramp_from is not None and window >= self.ramp_from:
            plant.skew = fold_into(plant.skew + direction[0] * self.ramp_skew_ps * PICOSECOND, SKEW_RANGE)
            plant.gain = 1.0 + fold_into(plant.gain - 1.0 + direction[1] * self.ramp_gain, GAIN_RANGE)
        if self.step_at is not None and window == self.step_at:
            channels = plant.build.channels
            skew = plant.skew + rng.uniform(-1, 1, channels) * self.step_skew_ps * PICOSECOND
            gain = plant.gain * (1.0 + rng.uniform(-1, 1, channels) * self.step_gain)
            plant.skew = np.clip(skew, -SKEW_RANGE, SKEW_RANGE)
            plant.gain = np.clip(gain, 1.0 - GAIN_RANGE, 1.0 + GAIN_RANGE)


@dataclass
class Totals:
    commits: int = 0
    rollbacks: int = 0
    repeats: int = 0
    restarts: int = 0
    spurs: list = field(default_factory=list)
    rows: list = field(default_factory=list)
    fault_windows: list = field(default_factory=list)


class LoopRun:
    """The closed loop of the core model from reset, one window at a time. Only counts and the
    rows of the table are kept, so memory does not grow with the run."""

    def __init__(self, args):
        self.args = args
        self.build = Build.parse(args.build)
        self.plant = draw_plant(self.build, args.seed, args.noise_lsb)
        self.traffic = (docsis_band if args.kind == "docsis" else flat_band)(args.seed + 100)
        self.tones = SWEEP_MHZ if args.tones is None else tuple(float(text) for text in args.tones.split(","))
        rng = np.random.default_rng(args.seed + 7)
        self.direction = rng.choice((-1.0, 1.0), size=(2, self.build.channels))
        self.step_rng = np.random.default_rng(args.seed + 11)
        self.drift = Drift()
        self.totals = Totals()
        self.centered = {}
        self.seen = 0
        self.period = (1 << args.window_log2) + 4096 + 29

        core = CoreModel(self.build, keep_output=False)
        core.command(CfgSet("window_log2", args.window_log2))
        cfg = parse_cfg(args.cfg)
        if args.mu_shift is not None:
            offset, gain, skew = (int(text) for text in args.mu_shift.split(","))
            cfg["mu_shift_max"] = offset | gain << 4 | skew << 8
        for name, value in cfg.items():
            core.command(CfgSet(name, value))
        core.command(Ctrl(True, False, False, False))
        self.core = core
        self._tap()
        drive(core, self._convert, 30 + self.period - 29)

    def _convert(self, first, count):
        return self.plant.convert(self.traffic, first, count)

    def _tap(self):
        # record the mean-removed residual of every kind at each decision point
        unit = self.core.coef
        limit = type(unit).limit.__get__(unit)

        def recorded(kind, resid, included, fraction, shift, cfg, *remainders):
            result = limit(kind, resid, included, fraction, shift, cfg, *remainders)
            if fraction:
                self.centered[kind] = (list(result.centered), list(included), fraction)
            return result

        unit.limit = recorded

    def branch(self, drift):
        unit = self.core.coef
        patched = {"limit": unit.__dict__.pop("limit")}
        twin = copy.copy(self)
        twin.core, twin.plant, twin.traffic = copy.deepcopy((self.core, self.plant, self.traffic))
        twin.totals = copy.deepcopy(self.totals)
        twin.step_rng = copy.deepcopy(self.step_rng)
        twin.centered = {}
        twin.drift = drift
        unit.__dict__.update(patched)
        twin._tap()
        return twin

    def window(self):
        core, totals = self.core, self.totals
        while len(core.windows) <= self.seen:
            drive(core, self._convert, self.period)
        record = core.windows[self.seen]
        self.seen += 1
        event = record.outcome.event if record.outcome is not None else None
        action = "-"
        if event is not None:
            if event.rollback:
                action = "rollback"
                totals.rollbacks += 1
            elif event.action == coef_unit.ACTION_COMMIT:
                action = "commit"
                totals.commits += 1
            elif event.check_repeat:
                action = "repeat"
                totals.repeats += 1
            elif event.confirm:
                action = "confirm"
            for kind in range(3):
                if event.restart[kind]:
                    action += f",restart:{KINDS[kind]}"
                    totals.restarts += 1
        shift = [core.coef.step_shift(kind, core.cfg) for kind in range(3)]
        updates = {}
        for kind, (centered, included, fraction) in self.centered.items():
            updates[kind] = [coef_unit.rnd(value, fraction) if inside else 0
                             for value, inside in zip(centered, included)]
        self.centered = {}
        level, tone = float("nan"), float("nan")
        if self.seen % self.args.sweep_every == 0 or self.seen == self.args.windows:
            reports = tone_sweep(self.build, self.plant, core.coef.generation(), core.tables,
                                 frequencies=self.tones)
            worst = max(range(len(self.tones)), key=lambda index: reports[index].worst[2])
            level, tone = reports[worst].worst[2], self.tones[worst]
            totals.spurs.append((self.seen, level))
        core.faults.advance(core.cycle)
        if core.faults.bits:
            totals.fault_windows.append(self.seen)
        line = (f"{self.seen} {int(record.verdict.valid)} {action} {shift[0]} {shift[1]} {shift[2]} "
                f"{record.metric} {level:.2f} {tone:.1f} {totals.commits} {totals.rollbacks} "
                f"{totals.repeats} {totals.restarts} {core.faults.bits:x}")
        totals.rows.append((self.seen, action, record.metric, updates))
        # the records are counted, not kept, and the frame history is cut to the last two periods,
        # which is further back than the core looks
        core.windows[self.seen - 1] = None
        excess = len(core.frame_cycles) - 2 * self.period
        if excess > 0:
            for history in (core.frame_cycles, core.frame_valid, core.frame_shown):
                del history[:excess]
        self.drift.apply(self.plant, self.seen, self.step_rng, self.direction)
        return line


def settled_from(levels, limit):
    # first window from which every later measured level stays below the limit
    index = None
    for window, level in levels:
        if level >= limit:
            index = None
        elif index is None:
            index = window
    return index


def summary(run, settle, elapsed):
    totals = run.totals
    lines = []
    memory = resource.getrusage(resource.RUSAGE_SELF).ru_maxrss / 1024
    lines.append(f"{run.seen} windows in {elapsed:.0f} s ({elapsed / max(run.seen, 1):.2f} s a window), "
                 f"peak {memory:.0f} MB")
    after16 = next((level for window, level in totals.spurs if window == 16), float("nan"))
    lines.append(f"worst spur after window 16: {after16:.2f} dBFS")
    for limit in (TARGET_DBFS, SETTLED_DBFS):
        lines.append(f"every later spur below {limit:.0f} dBFS from window {settled_from(totals.spurs, limit)}")
    settled = [level for window, level in totals.spurs if window > settle]
    if settled:
        lines.append(f"settled part (windows {settle + 1} to {run.seen}): worst spur {max(settled):.2f} dBFS, "
                     f"mean {10 * np.log10(np.mean(10 ** (np.array(settled) / 10))):.2f} dBFS "
                     f"(power mean) over {len(settled)} sweeps")
    rows = [row for row in totals.rows if row[0] > settle]
    if rows:
        metrics = [row[2] for row in rows]
        actions = [row[1].split(",")[0] for row in rows]
        restarts = sum(row[1].count("restart") for row in rows)
        lines.append(f"settled metric mean {np.mean(metrics):.1f}, standard deviation {np.std(metrics):.1f}, "
                     f"rollbacks {actions.count('rollback')} in {len(rows)} windows "
                     f"({actions.count('rollback') / len(rows):.3f} a window), repeated checks "
                     f"{actions.count('repeat')}, restarts {restarts}, commits {actions.count('commit')}")
    lines.append(f"fault bits {run.core.faults.bits:x}, first raised after window "
                 f"{totals.fault_windows[0] if totals.fault_windows else 'none'}")
    for kind in range(3):
        values = np.array([row[3][kind] for row in rows if kind in row[3]], dtype=float)
        if len(values) <= 1 << max(AVERAGE_SHIFTS):
            continue
        deviation = np.std(values, axis=0)
        parts = [f"largest {deviation.max():.2f}, mean {deviation.mean():.2f}"]
        for shift in AVERAGE_SHIFTS:
            average = np.zeros(values.shape[1])
            trace = []
            for value in values:
                average += (value - average) / (1 << shift)
                trace.append(average.copy())
            spread = np.std(np.array(trace)[1 << shift:], axis=0)
            peak = np.abs(np.array(trace)[1 << shift:]).max()
            parts.append(f"averaged by 2^-{shift}: largest {spread.max():.2f}, peak |a| {peak:.2f}")
        lines.append(f"full-step {KINDS[kind]} update over {len(values)} windows, standard deviation per "
                     f"channel in coefficient units: " + "; ".join(parts))
    return lines


def parser():
    options = argparse.ArgumentParser(description="long closed-loop runs of the model on broadband traffic")
    options.add_argument("--build", default="16,12")
    options.add_argument("--kind", choices=("docsis", "flat"), default="docsis")
    options.add_argument("--window-log2", type=int, default=16)
    options.add_argument("--windows", type=int, default=256)
    options.add_argument("--seed", type=int, default=1, help="plant seed; the traffic takes seed + 100")
    options.add_argument("--noise-lsb", type=float, default=0.3)
    options.add_argument("--cfg", action="append", default=[], help="NAME=VALUE of cal_cfg_t")
    options.add_argument("--mu-shift", help="OFFSET,GAIN,SKEW fields of MU_SHIFT_MAX")
    options.add_argument("--sweep-every", type=int, default=1, help="windows between tone sweeps")
    options.add_argument("--tones", help="MHz, comma separated (the eleven of the target runs)")
    options.add_argument("--settle", type=int, help="last window before the settled part (half the run)")
    options.add_argument("--drift", default="none",
                         help="'ramp FROM SKEW_PS GAIN' per window from window FROM, or 'step AT SKEW_PS GAIN', "
                              "the largest change of every skew and relative gain after window AT")
    options.add_argument("--branch-at", type=int,
                         help="run every --variant from a copy of the loop after this window")
    options.add_argument("--variant", action="append", default=[], help="a --drift value for a branch")
    options.add_argument("--out", help="table file (with the variant's number), standard output otherwise")
    return options


def write(path, header, lines, tail):
    out = open(path, "w") if path else sys.stdout
    out.write("\n".join([header, "# window valid action u_off u_gain u_skew metric spur_dbfs tone_mhz "
                         "commits rollbacks repeats restarts faults"] + lines + ["# " + text for text in tail]) + "\n")
    if path:
        out.close()


def main(argv=None):
    args = parser().parse_args(argv)
    settle = args.settle if args.settle is not None else args.windows // 2
    header = (f"# {args.kind} traffic, build ({args.build}), W = {args.window_log2}, plant seed {args.seed}, "
              f"mu shift {args.mu_shift or 'cfg'}, cfg {' '.join(args.cfg) or 'reset'}, sweep every "
              f"{args.sweep_every}")
    start = time.time()
    run = LoopRun(args)
    run.drift = Drift.parse(args.drift)
    lines = []
    stop = args.branch_at if args.branch_at is not None else args.windows
    while run.seen < stop:
        lines.append(run.window())
        if args.out:
            print(lines[-1], flush=True)
    if args.branch_at is None:
        write(args.out, header, lines, summary(run, settle, time.time() - start))
        return 0
    # every variant runs in a child process of its own from the loop's state at the branch
    children = []
    for number, text in enumerate(args.variant):
        pid = os.fork()
        if pid:
            children.append(pid)
            continue
        twin = run.branch(Drift.parse(text))
        branch_lines = list(lines)
        while twin.seen < args.windows:
            branch_lines.append(twin.window())
            if args.out:
                print(f"[{text}] {branch_lines[-1]}", flush=True)
        path = f"{args.out}.{number}" if args.out else None
        write(path, header + f", variant {text} from window {args.branch_at}", branch_lines,
              summary(twin, settle, time.time() - start))
        os._exit(0)
    failed = 0
    for pid in children:
        failed |= os.waitpid(pid, 0)[1] != 0
    if failed:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
