#!/usr/bin/env python3
"""Scenario generator of the histogram unit testbench.

Writes stim.txt (commands, one cycle per frame line) and expect.txt (the
outputs of every cycle) for one build, seed and scenario. Expected values
come from the reference model (sco_model.hist).
"""
import argparse
import hashlib
import os
import pathlib
import shutil
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sco_model.build import Build  # noqa: E402
from sco_model.hist import CodeFrame, HistUnit, Request, Start  # noqa: E402

SCENARIOS = ("clear", "forward", "abandon", "reset")
DISTANCES = range(1, 7)


class Bench:
    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.unit = HistUnit(build)
        identity = tuple(range(build.channels))
        self.frame_map = identity
        self.newest_map = identity
        self.frozen = False
        self.excluded = 0
        self.start = None
        self.request = None
        self.owner = False
        self.stim = []
        self.expect = []
        self.last = None
        self.repeat = 0
        self.idle_frame = None
        self.idle_map = None

    # stimulus commands
    def set_map(self, frame=None, newest=None):
        if frame is not None:
            self.frame_map = tuple(int(c) for c in frame)
            self.stim.append("map 0 " + " ".join(str(c) for c in self.frame_map))
        if newest is not None:
            self.newest_map = tuple(int(c) for c in newest)
            self.stim.append("map 1 " + " ".join(str(c) for c in self.newest_map))

    def hold(self, frozen=None, excluded=None):
        self.frozen = self.frozen if frozen is None else bool(frozen)
        self.excluded = self.excluded if excluded is None else int(excluded)
        self.stim.append(f"hold {int(self.frozen)} {self.excluded:x}")

    def pulse_owner(self):
        self.owner = True
        self.stim.append("owner")

    def begin(self, chan, run_log2, capture=False):
        self.start = Start(chan, run_log2, capture)
        self.stim.append(f"start {int(capture)} {chan} {run_log2}")

    def port(self, ram, pair, write=False, wdata=0):
        self.request = Request(ram, pair, write, wdata)
        self.stim.append(f"req {int(write)} {ram} {pair:x} {wdata:016x}")

    # cycles
    def frame(self, codes, valid=True, ahead=True, overrange=0):
        frame = CodeFrame.make(self.build, codes, valid, overrange, self.frame_map)
        text = (f"c {int(valid)} {int(ahead)} {overrange:x} "
                + " ".join(map("{:x}".format, frame.codes.tolist())))
        if text == self.last_frame_text():
            self.stim[-1] = self._bump_repeat(self.stim[-1])
        else:
            self.stim.append(text)
        self._cycle(frame, ahead)

    def idle(self, count=1, ahead=False):
        if self.idle_frame is None or self.idle_map != self.frame_map:
            self.idle_frame = CodeFrame.make(self.build, 0, False, 0, self.frame_map)
            self.idle_map = self.frame_map
        frame = self.idle_frame
        for _ in range(count):
            if self.stim and self.stim[-1].startswith(f"i {int(ahead)} "):
                words = self.stim[-1].split()
                self.stim[-1] = f"i {int(ahead)} {int(words[2]) + 1}"
            else:
                self.stim.append(f"i {int(ahead)} 1")
            self._cycle(frame, ahead)

    def reset(self, cycles):
        self.stim.append(f"reset {cycles}")
        self.unit.reset()
        self.unit.cycle += cycles
        self.start = self.request = None
        self.owner = False
        self._record(self.unit.record)
        for _ in range(cycles):
            self._expect("0 0 0 -")

    def last_frame_text(self):
        if not self.stim:
            return None
        line = self.stim[-1]
        if line.startswith("r "):
            return line.split(" ", 2)[2]
        return line if line.startswith("c ") else None

    def _bump_repeat(self, line):
        if line.startswith("r "):
            count, text = line[2:].split(" ", 1)
            return f"r {int(count) + 1} {text}"
        return f"r 2 {line}"

    def _cycle(self, frame, ahead):
        unit = self.unit
        tail = unit.pending is not None
        starting = self.start is not None
        out = unit.step(frame=frame, ahead_accum=ahead, start=self.start, frozen=self.frozen,
                        owner_change=self.owner, lanemap=self.newest_map,
                        excluded=self.excluded, req=self.request)
        self.start = self.request = None
        self.owner = False
        if out.run.done:
            self._record(out.run)
        busy = "x" if tail or starting else str(int(out.busy))
        if out.rsp is None:
            rsp = "0 -"
        elif out.rsp[0] == "write":
            rsp = "x -"
        else:
            rsp = "1 " + ("-" if out.rsp[1] is None else f"{out.rsp[1]:016x}")
        self._expect(f"{busy} {int(out.run.done)} {rsp}")
        return out

    def _record(self, record):
        cause = f"{record.cause:x}" if record.abandoned else "x"
        self._flush()
        self.expect.append(f"run {int(record.capture)} {int(record.abandoned)} {cause} {record.chan} "
                           f"{record.samples:x} {record.rail_low:x} {record.rail_high:x} "
                           f"{record.overrange:x} {record.distinct:x}")

    def _expect(self, text):
        if text == self.last:
            self.repeat += 1
            return
        self._flush()
        self.last = text
        self.repeat = 1

    def _flush(self):
        if self.repeat:
            self.expect.append(f"{self.repeat} {self.last}")
        self.last = None
        self.repeat = 0

    def write(self, out):
        self._flush()
        out.mkdir(parents=True, exist_ok=True)
        (out / "stim.txt").write_text("\n".join(self.stim + ["end"]) + "\n")
        (out / "expect.txt").write_text("\n".join(self.expect + ["end"]) + "\n")

    # composite steps
    def random_codes(self):
        build = self.build
        codes = self.rng.integers(0, build.codes, build.lanes)
        rails = self.rng.random(build.lanes)
        codes[rails < 0.03] = 0
        codes[rails > 0.97] = build.codes - 1
        return codes

    def random_overrange(self):
        if self.rng.random() < 0.7:
            return 0
        return int(self.rng.integers(0, 1 << self.build.lanes))

    def clear_phase(self, noise=True):
        # frames during the clear are never counted
        for _ in range(self.build.pairs):
            if noise and self.rng.random() < 0.5:
                self.frame(self.random_codes(), True, True, self.random_overrange())
            else:
                self.idle(1, ahead=bool(self.rng.random() < 0.5))

    def counting(self, chan, pattern="random", limit=None, gaps=True, repeat=1):
        """Frames until the run ends (or ``limit`` cycles), with same-code and same-word
        increments at distances 1 to 6 in the lane RAMs of ``chan`` and in the ensemble."""
        build = self.build
        rng = self.rng
        slot = self.frame_map.index(chan)
        lanes = slot + build.channels * np.arange(build.lanes_per_channel)
        history = []
        ensemble = []
        counted = self.unit.run.frames if self.unit.run else 0
        cycles = 0
        codes = self.random_codes()
        overrange = 0
        while self.unit.busy and (limit is None or cycles < limit):
            if gaps and rng.random() < 0.1:
                if rng.random() < 0.5:
                    self.frame(self.random_codes(), True, False)
                else:
                    self.idle(1, ahead=False)
                cycles += 1
                continue
            if repeat > 1 and history and rng.random() > 1 / repeat:
                pass
            elif pattern == "random" and rng.random() < 0.5:
                codes = self.random_codes()
                overrange = self.random_overrange()
            else:
                codes = self.random_codes()
                overrange = self.random_overrange()
                distance = DISTANCES[(counted // 64) % len(DISTANCES)]
                if len(history) >= distance:
                    for copy, lane in enumerate(lanes):
                        codes[lane] = self.near(history[-distance][copy])
                    lane = counted % build.lanes
                    codes[lane] = self.near(ensemble[-distance])
            history.append(codes[lanes].copy())
            ensemble.append(int(codes[counted % build.lanes]))
            self.frame(codes, True, True, overrange)
            counted += 1
            cycles += 1

    def near(self, code):
        # the same code, the other code of its word, or a new one
        draw = self.rng.random()
        if draw < 0.6:
            return code
        if draw < 0.9:
            return code ^ 1
        return int(self.rng.integers(self.build.codes))

    def finish(self):
        # up to the done pulse, so a following port request is in the first cycle after it
        while self.unit.pending is not None:
            self.idle(1, ahead=bool(self.rng.random() < 0.5))

    def readback(self, every=1):
        build = self.build
        for ram in range(build.lanes_per_channel + 1):
            for pair in range(0, build.pairs, every):
                if self.unit.word(ram, pair) is not None:
                    self.port(ram, pair)
                    self.idle(1, ahead=bool(self.rng.random() < 0.5))
        self.idle(3)

    def seed_rams(self, every=1):
        build = self.build
        for ram in range(build.lanes_per_channel + 1):
            for pair in range(0, build.pairs, every):
                self.port(ram, pair, True, int(self.rng.integers(0, 1 << 63)) * 2 + 1)
                self.idle(1)

    def random_map(self):
        return [int(c) for c in self.rng.permutation(self.build.channels)]

    def other_channels(self, chan):
        mask = int(self.rng.integers(0, 1 << self.build.channels))
        return mask & ~(1 << chan)

    def clean_run(self, run_log2=None, capture=None, chan=None, repeat=1):
        build = self.build
        rng = self.rng
        run_log2 = build.code_width + 4 if run_log2 is None else run_log2
        chan = int(rng.integers(build.channels)) if chan is None else chan
        capture = bool(rng.random() < 0.5) if capture is None else capture
        self.hold(excluded=self.other_channels(chan))
        self.begin(chan, run_log2, capture)
        self.idle(1)
        self.clear_phase()
        self.counting(chan, repeat=repeat)
        self.finish()
        self.hold(excluded=0)
        return chan


def scenario_clear(bench):
    build = bench.build
    rng = bench.rng

    # port writes and reads back to back, then every word seeded
    for _ in range(64):
        ram = int(rng.integers(build.lanes_per_channel + 1))
        pair = int(rng.integers(build.pairs))
        bench.port(ram, pair, True, int(rng.integers(0, 1 << 63)))
        for _ in range(int(rng.integers(0, 3))):
            bench.idle(1)
        bench.port(ram, pair)
        bench.idle(1)
    bench.idle(3)
    bench.seed_rams()
    bench.readback(every=37)

    # causes while idle change nothing
    bench.hold(frozen=True, excluded=(1 << build.channels) - 1)
    bench.pulse_owner()
    bench.idle(4)
    bench.set_map(newest=bench.random_map())
    bench.idle(3)
    bench.hold(frozen=False, excluded=0)
    lanemap = bench.random_map()
    bench.set_map(frame=lanemap, newest=lanemap)

    # a write in the cycle before the start, then the clear removes every seed
    bench.port(build.lanes_per_channel, build.pairs - 1, True, (1 << 64) - 1)
    bench.idle(1)
    chan = int(rng.integers(build.channels))
    bench.hold(excluded=bench.other_channels(chan))
    bench.begin(chan, build.code_width + 4, capture=False)
    bench.idle(1)
    bench.clear_phase()
    bench.counting(chan)
    bench.finish()
    bench.readback()

    # a capture with the lane map moved, at the default run length in the small builds
    if build.code_width > 12:
        return
    lanemap = bench.random_map()
    bench.set_map(frame=lanemap, newest=lanemap)
    bench.idle(2)
    run_log2 = build.code_width + 8 if build.code_width <= 10 else build.code_width + 4
    bench.clean_run(run_log2=run_log2, capture=True)
    bench.readback()


def scenario_forward(bench):
    build = bench.build
    for repeat in (1, 4) if build.code_width <= 12 else (1,):
        chan = int(bench.rng.integers(build.channels))
        bench.begin(chan, build.code_width + 4)
        bench.idle(1)
        bench.clear_phase(noise=False)
        bench.counting(chan, pattern="distance", gaps=repeat > 1, repeat=repeat)
        bench.finish()
        bench.readback()


def abandon(bench, cause, in_clear):
    build = bench.build
    rng = bench.rng
    chan = int(rng.integers(build.channels))
    bench.hold(excluded=bench.other_channels(chan))
    bench.begin(chan, build.code_width + 4, capture=bool(rng.random() < 0.5))
    bench.idle(1)
    if in_clear:
        for _ in range(int(rng.integers(0, build.pairs - 1))):
            bench.idle(1, ahead=bool(rng.random() < 0.5))
    else:
        bench.clear_phase()
        run_frames = (1 << (build.code_width + 4)) // build.lanes_per_channel
        bench.counting(chan, limit=int(rng.integers(1, run_frames // 2)))

    # the cause, in a cycle whose frame is not counted either way
    if cause in ("exclusion", "all"):
        bench.hold(excluded=bench.excluded | 1 << chan)
    if cause in ("freeze", "all"):
        bench.hold(frozen=True)
    if cause in ("owner", "all"):
        bench.pulse_owner()
    if cause in ("lanemap", "all"):
        moved = list(bench.newest_map[1:]) + [bench.newest_map[0]]
        bench.set_map(newest=moved)
    if cause in ("gap", "all") and not in_clear:
        bench.idle(1, ahead=True)
    else:
        bench.frame(bench.random_codes(), True, False)
    if cause in ("lanemap", "all"):
        bench.idle(1)
        bench.set_map(frame=bench.newest_map)
    bench.hold(frozen=False, excluded=0)
    bench.finish()


def scenario_abandon(bench):
    # abandons in the clear follow one another, each abandon in counting gets a clean run
    for cause in ("exclusion", "freeze", "owner", "lanemap", "all"):
        abandon(bench, cause, True)
    bench.clean_run()
    bench.readback(every=5)
    # in the largest builds only the last abandon is followed by a whole clean run
    last_only = bench.build.code_width > 12
    for cause in ("gap", "exclusion", "freeze", "owner", "lanemap", "all"):
        abandon(bench, cause, False)
        bench.readback(every=3)
        if cause == "all" or not last_only:
            bench.clean_run(repeat=4)
            bench.readback(every=3)


def scenario_reset(bench):
    build = bench.build
    rng = bench.rng

    # reset while counting, a port access in the first cycle after it
    chan = int(rng.integers(build.channels))
    bench.begin(chan, build.code_width + 4)
    bench.idle(1)
    bench.clear_phase()
    bench.counting(chan, limit=200)
    bench.reset(3)
    bench.port(1, 3, True, 0x0123_4567_89AB_CDEF)
    bench.idle(1)
    bench.port(1, 3)
    bench.idle(4)

    # reset in the clear, a start in the first cycle after it
    bench.begin(chan, build.code_width + 4)
    bench.idle(1)
    bench.idle(int(rng.integers(2, build.pairs - 2)))
    bench.reset(2)
    chan = bench.clean_run()
    bench.readback(every=7)
    if build.code_width > 12:
        return

    # reset between the last frame of a run and its done pulse
    bench.begin(chan, build.code_width + 4)
    bench.idle(1)
    bench.clear_phase()
    bench.counting(chan)
    bench.reset(1)
    bench.idle(8)
    bench.clean_run()
    bench.readback(every=7)


# the arguments, this generator and the model decide the files
def source_key(args):
    digest = hashlib.sha256(f"{args.build}\0{args.seed}\0{args.scenario}\0".encode())
    for path in [pathlib.Path(__file__)] + sorted((ROOT / "dv" / "model" / "sco_model").rglob("*.py")):
        digest.update(path.read_bytes())
    return digest.hexdigest()


def current(out, key):
    return (out / "key.txt").is_file() and (out / "key.txt").read_text().strip() == key


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="16,12")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", default="clear", choices=SCENARIOS)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    key = source_key(args)
    if current(out, key):
        print(f"{args.scenario} [{args.build}]: files of the same sources already in {out}")
        return 0

    build = Build.parse(args.build)
    rng = np.random.default_rng([args.seed, SCENARIOS.index(args.scenario)])
    bench = Bench(build, rng)
    bench.idle(4)
    globals()[f"scenario_{args.scenario}"](bench)
    bench.idle(8)

    # Both simulators read the same folder, so the files are written to a folder of their own
    # and renamed into place with their key. A run that finds the key reads them as they are.
    staging = out.with_name(f".{out.name}.{os.getpid()}")
    shutil.rmtree(staging, ignore_errors=True)
    bench.write(staging)
    (staging / "key.txt").write_text(key + "\n")
    if not current(out, key):
        shutil.rmtree(out, ignore_errors=True)
        try:
            staging.rename(out)
        except OSError:
            pass
    shutil.rmtree(staging, ignore_errors=True)
    if not current(out, key):
        print(f"cannot write {out}")
        return 1
    runs = [(run.start.chan, run.end_cycle, record.abandoned, record.cause)
            for run, _, record in bench.unit.runs]
    print(f"{args.scenario} [{build}]: {bench.unit.cycle} cycles, {len(runs)} runs, "
          f"{sum(r[2] for r in runs)} abandoned")
    return 0


if __name__ == "__main__":
    sys.exit(main())
