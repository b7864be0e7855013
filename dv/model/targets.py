import argparse
import sys
import time

import numpy as np

from sco_model.build import Build
from sco_model.core import closed_loop
from sco_model.plant import Multitone, Plant, dbfs_amplitude
from sco_model.spur import SPUR_LIMIT, SWEEP_MHZ, tone_sweep

PICOSECOND = 1e-12
WINDOW_LIMIT = 16

# four tones whose sums, differences and doubles stay 80 MHz or more from every k * fs / M
TRAFFIC_MHZ = (258.8, 718.3, 975.4, 1147.1)
TRAFFIC_PHASES = (0.1, 1.3, 2.2, 4.0)


def draw_plant(build, seed, noise_lsb):
    rng = np.random.default_rng(seed)
    channels = build.channels
    return Plant(build, skew=rng.uniform(-4.0, 4.0, channels) * PICOSECOND,
                 gain=1.0 + rng.uniform(-0.02, 0.02, channels),
                 offset=rng.uniform(-8.0, 8.0, channels), noise=noise_lsb, seed=seed + 1)


def sweep(build, plant, generation, tables):
    # the committed generation on a -1 dBFS tone, adaptation out of the way and nothing excluded
    reports = tone_sweep(build, plant, generation, tables, frequencies=SWEEP_MHZ)
    return [(frequency, report.worst[2], report.worst[0]) for frequency, report in zip(SWEEP_MHZ, reports)]


def main(argv=None):
    parser = argparse.ArgumentParser(description="model-only runs of the spur and convergence targets")
    parser.add_argument("--build", default="16,12")
    parser.add_argument("--window-log2", type=int, default=16)
    parser.add_argument("--windows", type=int, default=WINDOW_LIMIT)
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--noise-lsb", type=float, default=0.3)
    args = parser.parse_args(argv)

    build = Build.parse(args.build)
    traffic = Multitone(np.array(TRAFFIC_MHZ) * 1e6, dbfs_amplitude(-13.0), TRAFFIC_PHASES)
    failed = False
    for seed in (int(text) for text in args.seeds.split(",")):
        plant = draw_plant(build, seed, args.noise_lsb)
        start = time.time()
        history = []

        def after_window(core, record):
            generation = core.coef.generation()
            worst = max(level for _, level, _ in sweep(build, plant, generation, core.tables))
            history.append(worst)

        core = closed_loop(build, plant, traffic, args.window_log2, args.windows,
                           after_window=after_window)
        final = sweep(build, plant, core.coef.generation(), core.tables)
        below = [index + 1 for index, level in enumerate(history) if level < SPUR_LIMIT]
        converged = below[0] if below else None
        worst = max(level for _, level, _ in final)
        print(f"seed {seed} [{build}] W = {args.window_log2}: {len(core.windows)} windows in "
              f"{time.time() - start:.0f} s")
        print("  worst spur after each window: " + " ".join(f"{level:.1f}" for level in history))
        for frequency, level, label in final:
            print(f"  {frequency:7.1f} MHz: worst spur {level:6.1f} dBFS ({label})")
        print(f"  target 1 (spurs below {SPUR_LIMIT} dBFS): {'pass' if worst < SPUR_LIMIT else 'FAIL'} "
              f"({worst:.1f} dBFS)")
        print(f"  target 2 (within {WINDOW_LIMIT} windows): "
              f"{'pass' if converged is not None and converged <= WINDOW_LIMIT else 'FAIL'} "
              f"(first window below the limit: {converged})")
        failed |= worst >= SPUR_LIMIT or converged is None or converged > WINDOW_LIMIT
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
