#!/usr/bin/env python3
"""Builds and runs the testbenches listed in dv/tests/tests.toml."""
import argparse
import concurrent.futures
import functools
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
import tomllib

ROOT = pathlib.Path.cwd()
BUILD = pathlib.Path(os.environ.get("SCO_BUILD_DIR", ROOT / "build" / "test")).resolve()
VECTOR_CACHE = pathlib.Path(os.environ.get("SCO_VECTOR_CACHE", ROOT / "build" / "vector_cache")).resolve()
SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
BUILDS = ["16,12", "8,12", "4,12", "16,10", "16,14", "4,10"]

# A build takes minutes and a run seconds, so the C++ is compiled at -O1 and the code that runs
# once at start-up at -O0. GCC's time grows faster than the length of a function, so the
# generated functions are split at 2,000 statements, which takes a third off a top-level build.
# One output group keeps the generated files the same for any job count, so ccache can reuse a
# build.
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O2",
             "--timescale", "1ps/1ps", "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS",
             "OPT_GLOBAL=-O1", "--output-split-cfuncs", "2000", "--output-groups", "1"]

TIMES = []
TIMES_LOCK = threading.Lock()
START = time.monotonic()


def defines(build):
    channels, width = build.split(",")
    return [f"+define+SCO_NUM_CHANNELS={channels}", f"+define+SCO_CODE_WIDTH={width}"]


def tag(build):
    return build.replace(",", "_")


def flist(test):
    return [word for path in test["flists"] for word in ("-f", path)]


def run(command, log, env=None, timeout=1800, label=None):
    log.parent.mkdir(parents=True, exist_ok=True)
    begin = time.monotonic()
    with open(log, "w") as out:
        out.write(" ".join(shlex.quote(c) for c in command) + "\n")
        out.flush()
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, env=env)
        timer = threading.Timer(timeout, process.kill)
        timer.start()
        # wait4 gives the processor time of the command and of what it waited for
        _, wait_status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = status = os.waitstatus_to_exitcode(wait_status)
        seconds = time.monotonic() - begin
        if status == -9 and seconds >= timeout:
            out.write("wall-clock time-out\n")
            status = 124
    with TIMES_LOCK:
        TIMES.append((begin - START, seconds, usage.ru_utime + usage.ru_stime, status,
                      label or log.relative_to(BUILD)))
    return status


def write_times():
    with open(BUILD / "times.tsv", "w") as out:
        out.write("start\tseconds\tprocessor\tstatus\tlog\n")
        for begin, seconds, processor, status, log in sorted(TIMES, key=lambda item: item[0]):
            out.write(f"{begin:.1f}\t{seconds:.1f}\t{processor:.1f}\t{status}\t{log}\n")


def verilator_build(test, build, jobs):
    obj = BUILD / f"obj_{pathlib.Path(test['flists'][-1]).stem}_{tag(build)}"
    binary = obj / test["top"]
    command = VERILATOR + ["-j", str(jobs), "--Mdir", str(obj), "--top-module", test["top"],
                           "-o", test["top"]] + defines(build) + flist(test)
    status = run(command, obj.with_suffix(".log"))
    return binary if status == 0 else None


