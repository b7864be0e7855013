#!/usr/bin/env python3
"""Writes the part of a hierarchical netlist below one module, with chosen modules left as boxes."""
import argparse
import bisect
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


def instance_of(found, path):
    """The module of the instance that a path PARENT/INSTANCE/.. names, or None."""
    module, *names = path.split("/")
    for name in names:
        if module not in found:
            return None
        body = found[module][found[module].find(";") + 1:]
        kinds = [match.group(1).strip() for match in INSTANCE.finditer(body)
                 if plain(match.group(2)) == name]
        if len(kinds) != 1:
            return None
        module = kinds[0]
    return module if module in found else None


def variants(found, module):
    """The module and the variants that synthesis wrote of it for other parameters or places
    (module__hash, module$1)."""
    return sorted(name for name in found if re.fullmatch(rf"{re.escape(module)}(__\w+|\$\w+)?", name))


def retype(body, kinds, types):
    """Writes each instance of a kind that types names with the module name given for it. Returns
    the body and the instance names that were found."""
    done = set()
    for kind in kinds:
        def rename(match):
            name = plain(match.group(3))
            if name not in types:
                return match.group(0)
            done.add(name)
            return match.group(1) + types[name] + match.group(2) + match.group(3)
        body = re.sub(rf"^(\s*){re.escape(kind)}(\s+)(\\\S+\s|[A-Za-z_][\w$\[\]\.]*)(?=\s*\()", rename, body,
                      flags=re.M)
    return body, done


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


def ports(module_text, direction):
    return {name.strip() for names in re.findall(rf"^\s*{direction}\s+(?:wire\s+)?(?:\[[^]]*\]\s*)?([^;]+);",
                                               module_text, re.M) for name in names.split(",")}


def output_ports(module_text):
    return ports(module_text, "output")


def input_ports(module_text):
    return ports(module_text, "input")


def restore(body, reference, boxes):
    """Connects again the box outputs that the layout left open (_NC nets) where the same bit of the
    reference netlist drove a net that is now without a driver. Returns the patched body and, for
    each such net, the box pin, the net and whether the net is an output port of the level."""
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
                        # the box output now drives a buffer, and the stub that went on to box inputs
                        # is left without a driver
                        body = re.sub(rf"^(?!\s*wire\b)(.*?)(?<![\w$]){re.escape(was)}(?![\w$])",
                                      lambda match: match.group(1) + net, body, flags=re.M)
                    driven.add(was)
                    restored.append((f"{instance}.{port}[{len(nets) - 1 - index}]", was, own))
    return body, restored


def reconnect_inputs(body, reference, boxes, inputs):
    """Connects box input bits that the layout left open (_NC nets) to the net that the reference
    netlist gives them. Returns the patched body and each box pin with its open net."""
    reconnected = []
    for kind in boxes:
        theirs = connections(reference, kind)
        for instance, ports in connections(body, kind).items():
            for port, nets in ports.items():
                old = theirs.get(instance, {}).get(port)
                if port not in inputs[kind] or not old or len(old) != len(nets):
                    continue
                for index, (net, was) in enumerate(zip(nets, old)):
                    if not net.startswith("_NC") or was.startswith("_NC"):
                        continue
                    body = re.sub(rf"^(?!\s*wire\b)(.*?)(?<![\w$]){re.escape(net)}(?![\w$])",
                                  lambda match: match.group(1) + was, body, count=1, flags=re.M)
                    reconnected.append((f"{instance}.{port}[{len(nets) - 1 - index}]", net, was))
    return body, reconnected


DECLARATION = re.compile(r"(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?(.*)", re.S)
STATEMENT = re.compile(r"(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\((.*)\)", re.S)
PIN = re.compile(r"\.(\w+)\s*\(([^()]*)\)")


UNKNOWN = "?"


