#!/usr/bin/env python3
"""Measures a testbench capture against the spur target, or against the DNL target for a
scenario with a [dnl] section."""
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
        if "dnl" in tomllib.load(source):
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
    codes, _ = source.frames(0, frames)

    passed = failed = 0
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
