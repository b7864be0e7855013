#!/usr/bin/env python3
"""Proves each unit of a hierarchical netlist against its RTL, each kept instance of a module with
parameters against the RTL of that module with the instance's parameters, and each level above them
with its units as black boxes; exits 1 unless every proof ends with exit 0."""
import argparse
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

TOOLS = pathlib.Path(__file__).resolve().parent
CUT = TOOLS.parent / "syn" / "pnr" / "cut_netlist.py"
MODULE = re.compile(r"module\s+\\?([A-Za-z_][\w$]*)\s*[(;]")


def run(command, log, cwd=None):
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd).returncode


def link_tree(source, target):
    """Hard links, because the checker refuses a path through a symbolic link."""
    for path in source.rglob("*"):
        destination = target / path.relative_to(source)
        if path.is_dir():
            destination.mkdir(parents=True, exist_ok=True)
        else:
            destination.parent.mkdir(parents=True, exist_ok=True)
            try:
                os.link(path, destination)
            except OSError:
                shutil.copy2(path, destination)


def reference(module, boxes, args, folder, parameters=()):
    folder.mkdir(parents=True, exist_ok=True)
    command = ["gatesyn", "ref", "--top", module, "--findings", str(folder / "findings.txt"),
               "-o", str(folder / "ref.v"), "+incdir+rtl"]
    for lib in args.lib:
        command += ["--lib", lib]
    for box in boxes:
        command += ["--blackbox", box]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
    command += [f"+define+{define}" for define in args.define] + args.files
    status = run(command, folder / "ref.log")
    boxes_file = folder / "ref.v.boxes"
    if status == 0 and not boxes_file.exists():
        boxes_file.write_text("")
    return status


def copies(module, names):
    """The module and the copies of it that synthesis wrote for places that came out unlike (name$1 ..),
    or the module alone where the netlist has none, so that the cut names what is missing."""
    pattern = re.compile(re.escape(module) + r"(\$\d+)?")
    return sorted(name for name in names if pattern.fullmatch(name)) or [module]


def box_types(folder, boxes):
    """Each box instance of a reference whose module has parameters, with the name that the
    reference gives that set of parameters (module__hash)."""
    text = (folder / "ref.v").read_text(errors="replace")
    types = {}
    for box in boxes:
        for kind, name in re.findall(rf"^\s*({re.escape(box)}__\w+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", text, re.M):
            types[name.lstrip("\\")] = kind
    return types


def instance_parameters(path, module, args, folder):
    """The parameters of an instance PARENT/INSTANCE as the RTL of its parent elaborates them, read
    from a reference of the parent with the module as a box. Returns the list of (name, value) pairs,
    or None where the instance is not found."""
    parent, _, instance = path.partition("/")
    if "/" in instance or reference(parent, [module], args, folder):
        return None
    kind = box_types(folder, [module]).get(instance)
    if kind is None:
        plain = re.search(rf"^\s*{re.escape(module)}\s+{re.escape(instance)}\s*\(",
                          (folder / "ref.v").read_text(errors="replace"), re.M)
        return [] if plain else None
    # the reference names each set of values in a comment of its boxes file
    for line in (folder / "ref.v.boxes").read_text(errors="replace").splitlines():
        if line.startswith(f"// {kind}:"):
            return re.findall(r"\.(\w+)\(([^()]*)\)", line)
    return None


def prove(proof, copy, netlist, source, args, ref_folder):
    name, module, boxes = proof
    folder = args.out / netlist / copy.replace("/", ".").replace("$", "_")
    shutil.rmtree(folder, ignore_errors=True)
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    for file in ("ref.v", "ref.v.boxes", "findings.txt"):
        shutil.copy2(ref_folder / file, inputs / file)

    # a copy or an instance is cut from the module that synthesis wrote for it, under the name of its RTL
    cut = [sys.executable, str(CUT), str(source), "--top", copy, "-o", str(inputs / "netlist.v")]
    if copy != module:
        cut += ["--name", module]
    for box in boxes:
        cut += ["--box", box]
    for instance, kind in box_types(ref_folder, boxes).items():
        cut += ["--box-type", f"{instance}={kind}"]
    if boxes and args.before and args.before != source:
        cut += ["--restore-from", str(args.before)]
    if run(cut, folder / "cut.log"):
        return "no netlist", (folder / "cut.log").read_text().strip()
    # every open net that the cut connected again, with the readers that show it unread
    opened = [line.strip() for line in (folder / "cut.log").read_text().splitlines()[1:]]

    job = [sys.executable, str(TOOLS / "eqcheck_job.py"), "--findings", str(inputs / "findings.txt"),
           "--top", module, "--netlist", "in/netlist.v", "--budget", str(args.budget),
           "--threads", str(args.threads), "--memory", str(args.memory)]
    job += [f"--lib={lib}" for lib in args.lib]
    if args.hints:
        link_tree(args.hints, inputs / "stages")
        job += ["--hints", "in/stages"]
    else:
        job += ["--hints", ""]
    with open(folder / "job.yaml", "w") as handle:
        if subprocess.run(job, stdout=handle).returncode:
            return "no job", ""

    start = time.time()
    status = run(["/usr/bin/time", "-f", "%M", "-o", "peak_kb", "eqcheck", "--config", "job.yaml"],
                 folder / "eq.log", cwd=folder)
    wall = time.time() - start
    peak = (folder / "peak_kb").read_text().split()[-1] if (folder / "peak_kb").exists() else "?"
    verdict = ""
    for line in (folder / "eq.log").read_text(errors="replace").splitlines():
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
    # The checker's own peak covers the processes that it starts. A point of either design with no
    # partner, or one that is let off, has logic behind it that the proof does not cover, and
    # fails the proof even where the checker exits with 0.
    try:
        report = json.loads((folder / "report.json").read_text())
        peak = str(int(report["resources"]["peak_rss_mb"]) * 1024)
        gaps = uncompared(report)
    except (OSError, ValueError, KeyError, TypeError, IndexError, AttributeError) as error:
        gaps = [f"report.json not read ({type(error).__name__})"]
    if status == 0 and gaps:
        status = "uncompared"
    unmatched = f", {', '.join(gaps)}" if gaps else ""
    memory = f"{int(peak) / 1048576:.1f} GB" if peak.isdigit() else "peak unknown"
    connected = f", {len(opened)} open nets connected again, none read" if opened else ""
    return status, f"{wall:.0f} s, {memory}{unmatched}{connected}; {verdict[:300]}" + \
        "".join(f"\n  {line}" for line in opened)


