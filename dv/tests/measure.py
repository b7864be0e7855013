#!/usr/bin/env python3
"""Measures the interleaving spurs of a testbench capture against the spur target."""
import argparse
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIMIT_DBFS = -70.0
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


if __name__ == "__main__":
    sys.exit(main())
