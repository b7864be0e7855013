#!/usr/bin/env python3
"""Measures a testbench capture against the spur target, or against the DNL target for a
scenario with a [dnl] section. A scenario with a [convergence] section is judged by the
convergence time of its sweeps."""
import argparse
import os
import pathlib
import re
import subprocess
import sys
import tomllib

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIMIT_DBFS = -70.0
DNL_LIMIT_LSB = 0.1
RECORD = re.compile(r"^(?P<name>.+): tone .* worst interleaving spur (?P<level>-?(?:[\d.]+|inf)) dBFS")
SWEEP_CYCLE = re.compile(r"^sweep .* \(cycle (?P<cycle>\d+)\): tone (?P<tone>[\d.]+) MHz")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="M,N")
    parser.add_argument("--case", required=True, help="scenario file with measure windows")
    parser.add_argument("--capture", required=True, help="capture file written by the testbench")
    parser.add_argument("--limit", type=float, default=LIMIT_DBFS, help="dBFS")
    parser.add_argument("--settle", type=int, default=0,
                        help="leading records that are printed but not judged, for convergence runs")
    args = parser.parse_args()

    with open(args.case, "rb") as source:
        spec = tomllib.load(source)
    if "dnl" in spec:
        return measure_dnl(args)

    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    command = [sys.executable, "-m", "sco_model.spur", "--build", args.build, "--case", args.case,
               "--capture", args.capture]
    result = subprocess.run(command, capture_output=True, text=True, env=env, cwd=ROOT)
    print(result.stdout, end="")
    if result.returncode != 0:
        print(result.stderr, end="")
        print("0 passed, 1 failed")
        return 1

    if "convergence" in spec:
        return judge_convergence(args, spec["convergence"], result.stdout)

    passed = failed = 0
    records = 0
    for line in result.stdout.splitlines():
        match = RECORD.match(line)
        if not match:
            continue
        records += 1
        if records <= args.settle:
            continue
        level = float(match.group("level"))
        if level < args.limit:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {match.group('name')}: worst interleaving spur {level:.2f} dBFS, "
                  f"limit {args.limit:.1f} dBFS")
    if passed + failed == 0:
        print("FAIL no measure window in the scenario")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def first_valid_cycle(stim_path):
    """Cycle of the first valid frame of stim.txt, counted from its first frame line."""
    cycle = 0
    with open(stim_path) as source:
        for line in source:
            if line.startswith("reset"):
                return None
            if line.startswith("frame "):
                if line.split()[1] == "1":
                    return cycle
                cycle += 1
    return None


# Convergence time: the first sweep point from which every sweep of the run meets the limit,
# counted from the first valid frame. Sweeps before it are printed and not judged.
def judge_convergence(args, settings, output):
    limit_cycles = int(settings["limit_cycles"])
    first = first_valid_cycle(pathlib.Path(args.capture).parent / "stim.txt")
    if first is None:
        print("FAIL no valid frame before a reset in stim.txt")
        print("0 passed, 1 failed")
        return 1

    points = {}
    for line in output.splitlines():
        match = RECORD.match(line)
        sweep = SWEEP_CYCLE.match(line)
        if match and sweep:
            points.setdefault(int(sweep.group("cycle")), []).append(
                (float(sweep.group("tone")), float(match.group("level"))))
    if not points:
        print("FAIL no sweep point in the run")
        print("0 passed, 1 failed")
        return 1

    cycles = sorted(points)

    # each tone on its own, for the log
    for tone in sorted({tone for cycle in cycles for tone, _ in points[cycle]}):
        series = [(cycle, level) for cycle in cycles for each, level in points[cycle] if each == tone]
        misses = [cycle for cycle, level in series if level >= args.limit]
        if misses and misses[-1] == series[-1][0]:
            print(f"tone {tone:.3f} MHz: misses the limit at the last sweep point")
        else:
            since = next(cycle for cycle, _ in series if not misses or cycle > misses[-1])
            print(f"tone {tone:.3f} MHz: meets the limit from cycle {since - first} on")

    failing = [cycle for cycle in cycles if any(level >= args.limit for _, level in points[cycle])]
    later = [cycle for cycle in cycles if not failing or cycle > failing[-1]]
    passed = failed = 0
    if not later:
        print(f"FAIL not converged: the last sweep point (cycle {cycles[-1]}) misses the limit")
        return report(0, 1)
    converged = later[0] - first
    for cycle in later:
        levels = [level for _, level in points[cycle]]
        passed += len(levels)
    worst = max(level for cycle in later for _, level in points[cycle])
    ok = converged <= limit_cycles
    passed += ok
    failed += not ok
    print(f"{'PASS' if ok else 'FAIL'} converged at cycle {converged} from the first valid frame "
          f"({len(later)} of {len(cycles)} sweep points meet {args.limit:.1f} dBFS from then on, "
          f"worst {worst:.2f} dBFS), limit {limit_cycles} cycles")
    return report(passed, failed)


