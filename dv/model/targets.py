import argparse
import sys
import time

import numpy as np

from sco_model.build import FRAC_BITS, SKEW_FRAC, Build
from sco_model.core import closed_loop
from sco_model.generation import GAIN_ONE, Generation
from sco_model.plant import Multitone, Plant, dbfs_amplitude
from sco_model.spur import SPUR_LIMIT, SWEEP_MHZ, tone_sweep
from sco_model.tables import TablePool

PICOSECOND = 1e-12
SKEW_CORNER = 4.0
WINDOW_LIMIT = 16
TARGET_WINDOW_LOG2 = 16

# four tones whose sums, differences and doubles stay 80 MHz or more from every k * fs / M
TRAFFIC_MHZ = (258.8, 718.3, 975.4, 1147.1)
TRAFFIC_PHASES = (0.1, 1.3, 2.2, 4.0)

# the eight tones of the target scenarios, -22 dBFS each for -13 dBFS RMS
MULTITONE_MHZ = (137.0, 353.0, 571.0, 787.0, 1013.0, 1231.0, 1447.0, 1663.0)
MULTITONE_PHASES = (0.1, 1.3, 2.2, 4.0, 5.1, 0.7, 3.3, 2.9)

# the steps of the target sweep, the tones 1 MHz either side of k * fs / 32, and the top of the band
TARGET_MHZ = tuple(float(frequency) for frequency in range(100, 1801, 100)) + (
    399.0, 401.0, 799.0, 801.0, 1199.0, 1201.0, 1599.0, 1601.0, 1750.0)

SKEW_PATTERNS = ("drawn", "half", "wave", "alternate", "pairs", "single", "corners")


