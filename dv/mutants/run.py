#!/usr/bin/env python3
"""Applies each mutant of the enabled units to a copy of rtl/ and runs its test."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tomllib

ROOT = pathlib.Path.cwd()
TABLE = ROOT / "dv/mutants/mutants.tsv"
ENABLED = ROOT / "dv/mutants/enabled.txt"
WORK = ROOT / "build/mutants"

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

# a mismatch, an assertion or the watchdog of the testbench
CHECK = run_tests.FAILING_CHECK


def apply(row):
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    (folder / "dv").symlink_to(ROOT / "dv")
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return None, "line gone"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return folder, ""


# A mutant is built without coverage and without C++ optimization, since its run mostly ends
# early, at its first failing check. The reference keeps the coverage builds of make test,
# which come from the compiler cache.
def test(folder, build, names, jobs=2, mutant=False, simulators="verilator"):
    shutil.rmtree(build, ignore_errors=True)
    # every copy shares the vector files of the unmutated tree, since the model is the same
    env = dict(os.environ, SCO_BUILD_DIR=str(build),
               SCO_VECTOR_CACHE=os.environ.get("SCO_VECTOR_CACHE", str(ROOT / "build/vector_cache")))
    return subprocess.run(
        [sys.executable, "dv/run_tests.py", "--only", *names, "--simulators", simulators,
         "--builds", "16,12", "--one-seed", "--jobs", str(jobs)]
        + (["--no-coverage", "--no-optimize", "--stop-at-failure"] if mutant else []), cwd=folder,
        capture_output=True, text=True, env=env)


# the build and run time of each test's first run on (16, 12), to start the longest first
def test_seconds():
    seconds = {}
    for path in (ROOT / "dv/ci/durations.tsv", ROOT / "build/test/times.tsv"):
        if path.exists():
            lines = [line.split("\t") for line in path.read_text().splitlines()
                     if line and not line.startswith("#")]
            for fields in lines[1:]:
                row = dict(zip(lines[0], fields))
                seconds[row["log"]] = float(row["processor"])
    spec = tomllib.loads((ROOT / "dv/tests/tests.toml").read_text())
    total = {}
    for test, build, _, seed in run_tests.job_list(spec, [t["name"] for t in spec["test"]],
                                                   simulators=("verilator",), builds="16,12",
                                                   one_seed=True):
        total[test["name"]] = (seconds.get(run_tests.build_label(test, build), 0.0)
                               + seconds.get(run_tests.run_label(test, build, "verilator", seed), 0.0))
    return total


# tests whose run on (16, 12) includes one under the simulator
def simulated_tests():
    spec = tomllib.loads((ROOT / "dv/tests/tests.toml").read_text())
    return {test["name"] for test, _, _, _ in run_tests.job_list(
        spec, [t["name"] for t in spec["test"]], simulators=("sim",), builds="16,12", one_seed=True)}


# what a run of make test reads, so that its verdict stands only for the same sources
SOURCES = ["rtl", "dv/tb", "dv/tests", "dv/model/sco_model", "dv/run_tests.py", "tools/tools.mk"]


def newest_source():
    newest = 0.0
    for name in SOURCES:
        path = ROOT / name
        for item in ([path] if path.is_file() else path.rglob("*")):
            if item.is_file():
                newest = max(newest, item.stat().st_mtime)
    return newest


# The reference repeats runs of make test. A test whose reference runs all passed in the last
# make test, with logs newer than every source, keeps that verdict and is not run again.
def passed_in_make_test(names):
    build = run_tests.BUILD
    times = build / "times.tsv"
    if not times.exists():
        return set()
    lines = [line.split("\t") for line in times.read_text().splitlines() if line]
    status = {row["log"]: row["status"] for row in (dict(zip(lines[0], f)) for f in lines[1:])}
    newest = newest_source()
    spec = tomllib.loads((ROOT / "dv/tests/tests.toml").read_text())
    runs = run_tests.job_list(spec, names, simulators=("verilator", "sim"), builds="16,12",
                              one_seed=True)
    failed = set()
    for test, build_pair, simulator, seed in runs:
        label = run_tests.run_label(test, build_pair, simulator, seed)
        log = build / label
        if (status.get(label) != "0" or not log.exists() or log.stat().st_mtime <= newest
                or not run_tests.judge(log)[0]):
            failed.add(test["name"])
    return {test["name"] for test, _, _, _ in runs} - failed


def failing_check(build):
    logs = sorted((build / "logs").glob("*.log"))
    return any(CHECK.search(log.read_text(errors="replace")) for log in logs)


# The simulator needs no build, so a mutant whose test runs under it is run there first. A
# failing check there kills it. Anything else goes on to the Verilator run, whose verdict then
# stands as before.
def run(row, simulated=frozenset()):
    folder, problem = apply(row)
    if folder is None:
        return row, "error", problem
    if row["test"] in simulated:
        result = test(folder, folder / "build_sim", [row["test"]], mutant=True, simulators="sim")
        shutil.rmtree(folder / "build_sim" / "vectors", ignore_errors=True)
        if result.returncode != 0 and failing_check(folder / "build_sim"):
            shutil.rmtree(folder / "rtl", ignore_errors=True)
            return row, "killed", "under the simulator"
    result = test(folder, folder / "build", [row["test"]], mutant=True)
    # the logs stay, the copy's builds and vectors go
    for path in list((folder / "build").glob("obj_*")) + [folder / "build" / "vectors", folder / "rtl"]:
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
    if "build failed" in result.stdout:
        return row, "error", "does not build"
    if "exit 124" in result.stdout:
        return row, "error", "wall-clock time-out"
    if result.returncode == 0:
        return row, "survived", ""
    if failing_check(folder / "build"):
        return row, "killed", "under Verilator"
    return row, "error", "test failed without a failing check"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]
    enabled = {u.strip() for u in ENABLED.read_text().split() if u.strip()}
    rows = [r for r in rows if r["unit"] in enabled]
    if not rows:
        print("no mutants enabled")
        print("0 passed, 1 failed")
        return 1

    # A kill means something only where the design as written passes the same tests. The
    # reference runs beside the mutants and its verdict is checked before theirs is reported.
    names = sorted({r["test"] for r in rows})
    reused = passed_in_make_test(names)
    print(f"reference: {len(reused)} of {len(names)} tests passed in make test on the same sources",
          flush=True)
    seconds = test_seconds()
    # A mutant mostly keeps one processor busy (a simulator run, or a build whose C++ is one
    # large file), so two run side by side even on two processors.
    with concurrent.futures.ThreadPoolExecutor(max(2, args.jobs // 2)) as pool:
        rerun = [name for name in names if name not in reused]
        if rerun:
            reference = pool.submit(test, ROOT, WORK / "reference", rerun, 2, False, "verilator,sim")
        else:
            reference = concurrent.futures.Future()
            reference.set_result(subprocess.CompletedProcess([], 0, "", ""))
        simulated = frozenset(simulated_tests())
        order = sorted(rows, key=lambda row: -seconds.get(row["test"], 0.0))
        futures = {row["id"]: pool.submit(run, row, simulated) for row in order}
        reference = reference.result()
        if reference.returncode != 0:
            for future in futures.values():
                future.cancel()
            print(reference.stdout, end="")
            print("the unmutated design fails the mutant tests")
            print("0 passed, 1 failed")
            return 1
        results = [futures[row["id"]].result() for row in rows]
    passed = failed = 0
    for row, outcome, detail in results:
        waived = row.get("waiver", "").strip()
        if outcome == "killed" or (outcome == "survived" and waived):
            passed += 1
        else:
            failed += 1
        note = f" ({detail})" if detail else (f" (waived: {waived})" if waived and outcome == "survived" else "")
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{note}")
    waivers = sum(1 for r, o, d in results if o == "survived" and r.get("waiver", "").strip())
    if waivers > 2:
        print(f"{waivers} waivers, at most 2 allowed")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
