#!/usr/bin/env python3
"""Reads the layout's reports and prints its sign-off figures; exits 1 on a failed or unread check."""
import argparse
import gzip
import hashlib
import math
import pathlib
import re
import sys

SIGNOFF_KEYS = {
    "setup_worst_slack": 1, "setup_tns": 1, "hold_worst_slack": 1, "hold_tns": 1,
    "setup_violations": 0, "hold_violations": 0, "max_slew_violations": 1,
    "max_capacitance_violations": 1, "signal_nets": 0, "unrouted_nets": 0,
    "constraint_warnings": 0, "drc_violations": 0, "antenna_violations": 0,
    "wiring_faults": 0,
}
NUMBER = r"[-+]?(?:\d+\.?\d*(?:[eE][-+]?\d+)?|inf)"


class Unread(Exception):
    pass


def text(path):
    if not path.is_file():
        raise Unread(f"missing file {path}")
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
        name = tuple(words[:-1])
        if name in figures:
            raise Unread(f"{path}:{number}: second line for {' '.join(name)}")
        figures[name] = float(words[-1])
    return figures


def require(figures, keys, corners, path):
    for key, corner_count in keys.items():
        for name in [(key, corner) for corner in corners] if corner_count else [(key,)]:
            if name not in figures:
                raise Unread(f"{path}: no line for {' '.join(name)}")


def signoff(path, corners):
    figures = figure_lines(path, {**SIGNOFF_KEYS, **ARRIVAL_KEYS})
    require(figures, SIGNOFF_KEYS, corners, path)
    return figures


MEASURED = ("6_final.odb", "6_final.sdc", "6_final.spef")


def digest(path):
    if not path.is_file():
        raise Unread(f"missing file {path}")
    sha = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            sha.update(block)
    return sha.hexdigest()


def same_layout(arrival, results):
    """An arrival report counts only for the layout that it was measured on, whose files the
    measurement lists with their digests beside it."""
    listing = arrival.with_suffix(".sha256")
    digests = {}
    for line in text(listing).splitlines():
        words = line.split()
        if len(words) != 2:
            raise Unread(f"{listing}: cannot parse '{line}'")
        digests[pathlib.Path(words[1]).name] = words[0]
    for name in MEASURED:
        if name not in digests:
            raise Unread(f"{listing}: no digest of {name}")
        if digests[name] != digest(results / name):
            raise Unread(f"{arrival} was measured on another layout, its {name} differs")


def clock_arrival(figures, corners, path, arrival, results):
    """Clock arrival lines of the sign-off report, or of the arrival report where the sign-off
    report has none."""
    if any(name[0] in ARRIVAL_KEYS for name in figures):
        found = figures
    elif arrival:
        same_layout(arrival, results)
        found = figure_lines(arrival, ARRIVAL_KEYS)
        path = arrival
    else:
        raise Unread(f"{path}: no clock arrival lines, and no arrival report")
    require(found, ARRIVAL_KEYS, corners, path)
    return found


def sdc_values(sdc, names):
    body = text(sdc)
    values = []
    for name in names:
        match = re.search(rf"^set\s+{name}\s+({NUMBER})\s*$", body, re.M)
        if not match:
            raise Unread(f"{sdc}: no value for {name}")
        values.append(float(match.group(1)))
    return values


def register_range(sdc):
    """Arrival range of the register clock that the ports are timed against."""
    return tuple(sdc_values(sdc, ("register_earliest", "register_latest")))


def port_limits(sdc):
    """Port delays of the constraints, and the one clock that they are given on."""
    names = ("input_max", "input_min", "output_max", "output_min")
    limits = {(name.split("_")[0], "-" + name.split("_")[1]): value
              for name, value in zip(names, sdc_values(sdc, names))}
    clocks = set(re.findall(r"^set_(?:input|output)_delay\s.*-clock\s+(\S+)", text(sdc), re.M))
    if len(clocks) != 1:
        raise Unread(f"{sdc}: the port delays name {len(clocks)} clocks, not one")
    return limits, clocks.pop()


def route_violations(log):
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?\s*$", text(log), re.M)
    if not counts:
        raise Unread(f"{log}: no violation count of the detailed route")
    return int(counts[-1])


STEPS = ("1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
         "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
         "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route", "5_3_fillcell",
         "6_1_fill", "6_report", "6_1_merge")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.\s*$", re.M)


def elapsed(log):
    match = ELAPSED.search(text(log))
    if not match:
        return None
    hours, minutes, seconds, peak = match.groups()
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak) / 1024


