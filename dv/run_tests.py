#!/usr/bin/env python3
"""Builds and runs the testbenches listed in dv/tests/tests.toml."""
import argparse
import concurrent.futures
import contextlib
import fcntl
import functools
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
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
# build. Dead store elimination and the alias walks of value numbering are switched off or
# capped, since on the core's top-level file they took about a seventh of GCC's time at -O1
# for no run time that could be measured.
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O2",
             "--timescale", "1ps/1ps", "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS",
             "OPT_GLOBAL=-O1", "--output-split-cfuncs", "2000", "--output-groups", "1",
             "-CFLAGS", "-fno-tree-dse -fno-dse --param=sccvn-max-alias-queries-per-access=100"]

# Every Verilator build of make test counts lines, branches and cover properties, and every run
# writes its data file, which make coverage merges and checks.
COVERAGE = ["--coverage-line", "--coverage-user"]
COVERAGE_DIR = BUILD / "coverage"

# a failing check in a run log, for --stop-at-failure
FAILING_CHECK = re.compile(r"^FAIL |^\s*\d+ passed, [1-9]\d* failed|assertion \S+ failed|"
                           r"watchdog expired|watchdog: \d+ cycles|: FAILED, ",
                           re.MULTILINE | re.IGNORECASE)

# A simulator run keeps a second thread busy beside its simulation thread. Left free to take a
# processor of its own, that thread cost a third more processor time than with the run held on
# one processor. Each simulator run is therefore held on one processor, a free one where a lock
# file shows one, since the mutants run several copies of this script at once.
PROCESSORS = sorted(os.sched_getaffinity(0))
HELD = {processor: 0 for processor in PROCESSORS}
HELD_LOCK = threading.Lock()
HELD_FILES = pathlib.Path(tempfile.gettempdir()) / f"sco_processors_{os.getuid()}"

TIMES = []
TIMES_LOCK = threading.Lock()
START = time.monotonic()
OPTIONS = argparse.Namespace(coverage=True, stop_at_failure=False, optimize=True)


def defines(build):
    channels, width = build.split(",")
    return [f"+define+SCO_NUM_CHANNELS={channels}", f"+define+SCO_CODE_WIDTH={width}"]


def tag(build):
    return build.replace(",", "_")


def flist(test):
    return [word for path in test["flists"] for word in ("-f", path)]