def skew_pattern(name, channels, drawn):
    signs = np.where(np.arange(channels) % 2 == 0, 1.0, -1.0)
    if name == "half":
        return np.where(np.arange(channels) < channels // 2, signs, 0.0) * SKEW_CORNER
    if name == "wave":
        return np.array([1.0, 0.0, -1.0, 0.0] * channels)[:channels] * SKEW_CORNER
    if name == "alternate":
        return signs * SKEW_CORNER
    if name == "pairs":
        return np.array([1.0, 1.0, -1.0, -1.0] * channels)[:channels] * SKEW_CORNER
    if name == "single":
        return np.where(np.arange(channels) == 0, SKEW_CORNER, 0.0)
    if name == "corners":
        # the signs of the drawn skews, pushed out to the edge of the range
        return np.where(drawn < 0, -SKEW_CORNER, SKEW_CORNER)
    return drawn


def draw_plant(build, seed, noise_lsb, pattern="drawn"):
    rng = np.random.default_rng(seed)
    channels = build.channels
    skew = rng.uniform(-4.0, 4.0, channels)
    return Plant(build, skew=skew_pattern(pattern, channels, skew) * PICOSECOND,
                 gain=1.0 + rng.uniform(-0.02, 0.02, channels),
                 offset=rng.uniform(-8.0, 8.0, channels), noise=noise_lsb, seed=seed + 1)


def exact_generation(build, plant):
    # the plant's errors in the form the block commits, with offsets and skews of zero mean and
    # gains averaging one, so the common offset and delay pass as they do through the loop
    offset = np.round((plant.offset - np.mean(plant.offset)) * (1 << FRAC_BITS))
    gain = np.round(GAIN_ONE / plant.gain / np.mean(1.0 / plant.gain))
    skew = np.round((plant.skew - np.mean(plant.skew)) * plant.sample_rate * (1 << SKEW_FRAC))
    return Generation.reset(build).with_changes(offset=offset, gain=gain, skew=skew)


def sweep(build, plant, generation, tables, frequencies=SWEEP_MHZ):
    # the committed generation on a -1 dBFS tone, adaptation out of the way and nothing excluded
    reports = tone_sweep(build, plant, generation, tables, frequencies=frequencies)
    return [(frequency, report.worst[2], report.worst[0], report.worst[1] / 1e6)
            for frequency, report in zip(frequencies, reports)]


def report(final):
    for frequency, level, label, spur in final:
        print(f"  {frequency:7.1f} MHz: worst spur {level:6.1f} dBFS at {spur:7.1f} MHz ({label})")
    frequency, level, _, spur = max(final, key=lambda row: row[1])
    print(f"  target 1 (spurs below {SPUR_LIMIT} dBFS): {'pass' if level < SPUR_LIMIT else 'FAIL'} "
          f"({level:.1f} dBFS, tone {frequency:.1f} MHz, spur {spur:.1f} MHz)")
    return level >= SPUR_LIMIT


def main(argv=None):
    parser = argparse.ArgumentParser(description="model-only runs of the spur and convergence targets")
    parser.add_argument("--build", default="16,12")
    parser.add_argument("--window-log2", type=int, default=16)
    parser.add_argument("--windows", type=int, default=WINDOW_LIMIT)
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--noise-lsb", type=float, default=0.3)
    parser.add_argument("--skews", choices=SKEW_PATTERNS, default="drawn",
                        help="skew pattern in place of the drawn skews, gains and offsets drawn as before")
    parser.add_argument("--traffic", choices=("tones", "multitone"), default="tones")
    parser.add_argument("--tones", choices=("sweep", "target"), default="sweep",
                        help="the eleven tones away from k * fs / (2M), or those of target 1 as well")
    parser.add_argument("--exact", action="store_true",
                        help="measure the plant's own coefficients instead of running the loop")
    args = parser.parse_args(argv)

    build = Build.parse(args.build)
    if args.traffic == "multitone":
        traffic = Multitone(np.array(MULTITONE_MHZ) * 1e6, dbfs_amplitude(-22.0), MULTITONE_PHASES)
    else:
        traffic = Multitone(np.array(TRAFFIC_MHZ) * 1e6, dbfs_amplitude(-13.0), TRAFFIC_PHASES)
    frequencies = SWEEP_MHZ
    if args.tones == "target":
        frequencies = tuple(sorted(set(SWEEP_MHZ + TARGET_MHZ)))
    failed = False
    for seed in (int(text) for text in args.seeds.split(",")):
        plant = draw_plant(build, seed, args.noise_lsb, args.skews)
        skews = " ".join(f"{value / PICOSECOND:+.0f}" for value in plant.skew)
        start = time.time()

        if args.exact:
            final = sweep(build, plant, exact_generation(build, plant), TablePool(build), frequencies)
            print(f"seed {seed} [{build}] skews {args.skews} ({skews} ps), exact coefficients")
            failed |= report(final)
            continue

        history = []

        def after_window(core, record):
            generation = core.coef.generation()
            worst = max(level for _, level, _, _ in sweep(build, plant, generation, core.tables))
            history.append(worst)

        core = closed_loop(build, plant, traffic, args.window_log2, args.windows,
                           after_window=after_window)
        final = sweep(build, plant, core.coef.generation(), core.tables, frequencies)
        below = [index + 1 for index, level in enumerate(history) if level < SPUR_LIMIT]
        converged = below[0] if below else None
        print(f"seed {seed} [{build}] W = {args.window_log2}: {len(core.windows)} windows on {args.traffic} "
              f"in {time.time() - start:.0f} s, skews {args.skews} ({skews} ps)")
        print("  worst spur after each window: " + " ".join(f"{level:.1f}" for level in history))
        failed |= report(final)
        if args.window_log2 == TARGET_WINDOW_LOG2:
            print(f"  target 2 (within {WINDOW_LIMIT} windows): "
                  f"{'pass' if converged is not None and converged <= WINDOW_LIMIT else 'FAIL'} "
                  f"(first window below the limit: {converged})")
            failed |= converged is None or converged > WINDOW_LIMIT
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