def step_resources(logs):
    """Wall time in seconds and peak memory in MB of every step of the flow, from its log. A log
    of no step (another run's output in the same folder) is listed and skipped."""
    steps = {}
    others = []
    unread = []
    for step in STEPS:
        log = logs / f"{step}.log"
        figures = elapsed(log) if log.is_file() else None
        if figures is None:
            unread.append(step)
        else:
            steps[step] = figures
    for log in sorted(logs.glob("*.log")):
        if log.stem in STEPS or log.name.endswith(".tmp.log"):
            continue
        figures = elapsed(log)
        if figures is None:
            others.append(log.name)
        else:
            steps[log.stem] = figures
    return steps, others, unread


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


def port_delays(sdc, ports, clocks, limits, port_clock):
    """Port bits without a minimum or a maximum delay for both edges on the rising edge of the
    ports' clock, and delays on that clock looser than the constraints give."""
    seen = {}
    loose = []
    for number, line in enumerate(text(sdc).splitlines(), 1):
        if not re.match(r"^set_(input|output)_delay\s", line):
            continue
        match = re.match(rf"^set_(input|output)_delay\s+({NUMBER})\s", line)
        targets = re.search(r"\[get_ports \{([^}]*)\}\]\s*$", line)
        if not match or not targets:
            raise Unread(f"{sdc}:{number}: cannot parse '{line.strip()}'")
        clock = re.search(r"\s-clock\s+(?:\[get_clocks \{([^}]*)\}\]|(\S+))", line)
        if not clock or (clock.group(1) or clock.group(2)) != port_clock or " -clock_fall" in line:
            continue
        direction, value = match.group(1), float(match.group(2))
        sides = [side for side in ("-min", "-max") if f" {side}" in line] or ["-min", "-max"]
        edges = [edge for edge in ("-rise", "-fall") if f" {edge}" in line] or ["-rise", "-fall"]
        for name in targets.group(1).split():
            name = name.replace("\\", "")
            for side in sides:
                limit = limits[(direction, side)]
                if value < limit if side == "-max" else value > limit:
                    loose.append(f"{name} {direction} {side} {value:g}")
                for edge in edges:
                    seen.setdefault(name, set()).add((direction, side, edge))
    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        for side in ("-min", "-max"):
            if any((direction, side, edge) not in seen.get(name, set()) for edge in ("-rise", "-fall")):
                missing.append(f"{name} {direction} {side}")
    return missing, loose


EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups")


def commands(sdc):
    return re.sub(r"\\\n\s*", " ", text(sdc)).splitlines()


def clock_constraints(sdc, constraints):
    """Clocks, uncertainty and exceptions of the final constraints that differ from the
    constraints of the design."""
    (period,) = sdc_values(constraints, ("clock_period",))
    earliest, latest = register_range(constraints)
    source = commands(constraints)
    names = [match.group(1) for line in source
             for match in [re.match(r"^create_clock\s+-name\s+(\S+)", line)] if match]
    margins = {float(match.group(1)) for line in source
               for match in [re.match(rf"^set_clock_uncertainty\s+({NUMBER})\s", line)] if match}
    if not names or len(margins) != 1:
        raise Unread(f"{constraints}: no clock, or not one clock uncertainty")
    margin = margins.pop()
    allowed = {match.group(1) for line in source
               for match in [re.match(r"^set_false_path\s+-from\s+\[get_ports\s+\{?([^\s}\]]+)\}?\]\s*$",
                                      line)] if match}

    periods, uncertainty, latency, differ = {}, {}, {}, []
    for line in commands(sdc):
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock":
            match = re.match(rf"^create_clock\s+-name\s+(\S+)\s+-period\s+({NUMBER})", line)
            if not match:
                raise Unread(f"{sdc}: cannot parse '{line}'")
            periods[match.group(1)] = float(match.group(2))
        elif words[0] == "set_clock_uncertainty":
            match = re.match(rf"^set_clock_uncertainty\s+((?:-setup|-hold)\s+)?({NUMBER})\s+(\S+)\s*$", line)
            if not match:
                raise Unread(f"{sdc}: cannot parse '{line}'")
            sides = [match.group(1).strip()] if match.group(1) else ["-setup", "-hold"]
            for side in sides:
                uncertainty[(match.group(3), side)] = float(match.group(2))
        elif words[0] == "set_clock_latency" and "-source" in words:
            match = re.match(rf"^set_clock_latency\s+-source\s+(-early|-late)\s+({NUMBER})\s+"
                             r"\[get_clocks \{([^}]*)\}\]\s*$", line)
            if not match:
                raise Unread(f"{sdc}: cannot parse '{line}'")
            latency[(match.group(3), match.group(1))] = float(match.group(2))
        elif words[0] in EXCEPTIONS:
            match = re.match(r"^set_false_path\s+-from\s+\[get_ports \{([^}\s]+)\}\]\s*$", line)
            if not match or match.group(1) not in allowed:
                differ.append(f"exception {' '.join(words)[:120]}")

    for name in names:
        if periods.get(name) != period:
            differ.append(f"clock {name} period {periods.get(name)}, not {period:g}")
        for side in ("-setup", "-hold"):
            if uncertainty.get((name, side), -math.inf) < margin:
                differ.append(f"clock {name} {side[1:]} uncertainty {uncertainty.get((name, side))}, "
                              f"not {margin:g}")
    if not latency:
        differ.append("no source latency of the ports' clock")
    for (name, side), value in latency.items():
        if value != (earliest if side == "-early" else latest):
            differ.append(f"clock {name} source latency {side[1:]} {value:g}")
    return names, differ


