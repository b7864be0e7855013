#!/usr/bin/env python3
"""Scenario generator of the statistics unit testbench.

Writes stim.txt (one line per cycle) and reads.txt (snapshot reads with their
expected words) for one build, seed and scenario list. Expected values come
from the reference model (sco_model.stats).
"""
import argparse
import os
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sco_model.build import Build  # noqa: E402
from sco_model import stats  # noqa: E402

LANES = 32
FULL_SCALE = 32767
PHASE_TRANSIT, PHASE_WAIT, PHASE_SETTLE, PHASE_ACCUM, PHASE_SOLVE = 0, 1, 2, 3, 4
SOLVE_FRAMES = 4096
TRANSIT_FRAMES = 27
READY_CYCLE = 128
NUM_READERS = 4
PHASES = ("wait", "settle", "accum", "solve", "transit")


class Signal:
    """Samples of one period as a function of the stream sample index."""

    def __init__(self, kind, rng, channels, window_log2):
        self.kind = kind
        self.rng = rng
        self.channels = channels
        self.window_log2 = window_log2
        self.frequency = rng.uniform(0.01, 0.16)
        self.phase = rng.uniform(0, 2 * np.pi)
        self.slot_gain = rng.uniform(0.5, 1.5, channels)
        self.slot_offset = rng.uniform(-1, 1, channels)
        self.overrange_rate = rng.choice([0.0, 0.002, 0.05])

    def frame(self, index, frame_in_window):
        n = index * LANES + np.arange(LANES)
        slot = np.arange(LANES) % self.channels
        block = frame_in_window / (1 << (self.window_log2 - 7))
        if self.kind == "tone":
            y = 0.97 * FULL_SCALE * np.sin(2 * np.pi * self.frequency * n + self.phase)
            y += self.rng.normal(0, 40, LANES)
        elif self.kind == "noise":
            y = self.rng.normal(0, 6000, LANES)
        elif self.kind == "nyquist":
            y = np.where(n % 2 == 0, FULL_SCALE, -FULL_SCALE) + self.rng.integers(-2, 3, LANES)
            y = y.astype(float)
            y[self.rng.random(LANES) < 0.1] = -FULL_SCALE
        elif self.kind == "mean_drift":
            y = self.rng.normal(0, 300, LANES)
            y += 3000 * self.slot_offset[slot] * np.sin(2 * np.pi * block / 90 + slot)
        elif self.kind == "power_drift":
            envelope = 1 + 0.8 * self.slot_offset[slot] * np.sin(2 * np.pi * block / 70 + slot)
            y = self.rng.normal(0, 5000, LANES) * envelope
        elif self.kind == "power_only":
            envelope = 1 + 0.8 * self.slot_offset[slot] * np.sin(2 * np.pi * block / 70 + slot)
            y = 8000 * envelope * (1 - 2 * (index % 2)) + self.rng.normal(0, 50, LANES)
        elif self.kind == "coherent":
            # a period of 8 frames puts the same samples in every block, so V1 and V2 are zero
            y = 20000 * self.slot_gain[slot] * np.sin(2 * np.pi * (n % 256) / 256 + self.phase)
            y += 1000 * self.slot_offset[slot]
        elif self.kind == "small":
            y = self.rng.normal(0, 3, LANES)
        else:
            raise ValueError(self.kind)
        samples = np.clip(np.rint(y), -32768, 32767).astype(np.int64)
        overrange = (self.rng.random(LANES) < self.overrange_rate).astype(np.int64)
        return samples, overrange


