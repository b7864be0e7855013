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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--box", action="append", default=[], help="a module written as a box, not copied")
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

    args.output.write_text("".join(found[name] for name in reversed(kept)))
    print(f"{args.top}: {len(kept)} modules, {len(args.box)} boxes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
