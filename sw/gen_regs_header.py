#!/usr/bin/env python3
"""Write sw/sco_regs.h, the register offsets, fields and reset values for software.

The tables below follow the register map of doc/interface.rst for the default build
(L = 32 lanes, M = 16 channels, N = 12 bits). dv/model/tests/test_regs_header.py checks
the header against that document.
"""

import argparse
import pathlib

LANES = 32
CHANNELS = 16
CODE_WIDTH = 12
LATENCY = 29

FAULT_BITS = ["ROLLBACKS", "BOUND", "ARITHMETIC", "VERIFY", "EXCLUSION", "OVERRUN"]
IRQ_BITS = ["FAULT", "LOG", "LOG_OVERFLOW", "WINDOW", "COMMIT", "ROLLBACK", "CONFIRM", "EXCLUDE",
            "PARITY", "VERIFY_DONE", "HIST_DONE", "APPLIED", "OVERRUN"]

# (name, offset, [(field, msb, lsb, access, reset)])
REGISTERS = [
    ("ID", 0x000, [("ID", 31, 0, "RO", 0x53434F52)]),
    ("VERSION", 0x004, [("MAJOR", 15, 8, "RO", 0x01), ("MINOR", 7, 0, "RO", 0x01)]),
    ("BUILD", 0x008, [("LATENCY", 31, 24, "RO", LATENCY), ("CODE_WIDTH", 23, 16, "RO", CODE_WIDTH),
                      ("CHANNELS", 15, 8, "RO", CHANNELS), ("LANES", 7, 0, "RO", LANES)]),
    ("CTRL", 0x010, [("BYPASS_SKEW", 6, 6, "RW", 0), ("BYPASS_OGAIN", 5, 5, "RW", 0),
                     ("BYPASS_LUT", 4, 4, "RW", 0), ("ADAPT_EN", 0, 0, "RW", 0)]),
    ("CMD", 0x014, [("OVR_CLEAR", 3, 3, "WO", 0), ("COUNT_CLEAR", 2, 2, "WO", 0),
                    ("FAULT_CLEAR", 1, 1, "WO", 0), ("COMMIT", 0, 0, "RW1S", 0)]),
    ("STATUS", 0x018, [("BYPASS", 14, 12, "RO", 0), ("PHASE", 10, 8, "RO", 1),
                       ("DEGRADED", 11, 11, "RO", 0), ("HIST_BUSY", 7, 7, "RO", 0), ("TABLE_BUSY", 6, 6, "RO", 0),
                       ("SOLVER_BUSY", 5, 5, "RO", 0), ("TOKEN_FLIGHT", 4, 4, "RO", 0),
                       ("TOKEN_WAIT", 3, 3, "RO", 0), ("CHECK_PENDING", 2, 2, "RO", 0),
                       ("FROZEN", 1, 1, "RO", 0), ("RUNNING", 0, 0, "RO", 0)]),
    ("FAULT", 0x01C, [(name, bit, bit, "W1C", 0) for bit, name in enumerate(FAULT_BITS)]),
    ("EXCLUDE", 0x020, [("CHAN", CHANNELS - 1, 0, "W1C", 0)]),
    ("STUCK", 0x024, [("LANE", LANES - 1, 0, "RO", 0)]),
    ("PARITY", 0x028, [("CHAN", CHANNELS - 1, 0, "W1C", 0)]),
    ("TABLE_VALID", 0x02C, [("CHAN", CHANNELS - 1, 0, "RO", 0)]),
    ("IRQ_RAW", 0x040, [(name, bit, bit, "W1C", 0) for bit, name in enumerate(IRQ_BITS)]),
    ("IRQ_ENABLE", 0x044, [(name, bit, bit, "RW", 0) for bit, name in enumerate(IRQ_BITS)]),
    ("IRQ_STATUS", 0x048, [(name, bit, bit, "RO", 0) for bit, name in enumerate(IRQ_BITS)]),
    ("MAP_SHADOW0", 0x060, [(f"SLOT{s}", 4 * s + 3, 4 * s, "RW", s) for s in range(8)]),
    ("MAP_SHADOW1", 0x064, [(f"SLOT{s}", 4 * (s - 8) + 3, 4 * (s - 8), "RW", s) for s in range(8, 16)]),
    ("MAP_ACTIVE0", 0x068, [(f"SLOT{s}", 4 * s + 3, 4 * s, "RO", s) for s in range(8)]),
    ("MAP_ACTIVE1", 0x06C, [(f"SLOT{s}", 4 * (s - 8) + 3, 4 * (s - 8), "RO", s) for s in range(8, 16)]),
    ("MAP_APPLY", 0x070, [("APPLY", 0, 0, "WO", 0)]),
]