def plain(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def places(text, word):
    """Where a whole identifier occurs in a text."""
    at = text.find(word)
    while at >= 0:
        end = at + len(word)
        if (at == 0 or not (text[at - 1].isalnum() or text[at - 1] in "_$")) and \
                (end == len(text) or not (text[end].isalnum() or text[end] in "_$")):
            yield at
        at = text.find(word, end)


class Readers:
    """Who reads a net bit of a module of the routed netlist, down through the modules below it."""

    def __init__(self, found):
        self.found = found
        self.parsed = {}
        self.memo = {}

    def module(self, name):
        """Widths and directions of the declared nets, the statements with where each begins, and the
        text that they come from."""
        if name not in self.parsed:
            text = self.found[name]
            inner = text[text.find(";") + 1:text.rfind("endmodule")]
            widths, directions, starts, statements = {}, {}, [], []
            offset = 0
            for piece in inner.split(";"):
                statement = piece.strip()
                declaration = DECLARATION.fullmatch(statement)
                if declaration:
                    kind, high, low, names = declaration.groups()
                    for each in names.split(","):
                        widths[plain(each)] = (int(high), int(low)) if high else None
                        if kind != "wire":
                            directions[plain(each)] = kind
                starts.append(offset)
                statements.append(None if declaration else statement)
                offset += len(piece) + 1
            self.parsed[name] = (widths, directions, starts, statements, inner)
        return self.parsed[name]

    def bits(self, expression, widths):
        expression = expression.strip()
        if expression.startswith("{"):
            return [bit for part in expression[1:-1].split(",") for bit in self.bits(part, widths)]
        constant = re.fullmatch(r"(\d*)'[sS]?[bBoOdDhH][\w]+", expression)
        if constant:
            return [None] * int(constant.group(1) or 32)
        select = re.fullmatch(r"([A-Za-z_][\w$]*)\s*\[(\d+)(?::(\d+))?\]", expression)
        if select:
            name, high, low = plain(select.group(1)), int(select.group(2)), select.group(3)
            if low is None:
                return [f"{name}[{high}]"]
            low = int(low)
            step = -1 if high >= low else 1
            return [f"{name}[{index}]" for index in range(high, low + step, step)]
        if not re.fullmatch(r"\\\S+|[A-Za-z_][\w$]*", expression):
            return [UNKNOWN] if expression else []
        name = plain(expression)
        if widths.get(name):
            high, low = widths[name]
            step = -1 if high >= low else 1
            return [f"{name}[{index}]" for index in range(high, low + step, step)]
        return [name]

    def port_bit(self, module, port, index):
        width = self.module(module)[0].get(port)
        if not width:
            return port
        high, low = width
        return f"{port}[{low + index if high >= low else low - index}]"

    def readers(self, module, bit):
        """Each statement of the module that reads the bit: cell pins, module inputs, assigns, and
        any statement naming it that could not be parsed."""
        widths, _, starts, statements, inner = self.module(module)
        found = []
        named = sorted({bisect.bisect_right(starts, at) - 1 for at in places(inner, bit.split("[")[0])})
        for statement in (statements[index] for index in named if index >= 0 and statements[index]):
            if statement.startswith("assign"):
                if bit in self.bits(statement.partition("=")[2], widths):
                    found.append(("assign", statement))
                continue
            instance = STATEMENT.fullmatch(statement)
            if not instance:
                found.append(("unparsed", " ".join(statement.split())[:120]))
                continue
            kind, name = plain(instance.group(1)), plain(instance.group(2))
            pins = PIN.findall(instance.group(3))
            if PIN.sub("", instance.group(3)).strip(", \n\t") or \
                    any(UNKNOWN in self.bits(expression, widths) for _, expression in pins):
                found.append(("unparsed", " ".join(statement.split())[:120]))
                continue
            for pin, expression in pins:
                expanded = self.bits(expression, widths)
                for position, each in enumerate(expanded):
                    if each != bit:
                        continue
                    if kind in self.found:
                        direction = self.module(kind)[1].get(pin)
                        if direction is None:
                            found.append(("unparsed", f"{kind} {name} has no port {pin}"))
                        elif direction != "output":
                            child = self.port_bit(kind, pin, len(expanded) - 1 - position)
                            found.append(("module", kind, name, child))
                    elif pin not in OUTPUT_PINS:
                        found.append(("cell", kind, name, pin))
        return found

    def loads(self, module, bit):
        """The loads of a net bit inside a module and every module below it, by hierarchical pin."""
        key = (module, bit)
        if key not in self.memo:
            self.memo[key] = []
            result = []
            for reader in self.readers(module, bit):
                if reader[0] == "module":
                    _, kind, name, child = reader
                    result += [f"{name}/{load}" for load in self.loads(kind, child)]
                elif reader[0] == "cell":
                    result.append(f"{reader[2]}/{reader[3]}")
                else:
                    result.append(f"{reader[0]} {reader[1]}")
            self.memo[key] = result
        return self.memo[key]

    def parents(self, module):
        """Each instance of the module in another one, with its connections."""
        for name in self.found:
            if name == module or not any(True for _ in places(self.found[name], module)):
                continue
            widths, _, _, statements, _ = self.module(name)
            for statement in statements:
                instance = STATEMENT.fullmatch(statement or "")
                if instance and plain(instance.group(1)) == module:
                    yield name, plain(instance.group(2)), PIN.findall(instance.group(3)), widths

    def unread(self, module, bit, outside=True):
        """Notes on each reader of a net bit of a module, and whether none of them reads it. A reader
        is unread only if it is the input of a module whose routed netlist has no load on it; a
        cell, an assign or an output of the top reads it."""
        notes = []
        quiet = True
        for reader in self.readers(module, bit):
            if reader[0] == "module":
                _, kind, name, child = reader
                loads = self.loads(kind, child)
                if loads:
                    quiet = False
                    notes.append(f"{name}.{child} read by {name}/" + f", {name}/".join(loads[:4]))
                else:
                    notes.append(f"{name}.{child} (no load in the routed {kind})")
            elif reader[0] == "cell":
                quiet = False
                notes.append(f"read by {reader[2]}/{reader[3]} ({reader[1]})")
            else:
                quiet = False
                notes.append(f"read by {reader[0]} {reader[1]}")
        if outside and self.module(module)[1].get(bit.split("[")[0]) == "output":
            parents = list(self.parents(module))
            if not parents:
                quiet = False
                notes.append(f"{bit} is an output of the top")
            for parent, instance, pins, widths in parents:
                port, _, index = bit.partition("[")
                expression = dict(pins).get(port)
                expanded = self.bits(expression, widths) if expression is not None else []
                width = self.module(module)[0].get(port)
                position = (width[0] - int(index[:-1]) if width[0] >= width[1] else int(index[:-1]) - width[0]) \
                    if width else 0
                outer = expanded[position] if position < len(expanded) else None
                if outer is None:
                    notes.append(f"{parent}/{instance}.{bit} open")
                    continue
                more, outer_quiet = self.unread(parent, outer)
                quiet = quiet and outer_quiet
                notes += [f"{parent}: {note}" for note in more] or [f"{parent}/{instance}.{bit} unread"]
        return notes, quiet


def unescape_modules(text):
    """Writes an escaped module name that is a plain identifier as one (the router writes the variant
    sco_stats_slot$1 as \\sco_stats_slot$1), so that both netlists name each module alike."""
    for name in set(re.findall(r"^module\s+\\([A-Za-z_][\w$]*)\s", text, re.M)):
        text = re.sub(rf"\\{re.escape(name)}(?=\s)", lambda _: name, text)
    return text


def rename_instances(body, kinds, name):
    for kind in kinds:
        if kind != name:
            body = re.sub(rf"^(\s*){re.escape(kind)}(?=\s)", lambda match: match.group(1) + name, body, flags=re.M)
    return body


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--top", required=True, help="a module, or an instance as PARENT/INSTANCE")
    parser.add_argument("--name", help="the name under which the top is written, its own by default")
    parser.add_argument("--box", action="append", default=[],
                        help="a module written as a box, not copied, with each copy and variant of it")
    parser.add_argument("--box-type", action="append", default=[],
                        help="INSTANCE=MODULE: the module name under which a box instance is written")
    parser.add_argument("--restore-from", type=pathlib.Path,
                        help="a netlist of the same modules before layout, to connect open box outputs again")
    parser.add_argument("-o", "--output", required=True, type=pathlib.Path)
    args = parser.parse_args()

    found = modules(unescape_modules(args.netlist.read_text()))
    top = instance_of(found, args.top) if "/" in args.top else args.top
    if top not in found:
        print(f"{args.netlist}: no module {args.top}", file=sys.stderr)
        return 1
    missing = [name for name in args.box if not variants(found, name)]
    if missing:
        print(f"{args.netlist}: no module {', '.join(missing)} to leave as a box", file=sys.stderr)
        return 1
    boxes = {name: variants(found, name) for name in args.box}
    box_modules = [module for name in args.box for module in boxes[name]]
    types = dict(entry.partition("=")[::2] for entry in args.box_type)

    # modules below the top, depth first, stopping at every box
    defined = set(found)
    kept = []
    pending = [top]
    while pending:
        name = pending.pop()
        if name in kept or name in box_modules:
            continue
        kept.append(name)
        pending.extend(sorted(children(found[name], defined)))
    if args.name and args.name != top and args.name in found and args.name in kept:
        print(f"{args.netlist}: {args.top} holds a module {args.name} already", file=sys.stderr)
        return 1

    boxes_seen = set()
    for name in kept:
        boxes_seen |= children(found[name], defined) & set(box_modules)
    unused = sorted(name for name in args.box if not boxes_seen & set(boxes[name]))
    if unused:
        print(f"{args.top} holds no instance of {', '.join(unused)}", file=sys.stderr)
        return 1

    # Open nets are connected again only where nothing reads them. A box is proved against its RTL
    # with every input free, so that proof says nothing of which inputs it reads.
    notes = []
    refused = 0
    if args.restore_from and args.box:
        reference = modules(unescape_modules(args.restore_from.read_text()))
        readers = Readers(dict(found))
        outputs = {box: output_ports(found[box]) for box in box_modules}
        inputs = {box: input_ports(found[box]) for box in box_modules}
        for name in kept:
            if name not in reference:
                continue
            found[name], restored = restore(found[name], reference[name], outputs)
            found[name], reconnected = reconnect_inputs(found[name], reference[name], box_modules, inputs)
            opened = [(f"{pin} open, {net} connected to it", net, own) for pin, net, own in restored]
            opened += [(f"{pin} open, connected to {was}", net, False) for pin, net, was in reconnected]
            for line, net, own in opened:
                reasons, quiet = readers.unread(name, net, outside=own)
                refused += not quiet
                notes.append(f"{'unread' if quiet else 'READ'} {name}: {line}; " + "; ".join(reasons or ["no reader"]))

    # box instances that types names take the names that the reference gives them, after the nets
    # are restored from a netlist that has the names of synthesis, and every other copy of a box is
    # written as the box, because each copy is proved against the RTL module on its own
    retyped = set()
    for name in kept:
        found[name], done = retype(found[name], box_modules, types)
        retyped |= done
        for box, kinds in boxes.items():
            found[name] = rename_instances(found[name], kinds, box)
    unknown = sorted(set(types) - retyped)
    if unknown:
        print(f"{args.top} holds no box instance {', '.join(unknown)}", file=sys.stderr)
        return 1
    if args.name and args.name != top:
        found[top] = re.sub(rf"^module\s+{re.escape(top)}(?=\s*[(;])", f"module {args.name}", found[top], count=1,
                            flags=re.M)

    args.output.write_text("".join(found[name] for name in reversed(kept)))
    written = f" ({top})" if top != args.top else ""
    if args.name and args.name != top:
        written = f" ({top}, written as {args.name})"
    print(f"{args.top}{written}: {len(kept)} modules, {len(box_modules)} boxes, {len(notes)} open nets connected "
          f"again, {refused} of them read")
    for line in notes:
        print(f"  {line}")
    return 1 if refused else 0


if __name__ == "__main__":
    sys.exit(main())
