#!/usr/bin/env python3
"""Writes the part of a hierarchical netlist below one module, with chosen modules left as boxes."""
import argparse
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*[(;]", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+\s|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+\s|[A-Za-z_][\w$\[\]\.]*)\s*\(",
                      re.M | re.S)


def modules(text):
    found = {}
    starts = list(MODULE.finditer(text))
    for match in starts:
        end = text.find("endmodule", match.end())
        if end < 0:
            raise ValueError(f"module {match.group(1).strip()} has no endmodule")
        found[match.group(1).strip()] = text[match.start():end + len("endmodule")] + "\n"
    return found


def children(body, defined):
    inner = body[body.find(";") + 1:]
    return {match.group(1).strip() for match in INSTANCE.finditer(inner)} & defined


CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(\{[^{}]*\}|[^(){}]*?)\s*\)", re.S)
BOX_INSTANCE = r"^\s*{kind}\s+(\\\S+\s|[A-Za-z_][\w$\[\]\.]*)\s*\((.*?)\);"
OUTPUT_PINS = {"Y", "Q", "QN", "H", "L", "CON", "SN"}


def nets_of(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        expression = expression[1:-1]
    return [net.strip() for net in expression.split(",")]


def connections(body, kind):
    """Port to net list of each instance of kind in a module body."""
    found = {}
    for match in re.finditer(BOX_INSTANCE.format(kind=re.escape(kind)), body, re.M | re.S):
        found[match.group(1).strip()] = {port: nets_of(nets) for port, nets in CONNECTION.findall(match.group(2))}
    return found


def output_ports(module_text):
    return {name.strip() for names in re.findall(r"^\s*output\s+(?:wire\s+)?(?:\[[^]]*\]\s*)?([^;]+);",
                                               module_text, re.M) for name in names.split(",")}


def restore(body, reference, boxes):
    """Connects again the box outputs that the layout left open (_NC nets) where the same bit of the
    reference netlist drove a net that is now without a driver. Such a net reaches only box inputs
    that the box does not read, which the proof of the box shows."""
    driven = set()
    for pin, net in re.findall(r"\.(\w+)\s*\(\s*([^(){},]+?)\s*\)", body):
        if pin in OUTPUT_PINS:
            driven.add(net)
    for kind, outputs in boxes.items():
        for ports in connections(body, kind).values():
            for port, nets in ports.items():
                if port in outputs:
                    driven |= {net for net in nets if not net.startswith("_NC")}
    restored = []
    own_outputs = output_ports(body)
    for kind, outputs in boxes.items():
        ours = connections(body, kind)
        theirs = connections(reference, kind)
        for instance, ports in ours.items():
            for port, nets in ports.items():
                if port not in outputs:
                    continue
                old = theirs.get(instance, {}).get(port)
                if not old or len(old) != len(nets):
                    continue
                for index, (net, was) in enumerate(zip(nets, old)):
                    own = was.split("[")[0] in own_outputs
                    if net == was or was in driven or not (own or re.search(rf"(?<![\w$]){re.escape(was)}(?![\w$])", body)):
                        continue
                    if own:
                        # an output port of the level that the box fed straight
                        body = body.replace("endmodule", f"  assign {was} = {net};\nendmodule")
                    elif net.startswith("_NC"):
                        body = re.sub(rf"^(?!\s*wire\b)(.*?)(?<![\w$]){re.escape(net)}(?![\w$])",
                                      lambda match: match.group(1) + was, body, count=1, flags=re.M)
                    else:
                        # the box output now drives a buffer, and the stub that went on to unread box
                        # inputs is left without a driver
                        body = re.sub(rf"^(?!\s*wire\b)(.*?)(?<![\w$]){re.escape(was)}(?![\w$])",
                                      lambda match: match.group(1) + net, body, flags=re.M)
                    driven.add(was)
                    restored.append(f"{instance}.{port}[{len(nets) - 1 - index}] to {was}")
    return body, restored


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--box", action="append", default=[], help="a module written as a box, not copied")
    parser.add_argument("--restore-from", type=pathlib.Path,
                        help="a netlist of the same modules before layout, to connect open box outputs again")
    parser.add_argument("-o", "--output", required=True, type=pathlib.Path)
    args = parser.parse_args()

    found = modules(args.netlist.read_text())
    if args.top not in found:
        print(f"{args.netlist}: no module {args.top}", file=sys.stderr)
        return 1
    missing = [name for name in args.box if name not in found]
    if missing:
        print(f"{args.netlist}: no module {', '.join(missing)} to leave as a box", file=sys.stderr)
        return 1

    # modules below the top, depth first, stopping at every box
    defined = set(found)
    kept = []
    pending = [args.top]
    while pending:
        name = pending.pop()
        if name in kept or name in args.box:
            continue
        kept.append(name)
        pending.extend(sorted(children(found[name], defined)))

    boxes_seen = set()
    for name in kept:
        boxes_seen |= children(found[name], defined) & set(args.box)
    unused = sorted(set(args.box) - boxes_seen)
    if unused:
        print(f"{args.top} holds no instance of {', '.join(unused)}", file=sys.stderr)
        return 1

    restored = []
    if args.restore_from and args.box:
        reference = modules(args.restore_from.read_text())
        for name in kept:
            if name in reference:
                boxes = {box: output_ports(found[box]) for box in args.box}
                found[name], more = restore(found[name], reference[name], boxes)
                restored += [f"{name}: {line}" for line in more]

    args.output.write_text("".join(found[name] for name in reversed(kept)))
    print(f"{args.top}: {len(kept)} modules, {len(args.box)} boxes, {len(restored)} box outputs connected again")
    for line in restored:
        print(f"  {line}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
