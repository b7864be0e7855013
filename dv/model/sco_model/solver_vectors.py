"""Window statistics from the plant and vector files for the solver testbench."""
import argparse
import pathlib
import tomllib

import numpy as np

from .build import FRAC_BITS, Build
from .coef import GAIN_CENTER, cfg_reset
from .datapath import offset_gain, skew_correct
from .generation import Generation
from .plant import BandNoise, Multitone, Plant, dbfs_amplitude
from .solver import NUM_KINDS, window_program
from .stats import STAT_MAX, window_snapshot

SETTLE = 2
STAT_COUNT = 7
CFG_FIELDS = (
    "kind_en", "window_log2", "mu_shift_max", "offset_limit", "offset_step", "gain_limit",
    "gain_step", "skew_limit", "skew_step", "plaus_offset", "plaus_gain", "plaus_skew", "half_k",
    "var_k", "noise_cap",
)


def corrected_frames(build, plant, signal, generation, first_frame, count, excluded_slots=()):
    lanes = build.lanes
    codes, overrange = plant.convert(signal, first_frame * lanes, count * lanes,
                                     lanemap=generation.lanemap)
    codes = codes.reshape(count, lanes)
    overrange = overrange.reshape(count, lanes)
    offset, gain = generation.lane_offset_gain(build)
    fine = (codes - build.mid_code) * (1 << FRAC_BITS)
    y = offset_gain(build, fine, offset[None, :], gain[None, :])
    excluded = np.isin(np.arange(lanes) % build.channels, list(excluded_slots))
    y = skew_correct(y, np.ones(count, dtype=bool), np.broadcast_to(generation.lane_skew(build),
                                                                      y.shape),
                     np.broadcast_to(excluded, y.shape))
    return y, overrange


def plant_snapshot(build, plant, signal, generation, window_log2, included_slots, first_frame=0,
                   var_k=8):
    """Snapshot of one window of the plant, corrected with ``generation``."""
    frames = 1 << window_log2
    excluded = [slot for slot in range(build.channels) if not included_slots[slot]]
    y, overrange = corrected_frames(build, plant, signal, generation, first_frame,
                                    frames + SETTLE, excluded)
    previous = (int(y[SETTLE - 1, build.lanes - 2]), int(y[SETTLE - 1, build.lanes - 1]), True)
    return window_snapshot(build, y[SETTLE:], np.ones(frames, dtype=bool), overrange[SETTLE:],
                           window_log2, included_slots, previous=previous, var_k=var_k)


def broadband(build, level_dbfs=-24.0, seed=1, period=1 << 20):
    return BandNoise(108e6, 1794e6, level_dbfs, seed, period=period)


def plant_errors(build, rng, skew_ps=4.0, gain_error=0.02, offset_lsb=8.0):
    channels = build.channels
    skew = rng.uniform(-skew_ps, skew_ps, channels) * 1e-12
    skew -= skew.mean()
    gain = 1.0 + rng.uniform(-gain_error, gain_error, channels)
    gain /= gain.mean()
    offset = rng.uniform(-offset_lsb, offset_lsb, channels)
    offset -= offset.mean()
    return skew, gain, offset


# testbench modes
MODE_NORMAL = 0
MODE_ABORT = 1
MODE_IDLE = 2
MODE_STARVE = 3
MODE_RESET = 4
MODE_WAKE = 5


