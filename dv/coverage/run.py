#!/usr/bin/env python3
"""Merges the coverage files that make test leaves and checks lines, branches and cover points."""
import argparse
import fnmatch
import functools
import os
import pathlib
import re
import sys
import tomllib

ROOT = pathlib.Path.cwd()
HERE = pathlib.Path(__file__).resolve().parent
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BUILD = run_tests.BUILD / "coverage_report"


# the Verilator runs of make test, each of which leaves one data file
def expected_files(only=None):
    spec = tomllib.loads((ROOT / "dv" / "tests" / "tests.toml").read_text())
    jobs = run_tests.job_list(spec, only, simulators=("verilator",))
    return [(f"{test['name']}[{build}][verilator][seed {seed}]", test,
             run_tests.coverage_file(test, build, seed)) for test, build, _, seed in jobs]


# coverage data

RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path):
    points = []
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C "):
            continue
        match = RECORD.match(text)
        if not match:
            raise ValueError(f"unparsed record in {path}: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        raise ValueError(f"no coverage records in {path}")
    return points


def source_path(name):
    path = pathlib.Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return os.path.relpath(os.path.normpath(path), ROOT)
    except ValueError:
        return name


# code that synthesis never sees
def synthesis_off_lines(path):
    lines = set()
    stack = []
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        word = text.strip().split()
        directive = word[0] if word else ""
        if directive in ("`ifdef", "`ifndef"):
            macro = word[1] if len(word) > 1 else ""
            off = macro == "SYNTHESIS" and directive == "`ifndef"
            on = macro == "SYNTHESIS" and directive == "`ifdef"
            stack.append([off, on])
        elif directive == "`else" and stack:
            off, on = stack[-1]
            stack[-1] = [on, off]
        elif directive == "`endif" and stack:
            stack.pop()
        if any(off for off, _ in stack):
            lines.add(number)
    return lines


def merge_points(records):
    # one point per source location, hit when any instance in any build hit it
    merged = {}
    for fields in records:
        kind = fields.get("t")
        if kind not in ("line", "branch", "user"):
            continue
        path = source_path(fields.get("f", ""))
        # a parameterized copy of a module is named module__<suffix>
        module = fields.get("page", "/").split("/", 1)[-1].split("__")[0]
        if kind == "user":
            key = (path, "cover", f"{module}.{fields.get('o', '')}")
            line = int(fields.get("l", 0))
        else:
            line = int(fields.get("l", 0))
            key = (path, kind, line, int(fields.get("n", 0)), fields.get("o", ""))
        point = merged.setdefault(key, {"file": path, "kind": "cover" if kind == "user" else kind,
                                        "line": line, "label": fields.get("o", ""),
                                        "module": module, "count": 0})
        point["count"] += fields["count"]
    return list(merged.values())


# exclusions

def load_exclusions():
    spec = tomllib.loads((HERE / "exclusions.toml").read_text())
    entries = spec.get("exclude", [])
    problems = []
    for number, entry in enumerate(entries, start=1):
        entry["id"] = number
        if not entry.get("reason", "").strip():
            problems.append(f"exclusion {number} has no reason")
        needed = {"file": [], "region": [], "pattern": ["points", "regex"], "line": ["line", "text"],
                  "branch": ["line", "text"], "cover": ["cover"]}.get(entry.get("kind"))
        if needed is None:
            problems.append(f"exclusion {number} has an unknown kind {entry.get('kind')!r}")
        elif "file" not in entry or any(key not in entry for key in needed):
            problems.append(f"exclusion {number} lacks one of file, {', '.join(needed)}")
    entries = [entry for entry in entries if entry["id"] not in
               {int(text.split()[1]) for text in problems}]
    return entries, problems


def matches(entry, point, off_lines):
    kind = entry["kind"]
    if not fnmatch.fnmatch(point["file"], entry["file"]):
        return False
    if kind == "file":
        return True
    if kind == "region":
        return point["kind"] != "cover" and point["line"] in off_lines(point["file"])
    if kind == "cover":
        return point["kind"] == "cover" and f"{point['module']}.{point['label']}" == entry["cover"]
    if kind == "pattern":
        return (point["kind"] == entry["points"] and point["label"] == entry.get("label", point["label"])
                and re.search(entry["regex"], source_line(point["file"], point["line"])) is not None)
    if point["kind"] != kind or point["line"] != entry["line"]:
        return False
    if "branch" in entry and entry["branch"] != point["label"]:
        return False

    # the text pins the exclusion to its statement, so an edit that moves the line makes it stale
    return entry.get("text", "") in source_line(point["file"], point["line"])


def apply_exclusions(points, entries):
    cache = {}

    def off_lines(path):
        if path not in cache:
            cache[path] = synthesis_off_lines(path) if (ROOT / path).exists() else set()
        return cache[path]

    used = {entry["id"]: 0 for entry in entries}
    kept = []
    excluded = []
    for point in points:
        hit = [entry for entry in entries if matches(entry, point, off_lines)]
        for entry in hit:
            used[entry["id"]] += 1
        (excluded if hit else kept).append((point, hit))
    return [p for p, _ in kept], excluded, used


# report

def unit_of(path):
    stem = pathlib.Path(path).stem
    parts = stem.split("_")
    return parts[1] if len(parts) > 1 and parts[0] == "sco" else stem


@functools.cache
def source_lines(path):
    try:
        return (ROOT / path).read_text(errors="replace").splitlines()
    except OSError:
        return []


def source_line(path, line):
    lines = source_lines(path)
    return lines[line - 1] if 0 < line <= len(lines) else ""


def source_text(path, line):
    return " ".join(source_line(path, line).split())[:72]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(points):
    table = {}
    for point in points:
        if point["kind"] == "cover":
            continue
        row = table.setdefault(point["file"], {"line": [0, 0], "branch": [0, 0]})
        row[point["kind"]][1] += 1
        row[point["kind"]][0] += point["count"] > 0
    return table


def print_table(title, rows):
    print(title)
    print(f"  {'':34} {'lines':>17} {'branches':>17}")
    for name, row in rows:
        line_hit, line_total = row["line"]
        branch_hit, branch_total = row["branch"]
        print(f"  {name:34} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")


def report(points, entries, used, plan, outcome):
    table = tally(points)
    units = {}
    for path, row in table.items():
        unit = units.setdefault(unit_of(path), {"line": [0, 0], "branch": [0, 0]})
        for kind in ("line", "branch"):
            unit[kind][0] += row[kind][0]
            unit[kind][1] += row[kind][1]
    total = {kind: [sum(r[kind][0] for r in table.values()), sum(r[kind][1] for r in table.values())]
             for kind in ("line", "branch")}

    print_table("per file", sorted(table.items()))
    print_table("per unit", sorted(units.items()))
    print_table("total", [("rtl", total)])

    for kind, goal in (("line", LINE_GOAL), ("branch", BRANCH_GOAL)):
        value = percent(*total[kind])
        outcome(value >= goal, f"{kind} coverage {value:.1f}% of {total[kind][1]} points, "
                               f"goal {goal:.0f}%")

    # uncovered code, with the tests that are expected to reach it
    expected = plan.get("units", {})
    gaps = sorted((p for p in points if p["kind"] != "cover" and p["count"] == 0),
                  key=lambda p: (p["file"], p["line"]))
    if gaps:
        print("gaps (not hit, not excluded)")
    for point in gaps:
        tests = ", ".join(expected.get(unit_of(point["file"]), ["no test named"]))
        print(f"  {point['file']}:{point['line']} {point['kind']} {point['label']} "
              f"(expected from {tests}): {source_text(point['file'], point['line'])}")

    # cover properties in the RTL
    covers = {f"{p['module']}.{p['label']}": p for p in points if p["kind"] == "cover"}
    for name, point in sorted(covers.items()):
        tests = ", ".join(expected.get(unit_of(point["file"]), ["no test named"]))
        if point["count"]:
            outcome(True, f"cover {name} hit {point['count']} times")
        else:
            outcome(False, f"cover {name} ({point['file']}:{point['line']}) not hit "
                           f"(expected from {tests})")

    # cover points of the verification plan
    for item in plan.get("cover", []):
        names = item.get("properties", [])
        missing = [n for n in names if n not in covers and n not in excluded_covers(entries)]
        if not names:
            outcome(False, f"plan cover point '{item['point']}' has no property "
                           f"(expected from {', '.join(item.get('tests', []))})")
        elif missing:
            outcome(False, f"plan cover point '{item['point']}': no such property "
                           f"{', '.join(missing)}")
        else:
            unhit = [n for n in names if n in covers and not covers[n]["count"]]
            outcome(not unhit, f"plan cover point '{item['point']}'"
                               + (f" not hit: {', '.join(unhit)}" if unhit else " hit"))

    for entry in entries:
        what = entry.get("cover") or f"{entry['file']}:{entry.get('line', entry.get('regex', '*'))}"
        outcome(used[entry["id"]] > 0,
                f"exclusion {entry['id']} ({entry['kind']} {what}) matches {used[entry['id']]} points")


def excluded_covers(entries):
    return {entry["cover"] for entry in entries if entry["kind"] == "cover"}


def merge(data_files):
    BUILD.mkdir(parents=True, exist_ok=True)
    merged = BUILD / "merged.dat"
    merged.unlink(missing_ok=True)
    listing = BUILD / "data_files.txt"
    listing.write_text("".join(f"{path}\n" for path in data_files))
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files],
        ["verilator_coverage", "--write-info", str(BUILD / "merged.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(BUILD / "annotated"), "--annotate-all",
         str(merged)],
    ]
    for index, command in enumerate(commands):
        status = run_tests.run(command, BUILD / f"merge_{index}.log")
        if status != 0:
            return None, f"{command[1]} exit {status}"
    return merged, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*", default=None, help="test names")
    args = parser.parse_args()

    counts = {"passed": 0, "failed": 0}

    def outcome(ok, text):
        counts["passed" if ok else "failed"] += 1
        print(f"{'PASS' if ok else 'FAIL'} {text}", flush=True)

    expected = expected_files(args.only)
    if not expected:
        outcome(False, "no Verilator runs in the test list")

    entries, problems = load_exclusions()
    for problem in problems:
        outcome(False, problem)
    plan = tomllib.loads((HERE / "plan.toml").read_text())

    # make test removes each data file before the run that writes it, so a file that is
    # missing here belongs to a run that did not start or did not finish
    data_files = []
    missing = []
    for name, test, data in expected:
        if not data.exists():
            if "known_issue" in test:
                # a listed known issue fails in make test already, and its data stays out
                print(f"NOTE {name}: no coverage file, listed known issue", flush=True)
            else:
                missing.append(name)
            continue
        try:
            read_points(data)
        except (OSError, ValueError) as error:
            outcome(False, f"{name}: {error}")
            continue
        data_files.append(data)
    for name in missing:
        outcome(False, f"{name}: no coverage file from make test")
    print(f"{len(data_files)} of {len(expected)} coverage files read from "
          f"{os.path.relpath(run_tests.COVERAGE_DIR, ROOT)}", flush=True)

    if data_files:
        merged, problem = merge(data_files)
        if merged is None:
            outcome(False, f"merge: {problem}")
        else:
            try:
                records = read_points(merged)
            except (OSError, ValueError) as error:
                outcome(False, f"merged data: {error}")
                records = []
            # lines and branches of the RTL, cover properties of the RTL and of the testbenches
            points = [p for p in merge_points(records)
                      if p["file"].startswith("rtl/") or (p["kind"] == "cover" and p["file"].startswith("dv/"))]
            kept, excluded, used = apply_exclusions(points, entries)
            print(f"{len(points)} points, {len(excluded)} excluded")
            report(kept, entries, used, plan, outcome)
            for point, hit in excluded:
                if point["count"] and point["kind"] != "cover" and hit[0]["kind"] in ("line", "branch"):
                    print(f"NOTE {point['file']}:{point['line']} is excluded "
                          f"(exclusion {hit[0]['id']}) but was hit {point['count']} times")
    else:
        outcome(False, "no coverage data to merge")

    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] or not counts["passed"] else 0


if __name__ == "__main__":
    sys.exit(main())
