#!/usr/bin/env python3
"""Draws one-line RTL faults for the units named on the command line.

Lines are drawn with shuf from a fixed random source. Each drawn line takes
the first operator of its category that applies. Rows already in the table
are kept, and a unit that already has rows is never drawn again.
"""
import hashlib
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
SEED = "scoria-tiadc-mutants"
COLUMNS = ["id", "unit", "category", "file", "line", "old", "new", "test", "waiver"]

# unit: files, control share, data share, default catching test
UNITS = {
    "ingress": (["rtl/sco_ingress.sv"], 1, 1, "dp_random_coef"),
    "lutpool": (["rtl/sco_lutpool*.sv"], 3, 1, "lutpool"),
    "ogain": (["rtl/sco_ogain.sv"], 1, 1, "dp_random_coef"),
    "skew": (["rtl/sco_skew*.sv"], 1, 2, "dp_random_coef"),
    "egress": (["rtl/sco_egress.sv"], 1, 1, "top_overrun"),
    "stats": (["rtl/sco_stats*.sv"], 1, 2, "stats_unit"),
    "hist": (["rtl/sco_hist*.sv"], 1, 2, "hist_unit"),
    "solver": (["rtl/sco_solver*.sv"], 1, 3, "solver_exact"),
    "coef": (["rtl/sco_coef*.sv"], 2, 2, "decision_rows"),
    "health": (["rtl/sco_health*.sv"], 2, 0, "stuck_faults"),
    "regs": (["rtl/sco_regs*.sv"], 1, 0, "top_regs"),
    "tloop": (["rtl/sco_tloop.sv"], 1, 0, "table_eligibility"),
}

CONTROL_WORDS = re.compile(
    r"\b(if|else|case)\b|valid|token|ready|lock|busy|state|tag|verified|done|refused|clear|"
    r"start|enable|stuck|run|count|parity|bypass|load|write|read")

CONTROL_OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" >= ", " > "),
    (r" < ", " <= "),
    (r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
]

DATA_OPERATORS = [
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"(\w)\+(\w)", r"\1-\2"),
    (r">>>", ">>"),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r"~", ""),
    (r"\[0\]", "[1]"),
]


def candidates(path):
    text = pathlib.Path(path).read_text().splitlines()
    skip = 0
    for number, line in enumerate(text, start=1):
        code = line.split("//")[0]
        if code.strip().startswith("`ifndef SYNTHESIS"):
            skip += 1
        if skip:
            if code.strip().startswith("`endif"):
                skip -= 1
            continue
        stripped = code.strip()
        if not stripped or stripped.startswith(("`", "input", "output", "localparam", "parameter",
                                                "logic", "typedef", "module", "import", ".")):
            continue
        yield number, line


def mutate(line, operators):
    code, _, comment = line.partition("//")
    for pattern, replacement in operators:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, code, count=1)
            return new + ("//" + comment if comment else "")
    return None


def random_source(unit, category):
    path = pathlib.Path("build/mutants") / f"random_{unit}_{category}"
    path.parent.mkdir(parents=True, exist_ok=True)
    block, data = f"{SEED}/{unit}/{category}".encode(), bytearray()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))
    return path


def draw(unit):
    patterns, control, data, test = UNITS[unit]
    files = sorted({str(p) for pattern in patterns for p in pathlib.Path(".").glob(pattern)})
    if not files:
        sys.exit(f"no RTL for unit {unit}")
    pools = {"control": [], "data": []}
    for path in files:
        for number, line in candidates(path):
            control_new = mutate(line, CONTROL_OPERATORS)
            data_new = mutate(line, DATA_OPERATORS)
            if CONTROL_WORDS.search(line.split("//")[0]) and control_new:
                pools["control"].append((path, number, line, control_new))
            elif data_new:
                pools["data"].append((path, number, line, data_new))
    rows = []
    for category, count in (("control", control), ("data", data)):
        pool = pools[category]
        if count and len(pool) < count:
            sys.exit(f"unit {unit} has {len(pool)} {category} lines, needs {count}")
        keys = "\n".join(str(index) for index in range(len(pool))) + "\n"
        chosen = subprocess.run(
            ["shuf", "-n", str(count), "--random-source", str(random_source(unit, category))],
            input=keys, capture_output=True, text=True, check=True).stdout.split()
        for index in chosen:
            path, number, line, new = pool[int(index)]
            rows.append([unit, category, path, str(number), line.strip(), new.strip(), test, ""])
    return rows


def main():
    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    drawn = {row[1] for row in existing}
    rows = existing[:]
    last = max((int(row[0][1:]) for row in existing), default=0)
    for unit in sys.argv[1:]:
        if unit in drawn:
            print(f"{unit}: already drawn, kept")
            continue
        for row in draw(unit):
            last += 1
            rows.append([f"M{last:02d}"] + row)
    TABLE.write_text("\t".join(COLUMNS) + "\n" + "".join("\t".join(r) + "\n" for r in rows))
    print(f"{len(rows)} rows in {TABLE}")


if __name__ == "__main__":
    main()