def uncompared(report):
    """Points of either design that the proof left without a partner or let off."""
    found = []
    for design in report["designs"]:
        side = {"golden": "RTL", "candidate": "netlist"}[design["role"]]
        free, points = design["free_variables"], design["compare_points"]
        counts = {
            "free variables without a partner": free["one_sided"],
            "compare points without a partner": points["one_sided"],
            "open compare points": points["open"] + points["agreed_open"],
            "broken compare points": points["broken"],
            "skipped compare points": sum(points["skipped"].values()),
            "ignored pins of cells with inputs alone": points["sink_only_pins_ignored"],
        }
        found += [f"{count} {what} in the {side}" for what, count in counts.items() if count]
    counted = report["counted"]
    let_off = {
        "ignored pins of cells with inputs alone in both designs": report["sink_only_pins_ignored"],
        "cells with inputs alone let off": counted["sinks_let_off"],
        "instances dropped": sum(counted["instances_dropped"]),
        "nets without a source let off": sum(map(bool, counted["no_source_let_off"])),
    }
    found += [f"{count} {what}" for what, count in let_off.items() if count]
    comparison = report["comparison"]
    missed = comparison["compare_points_comparable"] - comparison["compare_points_compared"]
    if missed:
        found.append(f"{missed} comparable points not compared")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--netlist", action="append", required=True, help="NAME=FILE")
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--instance", action="append", default=[], help="PARENT/INSTANCE=MODULE")
    parser.add_argument("--level", action="append", default=[], help="MODULE=BOX,BOX..")
    parser.add_argument("--only", default="", help="modules to prove, all if empty")
    parser.add_argument("--last", default="", help="modules proved after all others, in this order")
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--hints", type=pathlib.Path)
    parser.add_argument("--before", type=pathlib.Path,
                        help="the netlist before layout, to connect box outputs that the layout left open")
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--memory", type=int, default=7)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.hints = args.hints.resolve() if args.hints else None
    args.before = args.before.resolve() if args.before else None

    # each proof as its name, the module of the RTL and the modules left as boxes
    plan = [(unit, unit, []) for unit in args.unit]
    for instance in args.instance:
        path, _, module = instance.partition("=")
        plan.append((path, module, []))
    for level in args.level:
        module, _, boxes = level.partition("=")
        plan.append((module, module, [box for box in boxes.split(",") if box]))
    # the largest proofs last, so that a long one holds up no other
    last = args.last.split()
    plan = [entry for entry in plan if entry[0] not in last] + \
        [entry for name in last for entry in plan if entry[0] == name]
    only = set(args.only.split())
    unknown = sorted(only - {entry[0] for entry in plan})
    if only:
        plan = [entry for entry in plan if entry[0] in only]
    netlists = []
    modules = {}
    for entry in args.netlist:
        name, _, path = entry.partition("=")
        netlists.append((name, pathlib.Path(path).resolve()))
        with open(path, errors="replace") as handle:
            modules[name] = {match.group(1) for match in map(MODULE.match, handle) if match}

    # a module that is named but not planned, or an empty plan, proves nothing and fails
    failed = 0
    summary = []
    for module in unknown:
        summary.append(f"FAIL equivalence {module}: neither a unit, an instance nor a level")
        print(summary[-1], flush=True)
        failed += 1
    if not plan:
        summary.append("FAIL equivalence: no module to prove")
        print(summary[-1], flush=True)
        failed += 1
    for proof in plan:
        module, rtl, boxes = proof
        ref_folder = args.out / "ref" / module.replace("/", ".")
        shutil.rmtree(ref_folder, ignore_errors=True)
        parameters = []
        if module != rtl:
            parameters = instance_parameters(module, rtl, args, ref_folder / "parent")
        if parameters is None or reference(rtl, boxes, args, ref_folder, parameters):
            reason = "no parameters of the instance" if parameters is None else "no reference"
            for name, _ in netlists:
                summary.append(f"FAIL equivalence {name} {module}: {reason}")
            failed += len(netlists)
            print(summary[-1], flush=True)
            continue
        for name, source in netlists:
            targets = copies(module, modules[name]) if module == rtl else [module]
            for copy in targets:
                status, detail = prove(proof, copy, name, source, args, ref_folder)
                boxed = f" ({len(boxes)} {'module as a box' if len(boxes) == 1 else 'units as boxes'})" if boxes else ""
                if module != rtl:
                    boxed = f" ({rtl} #(" + ", ".join(f".{key}({value})" for key, value in parameters) + "))"
                if status == 0:
                    line = f"PASS equivalence {name} {copy}{boxed}: {detail}"
                else:
                    line = f"FAIL equivalence {name} {copy}{boxed}: exit {status}, {detail}"
                    failed += 1
                summary.append(line)
                print(line, flush=True)

    names = "_".join(name for name, _ in netlists)
    (args.out / f"summary_{names}.txt").write_text("\n".join(summary) + "\n")
    total = len(summary)
    print(f"{total - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