# the model's sources, the scenario and the generator's arguments decide the vector files
@functools.cache
def model_digest():
    import numpy
    digest = hashlib.sha256(f"{sys.version}\0{numpy.__version__}\0".encode())
    model = ROOT / "dv" / "model"
    for path in sorted(model.rglob("*.py")):
        if "tests" not in path.relative_to(model).parts:
            digest.update(str(path.relative_to(model)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def vector_key(case, build, at):
    case_file = ROOT / "dv" / "tests" / "cases" / f"{case}.toml"
    digest = hashlib.sha256(f"{case}\0{build}\0{at}\0".encode())
    digest.update(case_file.read_bytes())
    return pathlib.Path(model_digest()[:16]) / digest.hexdigest()[:24]


# vectors of a model that has not been used for a day are dropped
def prune_vector_cache():
    current = VECTOR_CACHE / model_digest()[:16]
    current.mkdir(parents=True, exist_ok=True)
    os.utime(current)
    for folder in VECTOR_CACHE.iterdir():
        if folder != current and time.time() - folder.stat().st_mtime > 86400:
            shutil.rmtree(folder, ignore_errors=True)


def vectors(case, build, at=None):
    out = BUILD / "vectors" / (f"{case}_{at}_{tag(build)}" if at else f"{case}_{tag(build)}")
    log = out.with_suffix(".log")
    cached = VECTOR_CACHE / vector_key(case, build, at)
    if not cached.is_dir():
        staging = cached.parent / f"tmp_{cached.name}_{os.getpid()}_{threading.get_ident()}"
        cached.parent.mkdir(parents=True, exist_ok=True)
        shutil.rmtree(staging, ignore_errors=True)
        env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
        command = [sys.executable, "-m", "sco_model.vectors", "--build", build, "--case",
                   f"dv/tests/cases/{case}.toml", "--out", str(staging / "files")]
        if at:
            command += ["--at", at]
        status = run(command, staging / "generate.log", env=env, label=log.relative_to(BUILD))
        if status != 0:
            shutil.rmtree(out, ignore_errors=True)
            out.parent.mkdir(parents=True, exist_ok=True)
            shutil.move(staging / "generate.log", log)
            shutil.rmtree(staging, ignore_errors=True)
            return None
        (staging / "files").mkdir(exist_ok=True)
        # Files from a model edited during the run are used once and not kept. Another
        # process may have stored the same files meanwhile.
        if model_digest.__wrapped__() != model_digest():
            cached = staging
        else:
            try:
                staging.rename(cached)
            except OSError:
                shutil.rmtree(staging, ignore_errors=True)
    shutil.rmtree(out, ignore_errors=True)
    shutil.copytree(cached / "files", out)
    shutil.copyfile(cached / "generate.log", log)
    if cached.name.startswith("tmp_"):
        shutil.rmtree(cached, ignore_errors=True)
    return out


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


class Scheduler:
    """Runs tasks on a fixed number of workers as soon as the tasks they need are done."""

    def __init__(self, workers):
        self.pool = concurrent.futures.ThreadPoolExecutor(workers)
        self.workers = workers
        self.tasks = {}
        self.results = {}

    def add(self, key, rank, needs, function):
        self.tasks[key] = (rank, needs, function)

    def run(self):
        waiting = dict(self.tasks)
        running = {}
        while waiting or running:
            ready = [key for key, (_, needs, _) in waiting.items()
                     if all(need in self.results for need in needs)]
            ready.sort(key=lambda key: waiting[key][0])
            for key in ready[:self.workers - len(running)]:
                _, needs, function = waiting.pop(key)
                inputs = [self.results[need] for need in needs]
                running[self.pool.submit(function, *inputs)] = key
            if not running:
                raise RuntimeError(f"tasks wait on missing tasks: {sorted(map(str, waiting))[:3]}")
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                self.results[running.pop(future)] = future.result()
        self.pool.shutdown()
        return self.results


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

    # The time-outs of the tests stand in for their lengths. Whatever a long test waits on starts
    # first, then vectors before builds before runs, and builds with the most runs waiting first.
    builds = {(t["top"], tuple(t["flists"]), b): t for t, b, s, _ in jobs if s == "verilator"}
    # two jobs compile the start-up code beside the rest, which shortens the longest chains
    build_jobs = min(2, args.jobs)
    longest = {}
    waiting = {}
    for test, build, simulator, _ in jobs:
        keys = [("vectors", test["case"], build, test.get("at"))] if "case" in test else []
        if simulator == "verilator":
            keys.append(("build", test["top"], tuple(test["flists"]), build))
            waiting[keys[-1]] = waiting.get(keys[-1], 0) + 1
        for key in keys:
            longest[key] = max(longest.get(key, 0), test.get("timeout", 1800))
    scheduler = Scheduler(args.jobs)
    for key, test in builds.items():
        key = ("build",) + key
        scheduler.add(key, (-longest[key], 1, -waiting[key]), [],
                      lambda test=test, build=key[3]: verilator_build(test, build, build_jobs))
    for key in [k for k in longest if k[0] == "vectors"]:
        scheduler.add(key, (-longest[key], 0), [], lambda key=key: vectors(*key[1:]))
    for index, (test, build, simulator, seed) in enumerate(jobs):
        needs = []
        if simulator == "verilator":
            needs.append(("build", test["top"], tuple(test["flists"]), build))
        case_key = (test["case"], build, test.get("at")) if "case" in test else None
        if case_key:
            needs.append(("vectors",) + case_key)

        def task(*inputs, test=test, build=build, simulator=simulator, seed=seed,
                 case_key=case_key):
            binary = inputs[0] if simulator == "verilator" else None
            folders = {case_key: inputs[-1]} if case_key else {}
            return run_one(test, build, simulator, binary, seed, folders)

        scheduler.add(("run", index), (-test.get("timeout", 1800), 2, simulator == "verilator", index),
                      needs, task)
    if any("case" in test for test, _, _, _ in jobs):
        prune_vector_cache()
    done = scheduler.run()
    results = [done[("run", index)] for index in range(len(jobs))]
    BUILD.mkdir(parents=True, exist_ok=True)
    write_times()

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
