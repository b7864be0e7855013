from dataclasses import dataclass, replace

import numpy as np

from .build import GAIN_BITS, GAIN_FRAC, LATENCY, SKEW_BITS

GAIN_ONE = 1 << GAIN_FRAC


class StimulusError(Exception):
    pass


@dataclass(frozen=True)
class Generation:
    lanemap: tuple
    set_of: tuple
    spare: int
    valid: int
    offset: tuple
    gain: tuple
    skew: tuple
    bypass_lut: bool = False
    bypass_ogain: bool = False
    bypass_skew: bool = False

    @classmethod
    def reset(cls, build):
        channels = build.channels
        return cls(lanemap=tuple(range(channels)), set_of=tuple(range(channels)),
                   spare=channels, valid=0, offset=(0,) * channels,
                   gain=(GAIN_ONE,) * channels, skew=(0,) * channels)

    def with_changes(self, **changes):
        for key in ("lanemap", "set_of", "offset", "gain", "skew"):
            if key in changes:
                changes[key] = tuple(int(value) for value in changes[key])
        return replace(self, **changes)

    def check(self, build):
        channels = build.channels
        if sorted(self.lanemap) != list(range(channels)):
            raise StimulusError(f"lane map {self.lanemap} is not a permutation")
        if sorted(self.set_of + (self.spare,)) != list(range(build.sets)):
            raise StimulusError(f"set map {self.set_of} spare {self.spare} is not a permutation")
        if not 0 <= self.valid < (1 << build.sets):
            raise StimulusError(f"set valid bits {self.valid:x} out of range")
        offset_limit = 1 << (build.fine_bits - 1)
        for channel in range(channels):
            if not -offset_limit <= self.offset[channel] < offset_limit:
                raise StimulusError(f"offset {self.offset[channel]} out of range")
            if not 0 <= self.gain[channel] < (1 << GAIN_BITS):
                raise StimulusError(f"gain {self.gain[channel]} out of range")
            if not -(1 << (SKEW_BITS - 1)) <= self.skew[channel] < (1 << (SKEW_BITS - 1)):
                raise StimulusError(f"skew {self.skew[channel]} out of range")

    def set_valid(self, set_index):
        return bool((self.valid >> set_index) & 1)

    def spare_differs(self, other):
        return self.spare != other.spare

    def lane_channels(self, build):
        slots = np.arange(build.lanes) % build.channels
        return np.asarray(self.lanemap, dtype=np.int64)[slots]

    def lane_tables(self, build):
        channels = self.lane_channels(build)
        sets = np.asarray(self.set_of, dtype=np.int64)[channels]
        copies = np.arange(build.lanes) // build.channels
        tables = sets * build.lanes_per_channel + copies
        valid = np.array([self.set_valid(s) for s in sets], dtype=bool)
        return tables, valid & (not self.bypass_lut)

    def lane_offset_gain(self, build):
        channels = self.lane_channels(build)
        if self.bypass_ogain:
            return np.zeros(build.lanes, dtype=np.int64), np.full(build.lanes, GAIN_ONE, dtype=np.int64)
        offset = np.asarray(self.offset, dtype=np.int64)[channels]
        gain = np.asarray(self.gain, dtype=np.int64)[channels]
        return offset, gain

    def lane_skew(self, build):
        if self.bypass_skew:
            return np.zeros(build.lanes, dtype=np.int64)
        return np.asarray(self.skew, dtype=np.int64)[self.lane_channels(build)]

    def line(self, build):
        valid_digits = (build.sets + 3) // 4
        fields = ["gen"]
        fields += [f"{value:x}" for value in self.lanemap]
        fields += [f"{value:x}" for value in self.set_of]
        fields += [f"{self.spare:x}", f"{self.valid:0{valid_digits}x}"]
        for channel in range(build.channels):
            fields += [str(self.offset[channel]), str(self.gain[channel]), str(self.skew[channel])]
        fields += [str(int(self.bypass_lut)), str(int(self.bypass_ogain)), str(int(self.bypass_skew))]
        return " ".join(fields)


class GenerationSchedule:
    def __init__(self, build):
        self.build = build
        self.initial = Generation.reset(build)
        self.pending = self.initial
        self.active = self.initial
        self.generations = [self.initial]
        self.active_index = 0
        self.token_cycle = None

    def in_flight(self, cycle):
        return self.token_cycle is not None and cycle - self.token_cycle <= LATENCY

    def set_pending(self, generation, cycle):
        generation.check(self.build)
        if self.in_flight(cycle):
            raise StimulusError(f"pending generation changed at cycle {cycle} while a token is in flight")
        self.pending = generation

    def token(self, cycle):
        if self.in_flight(cycle):
            raise StimulusError(f"token at cycle {cycle} is less than {LATENCY + 1} cycles after the last")
        previous = self.active
        self.token_cycle = cycle
        self.active = self.pending
        self.generations.append(self.active)
        self.active_index = len(self.generations) - 1
        return previous

    def reset(self):
        self.token_cycle = None
        self.active = self.initial
        self.generations.append(self.active)
        self.active_index = len(self.generations) - 1
