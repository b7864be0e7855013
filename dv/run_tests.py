#!/usr/bin/env python3
"""Builds and runs the testbenches listed in dv/tests/tests.toml."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import tomllib

ROOT = pathlib.Path.cwd()
BUILD = pathlib.Path(os.environ.get("SCO_BUILD_DIR", ROOT / "build" / "test")).resolve()
SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
BUILDS = ["16,12", "8,12", "4,12", "16,10", "16,14", "4,10"]


def defines(build):
    channels, width = build.split(",")
    return [f"+define+SCO_NUM_CHANNELS={channels}", f"+define+SCO_CODE_WIDTH={width}"]


def tag(build):
    return build.replace(",", "_")


def flist(test):
    return [word for path in test["flists"] for word in ("-f", path)]


def run(command, log, env=None, timeout=1800):
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        out.write(" ".join(shlex.quote(c) for c in command) + "\n")
        out.flush()
        try:
            result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, env=env,
                                    timeout=timeout)
            return result.returncode
        except subprocess.TimeoutExpired:
            out.write("wall-clock time-out\n")
            return 124


def verilator_build(test, build, jobs):
    obj = BUILD / f"obj_{pathlib.Path(test['flists'][-1]).stem}_{tag(build)}"
    binary = obj / test["top"]
    # A build takes minutes and a run seconds, so the C++ is compiled at -O1. One output group
    # keeps the generated files the same for any job count, so ccache can reuse a build.
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O2",
               "--timescale", "1ps/1ps", "-CFLAGS", "-O1", "--output-groups", "1",
               "-j", str(jobs), "--Mdir", str(obj), "--top-module", test["top"], "-o",
               test["top"]] + defines(build) + flist(test)
    status = run(command, obj.with_suffix(".log"))
    return binary if status == 0 else None


def vectors(case, build, at=None):
    out = BUILD / "vectors" / (f"{case}_{at}_{tag(build)}" if at else f"{case}_{tag(build)}")
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    command = [sys.executable, "-m", "sco_model.vectors", "--build", build, "--case",
               f"dv/tests/cases/{case}.toml", "--out", str(out)]
    if at:
        command += ["--at", at]
    status = run(command, out.with_suffix(".log"), env=env)
    return out if status == 0 else None


def judge(log):
    text = log.read_text(errors="replace") if log.exists() else ""
    counts = [SUMMARY.match(line) for line in text.splitlines()]
    counts = [match for match in counts if match]
    if not counts:
        return False, "no summary line"
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if failed or not passed:
        return False, f"{passed} passed, {failed} failed"
    return True, f"{passed} passed"


def run_one(test, build, simulator, binary, seed, folders):
    name = f"{test['name']}[{build}][{simulator}][seed {seed}]"
    plusargs = [f"+seed={seed}"] + list(test.get("plusargs", []))
    if "case" in test:
        folder = folders.get((test["case"], build, test.get("at")))
        if folder is None:
            return name, False, "vector generation failed"
        plusargs += [f"+vectors={folder}",
                     f"+capture={folder}/capture_{simulator}.txt"]
    log = BUILD / "logs" / f"{test['name']}_{tag(build)}_{simulator}_{seed}.log"
    if simulator == "verilator":
        if binary is None:
            return name, False, "build failed"
        command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + plusargs
    else:
        template = os.environ.get("SCO_SIM_RUN")
        if not template:
            return name, False, "SCO_SIM_RUN not set, simulator unavailable"
        command = shlex.split(template.format(
            top=test["top"], seed=seed, dut=test["dut"], defines=" ".join(defines(build)),
            files=" ".join(flist(test)))) + plusargs
    status = run(command, log, timeout=test.get("timeout", 1800))
    ok, detail = judge(log)
    if status != 0:
        ok, detail = False, f"exit {status}, {detail}"
    if ok and test.get("measure"):
        ok, detail = measure(test, build,
                             folders[(test["case"], build, test.get("at"))] / f"capture_{simulator}.txt",
                             log.with_suffix(".spur.log"))
    return name, ok, detail


# spur target on the capture of a test with measure = true
def measure(test, build, capture, log):
    command = [sys.executable, str(ROOT / "dv" / "tests" / "measure.py"), "--build", build,
               "--case", f"dv/tests/cases/{test['case']}.toml", "--capture", str(capture),
               "--settle", str(test.get("settle_records", 0))]
    status = run(command, log, timeout=test.get("timeout", 1800))
    ok, detail = judge(log)
    if status != 0:
        ok = False
    return ok, f"spurs: {detail}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=None, help="test names")
    parser.add_argument("--simulators", default="verilator,sim")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--builds", default=None, help="comma pairs, e.g. 16,12 (overrides the list)")
    parser.add_argument("--one-seed", action="store_true", help="first seed of each test only")
    parser.add_argument("--long", action="store_true", help="also the tests marked long")
    args = parser.parse_args()

    spec = tomllib.loads((ROOT / "dv" / "tests" / "tests.toml").read_text())
    tests = [t for t in spec["test"] if args.only is None or t["name"] in args.only]
    if args.only is None:
        tests = [t for t in tests if args.long == bool(t.get("long"))]
    simulators = args.simulators.split(",")
    known = {t["name"]: t["known_issue"] for t in tests if "known_issue" in t}

    jobs = []
    for test in tests:
        builds = BUILDS if test.get("builds") == "all" else test.get("builds", ["16,12"])
        if args.builds:
            builds = [b for b in builds if b in args.builds.split(";")] or builds[:1]
        seeds = test.get("seeds", [args.seed])
        if args.one_seed:
            seeds = seeds[:1]
        for build in builds:
            for simulator in test.get("simulators", ["verilator", "sim"]):
                for seed in seeds:
                    if simulator in simulators:
                        jobs.append((test, build, simulator, seed))

    binaries = {}
    needed = {(t["top"], tuple(t["flists"]), b) for t, b, s, _ in jobs if s == "verilator"}
    build_jobs = max(1, args.jobs // max(1, len(needed)))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for test, build, simulator, _ in jobs:
            key = (test["top"], tuple(test["flists"]), build)
            if simulator == "verilator" and key not in futures:
                futures[key] = pool.submit(verilator_build, test, build, build_jobs)
        cases = {(t["case"], b, t.get("at")) for t, b, _, _ in jobs if "case" in t}
        generated = {key: pool.submit(vectors, *key) for key in cases}
        binaries = {key: future.result() for key, future in futures.items()}
        folders = {key: future.result() for key, future in generated.items()}

        results = list(pool.map(
            lambda job: run_one(job[0], job[1], job[2],
                                binaries.get((job[0]["top"], tuple(job[0]["flists"]), job[1])),
                                job[3], folders), jobs))

    passed = failed = expected = 0
    for name, ok, detail in results:
        base = name.split("[")[0]
        if ok:
            passed += 1
            print(f"PASS {name}: {detail}")
        elif base in known:
            expected += 1
            print(f"KNOWN {name}: {detail} (known issue: {known[base]})")
        else:
            failed += 1
            print(f"FAIL {name}: {detail}")
    if expected:
        print(f"{expected} failing as listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