def constraint_check(results, constraints):
    names, differ = clock_constraints(results / "6_final.sdc", constraints)
    print(f"constraints: clocks {' '.join(names)}, {len(differ)} differences from {constraints.name}")
    return [f"final constraints: {item}" for item in differ]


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


def synthesis(stat):
    cells, registers, macros = cell_counts(stat)
    print(f"synthesis: {cells} cells, {registers} flip-flops, {macros} macros")
    return macros


def timing(figures, corners):
    failures = []
    for corner in corners:
        setup = figures[("setup_worst_slack", corner)]
        hold = figures[("hold_worst_slack", corner)]
        print(f"corner {corner}: setup worst slack {setup:.1f} ps (TNS "
              f"{figures[('setup_tns', corner)]:.1f}), hold worst slack {hold:.1f} ps "
              f"(TNS {figures[('hold_tns', corner)]:.1f})")
        for kind, slack in (("setup", setup), ("hold", hold)):
            if not math.isfinite(slack):
                failures.append(f"no {kind} path timed at {corner}")
            elif slack < 0:
                failures.append(f"negative {kind} slack at {corner}")
    for key in ("setup_violations", "hold_violations"):
        if figures[(key,)]:
            failures.append(f"{int(figures[(key,)])} {key.replace('_', ' ')}")
    gaps = int(figures[("constraint_warnings",)])
    print(f"constraints: {gaps} warnings of the timer's check for unclocked pins, missing delays, "
          f"untimed endpoints and loops")
    if gaps:
        failures.append(f"{gaps} warnings of the timer's constraint check (6_signoff_gaps.rpt)")
    return failures


def limits(figures, corners):
    """Pins beyond the slew and capacitance limits of the libraries, where a slack would be read off
    beyond the tables."""
    failures = []
    for corner in corners:
        slews = int(figures[("max_slew_violations", corner)])
        loads = int(figures[("max_capacitance_violations", corner)])
        print(f"corner {corner}: {slews} pins over their slew limit, {loads} over their capacitance "
              f"limit")
        if slews:
            failures.append(f"{slews} max slew violations at {corner} (6_signoff_limits.rpt)")
        if loads:
            failures.append(f"{loads} max capacitance violations at {corner} (6_signoff_limits.rpt)")
    return failures


def arrival_range(arrival, corners, constraints):
    failures = []
    register_earliest, register_latest = register_range(constraints)
    for corner in corners:
        earliest = arrival[("clock_arrival_earliest", corner)]
        latest = arrival[("clock_arrival_latest", corner)]
        print(f"corner {corner}: clock arrival {earliest:.2f} to {latest:.2f} ps after clk_i, "
              f"ports timed for {register_earliest:g} to {register_latest:g} ps")
        if earliest < register_earliest or latest > register_latest:
            failures.append(f"clock arrival at {corner} ({earliest:.2f} to {latest:.2f} ps) "
                            f"outside {register_earliest:g} to {register_latest:g} ps")
    return failures


def routing(figures):
    failures = []
    print(f"routing: {int(figures[('signal_nets',)])} signal nets, "
          f"{int(figures[('unrouted_nets',)])} unrouted")
    if figures[("unrouted_nets",)]:
        failures.append("unrouted nets")
    return failures