def random_snapshot(build, rng, window_log2, mean_level=64.0, rms=None, same_halves=False):
    """Statistics of slots with their own mean and power, the two halves drawn apart."""
    channels = build.channels
    lanes_log2 = build.lanes_per_channel.bit_length() - 1
    scale = 1 << (lanes_log2 + window_log2 + 2)
    rms = rng.uniform(200.0, 12000.0) if rms is None else rms
    rho1 = rng.uniform(-0.3, 0.95)
    rho2 = rng.uniform(-0.5, 0.8)
    means = rng.uniform(-mean_level, mean_level) + rng.uniform(-64.0, 64.0, channels)
    spread = rng.uniform(0.0, 0.08)
    halves = []
    for _ in range(2):
        rows = []
        for s in range(channels):
            mean = means[s] * (1 + rng.normal(0, 0.02))
            power = (rms * (1 + rng.uniform(-spread, spread))) ** 2
            gap = 1 + rng.uniform(-spread, spread) / 4
            lag1 = 1 - (1 - rho1) * gap * gap
            square = power + mean * mean
            rows.append([
                mean * scale * 256 / 2,
                square * 65536 / 2,
                2 * power * (1 - lag1) * 65536 / 2,
                (lag1 * power + mean * mean) * 65536 / 2,
                (rho2 * power + mean * mean) * 65536 / 2,
                power * (6 - 8 * rho1 + 2 * rho2) * 65536 / 2,
                rng.integers(0, 64),
            ])
        halves.append(rows)
    if same_halves:
        halves[1] = halves[0]
    full = [[clip(a + b) for a, b in zip(ra, rb)] for ra, rb in zip(*halves)]
    half = [[clip(a) for a in row] for row in halves[0]]
    return full, half


def clip(value):
    return int(max(-STAT_MAX, min(STAT_MAX, round(float(value)))))


def random_cfg(build, rng, window_log2, loose=False):
    cfg = cfg_reset(build.code_width)
    cfg["window_log2"] = window_log2
    if loose:
        cfg.update(plaus_offset=65535, plaus_gain=65535, plaus_skew=65535, half_k=255,
                   noise_cap=int(rng.integers(0, 65536)))
    elif rng.random() < 0.5:
        cfg.update(half_k=int(rng.integers(0, 256)), plaus_offset=int(rng.integers(0, 65536)),
                   plaus_gain=int(rng.integers(0, 65536)), plaus_skew=int(rng.integers(0, 65536)),
                   noise_cap=int(rng.integers(0, 65536)))
    return cfg


def random_included(build, rng, excluded_count):
    included = [True] * build.channels
    for slot in rng.choice(build.channels, size=excluded_count, replace=False):
        included[int(slot)] = False
    return included


def random_gain(build, rng):
    return [int(g) for g in GAIN_CENTER + rng.integers(-65535, 65536, build.channels)]


def solver_cases(build, seed, count):
    """Cases of the solver testbench: (tag, mode, cfg, full, half, flags, included, lanemap, gain)."""
    rng = np.random.default_rng(seed)
    channels = build.channels
    identity = list(range(channels))

    # random statistics, none, one and two excluded slots
    for index in range(count):
        window_log2 = int(rng.integers(10, 19))
        full, half = random_snapshot(build, rng, window_log2)
        flags = [0] * channels
        if rng.random() < 0.2:
            flags[int(rng.integers(channels))] = int(rng.integers(1, 8))
        included = random_included(build, rng, [0, 0, 1, 1, 2][index % 5])
        lanemap = [int(c) for c in rng.permutation(channels)]
        yield (f"random{index}", MODE_NORMAL, random_cfg(build, rng, window_log2, index % 3 == 0),
               full, half, flags, included, lanemap, random_gain(build, rng))

    # operands at the limits of the statistics
    limits = ((10, 64.0, 30000.0), (18, 64.0, 30000.0), (10, 20000.0, 1000.0),
              (18, 20000.0, 1000.0), (14, 0.0, 2.0), (18, 2.0, 0.5))
    for index, (window_log2, mean_level, rms) in enumerate(limits + limits):
        same = index >= len(limits)
        full, half = random_snapshot(build, rng, window_log2, mean_level, rms, same)
        included = random_included(build, rng, index % 2)
        yield (f"limit{index}", MODE_NORMAL, random_cfg(build, rng, window_log2, True), full, half,
               [0] * channels, included, identity, random_gain(build, rng))

    # snapshots from the plant
    for index in range(3):
        window_log2 = 10
        skew, gain, offset = plant_errors(build, rng)
        stuck = {int(rng.integers(channels)): build.mid_code + 5} if index == 2 else {}
        plant = Plant(build, skew=skew, gain=gain, offset=offset, noise=0.5, seed=seed + index,
                      stuck=stuck)
        included = [s not in stuck for s in range(channels)]
        signal = broadband(build, -12.0, seed + index) if index != 1 else Multitone(
            [433.1e6, 1207.7e6], [dbfs_amplitude(-7.0)] * 2, [0.3, 1.1])
        generation = Generation.reset(build)
        snap = plant_snapshot(build, plant, signal, generation, window_log2, included)
        yield (f"plant{index}", MODE_NORMAL, random_cfg(build, rng, window_log2, True), snap.full,
               snap.half, snap.flags, included, identity, list(generation.gain))

    # zero snapshot, as after reset
    zero = [[0] * STAT_COUNT for _ in range(channels)]
    yield ("zero", MODE_NORMAL, cfg_reset(build.code_width), zero, zero, [0] * channels,
           [True] * channels, identity, [GAIN_CENTER] * channels)

    # exceptions, abort, idle and a starved reader
    full, half = random_snapshot(build, rng, 12)
    cfg = random_cfg(build, rng, 12)
    yield ("empty", MODE_NORMAL, cfg, full, half, [0] * channels, [False] * channels, identity,
           [GAIN_CENTER] * channels)
    for tag, mode in (("abort", MODE_ABORT), ("idle", MODE_IDLE), ("starve", MODE_STARVE),
                      ("after", MODE_NORMAL), ("reset", MODE_RESET), ("wake", MODE_WAKE)):
        yield (tag, mode, cfg, full, half, [0] * channels, [True] * channels, identity,
               [GAIN_CENTER] * channels)


