from .build import LATENCY
from .generation import StimulusError
from .period import SOLVE_FRAMES, decision_points
from .regs import FULL, IRQ, OVERRUN_LIMIT, RW, RW1S
from .regs_vectors import RegsScript

# bits that start an action, kept out of the plain write and read-back sweep
ACTION_BITS = {"CMD": 0xF, "MAP_APPLY": 0x1, "SPARE_CMD": 0x7, "HIST_CTRL": 0x1, "LOG_POP": 0x1,
               "CTRL": 0x71}


def map_word(slots):
    return sum((chan & 0xF) << (4 * index) for index, chan in enumerate(slots))


def write_shadow_map(script, lanemap):
    script.write_name("MAP_SHADOW0", map_word(lanemap[:8]))
    script.write_name("MAP_SHADOW1", map_word(lanemap[8:16]))


def unmapped(script):
    mapped = set(script.model.map)
    return [address for address in range(0, 0x300, 4) if address not in mapped]


def sweep(script, registers):
    rng = script.rng
    for register in registers:
        quiet = ~ACTION_BITS.get(register.name, 0) & FULL
        patterns = [FULL & quiet, 0, int(rng.integers(0, 1 << 32)) & quiet]
        for pattern in patterns:
            script.write(register.offset, pattern)
            script.read(register.offset)


