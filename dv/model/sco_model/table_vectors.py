"""Histogram RAM contents and expected tables for the table program of the solver testbench."""
import argparse
import pathlib
import tomllib

import numpy as np

from .build import Build
from .plant import reference_errors
from .table import TableJob, table_pairs


def thresholds(build, rng, dnl):
    ideal = np.arange(1, build.codes) - build.mid_code - 0.5
    errors = reference_errors(build, rng, dnl / np.sqrt(2.0))
    # keep every code at least a tenth of an LSB wide
    ramp = 0.1 * np.arange(build.codes - 1)
    return np.maximum.accumulate(ideal[None, :] + errors - ramp, axis=1) + ramp


def gaussian(rng, count, rms, mean=0.0):
    return mean + rms * rng.normal(size=count)


def sine(rng, count, amplitude, mean=0.0):
    return mean + amplitude * np.sin(2 * np.pi * rng.random(count))


def convert(build, levels, analog):
    codes = np.searchsorted(levels, analog, side="right")
    return np.clip(codes, 0, build.codes - 1)


def run_counts(build, rng, levels, chan, run_log2, draw):
    """Lane and ensemble RAMs of one run of channel ``chan``, as the histogram unit counts them."""
    lanes = build.lanes_per_channel
    frames = (1 << run_log2) // lanes
    lane_counts = []
    for _ in range(lanes):
        codes = convert(build, levels[chan], draw(rng, frames))
        lane_counts.append(np.bincount(codes, minlength=build.codes))

    # the ensemble takes lane i mod L of counted frame i, so every channel in turn
    owner = (np.arange(frames) % build.lanes) % build.channels
    ensemble = np.zeros(build.codes, dtype=np.int64)
    for other in range(build.channels):
        count = int(np.count_nonzero(owner == other))
        codes = convert(build, levels[other], draw(rng, count))
        ensemble += np.bincount(codes, minlength=build.codes)
    return lane_counts, ensemble


