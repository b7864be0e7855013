import tomllib
from dataclasses import dataclass, field

import numpy as np

from .broadband import BANDS, BLOCK_LOG2, BlockNoise
from .build import GAIN_FRAC, SAMPLE_RATE
from .fixed import entry_delta, make_entry
from .generation import Generation, StimulusError
from .pipeline import DRAIN, FLIP_GUARD, LOCK_GUARD, Exclude, Pipeline
from .plant import BandNoise, Multitone, Plant, dbfs_amplitude, reference_errors
from .period import SOLVE_FRAMES, TAP_LATENCY, decision_points
from .spur import ActiveRecorder, common_offset
from .core_stimulus import Capture, ExcludeClear, HistRead, HistWrite, LogOverflowClear, LogPop
from .stimulus import (Apb, CfgSet, Comment, Ctrl, FaultClear, Flip, Frame, Gen, OverrangeClear, Ready, Reset,
                       ShadowWrite, StuckThreshold, SwReq, TableClear, TableLock, TableRead, TableVerify,
                       TableWrite)
from .tables import MONOTONE_LIMIT, WRITER_APB, WRITER_SOLVER

WRITERS = {"solver": WRITER_SOLVER, "apb": WRITER_APB}
PICOSECOND = 1e-12
ACTION_COMMIT = 1
ACTION_TABLE = 2
RAMP_MARK = "ramp of every code"
LOG_FAULTS = range(0x30, 0x36)
LOG_EXCLUDE_DEAD = 0x19
SKEW_UNITS = 1 << 16
ENTRY_BITS = 9
BANK_KINDS = ("offset", "gain", "skew")


@dataclass
class RefusedAccess(Comment):
    # an access that ends with PSLVERR and changes nothing, so the core model skips it
    write: bool = True
    address: int = 0
    data: int = 0
    error: bool = True

    def line(self, build):
        return f"# refused apb {int(self.write)} {self.address:04x} {self.data:08x}"


