#!/usr/bin/env python3
"""Reads the layout's reports and prints its sign-off figures; exits 1 on a failed or unread check."""
import argparse
import gzip
import pathlib
import re
import sys

SIGNOFF_KEYS = {
    "setup_worst_slack": 1, "setup_tns": 1, "hold_worst_slack": 1, "hold_tns": 1,
    "setup_violations": 0, "hold_violations": 0, "signal_nets": 0, "unrouted_nets": 0,
}
NUMBER = r"[-+]?(?:\d+\.?\d*(?:[eE][-+]?\d+)?|inf)"


class Unread(Exception):
    pass


def text(path):
    if not path.is_file():
        raise Unread(f"missing report {path}")
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt", errors="replace") as handle:
        return handle.read()


ARRIVAL_KEYS = {"clock_arrival_earliest": 1, "clock_arrival_latest": 1}


def figure_lines(path, keys):
    figures = {}
    for number, line in enumerate(text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key not in keys or len(words) != 2 + keys[key] \
                or not re.fullmatch(NUMBER, words[-1]):
            raise Unread(f"{path}:{number}: cannot parse '{line}'")
        figures[tuple(words[:-1])] = float(words[-1])
    return figures


def require(figures, keys, corners, path):
    for key, corner_count in keys.items():
        for name in [(key, corner) for corner in corners] if corner_count else [(key,)]:
            if name not in figures:
                raise Unread(f"{path}: no line for {' '.join(name)}")


def signoff(path, corners, arrival):
    """Sign-off figures, with the clock arrival from the arrival report where the sign-off report
    has none."""
    figures = figure_lines(path, {**SIGNOFF_KEYS, **ARRIVAL_KEYS})
    require(figures, SIGNOFF_KEYS, corners, path)
    if not any(name[0] in ARRIVAL_KEYS for name in figures) and arrival:
        figures.update(figure_lines(arrival, ARRIVAL_KEYS))
        path = arrival
    require(figures, ARRIVAL_KEYS, corners, path)
    return figures


def register_range(sdc):
    """Arrival range of the register clock that the ports are timed against."""
    body = text(sdc)
    bounds = []
    for name in ("register_earliest", "register_latest"):
        match = re.search(rf"^set\s+{name}\s+({NUMBER})\s*$", body, re.M)
        if not match:
            raise Unread(f"{sdc}: no value for {name}")
        bounds.append(float(match.group(1)))
    return tuple(bounds)


def route_violations(log):
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?\s*$", text(log), re.M)
    if not counts:
        raise Unread(f"{log}: no violation count of the detailed route")
    return int(counts[-1])


STEPS = ("2_1_floorplan", "2_2_floorplan_macro", "3_3_place_gp", "3_4_place_resized", "4_1_cts",
         "5_1_grt", "5_2_route", "6_report")


def step_resources(logs):
    """Wall time in seconds and peak memory in MB of every step of the flow, from its log."""
    steps = {}
    for log in sorted(logs.glob("*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        match = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                          r"Peak memory: (\d+)KB\.\s*$", text(log), re.M)
        if not match:
            raise Unread(f"{log}: no elapsed time and peak memory")
        hours, minutes, seconds, peak = match.groups()
        steps[log.stem] = (int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak) / 1024)
    for step in STEPS:
        if step not in steps:
            raise Unread(f"{logs}: no log of the step {step}")
    return steps


def netlist_ports(netlist, top):
    """Port bits of the top module alone, since the netlist keeps the units as modules."""
    match = re.search(rf"^module\s+{re.escape(top)}\s*\((.*?)^endmodule", text(netlist), re.M | re.S)
    if not match:
        raise Unread(f"{netlist}: no module {top}")
    body = match.group(1)
    ports = {}
    for direction, width, names in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(\[\d+:\d+\])?\s*([^;]+);", body, re.M):
        for name in names.split(","):
            name = name.strip()
            if not name:
                continue
            if width:
                high, low = (int(value) for value in width[1:-1].split(":"))
                for index in range(min(high, low), max(high, low) + 1):
                    ports[f"{name}[{index}]"] = direction
            else:
                ports[name] = direction
    if not ports:
        raise Unread(f"{netlist}: no ports found")
    return ports


def port_delays(sdc, ports, clocks):
    seen = {}
    for number, line in enumerate(text(sdc).splitlines(), 1):
        match = re.match(r"^set_(input|output)_delay\s", line)
        if not match:
            continue
        sides = [side for side in ("-min", "-max") if f" {side}" in line] or ["-min", "-max"]
        targets = re.search(r"\[get_ports \{([^}]*)\}\]\s*$", line)
        if not targets:
            raise Unread(f"{sdc}:{number}: cannot parse '{line.strip()}'")
        for name in targets.group(1).split():
            name = name.replace("\\", "")
            for side in sides:
                seen.setdefault(name, set()).add((match.group(1), side))
    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        for side in ("-min", "-max"):
            if (direction, side) not in seen.get(name, set()):
                missing.append(f"{name} {direction} {side}")
    return missing


def lef_sizes(lefs):
    sizes = {}
    for lef in lefs:
        for name, width, height in re.findall(
                r"^MACRO\s+(\S+).*?^\s*SIZE\s+(\S+)\s+BY\s+(\S+)\s*;", text(lef), re.M | re.S):
            sizes[name] = (float(width), float(height))
    return sizes


def macro_gaps(deffile, sizes, halo):
    body = text(deffile)
    units = re.search(r"^UNITS DISTANCE MICRONS (\d+)\s*;", body, re.M)
    if not units:
        raise Unread(f"{deffile}: no UNITS line")
    scale = float(units.group(1))
    boxes = []
    for name, master, status, x, y, orient in re.findall(
            r"^\s*-\s+(\S+)\s+(\S+)\s+\+\s+(PLACED|FIXED)\s+\(\s*(-?\d+)\s+(-?\d+)\s*\)\s+(\S+)",
            body, re.M):
        if master not in sizes:
            continue
        width, height = sizes[master]
        if orient in ("E", "W", "FE", "FW"):
            width, height = height, width
        left, bottom = int(x) / scale, int(y) / scale
        boxes.append((name, left, bottom, left + width, bottom + height))
    too_close = []
    for index, first in enumerate(boxes):
        for second in boxes[index + 1:]:
            gap_x = max(second[1] - first[3], first[1] - second[3])
            gap_y = max(second[2] - first[4], first[2] - second[4])
            if gap_x < halo[0] - 1e-6 and gap_y < halo[1] - 1e-6:
                too_close.append(f"{first[0]} {second[0]}")
    return len(boxes), too_close


def cell_counts(stat):
    body = text(stat)
    # the whole design follows the modules of a hierarchical netlist
    body = body.split("=== design hierarchy ===")[-1]
    total = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", body, re.M)
    if not total:
        raise Unread(f"{stat}: no cell total")
    registers = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+\S+\s+DFF\S*\s*$", body, re.M))
    macros = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+\S+\s+fake\S*\s*$", body, re.M))
    return int(total.group(1)), registers, macros


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, type=pathlib.Path, help="the flow's WORK_HOME")
    parser.add_argument("--design", required=True, help="platform/nickname/variant")
    parser.add_argument("--stat", required=True, type=pathlib.Path, help="cell list of synthesis")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--clock-ports", default="clk_i")
    parser.add_argument("--top", default="sco_top")
    parser.add_argument("--halo", default="2 2")
    parser.add_argument("--lef", action="append", default=[], type=pathlib.Path)
    parser.add_argument("--constraints", required=True, type=pathlib.Path,
                        help="SDC that sets register_earliest and register_latest")
    parser.add_argument("--arrival", type=pathlib.Path,
                        help="clock arrival report of a layout whose sign-off report has none")
    args = parser.parse_args()

    reports = args.flow / "reports" / args.design
    logs = args.flow / "logs" / args.design
    results = args.flow / "results" / args.design
    corners = args.corners.split()
    failures = []
    try:
        cells, registers, macros = cell_counts(args.stat)
        print(f"synthesis: {cells} cells, {registers} flip-flops, {macros} macros")

        figures = signoff(reports / "6_signoff.rpt", corners, args.arrival)
        register_earliest, register_latest = register_range(args.constraints)
        for corner in corners:
            setup = figures[("setup_worst_slack", corner)]
            hold = figures[("hold_worst_slack", corner)]
            print(f"corner {corner}: setup worst slack {setup:.1f} ps (TNS "
                  f"{figures[('setup_tns', corner)]:.1f}), hold worst slack {hold:.1f} ps "
                  f"(TNS {figures[('hold_tns', corner)]:.1f})")
            if setup < 0:
                failures.append(f"negative setup slack at {corner}")
            if hold < 0:
                failures.append(f"negative hold slack at {corner}")
            earliest = figures[("clock_arrival_earliest", corner)]
            latest = figures[("clock_arrival_latest", corner)]
            print(f"corner {corner}: clock arrival {earliest:.2f} to {latest:.2f} ps after clk_i, "
                  f"ports timed for {register_earliest:g} to {register_latest:g} ps")
            if earliest < register_earliest or latest > register_latest:
                failures.append(f"clock arrival at {corner} ({earliest:.2f} to {latest:.2f} ps) "
                                f"outside {register_earliest:g} to {register_latest:g} ps")
        for key in ("setup_violations", "hold_violations"):
            if figures[(key,)]:
                failures.append(f"{int(figures[(key,)])} {key.replace('_', ' ')}")
        print(f"routing: {int(figures[('signal_nets',)])} signal nets, "
              f"{int(figures[('unrouted_nets',)])} unrouted")
        if figures[("unrouted_nets",)]:
            failures.append("unrouted nets")

        steps = step_resources(logs)
        for step, (wall, peak) in steps.items():
            print(f"step {step}: {wall:.0f} s, peak {peak:.0f} MB")
        print(f"steps: {sum(wall for wall, _ in steps.values()):.0f} s in all, peak "
              f"{max(peak for _, peak in steps.values()):.0f} MB")

        violations = route_violations(logs / "5_2_route.log")
        print(f"router DRC violations: {violations}")
        if violations:
            failures.append(f"{violations} router DRC violations")

        ports = netlist_ports(results / "6_final.v", args.top)
        missing = port_delays(results / "6_final.sdc", ports, set(args.clock_ports.split()))
        print(f"ports: {len(ports)} bits, {len(missing)} without a minimum and a maximum delay")
        if missing:
            failures.append("port delays missing: " + ", ".join(missing[:8]))

        halo = tuple(float(value) for value in args.halo.split())
        placed, too_close = macro_gaps(results / "6_final.def", lef_sizes(args.lef), halo)
        print(f"macros: {placed} placed, {len(too_close)} pairs closer than the halo")
        if placed != macros:
            failures.append(f"{placed} macros in the layout, {macros} in the netlist")
        if too_close:
            failures.append("macros inside a halo: " + ", ".join(too_close[:4]))
    except Unread as error:
        print(f"FAIL {error}")
        return 1

    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS layout sign-off" if not failures else "FAIL layout sign-off")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