def synthetic_counts(build, rng, run_log2, shape):
    """Counts that no plant gives: holes, spikes and plateaus, summing to the run length."""
    codes = build.codes
    lanes = build.lanes_per_channel
    density = np.ones(codes)
    if shape == "holes":
        density[rng.choice(codes, codes // 8, replace=False)] = 0.0
        density[rng.choice(codes, codes // 16, replace=False)] *= 4.0
    elif shape == "steps":
        density = np.repeat(rng.uniform(0.05, 3.0, 16), codes // 16)
    elif shape == "blocks":
        density = np.tile(np.repeat([0.0, 1.0], 8), codes // 16)
        density *= np.linspace(0.5, 2.0, codes)
    elif shape == "narrow":
        density = np.zeros(codes)
        middle = int(rng.integers(codes // 4, 3 * codes // 4))
        density[middle:middle + 2] = 1.0
    density /= density.sum()
    lane_counts = [rng.multinomial((1 << run_log2) // lanes, density) for _ in range(lanes)]
    ensemble = rng.multinomial((1 << run_log2) // lanes, density)
    return lane_counts, ensemble


def table_cases(build, seed):
    """(tag, job, lane counts, ensemble) of every case."""
    rng = np.random.default_rng(seed)
    width = build.code_width
    half = build.mid_code
    default = width + 8
    shortest = width + 4
    levels = thresholds(build, rng, 0.18)
    rms = 150.0 * half / 512

    def plant(tag, chan, run_log2, draw, **job):
        lane_counts, ensemble = run_counts(build, rng, levels, chan, run_log2, draw)
        return tag, TableJob(chan=chan, run_log2=run_log2, **job), lane_counts, ensemble

    channels = build.channels
    yield plant("gauss", 0, default, lambda r, n: gaussian(r, n, rms))
    yield plant("gauss_wide", 1 % channels, default, lambda r, n: gaussian(r, n, half / 3, 0.2 * half))
    yield plant("sine", 2 % channels, default, lambda r, n: sine(r, n, 0.9 * half))
    yield plant("sine_offset", 3 % channels, default, lambda r, n: sine(r, n, 0.6 * half, -0.3 * half))
    yield plant("rails", 4 % channels, default, lambda r, n: sine(r, n, 1.3 * half))
    yield plant("rail_low", 5 % channels, default, lambda r, n: gaussian(r, n, half / 4, -0.95 * half))
    # thresholds that cut the tails: about twice the mean count per code
    lanes_log2 = build.lanes_per_channel.bit_length() - 1
    yield plant("low_exc", 6 % channels, default, lambda r, n: gaussian(r, n, rms),
                exc_min=2 << (default - width))
    yield plant("low_ens", 7 % channels, default, lambda r, n: gaussian(r, n, rms),
                ens_min=2 << (default - width - lanes_log2))
    yield plant("smooth1", 8 % channels, default, lambda r, n: gaussian(r, n, rms), smooth_shift=1)
    yield plant("smooth7", 9 % channels, default, lambda r, n: gaussian(r, n, rms), smooth_shift=7)
    yield plant("sine_smooth7", 10 % channels, default, lambda r, n: sine(r, n, 0.9 * half),
                smooth_shift=7)
    yield plant("short", 11 % channels, shortest, lambda r, n: gaussian(r, n, half / 40),
                ens_min=1)
    yield plant("short_sine", 12 % channels, shortest, lambda r, n: sine(r, n, 0.95 * half),
                smooth_shift=1, exc_min=4, ens_min=0)
    yield plant("long", 13 % channels, 22, lambda r, n: gaussian(r, n, rms))
    yield plant("long_sine", 14 % channels, 22, lambda r, n: sine(r, n, 0.99 * half),
                smooth_shift=7, exc_min=0, ens_min=0)
    yield plant("no_threshold", 15 % channels, default, lambda r, n: gaussian(r, n, rms),
                exc_min=0, ens_min=0)

    for shape in ("holes", "steps", "blocks", "narrow"):
        for shift in (1, 7):
            lane_counts, ensemble = synthetic_counts(build, rng, default, shape)
            job = TableJob(chan=int(rng.integers(channels)), run_log2=default, exc_min=1,
                           ens_min=0, smooth_shift=shift)
            yield f"{shape}{shift}", job, lane_counts, ensemble


def write_case(out, build, tag, job, lane_counts, ensemble):
    pairs, trace = table_pairs(build, lane_counts, ensemble, job)
    out.write(f"table {tag} {job.chan} {job.run_log2} {job.exc_min} {job.ens_min} "
              f"{job.smooth_shift}\n")
    out.write(f"trace {trace.s0} {trace.s1} {trace.t0} {trace.xm} {trace.cm} {trace.sxx} "
              f"{trace.sxc} {trace.beta}\n")
    for ram, counts in enumerate(list(lane_counts) + [ensemble]):
        out.write(f"ram {ram}\n")
        words = np.asarray(counts, dtype=np.uint64).reshape(build.pairs, 2)
        for low, high in words:
            out.write(f"{(int(high) << 32) | int(low):016x}\n")
    out.write("pairs\n")
    for low, high in pairs:
        out.write(f"{int(low):03x} {int(high):03x}\n")
    return trace


def summary(trace):
    theta = np.asarray(trace.theta)
    delta = np.asarray(trace.delta)
    raw = np.asarray(trace.raw)
    return dict(excited=int(np.count_nonzero(trace.excited)),
                theta_clamped=int(np.count_nonzero((theta == -(1 << 16)) | (theta == 1 << 17))),
                delta_clamped=int(np.count_nonzero((raw == -128) | (raw == 127))),
                raised=int(np.count_nonzero(delta != raw)),
                beta=trace.beta)


def write_vectors(build, out, seed=1):
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    with open(out / "table.txt", "w") as stream:
        stream.write(f"# table program vectors, build {build}, seed {seed}\n")
        for tag, job, lane_counts, ensemble in table_cases(build, seed):
            trace = write_case(stream, build, tag, job, lane_counts, ensemble)
            lines.append((tag, summary(trace)))
        stream.write("end\n")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="write table.txt for the solver testbench")
    parser.add_argument("--build", default="16,12", help="M,N")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", help="scenario file with a seed, instead of --seed")
    args = parser.parse_args(argv)
    build = Build.parse(args.build)
    seed = args.seed
    if args.case:
        seed = tomllib.loads(pathlib.Path(args.case).read_text()).get("seed", 1)
    lines = write_vectors(build, args.out, seed)
    for tag, info in lines:
        print(f"  {tag}: " + ", ".join(f"{key} {value}" for key, value in info.items()))
    print(f"table [{build}]: {len(lines)} cases")
    return 0


if __name__ == "__main__":
    main()
