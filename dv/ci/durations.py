#!/usr/bin/env python3
"""Writes dv/ci/durations.tsv, the task lengths that order a run on a clean clone."""
import argparse
import pathlib
import sys
import tomllib

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def read(path):
    lines = [line.split("\t") for line in pathlib.Path(path).read_text().splitlines()
             if line and not line.startswith("#")]
    if not lines:
        return []
    return [dict(zip(lines[0], fields)) for fields in lines[1:]]


# every task of make test, so that a test that left the list also leaves the file
def tasks():
    spec = tomllib.loads((ROOT / "dv" / "tests" / "tests.toml").read_text())
    labels = set()
    for test, build, simulator, seed in run_tests.job_list(spec):
        labels.add(run_tests.run_label(test, build, simulator, seed))
        if simulator == "verilator":
            labels.add(run_tests.build_label(test, build))
        if "case" in test:
            labels.add(run_tests.vector_label(*run_tests.vector_need(test, build)))
    return labels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("times", nargs="?", default=str(ROOT / "build/test/times.tsv"))
    parser.add_argument("--out", default=str(ROOT / "dv/ci/durations.tsv"))
    parser.add_argument("--keep-builds", action="store_true",
                        help="keep the file's build times, for a run whose builds came from the cache")
    args = parser.parse_args()

    # A run times each task at the level it built at, so the other level's time is kept from
    # the file as it was.
    rows = {}
    out = pathlib.Path(args.out)
    if out.exists():
        for row in read(out):
            rows[(row["log"], row.get("level", ""))] = float(row["processor"])
    measured = 0
    for row in read(args.times):
        seconds = float(row["processor"])
        if row["status"] != "0" or (args.keep_builds and row["log"].startswith("obj_")):
            continue
        rows[(row["log"], row.get("level", ""))] = seconds
        measured += 1
    current = tasks()
    rows = {key: seconds for key, seconds in rows.items() if key[0] in current}

    with open(out, "w") as target:
        target.write("# processor seconds of each task of make test, and the C++ level of a Verilator\n"
                     "# build and its runs, written by dv/ci/durations.py\n")
        target.write("log\tlevel\tprocessor\n")
        for (log, level), seconds in sorted(rows.items()):
            target.write(f"{log}\t{level}\t{seconds:.0f}\n")
    missing = sorted(current - {log for log, _ in rows})
    print(f"{measured} tasks read, {len(rows)} written to {out}, {len(missing)} tasks without a time")
    for log in missing:
        print(f"  no time: {log}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