# calibration configuration: (name, width, reset, legal minimum, legal maximum), from 0x080
CONFIG = [
    ("KIND_EN", 4, 0xF, None, None),
    ("WINDOW_LOG2", 5, 16, 10, 18),
    ("MU_SHIFT_MAX", 12, 0xAA7, None, None),
    ("OFFSET_LIMIT", 16, 512, None, None),
    ("OFFSET_STEP", 16, 256, None, None),
    ("GAIN_LIMIT", 16, 8192, None, None),
    ("GAIN_STEP", 16, 4096, None, None),
    ("SKEW_LIMIT", 15, 8192, None, None),
    ("SKEW_STEP", 15, 4096, None, None),
    ("PLAUS_OFFSET", 16, 256, None, None),
    ("PLAUS_GAIN", 16, 8192, None, None),
    ("PLAUS_SKEW", 16, 6554, None, None),
    ("HALF_K", 8, 48, None, None),
    ("VAR_K", 8, 8, None, None),
    ("NOISE_CAP", 16, 1024, None, None),
    ("OOB_RATIO", 10, 256, None, None),
    ("CLIP_SHIFT", 5, 12, None, None),
    ("SILENT_LIMIT", 16, 4096, None, None),
    ("STUCK_THRESHOLD", 16, 1024, None, None),
    ("DEAD_SHIFT", 4, 6, None, None),
    ("METRIC_MARGIN", 4, 3, None, None),
    ("METRIC_FLOOR", 16, 256, None, None),
    ("FAULT_ROLLBACKS", 4, 4, 1, 15),
    ("FAULT_BOUNDS", 4, 4, 1, 15),
    ("RUN_LOG2", 5, CODE_WIDTH + 8, CODE_WIDTH + 4, 22),
    ("EXC_MIN", 16, 64, None, None),
    ("ENS_MIN", 16, 8, None, None),
    ("SMOOTH_SHIFT", 3, 2, 1, 7),
    ("DISTINCT_MIN", 15, 1 << (CODE_WIDTH - 1), None, None),
    ("RAIL_SHIFT", 5, 6, None, None),
]

# the step schedule and check, from 0x120
CONFIG_HIGH = [
    ("CHECK_SHIFT", 4, 5, None, None),
    ("RESTART_SHIFT", 3, 4, None, None),
    ("RESTART_OFFSET", 15, 0, None, None),
    ("RESTART_GAIN", 15, 512, None, None),
    ("RESTART_SKEW", 15, 512, None, None),
]

COUNTERS = ["WINDOW_COUNT", "INVALID_COUNT", "COMMIT_COUNT", "TABLE_COUNT", "ROLLBACK_COUNT",
            "TOKEN_COUNT", "OVERRUN_COUNT", "PARITY_COUNT"]

OVR_COUNT_OFFSET = 0x180

REGISTERS += [(name, 0x080 + 4 * index, [("VALUE", width - 1, 0, "RW", reset)])
              for index, (name, width, reset, _, _) in enumerate(CONFIG)]
REGISTERS += [(name, 0x120 + 4 * index, [("VALUE", width - 1, 0, "RW", reset)])
              for index, (name, width, reset, _, _) in enumerate(CONFIG_HIGH)]
REGISTERS += [(name, 0x100 + 4 * index, [("COUNT", 31, 0, "RO", 0)])
              for index, name in enumerate(COUNTERS)]
