#!/usr/bin/env python3
"""Runs make targets side by side and prints their output in the order given."""
import argparse
import os
import pathlib
import subprocess
import sys
import threading
import time


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("steps", nargs="+", help="make targets, in the order of their reports")
    parser.add_argument("--after", action="append", default=[],
                        help="FIRST:LATER, LATER starts once FIRST has finished")
    parser.add_argument("--logs", default="build/ci")
    parser.add_argument("--make", default="make")
    args = parser.parse_args()

    logs = pathlib.Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    needs = {step: [] for step in args.steps}
    for pair in args.after:
        first, later = pair.split(":")
        if first in needs and later in needs:
            needs[later].append(first)

    status = {}
    times = {}
    start = time.monotonic()
    finished = {step: threading.Event() for step in args.steps}

    def run(step):
        for need in needs[step]:
            finished[need].wait()
        begin = time.monotonic()
        with open(logs / f"{step}.log", "w") as out:
            process = subprocess.Popen([args.make, "--no-print-directory", step], stdout=out,
                                       stderr=subprocess.STDOUT)
            _, wait_status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(wait_status)
        status[step] = process.returncode
        times[step] = (begin - start, time.monotonic() - begin, usage.ru_utime + usage.ru_stime)
        finished[step].set()

    for step in args.steps:
        (logs / f"{step}.log").unlink(missing_ok=True)
        threading.Thread(target=run, args=(step,), daemon=True).start()

    # each step's output follows as it is written, once the steps before it are printed
    failed = 0
    for step in args.steps:
        log = logs / f"{step}.log"
        while not log.exists():
            time.sleep(0.5)
        with open(log, errors="replace") as source:
            while True:
                done = finished[step].is_set()
                text = source.read()
                if text:
                    sys.stdout.write(text)
                    sys.stdout.flush()
                if done:
                    break
                time.sleep(0.5)
        if status[step] != 0:
            print(f"FAIL make {step}", flush=True)
            failed += 1

    with open(logs / "times.tsv", "w") as out:
        out.write("step\tstart\tseconds\tprocessor\tstatus\n")
        for step in args.steps:
            begin, seconds, processor = times[step]
            out.write(f"{step}\t{begin:.1f}\t{seconds:.1f}\t{processor:.1f}\t{status[step]}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