def run(command, log, env=None, timeout=1800, label=None, stop=None, level=""):
    log.parent.mkdir(parents=True, exist_ok=True)
    begin = time.monotonic()
    with open(log, "w") as out:
        out.write(" ".join(shlex.quote(c) for c in command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, env=env,
                                       start_new_session=True)
        except OSError as error:
            out.write(f"cannot start: {error}\n")
            with TIMES_LOCK:
                TIMES.append((begin - START, 0.0, 0.0, 0, 127, label or log.relative_to(BUILD), level))
            return 127
        finished = threading.Event()
        killed = []

        # The group is killed, since a build leaves its compilers running under make. Popen.kill
        # could reap the process before wait4, so the signal is sent directly.
        def kill(reason):
            if not finished.is_set() and not killed:
                killed.append(reason)
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

        timer = threading.Timer(timeout, kill, args=("wall-clock time-out",))
        timer.start()
        if stop is not None:
            threading.Thread(target=watch, args=(log, stop, finished, kill), daemon=True).start()
        # wait4 gives the processor time of the command and of what it waited for
        _, wait_status, usage = os.wait4(process.pid, 0)
        finished.set()
        timer.cancel()
        process.returncode = status = os.waitstatus_to_exitcode(wait_status)
        seconds = time.monotonic() - begin
        if killed:
            out.write(killed[0] + "\n")
            status = 124 if killed[0].startswith("wall-clock") else 1
    with TIMES_LOCK:
        TIMES.append((begin - START, seconds, usage.ru_utime + usage.ru_stime, usage.ru_maxrss,
                      status, label or log.relative_to(BUILD), level))
    return status


# kills the run once its log shows a failing check
def watch(log, pattern, finished, kill):
    tail = ""
    with open(log, errors="replace") as source:
        source.readline()
        while not finished.is_set():
            text = source.read()
            if not text:
                time.sleep(0.2)
                continue
            tail = (tail + text)[-8192:]
            if pattern.search(tail):
                kill("stopped at the first failing check")
                return


@contextlib.contextmanager
def one_processor():
    if len(PROCESSORS) < 2 or not shutil.which("taskset"):
        yield []
        return
    HELD_FILES.mkdir(exist_ok=True)
    chosen, handle = None, None
    with HELD_LOCK:
        for processor in sorted(PROCESSORS, key=lambda each: HELD[each]):
            handle = open(HELD_FILES / str(processor), "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                chosen = processor
                break
            except OSError:
                handle.close()
                handle = None
        if chosen is None:
            chosen = min(PROCESSORS, key=lambda each: HELD[each])
        HELD[chosen] += 1
    try:
        yield ["taskset", "-c", str(chosen)]
    finally:
        with HELD_LOCK:
            HELD[chosen] -= 1
            if handle is not None:
                handle.close()


def write_times():
    with open(BUILD / "times.tsv", "w") as out:
        out.write("start\tseconds\tprocessor\tmemory_mb\tstatus\tlog\tlevel\n")
        for begin, seconds, processor, memory, status, log, level in sorted(TIMES, key=lambda item: item[0]):
            out.write(f"{begin:.1f}\t{seconds:.1f}\t{processor:.1f}\t{memory // 1024}\t{status}\t{log}\t{level}\n")


def verilator_build(test, build, jobs, optimize=True):
    obj = BUILD / f"obj_{pathlib.Path(test['flists'][-1]).stem}_{tag(build)}"
    binary = obj / test["top"]
    # the run-time library stays at -O1, since ccache shares it between all builds
    level = "-O1" if optimize else "-O0"
    command = [word.replace("OPT_FAST=-O1", "OPT_FAST=" + level) for word in VERILATOR]
    command += (COVERAGE if OPTIONS.coverage else []) + [
        "-j", str(jobs), "--Mdir", str(obj), "--top-module", test["top"], "-o", test["top"]]
    command += defines(build) + flist(test)
    status = run(command, obj.with_suffix(".log"), level=level)
    if status != 0:
        return None, level

    # the generated C++ and objects take a few hundred MB a build, and ccache holds them anyway
    for path in obj.iterdir():
        if path != binary and path.is_file():
            path.unlink()
    return binary, level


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


# A test's window_log2 in tests.toml shortens every window its scenario sets to at most that
# length, in a copy of the scenario file. The expected values still come from the model.
WINDOW_SETTING = re.compile(r"\bwindow_log2(\s*=\s*)(\d+)")


def case_file(case, window=None):
    source = ROOT / "dv" / "tests" / "cases" / f"{case}.toml"
    if window is None:
        return source
    text = WINDOW_SETTING.sub(lambda m: f"window_log2{m.group(1)}{min(int(m.group(2)), window)}",
                              source.read_text())
    derived = BUILD / "cases" / f"{case}_w{window}.toml"
    derived.parent.mkdir(parents=True, exist_ok=True)
    if not derived.exists() or derived.read_text() != text:
        staging = derived.with_suffix(f".{os.getpid()}.{threading.get_ident()}")
        staging.write_text(text)
        staging.replace(derived)
    return derived


# the latency that the stream checkers expect is the model's own
@functools.cache
def model_latency():
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    from sco_model.build import LATENCY
    return LATENCY


def case_name(case, window=None):
    return case if window is None else f"{case}_w{window}"


def vector_key(case, build, at, window=None):
    digest = hashlib.sha256(f"{case_name(case, window)}\0{build}\0{at}\0".encode())
    digest.update(case_file(case, window).read_bytes())
    return pathlib.Path(model_digest()[:16]) / digest.hexdigest()[:24]


# vectors of a model that has not been used for a day are dropped
def prune_vector_cache():
    current = VECTOR_CACHE / model_digest()[:16]
    current.mkdir(parents=True, exist_ok=True)
    os.utime(current)
    for folder in VECTOR_CACHE.iterdir():
        if folder != current and time.time() - folder.stat().st_mtime > 86400:
            shutil.rmtree(folder, ignore_errors=True)


def vectors(case, build, at=None, window=None):
    name = case_name(case, window)
    out = BUILD / "vectors" / (f"{name}_{at}_{tag(build)}" if at else f"{name}_{tag(build)}")
    log = out.with_suffix(".log")
    cached = VECTOR_CACHE / vector_key(case, build, at, window)
    if not cached.is_dir():
        staging = cached.parent / f"tmp_{cached.name}_{os.getpid()}_{threading.get_ident()}"
        cached.parent.mkdir(parents=True, exist_ok=True)
        shutil.rmtree(staging, ignore_errors=True)
        env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
        command = [sys.executable, "-m", "sco_model.vectors", "--build", build, "--case",
                   str(case_file(case, window)), "--out", str(staging / "files")]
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
    # Hard links keep one copy of the files on disk. A run only adds its capture file.
    shutil.rmtree(out, ignore_errors=True)
    shutil.copytree(cached / "files", out, copy_function=link_or_copy)
    shutil.copyfile(cached / "generate.log", log)
    if cached.name.startswith("tmp_"):
        shutil.rmtree(cached, ignore_errors=True)
    return out


def link_or_copy(source, target):
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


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


def coverage_file(test, build, seed):
    return COVERAGE_DIR / f"{test['name']}_{tag(build)}_{seed}.dat"


def run_one(test, build, simulator, built, seed, folders):
    binary, level = built if simulator == "verilator" else (None, "")
    name = f"{test['name']}[{build}][{simulator}][seed {seed}]"
    plusargs = [f"+seed={seed}"] + list(test.get("plusargs", []))
    if "case" in test:
        folder = folders.get(vector_need(test, build))
        if folder is None:
            return name, False, "vector generation failed"
        plusargs += [f"+vectors={folder}", f"+latency={model_latency()}",
                     f"+capture={folder}/capture_{simulator}.txt"]
    log = BUILD / "logs" / f"{test['name']}_{tag(build)}_{simulator}_{seed}.log"
    if simulator == "verilator":
        if binary is None:
            return name, False, "build failed"
        command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + plusargs
        if OPTIONS.coverage:
            command.append(f"+verilator+coverage+file+{coverage_file(test, build, seed)}")
    else:
        template = os.environ.get("SCO_SIM_RUN")
        if not template:
            return name, False, "SCO_SIM_RUN not set, simulator unavailable"
        command = shlex.split(template.format(
            top=test["top"], seed=seed, dut=test["dut"], defines=" ".join(defines(build)),
            files=" ".join(flist(test)))) + plusargs
    # a testbench writes its log through a buffer, so the failing check would show only at the end
    if OPTIONS.stop_at_failure:
        command = ["stdbuf", "-oL", "-eL"] + command
    with one_processor() if simulator == "sim" else contextlib.nullcontext([]) as hold:
        status = run(hold + command, log, timeout=test.get("timeout", 1800),
                     stop=FAILING_CHECK if OPTIONS.stop_at_failure else None, level=level)
    ok, detail = judge(log)
    if status != 0:
        ok, detail = False, f"exit {status}, {detail}"
    if ok and test.get("measure"):
        ok, detail = measure(test, build,
                             folders[vector_need(test, build)] / f"capture_{simulator}.txt",
                             log.with_suffix(".spur.log"))
    return name, ok, detail


# spur target on the capture of a test with measure = true
def measure(test, build, capture, log):
    command = [sys.executable, str(ROOT / "dv" / "tests" / "measure.py"), "--build", build,
               "--case", str(case_file(test["case"], test.get("window_log2"))), "--capture", str(capture),
               "--settle", str(test.get("settle_records", 0))]
    # a testbench writes its log through a buffer, so the failing check would show only at the end
    if OPTIONS.stop_at_failure:
        command = ["stdbuf", "-oL", "-eL"] + command
    status = run(command, log, timeout=test.get("timeout", 1800),
                 stop=FAILING_CHECK if OPTIONS.stop_at_failure else None)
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


# the runs of the list, as (test, build, simulator, seed)
def job_list(spec, only=None, long=False, simulators=("verilator", "sim"), builds=None,
             one_seed=False, seed=1):
    tests = []
    for test in spec["test"]:
        tests.append(test)
        # a test with a shortened window also runs at its scenario's own window, as a long test
        if "window_log2" in test:
            full = {key: value for key, value in test.items() if key != "window_log2"}
            tests.append(dict(full, name=f"{test['name']}_full", long=True))
    tests = [t for t in tests if only is None or t["name"] in only]
    if only is None:
        tests = [t for t in tests if long == bool(t.get("long"))]
    jobs = []
    for test in tests:
        test_builds = BUILDS if test.get("builds") == "all" else test.get("builds", ["16,12"])
        if builds:
            test_builds = [b for b in test_builds if b in builds.split(";")] or test_builds[:1]
        seeds = test.get("seeds", [seed])
        if one_seed:
            seeds = seeds[:1]
        for build in test_builds:
            for simulator in test.get("simulators", ["verilator", "sim"]):
                for each in seeds:
                    if simulator in simulators:
                        jobs.append((test, build, simulator, each))
    return jobs


# Processor seconds of each task from the last run here, else from dv/ci/durations.tsv, else a
# guess from the test's time-out. A Verilator build and its runs are timed at the level its C++
# was compiled at (-O1 or -O0), so a task can have a time for each level.
@functools.cache
def durations(committed_only=False):
    seconds = {}
    paths = [ROOT / "dv" / "ci" / "durations.tsv"] + ([] if committed_only else [BUILD / "times.tsv"])
    for path in paths:
        if not path.exists():
            continue
        lines = [line.split("\t") for line in path.read_text().splitlines()
                 if line and not line.startswith("#")]
        if not lines:
            continue
        header = lines[0]
        for fields in lines[1:]:
            row = dict(zip(header, fields))
            if row.get("status", "0") == "0":
                seconds.setdefault(row["log"], {})[row.get("level", "")] = float(row["processor"])
    return seconds


def cost(label, guess, level=""):
    times = durations().get(label)
    if not times:
        return guess
    return times.get(level, next(iter(times.values())))


def run_label(test, build, simulator, seed):
    return f"logs/{test['name']}_{tag(build)}_{simulator}_{seed}.log"


def build_label(test, build):
    return f"obj_{pathlib.Path(test['flists'][-1]).stem}_{tag(build)}.log"


def vector_label(case, build, at, window=None):
    name = case_name(case, window)
    return f"vectors/{name}_{at}_{tag(build)}.log" if at else f"vectors/{name}_{tag(build)}.log"


def vector_need(test, build):
    return (test["case"], build, test.get("at"), test.get("window_log2"))


# A build compiles its C++ at -O0 where that saves more build time than its Verilator runs in
# make test lose by it, by the committed times of dv/ci/durations.tsv. The choice follows the
# whole list and the committed times, so that a subset of the list or a later run builds the
# same way. A build or a run without a committed time at either level keeps -O1.
O0_RUN_FACTOR = 5.0
O0_BUILD_FACTOR = 2 / 3


def level_time(times, level, factor):
    if level in times:
        return times[level]
    other = "-O1" if level == "-O0" else "-O0"
    return times[other] * factor if other in times else None


def quick_builds(spec):
    measured = durations(committed_only=True)
    builds = {}
    for test, build, simulator, seed in job_list(spec, simulators=("verilator",)):
        key = ("build", test["top"], tuple(test["flists"]), build)
        label = build_label(test, build)
        known, fast_runs, _ = builds.get(key, (label in measured, 0.0, label))
        times = measured.get(run_label(test, build, simulator, seed))
        seconds = level_time(times, "-O1", 1 / O0_RUN_FACTOR) if times else None
        builds[key] = (known and seconds is not None, fast_runs + (seconds or 0.0), label)
    quick = set()
    for key, (known, fast_runs, label) in builds.items():
        if not known:
            continue
        fast_build = level_time(measured[label], "-O1", 1 / O0_BUILD_FACTOR)
        slow_build = level_time(measured[label], "-O0", O0_BUILD_FACTOR)
        if fast_build is None or slow_build is None:
            continue
        if slow_build + fast_runs * O0_RUN_FACTOR < fast_build + fast_runs:
            quick.add(key)
    return quick


# Each worker may need a few GB (a top-level build or a long run), so the job count also
# follows the memory that is free.
def memory_jobs(jobs):
    per_job = int(os.environ.get("SCO_JOB_MEMORY_MB", "2500"))
    try:
        for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return max(1, min(jobs, int(line.split()[1]) // 1024 // per_job))
    except OSError:
        pass
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=None, help="test names")
    parser.add_argument("--simulators", default="verilator,sim")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--builds", default=None, help="comma pairs, e.g. 16,12 (overrides the list)")
    parser.add_argument("--one-seed", action="store_true", help="first seed of each test only")
    parser.add_argument("--long", action="store_true", help="also the tests marked long")
    parser.add_argument("--no-coverage", dest="coverage", action="store_false",
                        help="plain Verilator builds, without coverage data")
    parser.add_argument("--stop-at-failure", action="store_true",
                        help="end each run at its first failing check")
    parser.add_argument("--no-optimize", dest="optimize", action="store_false",
                        help="compile the C++ at -O0, for builds whose runs are short")
    args = parser.parse_args()
    OPTIONS.optimize = args.optimize
    OPTIONS.coverage = args.coverage
    OPTIONS.stop_at_failure = args.stop_at_failure

    spec = tomllib.loads((ROOT / "dv" / "tests" / "tests.toml").read_text())
    jobs = job_list(spec, args.only, args.long, args.simulators.split(","), args.builds,
                    args.one_seed, args.seed)
    known = {t["name"]: t["known_issue"] for t, _, _, _ in jobs if "known_issue" in t}
    workers = memory_jobs(args.jobs)
    if workers < args.jobs:
        print(f"{workers} jobs instead of {args.jobs}, for the memory that is free", flush=True)

    # Tasks are ranked by the longest chain that starts with them: a build or a vector folder
    # counts its own time and that of its longest run.
    build_jobs = min(2, workers)
    scheduler = Scheduler(workers)
    quick = quick_builds(spec) if OPTIONS.optimize else None
    tail = {}
    run_keys = []
    for index, (test, build, simulator, seed) in enumerate(jobs):
        needs = []
        level = ""
        if simulator == "verilator":
            needs.append(("build", test["top"], tuple(test["flists"]), build))
            level = "-O1" if quick is not None and needs[0] not in quick else "-O0"
        case_key = vector_need(test, build) if "case" in test else None
        if case_key:
            needs.append(("vectors",) + case_key)
        length = cost(run_label(test, build, simulator, seed), test.get("timeout", 1800) / 6, level)
        for need in needs:
            tail[need] = max(tail.get(need, 0.0), length)

        def task(*inputs, test=test, build=build, simulator=simulator, seed=seed,
                 case_key=case_key):
            built = inputs[0] if simulator == "verilator" else None
            folders = {case_key: inputs[-1]} if case_key else {}
            return run_one(test, build, simulator, built, seed, folders)

        run_keys.append((("run", index), (-length, index), needs, task))
    builds = {(t["top"], tuple(t["flists"]), b): t for t, b, s, _ in jobs if s == "verilator"}
    for key, test in builds.items():
        key = ("build",) + key
        optimize = quick is not None and key not in quick
        length = cost(build_label(test, key[3]), 300.0 if "core" in test["top"] else 120.0,
                      "-O1" if optimize else "-O0")
        scheduler.add(key, (-(length + tail[key]), 0), [],
                      lambda test=test, build=key[3], optimize=optimize:
                      verilator_build(test, build, build_jobs, optimize))
    for key in [k for k in tail if k[0] == "vectors"]:
        length = cost(vector_label(*key[1:]), 20.0)
        scheduler.add(key, (-(length + tail[key]), 1), [], lambda key=key: vectors(*key[1:]))
    for key, rank, needs, task in run_keys:
        scheduler.add(key, rank, needs, task)
    if any("case" in test for test, _, _, _ in jobs):
        prune_vector_cache()
    # a data file left by an earlier run must not stand in for a run that fails to start
    if OPTIONS.coverage:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        for test, build, simulator, seed in jobs:
            if simulator == "verilator":
                coverage_file(test, build, seed).unlink(missing_ok=True)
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