def router(route_log):
    violations = route_violations(route_log)
    print(f"router DRC violations: {violations}")
    return [f"{violations} router DRC violations"] if violations else []


def final_rules(figures):
    """Markers of the design rule check on the final layout, which the router's own count leaves
    out where they lie among cells, supplies, fill or blockages, antenna violations and faults of
    the wiring check."""
    markers = int(figures[("drc_violations",)])
    antennas = int(figures[("antenna_violations",)])
    faults = int(figures[("wiring_faults",)])
    print(f"final layout: {markers} DRC markers, {antennas} antenna violations, {faults} wiring "
          f"faults (opens, dead ends, loops)")
    failures = []
    if markers:
        failures.append(f"{markers} DRC markers on the final layout (6_signoff_drc.rpt)")
    if antennas:
        failures.append(f"{antennas} antenna violations on the final layout (6_signoff_antennas.rpt)")
    if faults:
        failures.append(f"{faults} wiring faults on the final layout (6_report.log)")
    return failures


def resources(logs):
    steps, others, unread = step_resources(logs)
    for step, (wall, peak) in steps.items():
        print(f"step {step}: {wall:.0f} s, peak {peak:.0f} MB")
    if steps:
        print(f"steps: {sum(wall for wall, _ in steps.values()):.0f} s in all, peak "
              f"{max(peak for _, peak in steps.values()):.0f} MB")
    if others:
        print(f"logs of no step, not read: {' '.join(others)}")
    if unread:
        return [f"{logs}: no log with elapsed time and peak memory of the steps {' '.join(unread)}"]
    return []


def port_timing(results, top, clocks, constraints):
    failures = []
    ports = netlist_ports(results / "6_final.v", top)
    limits, port_clock = port_limits(constraints)
    missing, loose = port_delays(results / "6_final.sdc", ports, clocks, limits, port_clock)
    print(f"ports: {len(ports)} bits, {len(missing)} without a minimum and a maximum delay on "
          f"{port_clock}, {len(loose)} delays looser than the constraints")
    if missing:
        failures.append("port delays missing: " + ", ".join(missing[:8]))
    if loose:
        failures.append("port delays looser than the constraints: " + ", ".join(loose[:8]))
    return failures


def macro_placement(results, lefs, halo, macros):
    failures = []
    values = halo.split()
    try:
        halo = tuple(float(value) for value in values)
    except ValueError:
        halo = ()
    if len(halo) != 2:
        raise Unread(f"halo '{' '.join(values)}' is not two numbers")
    placed, too_close = macro_gaps(results / "6_final.def", lef_sizes(lefs), halo)
    print(f"macros: {placed} placed, {len(too_close)} pairs closer than the halo")
    if macros is not None and placed != macros:
        failures.append(f"{placed} macros in the layout, {macros} in the netlist")
    if too_close:
        failures.append("macros inside a halo: " + ", ".join(too_close[:4]))
    return failures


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
                        help="SDC that sets register_earliest, register_latest and the port delays")
    parser.add_argument("--arrival", type=pathlib.Path,
                        help="clock arrival report of a layout whose sign-off report has none")
    args = parser.parse_args()

    reports = args.flow / "reports" / args.design
    logs = args.flow / "logs" / args.design
    results = args.flow / "results" / args.design
    corners = args.corners.split()
    failures = []

    # every section runs after an unread one, and each unread input is a failure of its own
    def read(section, *values):
        try:
            return section(*values)
        except Unread as error:
            failures.append(str(error))
            return None

    macros = read(synthesis, args.stat)
    figures = read(signoff, reports / "6_signoff.rpt", corners)
    if figures is not None:
        failures.extend(read(timing, figures, corners) or [])
        failures.extend(read(limits, figures, corners) or [])
        arrival = read(clock_arrival, figures, corners, reports / "6_signoff.rpt", args.arrival,
                       results)
        if arrival is not None:
            failures.extend(read(arrival_range, arrival, corners, args.constraints) or [])
        failures.extend(read(routing, figures) or [])
        failures.extend(read(final_rules, figures) or [])
    failures.extend(read(resources, logs) or [])
    failures.extend(read(router, logs / "5_2_route.log") or [])
    failures.extend(read(port_timing, results, args.top, set(args.clock_ports.split()),
                         args.constraints) or [])
    failures.extend(read(constraint_check, results, args.constraints) or [])
    failures.extend(read(macro_placement, results, args.lef, args.halo, macros) or [])

    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS layout sign-off" if not failures else "FAIL layout sign-off")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