def report(passed, failed):
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def ramp_frames(stim_path, mark):
    """Index of the first frame line after the ramp mark of stim.txt."""
    frames = 0
    with open(stim_path) as source:
        for line in source:
            if line.startswith("frame "):
                frames += 1
            elif line.strip() == f"# {mark}":
                return frames
    return None


def measure_dnl(args):
    import numpy as np

    sys.path.insert(0, str(ROOT / "dv" / "model"))
    from sco_model.build import Build, FRAC_BITS, GAIN_FRAC
    from sco_model.cases import RAMP_MARK, CaseBuilder, load_case
    from sco_model.stimulus import read_expected

    build = Build.parse(args.build)
    spec = load_case(args.case)
    settings = spec["dnl"]
    builder = CaseBuilder(build, spec)
    plant = builder.plant
    channels = build.channels

    capture = pathlib.Path(args.capture)
    first = ramp_frames(capture.parent / "stim.txt", RAMP_MARK)
    if first is None:
        print("FAIL no ramp in stim.txt")
        print("0 passed, 1 failed")
        return 1
    valid, _, data = read_expected(capture, build.lanes)
    ramp = slice(first, first + build.codes)
    if len(valid) < first + build.codes or not valid[ramp].all():
        print("FAIL the ramp frames are not all valid in the capture")
        print("0 passed, 1 failed")
        return 1

    # with offset and gain bypassed, a sample is the fine value shifted up by GAIN_FRAC - gain_shift
    shift = GAIN_FRAC - build.gain_shift
    fine = data[ramp] >> shift if shift >= 0 else data[ramp] << -shift
    corrected = fine / (1 << FRAC_BITS)

    # excited codes, from a histogram of the plant's output for the run's signal
    signal = None
    for step in spec.get("step", []):
        if step.get("do") == "ramp":
            break
        signal = step.get("signal", signal)
    source = builder._signal(settings.get("signal", signal))
    cfg = {}
    for step in spec.get("step", []):
        if step.get("do") == "cfg":
            cfg.update(step)
    exc_min = int(settings.get("exc_min", cfg.get("exc_min", 64)))
    samples = 1 << int(settings.get("samples_log2", 18))
    frames = samples // build.lanes_per_channel
    codes, overrange = source.frames(0, frames)

    passed = failed = 0
    coverage_min = settings.get("coverage_min")
    if coverage_min is not None:
        rails = int(np.count_nonzero((codes == 0) | (codes == build.codes - 1)))
        clipped = int(np.count_nonzero(overrange))
        ok = rails == 0 and clipped == 0
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} traffic: {rails} samples at a rail code and {clipped} "
              f"over range in the first {samples} samples of a channel")
    centers = np.arange(build.codes) - build.mid_code
    for chan in range(channels):
        lanes = np.arange(chan, build.lanes, channels)
        if (corrected[:, lanes] != corrected[:, lanes[:1]]).any():
            print(f"FAIL channel {chan}: copies of the table disagree on the ramp")
            failed += 1
            continue
        counts = np.bincount(codes[:, lanes].ravel(), minlength=build.codes)
        thresholds = plant.thresholds[chan]
        truth = np.full(build.codes, np.nan)
        truth[1:-1] = (thresholds[:-1] + thresholds[1:]) / 2
        measured = (counts >= exc_min) & ~np.isnan(truth)
        measured[[0, -1]] = False
        code = np.flatnonzero(measured)
        if coverage_min is not None:
            share = len(code) / build.codes
            ok = share >= coverage_min
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} channel {chan}: {len(code)} of {build.codes} codes "
                  f"({100 * share:.1f}%) with at least {exc_min} counts, at least "
                  f"{100 * coverage_min:.0f}% wanted")
        after = residual_dnl(code, corrected[code, lanes[0]], truth[code])
        before = residual_dnl(code, centers[code].astype(float), truth[code])
        ok = after < DNL_LIMIT_LSB
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} channel {chan}: residual DNL {after:.4f} LSB rms over "
              f"{len(code)} codes, {before:.4f} LSB rms before correction, limit {DNL_LIMIT_LSB} LSB")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def residual_dnl(code, value, truth):
    import numpy as np

    inl = value - truth
    slope, intercept = np.polyfit(code, inl, 1)
    inl = inl - (slope * code + intercept)
    neighbours = np.diff(code) == 1
    dnl = np.diff(inl)[neighbours]
    return float(np.sqrt(np.mean(dnl ** 2)))


if __name__ == "__main__":
    sys.exit(main())