def eligibility_periods(build, window_log2):
    bound = (1 << (build.code_width + 6)) + build.pairs + 8
    period = (1 << window_log2) + 29
    return 1 + -(-bound // period)


def load_case(path):
    with open(path, "rb") as source:
        spec = tomllib.load(source)
    spec.setdefault("name", str(path).rsplit("/", 1)[-1].removesuffix(".toml"))
    return spec


def tile(values, count):
    values = np.atleast_1d(np.asarray(values))
    return np.resize(values, count)


@dataclass
class Case:
    name: str
    build: object
    level: str
    seed: int
    commands: list
    expected: object = None
    pipeline: object = None
    measures: list = field(default_factory=list)
    core: object = None
    snapshots: list = field(default_factory=list)
    window_tone: float = None
    spur_limit: float = None
    window_measure: bool = False
    sweeps: list = field(default_factory=list)
    active: object = None


class RandomCodes:
    def __init__(self, build, spec, rng):
        self.build = build
        self.rng = rng
        span = spec.get("span")
        if span is None:
            self.low, self.high = spec.get("low", 0), spec.get("high", build.codes - 1)
        else:
            self.low, self.high = build.mid_code - span, build.mid_code + span - 1
        self.overrange = spec.get("overrange", 0.0)

    def frames(self, first_sample, count):
        lanes = self.build.lanes
        codes = self.rng.integers(self.low, self.high + 1, size=(count, lanes))
        overrange = self.rng.random((count, lanes)) < self.overrange
        return codes, overrange


class RailCodes:
    """Both rails, alternating sample by sample, with the phase flipped at random points.

    A flip puts a rail of one sign on every tap of one side of the differentiator and the
    other sign on the other side, which drives the derivative to its largest values.
    """

    def __init__(self, build, spec, rng):
        self.build = build
        self.rng = rng
        self.longest = spec.get("longest_run", 24)
        self.sign = 1

    def frames(self, first_sample, count):
        lanes = self.build.lanes
        total = count * lanes
        signs = np.empty(total, dtype=np.int64)
        position = 0
        while position < total:
            length = int(self.rng.integers(1, self.longest + 1))
            span = np.arange(position, min(position + length, total))
            signs[span] = self.sign * np.where((first_sample + span) % 2 == 0, 1, -1)
            self.sign = -self.sign
            position += length
        codes = np.where(signs > 0, self.build.codes - 1, 0).reshape(count, lanes)
        return codes, np.zeros((count, lanes), dtype=bool)


class ConstantCodes:
    def __init__(self, build, spec):
        self.build = build
        self.code = spec["code"] if "code" in spec else build.mid_code + spec.get("from_mid", 0)

    def frames(self, first_sample, count):
        shape = (count, self.build.lanes)
        return np.full(shape, self.code, dtype=np.int64), np.zeros(shape, dtype=bool)


class RunCodes:
    def __init__(self, build, spec):
        lanes = build.lanes
        self.build = build
        self.lengths = tile(spec["lengths"], lanes).astype(np.int64)
        self.codes = tile(spec.get("codes", build.mid_code), lanes).astype(np.int64)
        self.phase = tile(spec.get("phase", 0), lanes).astype(np.int64)
        if (self.lengths < 1).any() or (self.codes < 0).any() or (self.codes >= build.codes).any():
            raise StimulusError("run lengths must be positive and codes within the code range")

    def frames(self, first_sample, count):
        # runs follow the frame number, so they continue across steps and gaps
        first = first_sample // self.build.lanes
        index = np.arange(first, first + count, dtype=np.int64)[:, None]
        run = (index + self.phase) // self.lengths

        # each run boundary flips one code bit, from bit 0 up to the top bit and around again,
        # so a compare that misses a code bit joins two runs
        laps, position = np.divmod(run, self.build.code_width)
        flipped = np.where(laps & 1, self.build.codes - 1, 0) ^ ((1 << position) - 1)
        codes = self.codes ^ flipped
        return codes, np.zeros(codes.shape, dtype=bool)


class RampCodes:
    def __init__(self, build):
        self.build = build

    def frames(self, first_sample, count):
        codes = np.repeat(np.arange(count, dtype=np.int64)[:, None] % self.build.codes, self.build.lanes,
                          axis=1)
        return codes, np.zeros(codes.shape, dtype=bool)


class PlantCodes:
    def __init__(self, build, plant, analog, lanemap):
        self.build = build
        self.plant = plant
        self.analog = analog
        self.lanemap = lanemap

    def frames(self, first_sample, count):
        lanes = self.build.lanes
        codes, overrange = self.plant.convert(self.analog, first_sample, count * lanes, self.lanemap)
        return codes.reshape(count, lanes), overrange.reshape(count, lanes)


class CaseBuilder:
    def __init__(self, build, spec):
        self.build = build
        self.spec = spec
        self.level = spec.get("level", "datapath")
        self.seed = spec.get("seed", 1)
        self.rng = np.random.default_rng(self.seed)
        self.plant = self._plant(spec.get("plant", {}))
        self.commands = []
        self.frames = 0
        self.sample = 0
        self.token_next = False
        self.pending = Generation.reset(build)
        self.contents = {}
        self.measures = []
        self.signal = RandomCodes(build, {}, self.rng)
        self.cycle = 0
        self.frame_cycles = []
        self.frame_valid = []
        self.frame_arrays = (np.zeros(0, dtype=np.int64), np.zeros(0, dtype=bool))
        self.segments = [[0, None]]
        self.window_changes = [(0, 16)]
        self.snapshot_changes = []
        self.window_tone = None
        self.spur_limit = None
        self.window_measure = False
        self.stuck_lanes = {}
        # cycles of the next frame at every signal change and at every change of the dead set
        self.signal_marks = []
        self.dead_marks = [(0, tuple(self.plant.dead))]
        self.sweeps = []
        self.interferer_spans = []

    def _plant(self, spec):
        build = self.build
        channels = build.channels
        skew = tile(spec.get("skew_ps", 0.0), channels) * PICOSECOND
        skewed = int(round(spec.get("skewed_channels", 1.0) * channels))
        skew[skewed:] = 0.0
        gain = 1.0 + tile(spec.get("gain_error", 0.0), channels)
        offset = tile(spec.get("offset_lsb", 0.0), channels)
        errors = None
        if spec.get("dnl_lsb") or spec.get("inl_lsb"):
            errors = reference_errors(build, np.random.default_rng(self.seed + 1),
                                      spec.get("dnl_lsb", 0.0), spec.get("inl_lsb", 0.0))
        if "pattern_lsb" in spec:
            # a repeating level pattern, shifted by one level per channel
            pattern = tile(spec["pattern_lsb"], build.codes - 1).astype(float)
            shifted = np.array([np.roll(pattern, channel) for channel in range(channels)])
            errors = shifted if errors is None else errors + shifted
        stuck = {channel: build.mid_code + offset for channel, offset in spec.get("stuck_from_mid", [])}
        return Plant(build, skew=skew, gain=gain, offset=offset, reference_error=errors,
                     noise=spec.get("noise_lsb", 0.0), stuck=stuck, dead=tuple(spec.get("dead_channels", [])),
                     seed=self.seed + 2)

    def _signal(self, spec):
        build = self.build
        self.signal_marks.append(self.cycle)
        kind = spec.get("kind", "random")
        if kind == "random":
            return RandomCodes(build, spec, self.rng)
        if kind == "constant":
            return ConstantCodes(build, spec)
        if kind == "rails":
            return RailCodes(build, spec, self.rng)
        if kind == "runs":
            return RunCodes(build, spec)
        if kind == "tone":
            if "bin" in spec:
                frequency = spec["bin"] * SAMPLE_RATE / spec.get("record", 1 << 16)
            else:
                frequency = spec["frequency_mhz"] * 1e6
            analog = Multitone(frequency, dbfs_amplitude(spec.get("level_dbfs", -1.0)),
                               spec.get("phase", 0.0))
        elif kind == "multitone":
            frequencies = np.asarray(spec["frequencies_mhz"], dtype=float) * 1e6
            phases = self.rng.uniform(0, 2 * np.pi, len(frequencies))
            if "phases" in spec:
                phases = np.asarray(spec["phases"], dtype=float)
            level = np.asarray(spec.get("level_dbfs", -12.0), dtype=float)
            analog = Multitone(frequencies, dbfs_amplitude(level), phases)
        elif kind == "noise":
            analog = BandNoise(spec.get("low_mhz", 5.0) * 1e6, spec.get("high_mhz", 1800.0) * 1e6,
                               spec.get("level_dbfs", -12.0), int(self.rng.integers(1 << 31)),
                               period=1 << spec.get("period_log2", 17),
                               gap=SAMPLE_RATE / (2 * build.channels) if spec.get("alias_gap") else None)
        elif kind == "broadband":
            low, high, level = BANDS[spec.get("band", "docsis")]
            seed = spec["seed"] if "seed" in spec else int(self.rng.integers(1 << 31))
            analog = BlockNoise(spec.get("low_mhz", low / 1e6) * 1e6, spec.get("high_mhz", high / 1e6) * 1e6,
                                spec.get("level_dbfs", level), seed,
                                block_log2=spec.get("block_log2", BLOCK_LOG2))
        else:
            raise StimulusError(f"unknown signal kind {kind}")
        lanemap = spec.get("lanemap")
        return PlantCodes(build, self.plant, analog, None if lanemap is None else tile(lanemap, build.channels))

    def build_case(self):
        for step in self.spec.get("step", []):
            self._run_step(step)
        self._idle(DRAIN + 8)
        self._guard_flips()
        if "sweep" in self.spec:
            self.sweeps.append(("end", self.cycle))
        return Case(name=self.spec["name"], build=self.build, level=self.level, seed=self.seed,
                    commands=self.commands, measures=self.measures, snapshots=self.snapshot_changes,
                    window_tone=self.window_tone, spur_limit=self.spur_limit,
                    window_measure=self.window_measure, sweeps=self.sweeps)

    def _run_step(self, step):
        handler = getattr(self, f"_step_{step.get('do', 'traffic')}", None)
        if handler is None:
            raise StimulusError(f"unknown step {step.get('do')}")
        handler(step)
        if "frames" in step and step.get("do", "traffic") not in ("traffic", "idle"):
            self._emit(step["frames"], step)

    def _positions(self, spec, frames):
        if spec is None:
            return []
        if isinstance(spec, list):
            return [(int(start), int(length)) for start, length in spec]
        lengths = spec.get("length", [1, 1])
        bursts = []
        for _ in range(spec.get("count", 1)):
            length = int(self.rng.integers(lengths[0], lengths[1] + 1))
            start = int(self.rng.integers(0, max(1, frames - length)))
            bursts.append((start, length))
        return sorted(bursts)

    def _emit(self, frames, options=None, extra=None, valid=True):
        options = options or {}
        extra = extra or {}
        lanes = self.build.lanes
        codes, overrange = self.signal.frames(self.sample, frames)
        for lane, code in self.stuck_lanes.items():
            codes[:, lane] = code
            overrange[:, lane] = False
        frame_valid = np.full(frames, bool(valid))
        for start, length in self._positions(options.get("gaps"), frames):
            frame_valid[start:start + length] = False
        garbage = ~frame_valid
        codes[garbage] = self.rng.integers(0, self.build.codes, size=(int(garbage.sum()), lanes))
        overrange[garbage] = self.rng.random((int(garbage.sum()), lanes)) < 0.5
        probability = options.get("overrange", 0.0)
        if probability:
            overrange |= self.rng.random(overrange.shape) < probability

        ready_low = {}
        for start, length in self._positions(options.get("ready"), frames):
            ready_low.setdefault(start, []).append(Ready(False))
            ready_low.setdefault(start + length, []).append(Ready(True))

        self._measure(options.get("measure"), self.frames, frames)

        # every frame holds a view of its own row
        rows = list(codes)
        weights = np.left_shift(1, np.arange(lanes, dtype=np.int64))
        bits = (np.asarray(overrange, dtype=bool) * weights).sum(axis=1).tolist()
        valid_list = frame_valid.tolist()
        commands = self.commands
        token = self.token_next
        for index in range(frames):
            if index in ready_low:
                commands += ready_low[index]
            if index in extra:
                commands += extra[index]
            commands.append(Frame(valid=valid_list[index], codes=rows[index], overrange=bits[index],
                                  token=token))
            token = False
        self.token_next = token
        self.frame_cycles.extend(range(self.cycle, self.cycle + frames))
        self.frame_valid.extend(valid_list)
        self.frames += frames
        self.cycle += frames
        self.sample += lanes * frames
        for index in sorted(key for key in ready_low if key >= frames):
            self.commands += ready_low[index]

    def _measure(self, spec, first, frames):
        if spec is None:
            return
        count = spec.get("frames", frames)
        window = {"name": spec["name"], "first": first + (frames - count) // 2, "count": count,
                  "common": common_offset(self.build, self.plant)}
        if isinstance(getattr(self.signal, "analog", None), Multitone):
            window["tone"] = float(self.signal.analog.frequencies[0])
        self.measures.append(window)

    def _idle(self, frames):
        self._emit(frames, valid=False)

    def _step_traffic(self, step):
        if "signal" in step:
            self.signal = self._signal(step["signal"])
        self._emit(step.get("frames", 1), step)

    def _step_idle(self, step):
        self._idle(step.get("frames", 1))

    def _step_ready(self, step):
        self.commands.append(Ready(bool(step["value"])))

    def _step_reset(self, step):
        if self.token_next:
            raise StimulusError("reset while a token waits for its frame")
        self.commands.append(Reset(step.get("cycles", 1)))
        self.segments[-1][1] = self.cycle
        self.cycle += step.get("cycles", 1) + 2
        self.segments.append([self.cycle, None])
        for write, address, data in step.get("apb", []):
            self.commands.append(Apb(bool(write), address, data))

    def _step_stuck(self, step):
        self.commands.append(StuckThreshold(int(step["threshold"])))

    def _step_exclude(self, step):
        # a fixed mask, or random masks at random frames of a span of traffic
        if "mask" in step:
            self.commands.append(Exclude(int(step["mask"])))
            return
        channels = self.build.channels
        span = int(step["span"])
        extra = {}
        for _ in range(int(step.get("changes", 1))):
            bits = self.rng.random(channels) < step.get("density", 0.25)
            mask = sum(1 << chan for chan in range(channels) if bits[chan])
            extra.setdefault(int(self.rng.integers(0, span)), []).append(Exclude(mask))
        self._emit(span, step, extra)

    def _step_oclear(self, step):
        self.commands.append(OverrangeClear())

    def _step_apb(self, step):
        self.commands.append(Apb(bool(step.get("write", 0)), step.get("address", 0), step.get("data", 0)))

    def _core_only(self, step):
        if self.level != "core":
            raise StimulusError(f"step {step.get('do')} is core level only")

    def _step_cfg(self, step):
        self._core_only(step)
        for name, value in step.items():
            if name == "do":
                continue
            self.commands.append(CfgSet(name, int(value)))
            if name == "window_log2":
                self.window_changes.append((self.cycle, int(value)))

    def _step_ctrl(self, step):
        self._core_only(step)
        state = getattr(self, "ctrl_state", dict(adapt_en=False, bypass_lut=False, bypass_ogain=False,
                                                 bypass_skew=False))
        for name in state:
            if name in step:
                state[name] = bool(step[name])
        self.ctrl_state = state
        self.commands.append(Ctrl(**state))

    def _step_swreq(self, step):
        self._core_only(step)
        lanemap = step.get("map_apply")
        self.commands.append(SwReq(map_apply=lanemap is not None,
                                   lanemap=None if lanemap is None else tuple(tile(lanemap, self.build.channels)),
                                   commit=bool(step.get("commit", False)),
                                   spare_commit="spare_commit" in step,
                                   spare_chan=int(step.get("spare_commit", 0))))

    def _step_shadow(self, step):
        self._core_only(step)
        kinds = {"offset": 0, "gain": 1, "skew": 2}
        self.commands.append(ShadowWrite(kinds[step["kind"]], int(step["chan"]), int(step["value"])))

    def _step_fclear(self, step):
        self._core_only(step)
        self.commands.append(FaultClear(int(step["mask"])))

    def _step_snapshots(self, step):
        self._core_only(step)
        self.snapshot_changes.append((self.cycle, bool(step.get("enable", True))))

    def decisions(self):
        # the frame lists only grow, so only their new part is converted
        cycles, valid = self.frame_arrays
        known = len(cycles)
        if known < len(self.frame_cycles):
            cycles = np.concatenate([cycles, np.array(self.frame_cycles[known:], dtype=np.int64)])
            valid = np.concatenate([valid, np.array(self.frame_valid[known:], dtype=bool)])
            self.frame_arrays = cycles, valid
        return decision_points(cycles, valid, self.segments, self.window_changes)

    def _step_windows(self, step):
        self._core_only(step)
        if "signal" in step:
            self.signal = self._signal(step["signal"])
        measure = step.get("measure")
        if "spur_limit_dbfs" in step:
            self.spur_limit = float(step["spur_limit_dbfs"])
        if measure:
            self.window_measure = True
            tone = getattr(getattr(self.signal, "analog", None), "frequencies", None)
            self.window_tone = float(tone[0]) if tone is not None else None
            if isinstance(measure, dict) and "spur_limit_dbfs" in measure:
                self.spur_limit = float(measure["spur_limit_dbfs"])
            measure = None
        step = {key: value for key, value in step.items() if key != "measure"}
        start = self.cycle
        target = len([d for d in self.decisions() if d < self.cycle]) + self._window_count(step)
        while True:
            points = self.decisions()
            if len([d for d in points if d < self.cycle]) >= target:
                break
            upcoming = [d for d in points if d >= self.cycle]
            if upcoming:
                self._emit(upcoming[0] - self.cycle + 1, step)
            else:
                # until settle 0 shows, so the step ends exactly at a decision point
                self._emit(32, {key: value for key, value in step.items() if key != "gaps"})
        if step.get("interferer"):
            self.interferer_spans.append((start, self.cycle - 1))
        if step.get("sweep"):
            passed = [d for d in self.decisions() if start <= d < self.cycle]
            self.sweeps += [(f"{step['sweep']} window {index + 1}", d) for index, d in enumerate(passed)]

    def _step_at_decision(self, step):
        # the inner steps act in cycle d + offset of the next decision point d
        self._core_only(step)
        if "signal" in step:
            self.signal = self._signal(step["signal"])
        traffic = {key: value for key, value in step.items() if key in ("gaps", "ready", "overrange")}
        skip = int(step.get("skip", 0))
        offset = int(step.get("offset", 0))
        while True:
            upcoming = [d for d in self.decisions() if d >= self.cycle]
            if len(upcoming) > skip:
                break
            self._emit(32, {key: value for key, value in traffic.items() if key != "gaps"})
        target = upcoming[skip] + offset
        if target < self.cycle:
            raise StimulusError(f"cycle {target} of the decision point is already past")
        if target > self.cycle:
            self._emit(target - self.cycle, traffic)
        self.placed = getattr(self, "placed", []) + [(self.cycle, upcoming[skip], offset)]

        # the register file refuses some requests that reach the core's ports unchecked, so a
        # scenario at the top can give other steps for the same cycle
        inner_steps = step.get("steps", [])
        if getattr(self, "translator", None) is not None:
            inner_steps = step.get("top_steps", inner_steps)
        for inner in inner_steps:
            self._run_step(inner)

    def _step_upset(self, step):
        # one flip a frame in one pair of one table, in Gray code order over its 18 bits, from now
        # until cycle d + offset of a later decision point d, so that the pair differs from what
        # was written at any earlier cycle of the span, whenever that was
        self._core_only(step)
        build = self.build
        bits = 2 * ENTRY_BITS
        table = int(step["table"])
        pair = int(step.get("pair", build.pairs // 2)) % build.pairs
        skip = int(step.get("skip", 0))
        offset = int(step.get("offset", -2))
        flips = getattr(self, "upset_count", 0)

        def chunk(frames):
            nonlocal flips
            extra = {}
            for index in range(frames):
                flips += 1
                if flips >= 1 << bits:
                    raise StimulusError("upset span longer than the Gray code of one pair")
                bit = ruler(flips)
                extra[index] = [Upset(table, 2 * pair + bit // (bits // 2), bit % (bits // 2))]
            self._emit(frames, {}, extra)

        wanted = len([d for d in self.decisions() if d < self.cycle]) + skip
        while True:
            points = self.decisions()
            if len(points) > wanted:
                break
            upcoming = [d for d in points if d >= self.cycle]
            chunk(upcoming[0] - self.cycle + 1 if upcoming else 32)
        target = points[wanted] + offset
        if target < self.cycle:
            raise StimulusError(f"cycle {target} of the decision point is already past")
        chunk(target - self.cycle)
        self.upset_count = flips

    # an APB access to a register of the register file alone, such as PARITY or IRQ_RAW, which
    # the core scenario has no port for
    def _step_top_access(self, step):
        self._core_only(step)
        translator = getattr(self, "translator", None)
        if translator is None:
            return
        from .core_top import TopAccess
        from .regs import register_map
        address = step["address"]
        if isinstance(address, str):
            address = {register.name: offset for offset, register in register_map(self.build).items()}[address]
        write = bool(step.get("write", 1))
        translator.feed_all(self.commands)
        translator.access(TopAccess(write, int(address), int(step.get("data", 0)),
                                    mask=int(step.get("mask", 0xFFFFFFFF))))

    def _window_count(self, step):
        count = step.get("count", 1)
        if isinstance(count, dict):
            window_log2 = self.window_changes[-1][1]
            count = (count.get("eligibility", 0) * eligibility_periods(self.build, window_log2)
                     + count.get("extra", 0))
        return count

    # plant changes from the next frame on
    def _step_plant(self, step):
        for channel, from_mid in step.get("stuck", []):
            self.plant.stuck[int(channel)] = self.build.mid_code + int(from_mid)
        for channel in step.get("release", []):
            self.plant.stuck.pop(int(channel), None)
        for lane, from_mid in step.get("stuck_lanes", []):
            self.stuck_lanes[int(lane)] = self.build.mid_code + int(from_mid)
        for lane in step.get("release_lanes", []):
            self.stuck_lanes.pop(int(lane), None)
        # a step of the converter's errors from the next frame on
        channels = self.build.channels
        if "skew_ps" in step:
            self.plant.skew = tile(step["skew_ps"], channels) * PICOSECOND
        if "gain_error" in step:
            self.plant.gain = 1.0 + tile(step["gain_error"], channels)
        if "offset_lsb" in step:
            self.plant.offset = tile(step["offset_lsb"], channels)
        dead = set(self.plant.dead) | {int(channel) for channel in step.get("dead", [])}
        dead -= {int(channel) for channel in step.get("alive", [])}
        self.plant.dead = tuple(sorted(dead))
        self.dead_marks.append((self.cycle, self.plant.dead))

    def _step_repeat(self, step):
        for _ in range(step.get("count", 1)):
            for inner in step.get("steps", []):
                self._run_step(inner)

    # every lane through every code, one code a frame
    def _step_ramp(self, step):
        self.commands.append(Comment(RAMP_MARK))
        signal = self.signal
        self.signal = RampCodes(self.build)
        self._emit(self.build.codes, step)
        self.signal = signal

    def _step_xclear(self, step):
        self._core_only(step)
        self.commands.append(ExcludeClear(int(step.get("mask", (1 << self.build.channels) - 1))))

    def _step_lpop(self, step):
        self._core_only(step)
        every = step.get("every", 1)
        extra = {index * every: [LogPop()] for index in range(step.get("count", 1))}
        self._emit(step.get("count", 1) * every, step, extra)

    def _step_lclear(self, step):
        self._core_only(step)
        self.commands.append(LogOverflowClear())

    def _step_capture(self, step):
        self._core_only(step)
        self.commands.append(Capture(int(step.get("chan", 0))))

    def _step_hread(self, step):
        self._core_only(step)
        interval = step.get("interval", 1)
        rams = step.get("rams", list(range(self.build.lanes_per_channel + 1)))
        reads = [(ram, pair) for ram in rams for pair in self._pairs(step.get("pairs", "all"))]
        extra = {index * interval: [HistRead(ram, pair)] for index, (ram, pair) in enumerate(reads)}
        self._emit(len(reads) * interval + 2, step, extra)

    def _step_hwrite(self, step):
        self._core_only(step)
        interval = step.get("interval", 1)
        rams = step.get("rams", list(range(self.build.lanes_per_channel + 1)))
        writes = [(ram, pair) for ram in rams for pair in self._pairs(step.get("pairs", "all"))]
        extra = {}
        for index, (ram, pair) in enumerate(writes):
            word = int(self.rng.integers(0, 1 << 62)) if "word" not in step else int(step["word"])
            extra[index * interval] = [HistWrite(ram, pair, word)]
        self._emit(len(writes) * interval + 2, step, extra)

    def _step_generation(self, step):
        build = self.build
        channels = build.channels
        generation = self.pending
        changes = {}

        coefficients = step.get("coef", "keep")
        if coefficients == "identity":
            reset = Generation.reset(build)
            changes.update(offset=reset.offset, gain=reset.gain, skew=reset.skew)
        elif coefficients == "random":
            offset_range = int(round(step.get("offset_lsb", 16.0) * 16))
            gain_range = step.get("gain_error", 0.05)
            skew_range = step.get("skew_range", 3355)
            changes["offset"] = self.rng.integers(-offset_range, offset_range + 1, channels)
            gain = (1 << GAIN_FRAC) * (1.0 + self.rng.uniform(-gain_range, gain_range, channels))
            changes["gain"] = np.round(gain).astype(np.int64)
            changes["skew"] = self.rng.integers(-skew_range, skew_range + 1, channels)
        elif coefficients == "plant":
            offset, gain, skew = self.plant.oracle()
            changes.update(offset=offset, gain=gain, skew=skew)
        elif coefficients != "keep":
            raise StimulusError(f"unknown coefficients {coefficients}")
        for key in ("offset", "gain", "skew"):
            if key in step:
                changes[key] = tile(step[key], channels)
        if "skew_delta" in step:
            base = np.asarray(changes.get("skew", generation.skew))
            changes["skew"] = base + tile(step["skew_delta"], channels)

        lanemap = step.get("lanemap", "keep")
        if lanemap == "identity":
            changes["lanemap"] = range(channels)
        elif lanemap == "random":
            changes["lanemap"] = self.rng.permutation(channels)
        elif isinstance(lanemap, int):
            changes["lanemap"] = np.roll(np.asarray(generation.lanemap), lanemap)
        elif isinstance(lanemap, list):
            changes["lanemap"] = tile(lanemap, channels)
        generation = generation.with_changes(**changes)

        if "swap" in step:
            channel = step["swap"]
            set_of = list(generation.set_of)
            set_of[channel], spare = generation.spare, set_of[channel]
            valid = generation.valid
            if step.get("validate", True):
                valid |= 1 << set_of[channel]
            generation = generation.with_changes(set_of=set_of, spare=spare, valid=valid)
        for channel in step.get("retire", []):
            generation = generation.with_changes(valid=generation.valid & ~(1 << generation.set_of[channel]))
        for channel in step.get("validate_channels", []):
            generation = generation.with_changes(valid=generation.valid | (1 << generation.set_of[channel]))

        bypass = step.get("bypass", {})
        generation = generation.with_changes(
            bypass_lut=bool(bypass.get("lut", generation.bypass_lut)),
            bypass_ogain=bool(bypass.get("ogain", generation.bypass_ogain)),
            bypass_skew=bool(bypass.get("skew", generation.bypass_skew)))

        generation.check(build)
        self.pending = generation
        self.commands.append(Gen(generation))
        if step.get("token", True):
            self.token_next = True
            if step.get("token_frame") == "gap":
                self._idle(1)

    def _step_tokens(self, step):
        first = self.frames
        choices = step["generations"]
        options = {key: value for key, value in step.items() if key != "measure"}
        for index in range(step.get("count", len(choices))):
            start = self.frames
            self._step_generation(choices[index % len(choices)])
            self._emit(step.get("every", 40) - (self.frames - start), options)
        self._measure(step.get("measure"), first, self.frames - first)

    def _deltas(self, kind):
        codes = self.build.codes
        if kind == "monotone":
            steps = self.rng.integers(-12, 13, codes)
            return np.clip(np.cumsum(steps) // 4 + int(self.rng.integers(-40, 41)), -128, 127)
        if kind == "random":
            return self.rng.integers(-128, 128, codes)
        if kind == "zero":
            return np.zeros(codes, dtype=np.int64)
        if kind == "ramp":
            return (np.arange(codes) % 256) - 128
        raise StimulusError(f"unknown table content {kind}")

    def _content(self, step):
        kind = step.get("content", "monotone")
        if kind in self.contents:
            entries = self.contents[kind].copy()
        else:
            entries = make_entry(self._deltas(kind))
        for entry in step.get("steep_at", []):
            entries[entry - 1] = make_entry(0)
            entries[entry] = make_entry(-17)
        for entry in step.get("parity_errors", []):
            entries[entry] ^= 1 << 8
        if "name" in step:
            self.contents[step["name"]] = entries.copy()
        return entries

    def _pairs(self, spec):
        pairs = self.build.pairs
        if spec == "all":
            return list(range(pairs))
        return [pair % pairs for pair in spec]

    def _step_write(self, step):
        entries = self._content(step)
        pairs = self._pairs(step.get("pairs", "all"))
        writer = WRITERS[step.get("writer", "solver")]
        interval = step.get("interval", 1)
        extra = {}
        for index, pair in enumerate(pairs):
            request = TableWrite(writer, pair, (int(entries[2 * pair]), int(entries[2 * pair + 1])))
            extra.setdefault(index * interval, []).append(request)
        self._emit(max(step.get("span", 0), len(pairs) * interval), step, extra)

    def _step_read(self, step):
        copies = step.get("copies", "all")
        copies = range(self.build.lanes_per_channel) if copies == "all" else copies
        interval = step.get("interval", 2)
        extra = {}
        reads = [(copy, pair) for pair in self._pairs(step.get("pairs", [0, -1])) for copy in copies]
        for index, (copy, pair) in enumerate(reads):
            extra.setdefault(index * interval, []).append(TableRead(copy, pair))
        self._emit(len(reads) * interval + 2, step, extra)

    def _step_verify(self, step):
        self.commands.append(TableVerify())
        self._emit(step.get("wait", self.build.verify_cycles + 8), step)

    def _step_clear(self, step):
        self.commands.append(TableClear())
        self._emit(step.get("wait", 2), step)

    def _step_lock(self, step):
        self.commands.append(TableLock(bool(step.get("value", 1))))
        self._emit(step.get("wait", LOCK_GUARD + 2), step)

    def _step_flip(self, step):
        build = self.build
        per_channel = build.lanes_per_channel
        copy = step.get("copy", 0) % per_channel
        if "table" in step:
            table = step["table"]
        elif "set" in step:
            table = (step["set"] % build.sets) * per_channel + copy
        elif step.get("spare"):
            table = self.pending.spare * per_channel + copy
        else:
            table = self.pending.set_of[step.get("channel", 0)] * per_channel + copy
        entry = step.get("entry", build.mid_code + step.get("entry_from_mid", 0))
        self.commands.append(Flip(table, entry, step.get("bit", 0)))

    def _guard_flips(self):
        # keep a flipped entry out of the lanes that may read it near the flip, because the
        # cycle of a flip relative to the table read is not specified
        build = self.build
        frames = [command for command in self.commands if isinstance(command, Frame)]
        position = 0
        for command in self.commands:
            if isinstance(command, Frame):
                position += 1
            elif isinstance(command, Flip):
                copy = command.table % build.lanes_per_channel
                lanes = np.arange(build.lanes) // build.channels == copy
                for frame in frames[max(0, position - FLIP_GUARD - 1):position + FLIP_GUARD + 1]:
                    hit = lanes & (frame.codes == command.entry)
                    frame.codes[hit] = command.entry ^ 1

    # shadow bank writes through the software port, one entry every few frames, then a commit
    def _step_bank(self, step):
        self._core_only(step)
        if "signal" in step:
            self.signal = self._signal(step["signal"])
        values = self._bank_values(step)
        every = int(step.get("every", 1))
        channels = step.get("channels", range(self.build.channels))
        writes = [ShadowWrite(kind, int(chan), int(values[name][chan]))
                  for kind, name in enumerate(BANK_KINDS) if name in values for chan in channels]
        extra = {index * every: [write] for index, write in enumerate(writes)}
        options = {key: value for key, value in step.items() if key != "measure"}
        self._emit(max(1, len(writes) * every), options, extra)
        if step.get("commit", False):
            self.commands.append(SwReq(map_apply=False, lanemap=None, commit=True, spare_commit=False,
                                       spare_chan=0))

    def _bank_values(self, step):
        channels = self.build.channels
        values = {}
        coefficients = step.get("coef", "none")
        if coefficients == "identity":
            reset = Generation.reset(self.build)
            values.update(offset=reset.offset, gain=reset.gain, skew=reset.skew)
        elif coefficients == "random":
            offset_range = int(round(step.get("offset_lsb", 8.0) * 16))
            gain_range = step.get("gain_error", 0.02)
            skew_range = step.get("skew_range", 3355)
            values["offset"] = self.rng.integers(-offset_range, offset_range + 1, channels)
            gain = (1 << GAIN_FRAC) * (1.0 + self.rng.uniform(-gain_range, gain_range, channels))
            values["gain"] = np.round(gain).astype(np.int64)
            values["skew"] = self.rng.integers(-skew_range, skew_range + 1, channels)
        elif coefficients == "plant":
            offset, gain, skew = self.plant.oracle()
            values.update(offset=offset, gain=gain, skew=skew)
        elif coefficients != "none":
            raise StimulusError(f"unknown coefficients {coefficients}")
        for name in BANK_KINDS:
            if name in step:
                values[name] = tile(step[name], channels)
        if "skew_delta" in step:
            values["skew"] = np.asarray(values["skew"]) + tile(step["skew_delta"], channels)
        if "offset_bound" in step:
            # signs of the largest offset that a commit can reach, 2^(N+4) - 1 or OFFSET_LIMIT
            bound = min((1 << (self.build.code_width + 4)) - 1, 0xFFFF)
            values["offset"] = tile(step["offset_bound"], channels) * bound
        kinds = step.get("kinds")
        if kinds is not None:
            values = {name: value for name, value in values.items() if name in kinds}
        return {name: np.asarray(value, dtype=np.int64) for name, value in values.items()}

    # an APB access that the register file refuses, so no core port moves
    def _step_refused(self, step):
        self._core_only(step)
        address = step["address"]
        if isinstance(address, str):
            from .regs import register_map
            address = {register.name: offset for offset, register in register_map(self.build).items()}[address]
        write = bool(step.get("write", 1))
        data = int(step.get("data", 0)) if write else 0
        translator = getattr(self, "translator", None)
        if translator is None:
            self.commands.append(RefusedAccess(text="", write=write, address=int(address), data=data))
            return

        # at the top the access joins the APB queue in file order
        from .core_top import TopAccess
        translator.feed_all(self.commands)
        translator.access(TopAccess(write, int(address), data, True))

    # lane map apply through the software port, relative to the last map applied
    def _step_map(self, step):
        self._core_only(step)
        channels = self.build.channels
        current = np.asarray(getattr(self, "software_map", range(channels)))
        if "rotate" in step:
            lanemap = np.roll(current, int(step["rotate"]))
        elif step.get("random"):
            lanemap = self.rng.permutation(channels)
        elif "lanemap" in step:
            lanemap = tile(step["lanemap"], channels)
        else:
            lanemap = np.arange(channels)
        self.software_map = [int(chan) for chan in lanemap]
        self._step_swreq({"do": "swreq", "map_apply": self.software_map})

    # the converter's errors change from the next frame on
    def _step_drift(self, step):
        channels = self.build.channels
        if "skew_ps" in step:
            self.plant.skew = tile(step["skew_ps"], channels).astype(float) * PICOSECOND
        if "gain_error" in step:
            self.plant.gain = 1.0 + tile(step["gain_error"], channels).astype(float)
        if "offset_lsb" in step:
            self.plant.offset = tile(step["offset_lsb"], channels).astype(float)

    # a random sequence of software actions and traffic, drawn from its own seed
    def _step_software(self, step):
        self._core_only(step)
        plan = SoftwarePlan(self.build, np.random.default_rng(step.get("seed", self.seed)), step)
        for inner in plan.steps():
            self._run_step(inner)


class SoftwarePlan:
    """Draws steps of the existing kinds, keeping what the register file would refuse out of it.

    Commits are made only with adaptation stopped, the faults cleared and two clean windows before
    and after, so that no check is pending and none waits when software asks again.
    """

    TONE = {"kind": "tone", "frequency_mhz": 211.0, "level_dbfs": -1.0}
    SIGNALS = [{"kind": "random"}, {"kind": "random", "span": 40}, TONE,
               {"kind": "multitone", "frequencies_mhz": [137.0, 611.0, 1013.0, 1787.0], "level_dbfs": -15.0},
               {"kind": "noise", "low_mhz": 108.0, "high_mhz": 1794.0, "level_dbfs": -12.0}]
    # MU_SHIFT_MAX is drawn field by field, offsets, gains and skews from bit 0 up
    MU_SHIFT_FIELDS = ((0, 4), (0, 8), (0, 8))
    CFG = {"mu_shift_max": MU_SHIFT_FIELDS, "metric_margin": (1, 5), "metric_floor": (64, 1024), "kind_en": (0, 15),
           "fault_rollbacks": (1, 15), "fault_bounds": (1, 15)}
    WEIGHTS = {"traffic": 6, "ready": 2, "ctrl": 3, "cfg": 2, "fclear": 1, "xclear": 1, "commit": 2,
               "reset": 1}

    def __init__(self, build, rng, spec):
        self.build = build
        self.rng = rng
        self.count = int(spec.get("count", 20))
        self.weights = dict(self.WEIGHTS, **spec.get("weights", {}))
        self.ctrl = dict(adapt_en=False, bypass_lut=False, bypass_ogain=False, bypass_skew=False)
        self.changed = set()
        self.base = dict(spec.get("cfg", {"window_log2": 10}))

    def steps(self):
        kinds = list(self.weights)
        chances = np.array([self.weights[kind] for kind in kinds], dtype=float)
        chances /= chances.sum()
        yield dict(do="cfg", **self.base)
        for _ in range(self.count):
            kind = kinds[int(self.rng.choice(len(kinds), p=chances))]
            yield from getattr(self, f"_{kind}")()

    def _signal(self):
        return dict(self.SIGNALS[int(self.rng.integers(len(self.SIGNALS)))])

    def _traffic(self):
        step = {"do": "traffic", "signal": self._signal(), "frames": int(self.rng.integers(50, 1500))}
        if self.rng.random() < 0.5:
            step["gaps"] = {"count": int(self.rng.integers(1, 4)), "length": [1, 3]}
        yield step

    def _ready(self):
        # an overrun freezes the block, which software releases at once
        yield {"do": "traffic", "signal": self._signal(), "frames": 200,
               "ready": {"count": int(self.rng.integers(1, 3)), "length": [1, 3]}}
        yield {"do": "fclear", "mask": 0x3F}

    def _ctrl(self):
        bits = self.rng.random(4)
        self.ctrl = dict(adapt_en=bool(bits[0] < 0.6), bypass_lut=bool(bits[1] < 0.2),
                         bypass_ogain=bool(bits[2] < 0.2), bypass_skew=bool(bits[3] < 0.2))
        yield dict(do="ctrl", **self.ctrl)

    def _cfg(self):
        name = list(self.CFG)[int(self.rng.integers(len(self.CFG)))]
        self.changed.add(name)
        if name == "mu_shift_max":
            value = sum(int(self.rng.integers(low, high + 1)) << (4 * index)
                        for index, (low, high) in enumerate(self.MU_SHIFT_FIELDS))
        else:
            low, high = self.CFG[name]
            value = int(self.rng.integers(low, high + 1))
        yield {"do": "cfg", name: value}

    def _fclear(self):
        yield {"do": "fclear", "mask": int(self.rng.integers(1, 64))}

    def _xclear(self):
        yield {"do": "xclear", "mask": int(self.rng.integers(1, 1 << self.build.channels))}

    def _commit(self):
        # clean windows settle a check of the solver, which a bypass bit would keep waiting
        self.ctrl = dict(adapt_en=False, bypass_lut=False, bypass_ogain=False, bypass_skew=False)
        clean = {"do": "windows", "count": 2, "signal": dict(self.TONE)}
        yield dict(do="ctrl", **self.ctrl)
        yield {"do": "fclear", "mask": 0x3F}
        yield clean
        yield {"do": "bank", "coef": "random", "every": 6, "commit": True, "frames": 300}
        yield dict(clean)

    def _reset(self):
        # the register file returns to its reset values, so the core's inputs are set to match
        yield {"do": "traffic", "frames": 8}
        yield {"do": "reset", "cycles": int(self.rng.integers(1, 5))}
        self.ctrl = dict(adapt_en=False, bypass_lut=False, bypass_ogain=False, bypass_skew=False)
        yield dict(do="ctrl", **self.ctrl)
        reset = cfg_defaults(self.build)
        values = {name: reset[name] for name in sorted(self.changed)}
        yield dict(do="cfg", **values, **self.base)
        self.changed = set()
        yield {"do": "traffic", "signal": self._signal(), "frames": 40}


def cfg_defaults(build):
    from .coef import cfg_reset
    return cfg_reset(build.code_width)


class Upset(Flip):
    upset = True


def ruler(step):
    # bit that changes between the Gray codes of step - 1 and step
    return (step & -step).bit_length() - 1


def checked_core(build):
    from .core import CoreModel

    class SwapRecorder(CoreModel):
        # keeps the deltas of every set that a token takes from the spare, for the monotone check
        def __init__(self, build):
            self.swaps = []
            super().__init__(build)

        def _reset_state(self, first):
            super()._reset_state(first)
            self.generation_before_valid = self.generation.valid

        def _token(self, cycle, generation, software):
            spare = self.generation.spare
            super()._token(cycle, generation, software)
            if generation.valid & ~self.generation_before_valid & (1 << spare):
                per_channel = build.lanes_per_channel
                tables = np.arange(spare * per_channel, (spare + 1) * per_channel)
                self.swaps.append((cycle, spare, self.tables.entries[tables].copy(),
                                   self.tables.known[tables].copy()))
            self.generation_before_valid = generation.valid

    return SwapRecorder(build)


def decision_actions(core):
    actions = {}
    for cycle, kind, text in core.events:
        if kind == "decision":
            actions[cycle] = int(text.split()[1])
    return actions


def check_monotone(core):
    actions = decision_actions(core)
    problems = []
    for cycle, spare, entries, known in core.swaps:
        if actions.get(cycle) == 3:
            continue
        for copy in range(len(entries)):
            deltas = entry_delta(entries[copy][known[copy]])
            if (np.diff(deltas) < MONOTONE_LIMIT).any():
                problems.append(f"set {spare} copy {copy} taken at cycle {cycle} is not monotone")
    return problems


def skew_errors(build, core, plant, excluded):
    included = np.array([chan not in excluded for chan in range(build.channels)])
    _, _, target = plant.oracle()
    error = np.asarray(core.coef.active.skew, dtype=float) - target
    error = error[included] - error[included].mean()
    error_ps = error / (plant.sample_rate * SKEW_UNITS) / PICOSECOND
    channels = np.arange(build.channels)[included]
    slope = np.polyfit(channels, error_ps, 1)[0] if len(channels) > 1 else 0.0
    return float(np.sqrt(np.mean(error_ps ** 2))), float(abs(slope) * (build.channels - 1))


def check_degraded_hold(core, offsets_move=False, release=False):
    """Gains and skews unchanged at the decision points that see a channel excluded, rollbacks
    aside. With offsets_move, offsets commit there, and with release, gains and skews commit
    again once the mask has cleared."""
    problems = []
    held = offsets = 0
    adapted = set()
    previous = None
    for record in core.windows:
        masked = any(core.excluded(core.mask_at(record.period.decision - 1)))
        if previous is not None and not record.outcome.event.rollback:
            changed = {kind for kind in ("offset", "gain", "skew")
                       if list(getattr(record.active, kind)) != list(getattr(previous, kind))}
            if masked:
                held += 1
                offsets += "offset" in changed
                for kind in sorted(changed - {"offset"}):
                    problems.append(f"window {record.period.index}: {kind} committed with a channel excluded")
            elif held:
                adapted |= changed
        previous = record.active
    if not held:
        problems.append("no decision point with a channel excluded")
    elif offsets_move and not offsets:
        problems.append("no offset commit with a channel excluded")
    if release and not {"gain", "skew"} <= adapted:
        problems.append(f"after the mask cleared only {sorted(adapted)} committed")
    return problems


def check_expectations(build, spec, builder, core):
    expect = spec.get("expect", {})
    problems = check_monotone(core)
    written = [(code, chan) for _, code, chan, _ in core.log.written]
    codes = {code for code, _ in written}
    actions = decision_actions(core)

    swaps = sum(action == ACTION_TABLE for action in actions.values())
    if swaps < expect.get("table_swaps_min", 0):
        problems.append(f"{swaps} table swaps, at least {expect['table_swaps_min']} expected")
    for code in expect.get("log_codes", []):
        if code not in codes:
            problems.append(f"no log entry {code:02x}")
    for code in expect.get("log_codes_absent", []):
        if code in codes:
            problems.append(f"log entry {code:02x} present")
    if expect.get("faults_absent") and codes & set(LOG_FAULTS):
        problems.append(f"fault entries {sorted(codes & set(LOG_FAULTS))}")
    if expect.get("all_tables_valid"):
        generation = core.generation
        missing = [chan for chan in range(build.channels)
                   if not (generation.valid >> generation.set_of[chan]) & 1]
        if missing:
            problems.append(f"channels {missing} end without a valid table")
    if "excluded" in expect:
        excluded = sorted({chan for code, chan in written if code in (0x18, 0x19)})
        if excluded != sorted(expect["excluded"]):
            problems.append(f"excluded channels {excluded}, expected {sorted(expect['excluded'])}")
    if expect.get("no_exclusion"):
        # the mask itself, since a full log can drop the exclusion entries
        for cycle, code, channels in core.exclusions:
            if channels:
                problems.append(f"channels {channels} excluded at cycle {cycle} (log code {code:02x})")
        shown = [(cycle, mask) for cycle, mask in core.mask_changes if mask]
        if shown:
            problems.append(f"exclusion mask {shown[0][1]:x} from cycle {shown[0][0]}")

    for code, count in expect.get("log_counts", []):
        seen = sum(entry == code for entry, _ in written)
        if seen != count:
            problems.append(f"{seen} log entries {code:02x}, {count} expected")
    for code, chan in expect.get("log_entries", []):
        if (code, chan) not in written:
            problems.append(f"no log entry {code:02x} with channel {chan}")
    if "window_reason" in expect:
        problems += check_window_reasons(core, expect["window_reason"])
    if "window_reasons" in expect:
        seen = [0 if record.verdict.valid else record.verdict.reason for record in core.windows]
        if seen != list(expect["window_reasons"]):
            problems.append(f"window reasons {[f'{code:02x}' for code in seen]}, "
                            f"{[f'{code:02x}' for code in expect['window_reasons']]} expected")

    if expect.get("dead_bound"):
        problems += check_dead_bound(builder, core)

    # the degraded hold of the 4-way build takes the place of an invalid window
    degraded = expect.get("degraded_hold") and build.channels == 4
    if degraded:
        problems += check_degraded_hold(core, expect.get("degraded_offsets", False),
                                        expect.get("degraded_release", False))
    if expect.get("interferer_invalid") and not degraded:
        problems += check_interferer(builder, core)
    if expect.get("interferer_valid"):
        problems += check_interferer(builder, core, valid=True)

    if "double_link" in expect:
        problems += check_double_link(build, core, int(expect["double_link"]))

    if "skew_rms_ps_max" in expect or "skew_ramp_ps_max" in expect:
        rms, ramp = skew_errors(build, core, builder.plant, set(expect.get("skew_exclude", [])))
        print(f"skew error {rms:.3f} ps rms, ramp {ramp:.3f} ps across the included channels")
        if rms >= expect.get("skew_rms_ps_max", np.inf):
            problems.append(f"skew error {rms:.3f} ps rms, limit {expect['skew_rms_ps_max']}")
        if ramp >= expect.get("skew_ramp_ps_max", np.inf):
            problems.append(f"skew ramp {ramp:.3f} ps, limit {expect['skew_ramp_ps_max']}")

    if expect.get("ramp_monotone"):
        chosen = expect["ramp_monotone"]
        problems += check_ramp(build, builder.commands, core.expected(), expect.get("ramp_margin", 2),
                               None if chosen is True else chosen)

    twin = spec.get("twin")
    if twin:
        problems += compare_twin(build, spec, core, twin)
    return problems


def check_window_reasons(core, spec):
    # every window from the given one on has the same verdict, 0 for valid
    first = int(spec.get("from", 0))
    reason = int(spec["reason"])
    judged = core.windows[first:]
    if not judged:
        return [f"no window from window {first}"]
    problems = []
    for record in judged:
        seen = 0 if record.verdict.valid else record.verdict.reason
        if seen != reason:
            problems.append(f"window {record.period.index} has reason {seen:02x}, {reason:02x} expected")
    return problems


def check_interferer(builder, core, valid=False):
    # every window whose accumulation meets a frame of the interferer is invalid and commits
    # nothing, or with valid set is valid, for a case where the interferer cannot be seen
    spans = [(first + TAP_LATENCY, last + TAP_LATENCY) for first, last in builder.interferer_spans]
    if not spans:
        return ["no interferer step in the scenario"]
    problems = []
    held = 0
    for record in core.windows:
        period = record.period
        if not any(first <= period.window_last and period.accum_first <= last for first, last in spans):
            continue
        held += 1
        if valid:
            if not record.verdict.valid:
                problems.append(f"window {period.index} holds the interferer and has reason "
                                f"{record.verdict.reason:02x}")
            continue
        if record.verdict.valid:
            problems.append(f"window {period.index} holds the interferer and is valid")
        if record.outcome.event.action in (ACTION_COMMIT, ACTION_TABLE):
            problems.append(f"window {period.index} holds the interferer and commits at cycle {period.decision}")
    if not held:
        problems.append("no window holds the interferer")
    return problems


def check_dead_bound(builder, core):
    """Every dead exclusion within the bound of the dead channel test. The bound counts from the
    later of the channel's death and the last signal change before the exclusion, which is where
    an interferer leaves. A channel dead from the first valid frame after reset is excluded by
    the verdict of the first window, 2^W + 1025 cycles after that frame reaches the statistics
    tap. Otherwise the bound is 2^(W+1) + S + 1079 cycles after the first dead frame."""
    problems = []
    verdicts = {record.period.slot(core.verdict_slot): record for record in core.windows}
    first_valid = {}
    for cycle, valid in zip(builder.frame_cycles, builder.frame_valid):
        segment = max(start for start, _ in builder.segments if start <= cycle)
        if valid:
            first_valid.setdefault(segment, cycle)
    excluded = 0
    for cycle, code, channels in core.exclusions:
        if code != LOG_EXCLUDE_DEAD:
            continue
        record = verdicts.get(cycle)
        if record is None:
            problems.append(f"dead exclusion at cycle {cycle} is not at a verdict")
            continue
        window_log2 = record.period.window_log2
        for chan in channels:
            excluded += 1
            died = None
            for when, dead in builder.dead_marks:
                if when > cycle:
                    break
                if chan in dead and died is None:
                    died = when
                elif chan not in dead:
                    died = None
            if died is None:
                problems.append(f"channel {chan} excluded as dead at cycle {cycle} while alive")
                continue
            start = max([died] + [when for when in builder.signal_marks if when <= cycle])
            segment = max(first for first, _ in builder.segments if first <= cycle)
            first = first_valid.get(segment, segment)
            if start <= first:
                bound = first + TAP_LATENCY + (1 << window_log2) + 1025
            else:
                bound = start + (2 << window_log2) + SOLVE_FRAMES + 1079
            print(f"channel {chan} excluded as dead at cycle {cycle}, bound {bound}")
            if cycle > bound:
                problems.append(f"channel {chan} excluded at cycle {cycle}, after the bound {bound}")
    if not excluded:
        problems.append("no dead exclusion to hold to its bound")
    return problems


def ramp_starts(commands):
    starts = []
    frames = 0
    for command in commands:
        if isinstance(command, Frame):
            frames += 1
        elif isinstance(command, Comment) and command.text == RAMP_MARK:
            starts.append(frames)
    return starts


def check_ramp(build, commands, expected, margin=2, chosen=None):
    # every lane's output over a ramp is non-decreasing, leaving out the frames at either end,
    # whose skew neighbors lie outside the ramp
    problems = []
    starts = ramp_starts(commands)
    if not starts:
        return ["no ramp in the scenario"]
    if chosen is not None:
        starts = [starts[index] for index in chosen]
    for first in starts:
        frames = slice(first + margin, first + build.codes - margin)
        if not expected.valid[frames].all():
            problems.append(f"ramp from frame {first} has frames that are not output")
            continue
        data = np.asarray(expected.data[frames], dtype=np.int64)
        falls = np.diff(data, axis=0) < 0
        for lane in np.flatnonzero(falls.any(axis=0)):
            frame = first + margin + 1 + int(np.flatnonzero(falls[:, lane])[0])
            problems.append(f"ramp from frame {first}: lane {lane} (channel {lane % build.channels}) "
                            f"falls at frame {frame}")
    return problems


def check_double_link(build, core, excluded):
    # every skew proposal made with the slot left out closes the ring by the double gap
    proposals = 0
    problems = []
    for record in core.windows:
        trace = getattr(record.proposal, "trace", None) or {}
        p1 = trace.get("P1")
        if p1 is None or "ell" not in trace:
            continue
        if excluded in p1 or (excluded + 1) % build.channels in p1:
            continue
        proposals += 1
        if "eps_d" not in trace:
            problems.append(f"skew proposal of window {record.period.index} without the double gap")
    if not proposals:
        problems.append(f"no skew proposal with slot {excluded} left out")
    return problems


def compare_twin(build, spec, core, twin):
    # the same scenario without the listed steps, for coefficients that must not move
    dropped = set(twin.get("drop", ["plant"]))
    other = {key: value for key, value in spec.items() if key not in ("expect", "twin")}
    other["step"] = [step for step in spec.get("step", []) if step.get("do") not in dropped]
    other["name"] = f"{spec['name']}_twin"
    reference = build_case(build, other).core.coef.active
    problems = []
    limits = dict(offset=twin.get("offset_tol", 16), gain=twin.get("gain_tol", 131),
                  skew=twin.get("skew_tol", 10))
    for chan in twin.get("channels", []):
        for kind, limit in limits.items():
            seen = int(getattr(core.coef.active, kind)[chan])
            alone = int(getattr(reference, kind)[chan])
            print(f"channel {chan} {kind}: {seen}, {alone} without the plant changes")
            if abs(seen - alone) > limit:
                problems.append(f"channel {chan} {kind} {seen} differs from {alone} by more than {limit}")
    return problems


def build_case(build, spec):
    builder = CaseBuilder(build, spec)
    case = builder.build_case()
    if case.level == "core":
        core = checked_core(build)
        core.snapshot_changes = case.snapshots
        core.measure_tone = case.window_tone
        core.measuring = case.window_measure
        if case.sweeps:
            case.active = ActiveRecorder(core)
        case.expected = core.run(case.commands)
        case.core = core
        problems = check_expectations(build, spec, builder, core)
        if problems:
            raise StimulusError("scenario checks failed: " + "; ".join(problems))
        return case
    pipeline = Pipeline(build, case.level)
    case.expected = pipeline.run(case.commands)
    case.pipeline = pipeline
    return case
