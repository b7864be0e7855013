#!/usr/bin/env python3
"""Writes dv/ci/durations.tsv, the task lengths that order a run on a clean clone."""
import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("times", nargs="?", default=str(ROOT / "build/test/times.tsv"))
    parser.add_argument("--out", default=str(ROOT / "dv/ci/durations.tsv"))
    args = parser.parse_args()

    lines = [line.split("\t") for line in pathlib.Path(args.times).read_text().splitlines()]
    header = lines[0]
    rows = {}
    for fields in lines[1:]:
        row = dict(zip(header, fields))
        if row["status"] == "0":
            rows[row["log"]] = float(row["processor"])
    with open(args.out, "w") as out:
        out.write("# processor seconds of each task of make test, written by dv/ci/durations.py\n")
        out.write("log\tprocessor\n")
        for log in sorted(rows):
            out.write(f"{log}\t{rows[log]:.0f}\n")
    print(f"{len(rows)} tasks written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
