#!/usr/bin/env python3
"""Writes the equivalence checker's job for the routed netlist against the reference of the RTL."""
import argparse
import pathlib
import sys

# kinds of findings of the reference under which an x of the RTL may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--findings", required=True, type=pathlib.Path)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--netlist", default="in/routed.v")
    parser.add_argument("--top", default="sco_top")
    parser.add_argument("--hints", default="in/stages", help="empty for none")
    parser.add_argument("--memory", type=int, help="budget of resident memory in GB")
    args = parser.parse_args()

    if not args.findings.is_file():
        print(f"no findings file {args.findings}", file=sys.stderr)
        return 1
    kinds = {line.split()[0] for line in args.findings.read_text().splitlines() if line.strip()}
    if "stop" in kinds:
        print("the reference was not written", file=sys.stderr)
        return 1

    libraries = ", ".join(f"'{path}'" for path in args.lib)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        f"  - ['{args.netlist}', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        f"golden_x: {'dont_care' if kinds & DONT_CARE_KINDS else 'free'}",
        "coarse_cells: true",
        "clock: ['clk_i']",
        "report_json: 'report.json'",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
    ]
    if args.hints:
        lines.append(f"hints: ['{args.hints}']")
    if args.memory:
        lines.append(f"budget_rss_gb: {args.memory}")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