def generate(build, seed, periods, resets):
    """Runs the period sequence cycle by cycle and returns cycles and windows."""
    rng = np.random.default_rng(seed)
    rows = []
    windows = []
    resets = dict(resets)
    state = "wait"
    count = 0
    period = 0
    signal = None
    acc_frames = acc_valid = acc_ovr = None
    tail = (0, 0, False)
    last_frame = (np.zeros(LANES, np.int64), False)
    cycle = 0
    reset_left = 0
    included = 0
    while period < len(periods):
        spec = periods[period]
        if cycle in resets:
            reset_left = resets.pop(cycle)
            windows.append({"reset": cycle, "release": cycle + reset_left})
        if reset_left:
            rows.append((0, PHASE_WAIT, 0, 0, 0, 0, 0, spec["w"], 0, 0, np.zeros(LANES, np.int64),
                         included, spec["var_k"]))
            reset_left -= 1
            state, count = "wait", 0
            cycle += 1
            continue
        if signal is None:
            signal = Signal(spec["signal"], rng, build.channels, spec["w"])
        w = spec["w"]
        gap = spec["gaps"].get(state, 0.0)
        valid = rng.random() >= gap
        samples, overrange = signal.frame(cycle, count if state == "accum" else 0)
        if state == "wait" and valid:
            state, count = "settle", 0
            included = spec["included"]
        phase = {"wait": PHASE_WAIT, "settle": PHASE_SETTLE, "accum": PHASE_ACCUM,
                 "solve": PHASE_SOLVE, "transit": PHASE_TRANSIT}[state]
        frames = 1 << w
        settle0 = int(state == "settle" and count == 0)
        half_last = int(state == "accum" and count == frames // 2 - 1)
        window_last = int(state == "accum" and count == frames - 1)
        decision = int(state == "solve" and count == SOLVE_FRAMES - 1)
        ovr_word = int((overrange << np.arange(LANES)).sum()) if valid else 0
        rows.append((1, phase, count, settle0, half_last, window_last, decision, w, int(valid),
                     ovr_word, samples, included, spec["var_k"]))

        # window capture
        if state == "accum":
            if count == 0:
                acc_frames = np.zeros((frames, LANES), np.int64)
                acc_valid = np.zeros(frames, bool)
                acc_ovr = np.zeros((frames, LANES), np.int64)
                tail = (int(last_frame[0][LANES - 2]), int(last_frame[0][LANES - 1]), last_frame[1])
            acc_frames[count] = samples
            acc_valid[count] = valid
            acc_ovr[count] = overrange
            if count == frames // 2 - 1:
                windows.append({"half_last": cycle})
            if window_last:
                mask = [(included >> s) & 1 for s in range(build.channels)]
                snap = stats.window_snapshot(build, acc_frames, acc_valid, acc_ovr, w, mask,
                                             previous=tail, var_k=spec["var_k"])
                windows.append({"window_last": cycle, "snapshot": snap})
        last_frame = (samples, valid)

        # advance
        count += 1
        if state == "settle" and count == 2:
            state, count = "accum", 0
        elif state == "accum" and count == frames:
            state, count = "solve", 0
        elif state == "solve" and count == SOLVE_FRAMES:
            state, count = "transit", 0
        elif state == "transit" and count == TRANSIT_FRAMES:
            state, count = "wait", 0
            period += 1
            signal = None
        cycle += 1
    return rows, windows


def intervals(build, windows, total):
    """Stable intervals of each snapshot: (first, last, snapshot or None) per kind."""
    zero = stats.Snapshot.zero(build.channels)
    result = {"full": [], "half": []}
    start = {"full": 0, "half": 0}
    current = {"full": zero, "half": zero}
    pending_half = None
    for event in windows:
        if "reset" in event:
            for kind in result:
                end = event["reset"] - 16
                if kind == "half" and pending_half is not None:
                    end = min(end, pending_half)
                result[kind].append((start[kind], end, current[kind]))
                start[kind] = event["release"]
                current[kind] = zero
            pending_half = None
        elif "half_last" in event:
            pending_half = event["half_last"]
        elif "window_last" in event:
            snap = event["snapshot"]
            for kind, edge in (("half", pending_half), ("full", event["window_last"])):
                result[kind].append((start[kind], edge, current[kind]))
                start[kind] = edge + READY_CYCLE + 1
                current[kind] = snap
    for kind in result:
        result[kind].append((start[kind], total - 16, current[kind]))
    return result


def schedule_reads(build, rng, spans, windows):
    reads = []
    busy = [0] * NUM_READERS
    for kind, entries in spans.items():
        for first, last, snap in entries:
            if last - first < 40:
                continue
            stats_list = list(range(8))
            targets = [(slot, stat) for slot in range(build.channels) for stat in stats_list]
            rng.shuffle(targets)
            cycle = first
            for slot, stat in targets:
                if cycle > last - 12:
                    break
                readers = rng.choice(NUM_READERS, size=rng.integers(1, NUM_READERS + 1),
                                     replace=False)
                reader = int(readers[0])
                issue = max(cycle, busy[reader])
                if issue > last - 12:
                    continue
                value = snap.read(kind == "half", slot, stat)
                reads.append((issue, reader, int(kind == "half"), slot, stat, value))
                busy[reader] = issue + 6
                # contenders read the same word
                for other in readers[1:]:
                    other = int(other)
                    if busy[other] <= issue:
                        reads.append((issue, other, int(kind == "half"), slot, stat, value))
                        busy[other] = issue + 6
                cycle += int(rng.integers(1, 4)) if rng.random() < 0.7 else int(rng.integers(20, 200))
    # a read in the first cycle after each reset
    for event in windows:
        if "release" in event:
            for reader in range(NUM_READERS):
                reads.append((event["reset"] + 1, reader, reader & 1, reader, 0, 0))
    reads.sort(key=lambda r: r[0])
    return reads


def scenarios(build, name, rng):
    all_slots = (1 << build.channels) - 1
    gaps_none = {}
    gaps_all = {"wait": 0.5, "settle": 0.3, "accum": 0.02, "solve": 0.2, "transit": 0.3}

    def period(signal, w=10, included=all_slots, var_k=8, gaps=gaps_none):
        return {"signal": signal, "w": w, "included": included, "var_k": var_k, "gaps": gaps}

    def random_mask():
        return int(rng.integers(0, 1 << build.channels))

    if name == "tone":
        return [period("tone"), period("tone", gaps=gaps_all), period("noise", included=random_mask()),
                period("tone", w=12)], {}
    if name == "window12":
        return [period("noise", w=12, gaps=gaps_all), period("tone", w=12, included=random_mask()),
                period("small", w=10)], {}
    if name == "saturate":
        return [period("nyquist"), period("tone"), period("nyquist", w=12, gaps=gaps_all)], {}
    if name == "flags":
        return [period("mean_drift"), period("power_drift", gaps=gaps_all),
                period("mean_drift", included=random_mask(), var_k=1),
                period("power_drift", w=12, var_k=255), period("noise", included=1),
                period("mean_drift", included=0), period("power_only", var_k=4),
                period("coherent", var_k=0),
                period("coherent", w=12, included=random_mask(), var_k=0)], {}
    if name == "window18":
        return [period("tone", w=18, gaps={"accum": 0.001}), period("nyquist", w=16)], {}
    if name == "reset":
        return [period("tone"), period("noise", gaps=gaps_all), period("tone")], \
            {3000: 3, 9000: 5}
    raise ValueError(name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="16,12")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", default="tone")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = Build.parse(args.build)
    rng = np.random.default_rng(args.seed * 7919 + sum(map(ord, args.scenario)))
    periods, resets = scenarios(build, args.scenario, rng)
    rows, windows = generate(build, args.seed, periods, resets)
    spans = intervals(build, windows, len(rows))
    reads = schedule_reads(build, rng, spans, windows)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    # Each file is written under a name of its own and renamed, so that two
    # simulators that generate the same folder at once never read a partial file.
    stim = out / f"stim.txt.{os.getpid()}"
    read_list = out / f"reads.txt.{os.getpid()}"
    with open(stim, "w") as f:
        f.write(f"{len(rows)}\n")
        for (rst, phase, count, settle0, half_last, window_last, decision, w, valid, ovr, samples,
             included, var_k) in rows:
            words = "".join(f"{int(v) & 0xffff:04x}" for v in samples[::-1])
            f.write(f"{rst} {phase} {count:x} {settle0} {half_last} {window_last} {decision} "
                    f"{w} {valid} {ovr:08x} {included:x} {var_k:x} {words}\n")
    with open(read_list, "w") as f:
        f.write(f"{len(reads)}\n")
        for issue, reader, half, slot, stat, value in reads:
            f.write(f"{issue} {reader} {half} {slot} {stat} {value & ((1 << 48) - 1):012x}\n")
    os.replace(stim, out / "stim.txt")
    os.replace(read_list, out / "reads.txt")
    print(f"{args.scenario}: {len(rows)} cycles, {len(reads)} reads, "
          f"{sum('snapshot' in w for w in windows)} windows")


if __name__ == "__main__":
    main()