def write_case(out, build, tag, mode, cfg, full, half, flags, included, lanemap, gain):
    proposal = window_program(build, full, half, flags, included, lanemap, gain, cfg)
    fault = int(proposal.fault)
    held = sum(int(h) << k for k, h in enumerate(proposal.held))
    resid = proposal.resid
    if mode not in (MODE_NORMAL, MODE_WAKE):
        fault, held, resid = 0, 0, [[0] * build.channels for _ in range(NUM_KINDS)]
    if mode == MODE_STARVE:
        fault = 1
    fields = ["case", tag, str(mode)]
    fields += [str(cfg[name]) for name in CFG_FIELDS]
    fields += [str(sum(int(bool(x)) << s for s, x in enumerate(included)))]
    fields += [str(c) for c in lanemap] + [str(g) for g in gain]
    out.write(" ".join(fields) + "\n")
    for s in range(build.channels):
        out.write("snap " + " ".join(str(v) for v in full[s]) + f" {flags[s]} "
                  + " ".join(str(v) for v in half[s]) + "\n")
    out.write(f"expect {fault} {held}\n")
    for kind in range(NUM_KINDS):
        out.write("resid " + " ".join(str(v) for v in resid[kind]) + "\n")
    return proposal


def write_vectors(build, out, seed=1, count=40):
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    cases = faults = 0
    held = [0] * NUM_KINDS
    with open(out / "solver.txt", "w") as stream:
        for case in solver_cases(build, seed, count):
            proposal = write_case(stream, build, *case)
            cases += 1
            faults += int(proposal.fault)
            for kind in range(NUM_KINDS):
                held[kind] += int(proposal.held[kind])
        stream.write("end\n")
    return cases, faults, held


def write_case_vectors(build, case_path, out):
    """Vectors of a scenario file with ``level = "solver"``, ``seed`` and ``count``."""
    case = tomllib.loads(pathlib.Path(case_path).read_text())
    return write_vectors(build, out, case.get("seed", 1), case.get("count", 40))


def main(argv=None):
    parser = argparse.ArgumentParser(description="write solver.txt for the solver testbench")
    parser.add_argument("--build", default="16,12", help="M,N")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--case", help="scenario file, instead of --seed and --count")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40, help="random cases")
    args = parser.parse_args(argv)
    build = Build.parse(args.build)
    if args.case:
        cases, faults, held = write_case_vectors(build, args.case, args.out)
    else:
        cases, faults, held = write_vectors(build, args.out, args.seed, args.count)
    print(f"solver [{build}]: {cases} cases, {faults} with a fault, held offset {held[0]}, "
          f"gain {held[1]}, skew {held[2]}")
    return 0


if __name__ == "__main__":
    main()