REGISTERS += [
    ("COEF_SEL", 0x200, [("BANK", 9, 8, "RW", 0), ("CHAN", 3, 0, "RW", 0)]),
    ("COEF_OFFSET", 0x204, [("OFFSET", CODE_WIDTH + 4, 0, "RW", 0)]),
    ("COEF_GAIN", 0x208, [("GAIN", 17, 0, "RW", 0x20000)]),
    ("COEF_SKEW", 0x20C, [("SKEW", 15, 0, "RW", 0)]),
    ("SNAP_SEL", 0x220, [("HALF", 12, 12, "RW", 0), ("STAT", 11, 8, "RW", 0), ("SLOT", 3, 0, "RW", 0)]),
    ("SNAP_LO", 0x224, [("DATA", 31, 0, "RO", 0)]),
    ("SNAP_HI", 0x228, [("DATA", 31, 0, "RO", 0)]),
    ("SNAP_WINDOW", 0x22C, [("FULL_VALID", 31, 31, "RO", 0), ("HALF_VALID", 30, 30, "RO", 0),
                            ("INDEX", 15, 0, "RO", 0)]),
    ("SPARE_ADDR", 0x240, [("COPY", 18, 16, "RW", 0), ("PAIR", CODE_WIDTH - 2, 0, "RW", 0)]),
    ("SPARE_WDATA", 0x244, [("ENTRY1", 24, 16, "WO", 0), ("ENTRY0", 8, 0, "WO", 0)]),
    ("SPARE_RDATA", 0x248, [("ENTRY1", 24, 16, "RO", 0), ("ENTRY0", 8, 0, "RO", 0)]),
    ("SPARE_CMD", 0x24C, [("CHAN", 11, 8, "RW", 0), ("COMMIT", 2, 2, "RW1S", 0),
                          ("CLEAR", 1, 1, "WO", 0), ("VERIFY", 0, 0, "WO", 0)]),
    ("SPARE_STATUS", 0x250, [("RESULT", 10, 8, "RO", 0), ("VERIFIED", 4, 4, "RO", 0),
                             ("TAG", 3, 2, "RO", 0), ("BUSY", 1, 1, "RO", 0), ("LOCKED", 0, 0, "RO", 0)]),
    ("HIST_CTRL", 0x280, [("CHAN", 11, 8, "RW", 0), ("START", 0, 0, "WO", 0)]),
    ("HIST_STATUS", 0x284, [("SOURCE", 16, 16, "RO", 0), ("CHAN", 11, 8, "RO", 0),
                            ("ABANDONED", 2, 2, "RO", 0), ("DONE", 1, 1, "RO", 0), ("BUSY", 0, 0, "RO", 0)]),
    ("HIST_ADDR", 0x288, [("RAM", 19, 16, "RW", 0), ("CODE", CODE_WIDTH - 1, 0, "RW", 0)]),
    ("HIST_DATA", 0x28C, [("COUNT", 31, 0, "RO", 0)]),
    ("HIST_TOTAL", 0x290, [("COUNT", 31, 0, "RO", 0)]),
    ("HIST_RAIL_LOW", 0x294, [("COUNT", 31, 0, "RO", 0)]),
    ("HIST_RAIL_HIGH", 0x298, [("COUNT", 31, 0, "RO", 0)]),
    ("HIST_OVR", 0x29C, [("COUNT", 31, 0, "RO", 0)]),
    ("HIST_DISTINCT", 0x2A0, [("COUNT", 31, 0, "RO", 0)]),
    ("LOG_HEAD", 0x2C0, [("VALID", 31, 31, "RO", 0), ("CODE", 29, 24, "RO", 0),
                         ("CHAN", 19, 16, "RO", 0), ("WINDOW", 15, 0, "RO", 0)]),
    ("LOG_STATUS", 0x2C4, [("OVERFLOW", 8, 8, "W1C", 0), ("COUNT", 5, 0, "RO", 0)]),
    ("LOG_POP", 0x2C8, [("POP", 0, 0, "WO", 0)]),
]


def hex32(value):
    return f"0x{value:08X}u"


def render():
    lines = [
        "/* Generated by sw/gen_regs_header.py from its register tables; do not edit. */",
        "/* Register map of the default build: 32 lanes, 16 channels, 12-bit codes. */",
        "",
        "#ifndef SCO_REGS_H",
        "#define SCO_REGS_H",
        "",
        f"#define SCO_LANES {LANES}u",
        f"#define SCO_CHANNELS {CHANNELS}u",
        f"#define SCO_CODE_WIDTH {CODE_WIDTH}u",
        "",
    ]
    for name, offset, fields in sorted(REGISTERS, key=lambda register: register[1]):
        reset = 0
        for _, msb, lsb, _, value in fields:
            reset |= value << lsb
        prefix = f"SCO_{name}"
        lines.append(f"#define {prefix}_OFFSET 0x{offset:03X}u")
        lines.append(f"#define {prefix}_RESET_VALUE {hex32(reset)}")
        for field, msb, lsb, access, value in fields:
            width = msb - lsb + 1
            mask = ((1 << width) - 1) << lsb
            lines.append(f"#define {prefix}_{field}_SHIFT {lsb}u")
            lines.append(f"#define {prefix}_{field}_WIDTH {width}u")
            lines.append(f"#define {prefix}_{field}_MASK {hex32(mask)}")
            lines.append(f"#define {prefix}_{field}_RESET 0x{value:X}u")
        lines.append("")

    lines += [
        "/* over-range counters, one per lane */",
        f"#define SCO_OVR_COUNT_OFFSET(lane) (0x{OVR_COUNT_OFFSET:03X}u + 4u * (lane))",
        f"#define SCO_OVR_COUNT_COUNT {LANES}u",
        "#define SCO_OVR_COUNT_RESET_VALUE 0x00000000u",
        "",
        "/* legal values of the configuration registers */",
    ]
    for name, _, _, low, high in CONFIG + CONFIG_HIGH:
        if low is not None:
            lines.append(f"#define SCO_{name}_MIN {low}u")
            lines.append(f"#define SCO_{name}_MAX {high}u")
    lines += ["", "#endif", ""]

    names = [line.split()[1].split("(")[0] for line in lines if line.startswith("#define")]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SystemExit(f"names defined twice: {', '.join(duplicates)}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", type=pathlib.Path,
                        default=pathlib.Path(__file__).resolve().parent / "sco_regs.h")
    arguments = parser.parse_args()
    arguments.output.write_text(render())


if __name__ == "__main__":
    main()
