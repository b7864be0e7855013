"""The C register header against the register tables of the interface specification."""

import importlib.util
import pathlib
import re

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "sco_regs.h"
GENERATOR = ROOT / "sw" / "gen_regs_header.py"

# the header describes the default build
BUILD = {"N": 12, "M": 16, "L": 32, "P": 2}


def clean(text):
    return text.replace("``", "").replace("\u2212", "-").strip()


def evaluate(text):
    expression = clean(text).replace("^", "**")
    for symbol, value in BUILD.items():
        expression = re.sub(rf"\b{symbol}\b", str(value), expression)
    return int(eval(expression, {"__builtins__": {}}))


def leading_number(text):
    return int(clean(text).split()[0], 0)


def bit_range(text):
    parts = clean(text).split(":")
    msb = evaluate(parts[0])
    lsb = evaluate(parts[1]) if len(parts) > 1 else msb
    return msb, lsb


def list_tables(text):
    """Every list-table of the document as a list of rows of cell strings, header row first."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
                line = lines[index]
                stripped = line.strip()
                if stripped.startswith("* -"):
                    rows.append([stripped[3:].strip()])
                elif stripped.startswith("-") and rows and line.startswith("     -"):
                    rows[-1].append(stripped[1:].strip())
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
                index += 1
            tables.append(rows)
        else:
            index += 1
    return tables


def bit_names(tables, last_header):
    for rows in tables:
        if rows and rows[0] == ["Bit", "Field", last_header]:
            return [(int(row[0]), clean(row[1])) for row in rows[1:]]
    raise AssertionError(f"no bit table ending in {last_header}")


def document_registers():
    """Register name -> (offset, {field: (msb, lsb, reset)}), and legal ranges by register."""
    text = DOC.read_text()
    tables = list_tables(text)
    fault_bits = bit_names(tables, "Fault (log code)")
    irq_bits = bit_names(tables, "Set when")
    registers = {}
    legal = {}
    for rows in tables:
        header = rows[0] if rows else []
        if header == ["Offset", "Register", "Bits", "Field", "Access", "Reset", "Meaning"]:
            name = None
            for row in rows[1:]:
                offset, register, bits, field, _, reset, _ = (row + [""] * 7)[:7]
                if clean(register):
                    name = clean(register)
                    registers[name] = (int(clean(offset), 16), {})
                fields = registers[name][1]
                msb, lsb = bit_range(bits)
                field = clean(field)
                if field == "see below":
                    names = fault_bits if name == "FAULT" else irq_bits
                    for bit, bit_name in names:
                        fields[bit_name] = (bit, bit, 0)
                elif " to " in field:
                    first, last = (int(re.sub(r"\D", "", part)) for part in field.split(" to "))
                    value = leading_number(reset)
                    for slot in range(first, last + 1):
                        shift = 4 * (slot - first)
                        fields[f"SLOT{slot}"] = (shift + 3, shift, (value >> shift) & 0xF)
                else:
                    fields[field] = (msb, lsb, leading_number(reset))
        elif header == ["Offset", "Register", "Bits", "Reset", "Legal values"]:
            for offset, register, bits, reset, values in rows[1:]:
                msb, lsb = bit_range(bits)
                registers[clean(register)] = (int(clean(offset), 16),
                                              {"VALUE": (msb, lsb, leading_number(reset))})
                if clean(values) != "any":
                    low, high = clean(values).split(" to ")
                    legal[clean(register)] = (evaluate(low), evaluate(high))
        elif header == ["Offset", "Register", "Bits", "Access", "Counts"]:
            for offset, register, bits, _, _ in rows[1:]:
                msb, lsb = bit_range(bits)
                registers[clean(register)] = (int(clean(offset), 16), {"COUNT": (msb, lsb, 0)})
    match = re.search(r"``OVR_COUNT`` at (0x[0-9A-Fa-f]+) \+ 4", text)
    assert match, "OVR_COUNT offset not found in the document"
    return registers, legal, int(match.group(1), 16)


def header_defines():
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define (SCO_\w+)(\(\w+\))? (.+)$", line)
        if match:
            defines[match.group(1)] = match.group(3)
    return defines


def number(text):
    return int(text.rstrip("u"), 0)


@pytest.fixture(scope="module")
def document():
    return document_registers()


@pytest.fixture(scope="module")
def defines():
    return header_defines()


def test_document_parsed(document):
    registers, legal, _ = document
    assert len(registers) > 80
    assert registers["CTRL"][0] == 0x010
    assert registers["MAP_SHADOW1"][1]["SLOT15"] == (31, 28, 0xF)
    assert legal["RUN_LOG2"] == (BUILD["N"] + 4, 22)


def test_registers_match(document, defines):
    registers, _, _ = document
    differences = []
    for name, (offset, fields) in registers.items():
        prefix = f"SCO_{name}"
        if number(defines.get(f"{prefix}_OFFSET", "-1")) != offset:
            differences.append(f"{name}: offset {defines.get(prefix + '_OFFSET')} not 0x{offset:03X}")
        reset = 0
        for field, (msb, lsb, value) in fields.items():
            reset |= value << lsb
            width = msb - lsb + 1
            expected = {"SHIFT": lsb, "WIDTH": width, "MASK": ((1 << width) - 1) << lsb, "RESET": value}
            for item, value_expected in expected.items():
                seen = defines.get(f"{prefix}_{field}_{item}")
                if seen is None or number(seen) != value_expected:
                    differences.append(f"{name}.{field} {item}: header {seen}, document {value_expected}")
        seen = defines.get(f"{prefix}_RESET_VALUE")
        if seen is None or number(seen) != reset:
            differences.append(f"{name} reset: header {seen}, document 0x{reset:08X}")
    assert not differences, "\n".join(differences)


def test_nothing_extra(document, defines):
    registers, _, _ = document
    header_registers = {name[4:-len("_OFFSET")] for name in defines if name.endswith("_OFFSET")}
    assert header_registers - {"OVR_COUNT"} == set(registers)

    # a field belongs to the longest register name that prefixes it (FAULT_ROLLBACKS_VALUE is
    # field VALUE of FAULT_ROLLBACKS, FAULT_ROLLBACKS is field ROLLBACKS of FAULT)
    header_fields = {name: set() for name in registers}
    for define in defines:
        if define.endswith("_SHIFT"):
            body = define[len("SCO_"):-len("_SHIFT")]
            owner = max((name for name in registers if body.startswith(name + "_")), key=len)
            header_fields[owner].add(body[len(owner) + 1:])
    for name, (_, fields) in registers.items():
        assert header_fields[name] == set(fields), f"{name}: header {sorted(header_fields[name])}"


def test_legal_ranges(document, defines):
    _, legal, _ = document
    for name, (low, high) in legal.items():
        assert number(defines[f"SCO_{name}_MIN"]) == low, name
        assert number(defines[f"SCO_{name}_MAX"]) == high, name
    limits = {name[4:-4] for name in defines if name.endswith("_MIN")}
    assert limits == set(legal)


def test_overrange_counters(document, defines):
    _, _, base = document
    assert defines["SCO_OVR_COUNT_OFFSET"] == f"(0x{base:03X}u + 4u * (lane))"
    assert number(defines["SCO_OVR_COUNT_COUNT"]) == BUILD["L"]


def test_header_is_generated():
    spec = importlib.util.spec_from_file_location("gen_regs_header", GENERATOR)
    generator = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(generator)
    assert generator.render() == HEADER.read_text(), "sw/sco_regs.h is stale, run sw/gen_regs_header.py"
