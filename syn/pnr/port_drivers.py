#!/usr/bin/env python3
"""Lists the cells of a hierarchical netlist that drive an output port of their module or an input
of a module below it, by their hierarchical names, one a line."""
import argparse
import pathlib
import re
import sys

INPUT = re.compile(r"^\s*input\s+(?:wire\s+)?(?:\[\d+:\d+\]\s*)?([^;]+);", re.M)
MODULE = re.compile(r"^module\s+([A-Za-z_][\w$]*)\s*\((.*?)^endmodule", re.M | re.S)
OUTPUT = re.compile(r"^\s*output\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\((.*?)\);", re.M | re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", re.S)

# output pins of the standard cells
OUTPUT_PINS = {"Y", "Q", "QN", "H", "L", "CON", "SN"}


def plain(name):
    return name[1:].strip() if name.startswith("\\") else name.strip()


def nets_of(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    return {plain(net) for net in expression.split(",") if net.strip()}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("-o", "--output", required=True, type=pathlib.Path)
    args = parser.parse_args()

    bodies = {match.group(1): match.group(2) for match in MODULE.finditer(args.netlist.read_text())}
    if args.top not in bodies:
        print(f"{args.netlist}: no module {args.top}", file=sys.stderr)
        return 1

    # output port bits and cells of each module, instances of modules apart
    inputs = {module: {plain(name) for names in INPUT.findall(body) for name in names.split(",")}
              for module, body in bodies.items()}
    outputs = {}
    cells = {}
    children = {}
    child_inputs = {}
    for module, body in bodies.items():
        bits = set()
        for high, low, names in OUTPUT.findall(body):
            for name in names.split(","):
                name = plain(name)
                if high:
                    bits |= {f"{name}[{index}]" for index in range(min(int(high), int(low)),
                                                                   max(int(high), int(low)) + 1)}
                else:
                    bits.add(name)
        outputs[module] = bits
        cells[module] = []
        children[module] = []
        child_inputs[module] = set()
        for kind, instance, pins in INSTANCE.findall(body):
            kind, instance = plain(kind), plain(instance)
            if kind in ("module", "input", "output", "wire"):
                continue
            if kind in bodies:
                children[module].append((kind, instance))
                for port, nets in re.findall(r"\.(\w+)\s*\(\s*(\{[^{}]*\}|[^(){}]*?)\s*\)", pins, re.S):
                    if port in inputs[kind]:
                        child_inputs[module] |= nets_of(nets)
            else:
                cells[module].append((instance, CONNECTION.findall(pins)))

    # hierarchical paths from the top down
    paths = {args.top: ""}
    pending = [args.top]
    while pending:
        module = pending.pop()
        for kind, instance in children[module]:
            paths[kind] = f"{paths[module]}{instance}/"
            pending.append(kind)

    drivers = []
    for module, path in paths.items():
        for instance, connections in cells[module]:
            ends = outputs[module] | child_inputs[module]
            if any(pin in OUTPUT_PINS and plain(net) in ends for pin, net in connections):
                drivers.append(path + instance)

    args.output.write_text("".join(f"{name}\n" for name in drivers))
    print(f"{len(drivers)} cells drive the ports of {len(paths) - 1} modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
