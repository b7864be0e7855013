#!/usr/bin/env python3
"""Applies each mutant of the enabled units to a copy of rtl/ and runs its test."""
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path.cwd()
TABLE = ROOT / "dv/mutants/mutants.tsv"
ENABLED = ROOT / "dv/mutants/enabled.txt"
WORK = ROOT / "build/mutants"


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


def run(row):
    folder, problem = apply(row)
    if folder is None:
        return row, "error", problem
    result = subprocess.run(
        [sys.executable, "dv/run_tests.py", "--only", row["test"], "--simulators", "verilator",
         "--builds", "16,12", "--one-seed", "--jobs", "2"], cwd=folder, capture_output=True, text=True, env=os.environ)
    out = result.stdout
    if "build failed" in out:
        return row, "error", "does not build"
    if "exit 124" in out:
        return row, "error", "wall-clock time-out"
    if result.returncode != 0:
        return row, "killed", ""
    return row, "survived", ""


def main():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]
    enabled = {u.strip() for u in ENABLED.read_text().split() if u.strip()}
    rows = [r for r in rows if r["unit"] in enabled]
    if not rows:
        print("no mutants enabled")
        print("0 passed, 1 failed")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max(1, (os.cpu_count() or 2) // 2)) as pool:
        results = list(pool.map(run, rows))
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