def scenario_map(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    model = script.model
    registers = sorted(model.map.values(), key=lambda register: register.offset)

    # reset values
    for register in registers:
        script.read(register.offset)

    # write and read back, reserved bits and read-only registers
    sweep(script, registers)
    for register in registers:
        script.write(register.offset, register.reset)

    # unmapped and misaligned addresses
    for address in unmapped(script) + [0x0300, 0x0FFC, 0x1000, 0x7FFC, 0x8000, 0xFFFC]:
        script.write(address, 0xFFFFFFFF)
        script.read(address)
    for register in registers[::3]:
        for offset in (1, 2, 3):
            script.write(register.offset + offset, 0x5A5A5A5A)
            script.read(register.offset + offset)
        script.read(register.offset)

    # partial strobes on writes, any strobe on reads
    for register in registers:
        if register.read_only:
            continue
        strobe = int(script.rng.integers(0, 15))
        quiet = ~ACTION_BITS.get(register.name, 0) & FULL
        script.write(register.offset, int(script.rng.integers(0, 1 << 32)) & quiet, strobe=strobe)
        script.read(register.offset, strobe=int(script.rng.integers(0, 16)))
    for strobe in range(15):
        script.write_name("OFFSET_LIMIT", 0x1234, strobe=strobe)
    script.read_name("OFFSET_LIMIT")

    # legal ranges
    n, m, p = build.code_width, build.channels, build.lanes_per_channel
    ranges = [("WINDOW_LOG2", [0, 9, 10, 18, 19, 31, 12 | 0x20]),
              ("FAULT_ROLLBACKS", [0, 1, 15]),
              ("FAULT_BOUNDS", [0, 15, 1]),
              ("RUN_LOG2", [n + 3, n + 4, 22, 23, 31, n + 8]),
              ("SMOOTH_SHIFT", [0, 1, 7, 2 | 0x8]),
              ("MU_SHIFT_MAX", [0xFFF, 0x1F0F, 0x0F0, 0x884]),
              ("CHECK_SHIFT", [0xF, 0x10, 5]),
              ("RESTART_SHIFT", [7, 0xF, 4]),
              ("RESTART_OFFSET", [0x7FFF, 0xFFFF, 0]),
              ("RESTART_GAIN", [0x7FFF, 0x18000, 512]),
              ("RESTART_SKEW", [0x7FFF, 0xFFFF, 512]),
              ("COEF_SEL", [0x300, 0x200 | (m - 1), 0x100, m, 0x000]),
              ("SNAP_SEL", [0x800, 0xF00, 0x1700, 0x0700, 0x1600 | (m - 1), m, 0]),
              ("SPARE_ADDR", [p << 16, 7 << 16, (p - 1) << 16, 0]),
              ("SPARE_CMD", [m << 8, (m - 1) << 8, 0]),
              ("HIST_CTRL", [m << 8, 0xF00, (m - 1) << 8, 0]),
              ("HIST_ADDR", [(p + 1) << 16, 0xF << 16, p << 16 | ((1 << n) - 1), 0])]
    for name, values in ranges:
        for value in values:
            script.write_name(name, value)
            script.read_name(name)
    for register in registers:
        script.read(register.offset)
    return script


def scenario_random(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    model = script.model
    rng = script.rng
    plain = [register for register in model.map.values()
             if register.name not in ("MAP_APPLY", "LOG_POP", "SPARE_WDATA", "SPARE_RDATA", "HIST_DATA",
                                      "SNAP_LO")]
    spare = ["SPARE_ADDR", "SPARE_WDATA", "SPARE_RDATA"]
    holes = unmapped(script)
    for index in range(spec.get("accesses", 1500)):
        if index % 300 == 150:
            script.traffic = "random" if script.traffic == "idle" else "idle"
        gap = int(rng.choice([0, 0, 0, 1, 2, 3, 5, 9]))
        choice = rng.random()
        if choice < 0.05:
            address = int(rng.choice(holes)) if rng.random() < 0.5 else int(rng.integers(0, 0x300)) | 1
            script.access(bool(rng.integers(2)), address, int(rng.integers(0, 1 << 32)), gap=gap)
            continue
        if choice < 0.12:
            name = str(rng.choice(spare))
            register = model.by_name[name]
            data = int(rng.integers(0, 1 << 32))
            if name == "SPARE_ADDR":
                data &= (build.lanes_per_channel - 1) << 16 | 0xFFFF
            script.access(bool(rng.integers(2)), register.offset, data, gap=gap)
            continue
        register = plain[int(rng.integers(len(plain)))]
        quiet = ~ACTION_BITS.get(register.name, 0) & FULL
        if register.name == "CTRL":
            quiet |= 0x70
        write = bool(rng.integers(2))
        data = int(rng.integers(0, 1 << 32)) & quiet
        if rng.random() < 0.5 and any(item.legal for item in register.fields):
            data = sum(int(rng.integers(item.legal[0], item.legal[1] + 1)) << item.lsb if item.legal else
                       int(rng.integers(0, 1 << (item.msb - item.lsb + 1))) << item.lsb
                       for item in register.fields if item.access in (RW, RW1S))
            data &= quiet
        strobe = 0xF if rng.random() < 0.9 else int(rng.integers(0, 16))
        if register.name == "CTRL" and write:
            # a bypass change waits up to the token bound, so the next one keeps clear of it
            script.access(True, register.offset, data & 0x70, strobe=strobe, gap=gap)
            if strobe == 0xF:
                script.settle()
            continue
        script.access(write, register.offset, data, strobe=strobe, gap=gap)
    return script


def scenario_reset(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    model = script.model
    script.traffic = "random"
    changed = ["WINDOW_LOG2", "IRQ_ENABLE", "MAP_SHADOW0", "COEF_SEL", "SNAP_SEL", "HIST_ADDR"]
    for cycles in (1, 2, 5, 17):
        script.idle(40)
        script.write_name("WINDOW_LOG2", 12)
        script.write_name("IRQ_ENABLE", 0x1FFF)
        script.write_name("MAP_SHADOW0", 0x01234567)
        script.write_name("COEF_SEL", 0x201)
        script.write_name("SNAP_SEL", 0x1203)
        script.write_name("HIST_ADDR", 0x10005)
        for name in changed:
            script.read_name(name)
        # a write taken just before the reset is undone by it
        script.cut(True, model.by_name["OFFSET_LIMIT"].offset, 0x7777, cycles)
        for name in ["OFFSET_LIMIT"] + changed:
            script.read_name(name)
        script.idle(60)
        script.cut(False, model.by_name["ID"].offset, 0, cycles)
        script.read_name("VERSION")
        script.idle(int(script.rng.integers(1, 30)))
        script.reset(cycles)
        # the master may already be in its access phase in the first cycle after reset
        script.write_name("CTRL", 0x10, early=cycles % 2 == 1)
        script.read_name("CTRL")
        script.settle()
        script.read_name("STATUS")
    script.traffic = "idle"
    return script


def scenario_lanemap(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    m = build.channels
    identity = list(range(m))
    script.traffic = "random"
    script.idle(50)
    script.write_name("IRQ_ENABLE", 1 << IRQ["APPLIED"])

    # illegal maps
    duplicate = list(identity)
    duplicate[m - 1] = 0
    write_shadow_map(script, duplicate)
    script.write_name("MAP_APPLY", 1)
    if m < 16:
        wide = list(identity)
        wide[0] = m
        write_shadow_map(script, wide)
        script.write_name("MAP_APPLY", 1)
        script.write_name("MAP_SHADOW1", 0xFFFFFFFF)
        script.read_name("MAP_SHADOW1")
    script.write_name("MAP_APPLY", 0)
    for name in ("MAP_SHADOW0", "MAP_SHADOW1", "MAP_ACTIVE0", "MAP_ACTIVE1", "TOKEN_COUNT", "STATUS",
                 "IRQ_RAW"):
        script.read_name(name)

    # a legal apply, an apply while it waits and a shadow rewritten at once
    rotated = identity[1:] + identity[:1]
    write_shadow_map(script, rotated)
    script.write_name("MAP_APPLY", 1)
    script.write_name("MAP_APPLY", 1)
    write_shadow_map(script, identity[::-1])
    script.read_name("MAP_SHADOW0")
    script.settle()
    for name in ("MAP_ACTIVE0", "MAP_ACTIVE1", "TOKEN_COUNT", "STATUS", "IRQ_RAW", "IRQ_STATUS"):
        script.read_name(name)
    script.write_name("IRQ_RAW", 1 << IRQ["APPLIED"])
    script.read_name("IRQ_RAW")

    # a second apply after the bound of the first token, which may meet it in flight
    script.write_name("MAP_APPLY", 1)
    script.idle(88)
    write_shadow_map(script, identity)
    script.write_name("MAP_APPLY", 1)
    script.write_name("MAP_APPLY", 1)
    script.settle()
    for name in ("MAP_ACTIVE0", "MAP_ACTIVE1", "TOKEN_COUNT", "STATUS", "IRQ_RAW"):
        script.read_name(name)

    # applies every other cycle after a legal one, so that one of them meets its token in flight
    write_shadow_map(script, rotated)
    script.write_name("MAP_APPLY", 1)
    for _ in range(spec.get("attempts", 40)):
        script.write_name("MAP_APPLY", 1)
    for _ in range(spec.get("attempts", 40)):
        script.read_name("STATUS")
        script.write_name("MAP_APPLY", 1)
    script.settle()
    for name in ("MAP_ACTIVE0", "MAP_ACTIVE1", "TOKEN_COUNT", "IRQ_RAW"):
        script.read_name(name)

    # random legal and illegal maps under traffic
    for _ in range(spec.get("applies", 6)):
        lanemap = list(script.rng.permutation(m))
        if script.rng.random() < 0.3:
            lanemap[int(script.rng.integers(m))] = lanemap[int(script.rng.integers(m))]
        write_shadow_map(script, lanemap)
        script.write_name("MAP_APPLY", 1)
        script.settle()
        script.read_name("MAP_ACTIVE0")
        script.read_name("MAP_ACTIVE1")
    script.read_name("TOKEN_COUNT")
    script.traffic = "idle"
    return script


def scenario_irq(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    m = build.channels
    all_bits = (1 << len(IRQ)) - 1

    # enables alone raise nothing
    script.write_name("IRQ_ENABLE", all_bits)
    script.read_name("IRQ_STATUS")
    script.write_name("IRQ_ENABLE", 0)

    # applied, from a bypass change with the interrupt masked, then enabled
    script.write_name("CTRL", 0x10)
    script.settle()
    script.read_name("IRQ_RAW")
    script.read_name("IRQ_STATUS")
    script.read_name("STATUS")
    script.write_name("IRQ_ENABLE", 1 << IRQ["APPLIED"])
    script.idle(5)
    script.read_name("IRQ_STATUS")
    script.write_name("IRQ_ENABLE", 0)
    script.idle(3)
    script.write_name("IRQ_ENABLE", 1 << IRQ["APPLIED"])
    script.write_name("IRQ_RAW", ~(1 << IRQ["APPLIED"]) & FULL)
    script.idle(3)
    script.write_name("IRQ_RAW", 1 << IRQ["APPLIED"])
    script.idle(4)
    script.read_name("IRQ_RAW")
    script.write_name("CTRL", 0x00)
    script.settle()
    script.read_name("IRQ_RAW")
    script.write_name("IRQ_RAW", all_bits)

    # verify done, from a pass over an unwritten spare
    script.write_name("IRQ_ENABLE", all_bits)
    script.write_name("SPARE_CMD", 0x1)
    script.settle()
    for name in ("IRQ_RAW", "IRQ_STATUS", "SPARE_STATUS"):
        script.read_name(name)
    script.write_name("IRQ_RAW", 1 << IRQ["VERIFY_DONE"])

    # capture abandoned by a lane map token: histogram done and a log entry
    script.write_name("HIST_CTRL", (m - 1) << 8 | 1)
    script.idle(4)
    for name in ("HIST_STATUS", "STATUS"):
        script.read_name(name)
    script.write_name("HIST_CTRL", 1)
    script.read_name("HIST_DATA")
    lanemap = list(range(m))[::-1]
    write_shadow_map(script, lanemap)
    script.write_name("MAP_APPLY", 1)
    script.settle()
    for name in ("IRQ_RAW", "IRQ_STATUS", "HIST_STATUS", "LOG_HEAD", "LOG_STATUS", "STATUS"):
        script.read_name(name)
    script.write_name("LOG_POP", 1)
    script.read_name("LOG_STATUS")
    script.write_name("LOG_POP", 1)
    script.write_name("IRQ_RAW", all_bits)
    script.read_name("IRQ_RAW")

    # commit of an unchanged shadow bank
    script.write_name("CMD", 0x1)
    script.read_name("CMD")
    script.settle(11 * m + 296 + 80)
    for name in ("IRQ_RAW", "CMD", "STATUS", "COMMIT_COUNT", "TOKEN_COUNT"):
        script.read_name(name)
    script.write_name("IRQ_RAW", all_bits)

    # overrun, fault and freeze
    script.traffic = "random"
    script.idle(40)
    script.set_ready(False)
    script.idle(1)
    script.set_ready(True)
    script.idle(30)
    script.traffic = "idle"
    script.settle()
    for name in ("IRQ_RAW", "FAULT", "STATUS", "OVERRUN_COUNT", "LOG_STATUS", "LOG_HEAD"):
        script.read_name(name)
    script.write_name("CMD", 0x1)
    script.write_name("FAULT", 0x1F)
    script.read_name("FAULT")
    script.write_name("FAULT", 1 << 5)
    script.idle(3)
    script.read_name("FAULT")
    script.read_name("STATUS")
    script.write_name("IRQ_RAW", all_bits)
    script.idle(3)
    script.read_name("IRQ_RAW")
    script.write_name("CMD", 0x4)
    script.read_name("OVERRUN_COUNT")
    script.read_name("TOKEN_COUNT")

    # a W1C at every edge around the set of a single overrun, so one of them meets it
    overrun = 1 << IRQ["OVERRUN"]
    script.write_name("IRQ_ENABLE", overrun)
    script.traffic = "random"
    for offset in range(OVERRUN_LIMIT + 2):
        script.idle(LATENCY + 8)
        lost = script.model.cycle + 2
        script.ready_changes[lost] = False
        script.ready_changes[lost + 1] = True
        script.idle(lost + offset - script.model.cycle)
        script.write_name("IRQ_RAW", overrun)
        script.idle(4)
        script.read_name("IRQ_RAW")
        script.idle(OVERRUN_LIMIT + 4)
        script.write_name("IRQ_RAW", overrun)
        script.read_name("IRQ_RAW")
    script.write_name("IRQ_ENABLE", 0)

    # the same for a fault, cleared by a W1C and by CMD.FAULT_CLEAR
    fault = 1 << 5
    for clear, data in (("FAULT", fault), ("CMD", 0x2)):
        for offset in range(OVERRUN_LIMIT + 2):
            script.idle(LATENCY + 8)
            lost = script.model.cycle + 2
            script.ready_changes[lost] = False
            script.ready_changes[lost + 1] = True
            script.idle(lost + offset - script.model.cycle)
            script.write_name(clear, data)
            script.idle(4)
            script.read_name("FAULT")
            script.idle(OVERRUN_LIMIT + 4)
            script.write_name("FAULT", fault)
            script.read_name("FAULT")
    script.traffic = "idle"
    script.read_name("OVERRUN_COUNT")
    return script



def scenario_overrun_irq(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    overrun = 1 << IRQ["OVERRUN"]
    length = int(spec.get("overrun_cycles", 10))
    clear_at = int(spec.get("clear_at", 4))

    # valid frames in every cycle and the overrun interrupt alone enabled
    script.traffic = "random"
    script.write_name("IRQ_ENABLE", overrun)
    script.idle(LATENCY + 8)
    script.read_name("IRQ_RAW")

    # TREADY low for a run of frames, with a W1C of the bit in the middle of it
    first = script.model.cycle + 2
    script.ready_changes[first] = False
    script.ready_changes[first + length] = True
    script.idle(first + clear_at - script.model.cycle)
    script.write_name("IRQ_RAW", overrun)
    raw = script.read_name("IRQ_RAW")
    if script.model.cycle >= first + length:
        raise StimulusError("the read after the W1C ends after the overrun")
    if not raw.data & raw.mask & overrun:
        raise StimulusError("IRQ_RAW.OVERRUN is not expected set after the W1C")
    script.read_name("IRQ_STATUS")
    levels = script.irq[first + OVERRUN_LIMIT + 2:first + length]
    if levels != [1] * len(levels):
        raise StimulusError("irq_o is not expected high through the overrun")

    # the bit holds after the overrun, and a W1C with no overrun clears it
    script.traffic = "idle"
    script.settle()
    script.read_name("IRQ_RAW")
    count = script.read_name("OVERRUN_COUNT")
    if count.mask != FULL or count.data != length:
        raise StimulusError(f"OVERRUN_COUNT expected {length}, the model gives {count.data}")
    script.write_name("IRQ_RAW", overrun)
    script.read_name("IRQ_RAW")
    script.read_name("IRQ_STATUS")
    script.write_name("IRQ_ENABLE", 0)
    return script

def scenario_concurrent(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    m = build.channels
    coefficients = ("COEF_OFFSET", "COEF_GAIN", "COEF_SKEW")

    # the solver owns the shadow bank, the spare and the histogram while adaptation runs
    script.write_name("SPARE_WDATA", 0x01230045)
    script.write_name("CTRL", 0x1)
    script.idle(4)
    script.read_name("STATUS")
    for bank in (0, 1, 2):
        script.write_name("COEF_SEL", bank << 8 | 3)
        for name in coefficients:
            script.read_name(name)
            script.write_name(name, 5)
    script.write_name("COEF_SEL", 0)
    for name in ("SPARE_WDATA", "SPARE_RDATA", "HIST_DATA"):
        script.read_name(name)
        script.write_name(name, 0x10001)
    for action in (0x1, 0x2, 0x4, 0x0):
        script.write_name("SPARE_CMD", action | 2 << 8)
    script.write_name("HIST_CTRL", 0x201)
    script.write_name("HIST_CTRL", 0x200)
    script.write_name("CMD", 0x1)
    script.read_name("SPARE_STATUS")

    # a bypass bit ends adaptation and gives the resources back
    script.write_name("CTRL", 0x21)
    script.idle(4)
    script.read_name("STATUS")
    for name in coefficients:
        script.read_name(name)
    script.write_name("CTRL", 0x0)
    script.settle()

    # shadow writes, the spare by pairs and read back
    script.write_name("SPARE_ADDR", 0)
    for pair in range(4):
        script.write_name("SPARE_WDATA", (0x100 | pair) << 16 | pair)
    script.read_name("SPARE_ADDR")
    script.read_name("SPARE_STATUS")
    script.write_name("SPARE_ADDR", 0)
    for pair in range(4):
        script.read_name("SPARE_RDATA")
    script.write_name("SPARE_CMD", 0x2)
    script.read_name("SPARE_STATUS")
    script.write_name("SPARE_CMD", 0x3)
    script.write_name("SPARE_CMD", 0x4)

    # a software commit waits for its token and refuses what would change it
    for name, value in zip(coefficients, (0, 1 << 17, 0)):
        script.write_name(name, value)
    script.write_name("CMD", 0x1)
    script.read_name("CMD")
    script.write_name("COEF_OFFSET", 7)
    script.write_name("CMD", 0x1)
    script.write_name("SPARE_CMD", 0x4)
    script.read_name("STATUS")
    script.settle(11 * m + 296 + 80)
    for name in ("CMD", "STATUS", "COMMIT_COUNT", "TOKEN_COUNT"):
        script.read_name(name)
    script.write_name("CMD", 0x1)
    script.write_name("COEF_OFFSET", 7)
    script.read_name("COEF_OFFSET")
    script.write_name("COEF_SEL", 0x100)
    script.read_name("COEF_OFFSET")

    # a capture is abandoned when adaptation starts
    script.write_name("HIST_CTRL", 0x101)
    script.write_name("HIST_CTRL", 0x101)
    script.read_name("HIST_DATA")
    script.write_name("CTRL", 0x1)
    script.settle()
    for name in ("HIST_STATUS", "LOG_HEAD", "LOG_STATUS", "STATUS"):
        script.read_name(name)
    script.write_name("CTRL", 0x0)
    script.settle()
    return script


def scenario_decision(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    model = script.model
    m = build.channels
    window = spec.get("window_log2", 10)
    script.write_name("WINDOW_LOG2", window)
    script.write_name("IRQ_ENABLE", 1 << IRQ["APPLIED"] | 1 << IRQ["COMMIT"])
    written = model.cycle
    write_shadow_map(script, list(range(m))[::-1])
    script.idle(4)

    # constant frames from here on, with the first window at the reset value of WINDOW_LOG2
    start = model.cycle
    horizon = start + (1 << 16) + (1 << window) + 3 * SOLVE_FRAMES
    cycles = list(range(horizon))
    points = decision_points(cycles, [cycle >= start for cycle in cycles], [(0, None)],
                             [(0, 16), (written + 1, window)])
    for point in points[:3]:
        model.decision(point)
    script.traffic = "constant"

    # applies around the first decision point, every other cycle until one is taken after it
    first = points[0]
    script.idle(first - 60 - model.cycle)
    for _ in range(spec.get("applies", 60)):
        script.write_name("MAP_APPLY", 1)
    script.settle()
    for name in ("MAP_ACTIVE0", "MAP_ACTIVE1", "TOKEN_COUNT"):
        script.read_name(name)

    # a software commit whose limits meet the second decision point
    second = points[1]
    script.idle(second - (11 * m + 207) + 20 - model.cycle)
    script.write_name("CMD", 0x1)
    for _ in range((11 * m + 377) // 2):
        script.read_name("CMD")
    script.settle()
    for name in ("CMD", "COMMIT_COUNT", "TOKEN_COUNT"):
        script.read_name(name)
    script.write_name("IRQ_ENABLE", 0)
    return script


def write_table(script, deltas, parity_flip=None):
    from .fixed import make_entry
    entries = [int(entry) for entry in make_entry(deltas)]
    if parity_flip is not None:
        entries[parity_flip] ^= 0x100
    script.write_name("SPARE_ADDR", 0)
    for pair in range(len(entries) // 2):
        script.write_name("SPARE_WDATA", entries[2 * pair + 1] << 16 | entries[2 * pair])
    return entries


def verify(script):
    script.write_name("SPARE_CMD", 0x1)
    script.read_name("SPARE_STATUS")
    script.write_name("SPARE_CMD", 0x1)
    script.idle(script.build.pairs + 12)
    script.read_name("SPARE_STATUS")


def scenario_spare(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    rng = script.rng
    codes, p, m = build.codes, build.lanes_per_channel, build.channels
    script.write_name("IRQ_ENABLE", 1 << IRQ["VERIFY_DONE"] | 1 << IRQ["COMMIT"])

    # refusals of an unverified spare
    script.write_name("SPARE_CMD", 0x4)
    script.write_name("SPARE_CMD", 0x5)
    verify(script)

    # a table that falls too fast, then one with a wrong parity bit
    falling = [0] * (codes // 2) + [-20] * (codes // 2)
    write_table(script, falling)
    verify(script)
    ramp = [min(100, code // 16) for code in range(codes)]
    write_table(script, ramp, parity_flip=int(rng.integers(codes)))
    verify(script)

    # a good table, read back from every copy, verified and committed to a channel
    entries = write_table(script, ramp)
    for copy in range(p):
        pair = int(rng.integers(codes // 2))
        script.write_name("SPARE_ADDR", copy << 16 | pair)
        script.read_name("SPARE_RDATA")
        script.read_name("SPARE_RDATA")
    script.read_name("SPARE_ADDR")
    script.read_name("SPARE_STATUS")
    verify(script)
    chan = int(rng.integers(m))
    script.write_name("SPARE_CMD", m << 8 | 0x4)
    script.write_name("SPARE_CMD", chan << 8 | 0x4)

    # the locked spare refuses every writer until 32 cycles after the token
    script.read_name("SPARE_CMD")
    script.read_name("SPARE_STATUS")
    script.write_name("SPARE_WDATA", 0)
    script.read_name("SPARE_RDATA")
    script.write_name("SPARE_CMD", 0x1)
    script.write_name("SPARE_CMD", 0x2)
    script.write_name("SPARE_CMD", 0x4)
    script.write_name("CMD", 0x1)
    script.read_name("SPARE_ADDR")
    for _ in range(spec.get("polls", 40)):
        script.read_name("SPARE_STATUS")
    script.settle()
    for name in ("SPARE_CMD", "SPARE_STATUS", "TABLE_VALID", "TABLE_COUNT", "TOKEN_COUNT",
                 "IRQ_RAW", "SPARE_ADDR"):
        script.read_name(name)
    script.write_name("SPARE_WDATA", entries[1] << 16 | entries[0])
    script.read_name("SPARE_STATUS")
    script.write_name("SPARE_CMD", 0x2)
    script.read_name("SPARE_STATUS")
    script.write_name("IRQ_ENABLE", 0)
    return script


def scenario_counters(build, seed, spec, hypothesis=None):
    script = RegsScript(build, seed, hypothesis)
    lanes = [0, 5, build.lanes - 1]
    names = [f"OVR_COUNT{lane}" for lane in lanes]
    script.traffic = "random"
    script.idle(40)

    # over-range on every frame, so the clear and the reads meet increments at their edges
    script.overrange = sum(1 << lane for lane in lanes)
    script.idle(20)
    for name in names:
        script.read_name(name)
    script.write_name("CMD", 0x8)
    for name in names + names:
        script.read_name(name)
    script.write_name("CMD", 0x4)
    script.read_name(names[0])
    script.overrange = 0
    script.idle(12)
    for name in names:
        script.read_name(name)

    # overruns on every frame, with the event counters cleared among them
    script.ready_changes[script.model.cycle + 4] = False
    script.idle(20)
    for _ in range(3):
        script.read_name("OVERRUN_COUNT")
    script.write_name("CMD", 0x4)
    for _ in range(3):
        script.read_name("OVERRUN_COUNT")
    script.write_name("CMD", 0x8)
    script.read_name("OVERRUN_COUNT")
    script.set_ready(True)
    script.traffic = "idle"
    script.idle(LATENCY + 12)
    for name in ("OVERRUN_COUNT", "TOKEN_COUNT", "COMMIT_COUNT", names[0]):
        script.read_name(name)
    script.write_name("CMD", 0x4)
    script.read_name("OVERRUN_COUNT")
    return script


SCENARIOS = {
    "map": scenario_map,
    "random": scenario_random,
    "reset": scenario_reset,
    "lanemap": scenario_lanemap,
    "irq": scenario_irq,
    "overrun_irq": scenario_overrun_irq,
    "concurrent": scenario_concurrent,
    "decision": scenario_decision,
    "spare": scenario_spare,
    "counters": scenario_counters,
}

# timings that the specification leaves open, one scenario run for each
HYPOTHESES = {
    "irq": [{"overrun_latency": overrun, "fault_latency": fault}
            for overrun in range(OVERRUN_LIMIT + 1) for fault in range(OVERRUN_LIMIT + 1)],
    "overrun_irq": [{"overrun_latency": overrun} for overrun in range(OVERRUN_LIMIT + 1)],
    "lanemap": [{"token_delay": delay} for delay in range(1, 25)],
    "decision": [{"token_delay": delay} for delay in range(1, 13)],
    "spare": [{"token_delay": delay} for delay in range(1, 25)],
    "counters": [{"overrange_latency": overrange, "overrun_count_latency": overrun}
                 for overrange in range(OVERRUN_LIMIT + 1) for overrun in range(OVERRUN_LIMIT + 1)],
}
