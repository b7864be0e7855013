#!/usr/bin/env python3
"""Runs the model's pytest suite in several processes and adds up their results."""
import argparse
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
COUNT = re.compile(r"(\d+) (passed|failed|errors?|skipped|xfailed|xpassed|warnings?|deselected)")
FINAL = re.compile(r"^=*\s*(\d+ \w+.*) in [\d.]+s")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("pytest_args", nargs="*", default=["tests"])
    args = parser.parse_args()

    env = dict(os.environ, PYTHONPATH=os.pathsep.join(
        [str(ROOT / "dv" / "ci")] + [p for p in [os.environ.get("PYTHONPATH")] if p]))
    begin = time.monotonic()
    shards = []
    for index in range(args.jobs):
        shards.append(subprocess.Popen(
            [sys.executable, "-m", "pytest", "-q", "-p", "pytest_shard", *args.pytest_args],
            cwd=ROOT / "dv" / "model", env=dict(env, SCO_SHARD=f"{index}/{args.jobs}"),
            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True))

    totals = {}
    worst = 0
    for shard in shards:
        output, _ = shard.communicate()
        for line in output.splitlines():
            final = FINAL.match(line)
            if final:
                for number, word in COUNT.findall(final.group(1)):
                    word = {"error": "errors", "warning": "warnings"}.get(word, word)
                    totals[word] = totals.get(word, 0) + int(number)
            else:
                print(line)
        # a shard without tests ends with 5 and no failure
        if shard.returncode not in (0, 5):
            worst = max(worst, shard.returncode)
        elif shard.returncode == 5 and not FINAL.search(output):
            worst = max(worst, 5)

    order = ["failed", "passed", "skipped", "xfailed", "xpassed", "warnings", "errors"]
    summary = ", ".join(f"{totals[word]} {word}" for word in order if totals.get(word))
    print(f"{summary or 'no tests ran'} in {time.monotonic() - begin:.2f}s")
    if not totals.get("passed"):
        worst = worst or 1
    return worst


if __name__ == "__main__":
    sys.exit(main())
