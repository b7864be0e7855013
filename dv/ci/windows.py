#!/usr/bin/env python3
"""Compares the model's events of scenarios at their own window and at a shorter one."""
import argparse
import concurrent.futures
import pathlib
import sys
import tomllib

ROOT = pathlib.Path.cwd()
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


# what a scenario reaches: the event kinds, decision rows, verdict reasons, log codes and
# interrupt bits, without their cycles or counts
def signature(folder):
    kinds = set()
    for line in (folder / "events.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        kind = fields[0]
        kinds.add((kind,))
        if kind == "decision":
            kinds.add((kind, fields[2]))
        elif kind == "verdict":
            kinds.add((kind, fields[2], fields[3]))
        elif kind == "log":
            kinds.add((kind, fields[2]))
        elif kind == "irq":
            bits = int(fields[2], 16)
            kinds.update(("irq", bit) for bit in range(bits.bit_length()) if bits >> bit & 1)
    return kinds


def compare(test, build, window):
    own = run_tests.vectors(test["case"], build, test.get("at"))
    short = run_tests.vectors(test["case"], build, test.get("at"), window)
    if own is None:
        return test, build, False, "no vectors at the scenario's own window"
    if short is None:
        return test, build, False, f"no vectors at W = {window} (the model's expectations fail)"
    lost = signature(own) - signature(short)
    if lost:
        return test, build, False, "lost " + ", ".join(" ".join(map(str, k)) for k in sorted(lost))
    return test, build, True, "same events"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*", help="test names (default: every test of make test "
                        "whose scenario sets a longer window)")
    parser.add_argument("--window", type=int, default=10, help="window_log2 to try")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    spec = tomllib.loads((ROOT / "dv" / "tests" / "tests.toml").read_text())
    chosen = []
    for test in spec["test"]:
        if "case" not in test or test.get("measure"):
            continue
        if args.tests and test["name"] not in args.tests:
            continue
        if not args.tests and test.get("long"):
            continue
        text = run_tests.case_file(test["case"]).read_text()
        windows = [int(m.group(2)) for m in run_tests.WINDOW_SETTING.finditer(text)]
        if args.tests or any(w > args.window for w in windows):
            chosen.append(dict((k, v) for k, v in test.items() if k != "window_log2"))
    # a twin at the top level reaches the same core events as its scenario at the core
    pairs = {}
    for test in chosen:
        builds = run_tests.BUILDS if test.get("builds") == "all" else test.get("builds", ["16,12"])
        for build in builds:
            pairs.setdefault((test["case"], build), (dict(test, at=None), build))
    pairs = list(pairs.values())

    run_tests.prune_vector_cache()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda pair: compare(*pair, args.window), pairs))
    passed = failed = 0
    for test, build, same, detail in results:
        passed += same
        failed += not same
        print(f"{'SAME' if same else 'DIFFERENT'} {test['name']}[{build}] at W = {args.window}: {detail}")
    print(f"{passed} passed, {failed} failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
