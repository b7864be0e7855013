from dataclasses import dataclass, field

import numpy as np

from .build import FRAC_BITS, GAIN_FRAC, SAMPLE_RATE, SKEW_FRAC


def dbfs_amplitude(level):
    return 10.0 ** (level / 20.0)


class Multitone:
    def __init__(self, frequencies, amplitudes, phases=None):
        self.frequencies = np.atleast_1d(np.asarray(frequencies, dtype=float))
        self.amplitudes = np.broadcast_to(np.asarray(amplitudes, dtype=float), self.frequencies.shape)
        if phases is None:
            phases = np.zeros_like(self.frequencies)
        self.phases = np.broadcast_to(np.asarray(phases, dtype=float), self.frequencies.shape)

    def sample(self, indices, delay, sample_rate):
        instants = (np.asarray(indices, dtype=float) + delay) / sample_rate
        result = np.zeros(len(instants))
        for frequency, amplitude, phase in zip(self.frequencies, self.amplitudes, self.phases):
            result += amplitude * np.cos(2 * np.pi * frequency * instants + phase)
        return result


class BandNoise:
    # random tones on the grid sample_rate / period, exact at any delay, so the noise repeats
    # every period samples; its level is the rms relative to a full-scale sine
    def __init__(self, low, high, level, seed, sample_rate=SAMPLE_RATE, period=1 << 17, gap=None):
        self.period = period
        step = sample_rate / period
        first = max(1, int(np.ceil(low / step)))
        last = min(period // 2 - 1, int(np.floor(high / step)))
        rng = np.random.default_rng(seed)
        self.bins = np.arange(first, last + 1)
        if gap:
            # a bin on a multiple of gap is a line that every channel sees at a fixed phase
            self.bins = self.bins[self.bins % int(round(gap / step)) != 0]
        weights = rng.normal(size=len(self.bins)) + 1j * rng.normal(size=len(self.bins))
        rms = dbfs_amplitude(level) / np.sqrt(2.0)
        self.weights = weights * rms / np.sqrt(np.sum(np.abs(weights) ** 2) / 2.0)
        self.cache = {}

    def sample(self, indices, delay, sample_rate):
        if delay not in self.cache:
            spectrum = np.zeros(self.period, dtype=complex)
            spectrum[self.bins] = self.weights * np.exp(2j * np.pi * self.bins * delay / self.period)
            self.cache[delay] = np.real(np.fft.ifft(spectrum)) * self.period
        return self.cache[delay][np.asarray(indices) % self.period]


def reference_errors(build, rng, dnl=0.0, inl=0.0):
    levels = np.arange(1, build.codes)
    bow = inl * np.sin(np.pi * levels / build.codes)
    return dnl * rng.normal(size=(build.channels, build.codes - 1)) + bow


@dataclass
class Plant:
    build: object
    skew: np.ndarray = None
    gain: np.ndarray = None
    offset: np.ndarray = None
    reference_error: np.ndarray = None
    noise: float = 0.0
    stuck: dict = None
    dead: tuple = ()
    seed: int = 0
    sample_rate: float = SAMPLE_RATE
    rng: np.random.Generator = field(init=False, repr=False)

    def __post_init__(self):
        channels = self.build.channels
        self.skew = np.zeros(channels) if self.skew is None else np.asarray(self.skew, dtype=float)
        self.gain = np.ones(channels) if self.gain is None else np.asarray(self.gain, dtype=float)
        self.offset = np.zeros(channels) if self.offset is None else np.asarray(self.offset, dtype=float)
        mid = self.build.mid_code
        ideal = np.arange(1, self.build.codes) - mid - 0.5
        errors = 0.0 if self.reference_error is None else self.reference_error
        self.thresholds = np.broadcast_to(ideal + errors, (channels, self.build.codes - 1))
        if (np.diff(self.thresholds, axis=1) <= 0).any():
            raise ValueError("reference errors make the thresholds non-monotone")
        self.stuck = dict(self.stuck or {})
        self.rng = np.random.default_rng(self.seed)

    def convert(self, signal, first_sample, count, lanemap=None):
        build = self.build
        mid = build.mid_code
        if lanemap is None:
            lanemap = np.arange(build.channels)
        indices = first_sample + np.arange(count)
        channel_of = np.asarray(lanemap)[indices % build.channels]
        positions = self._positions(channel_of, first_sample, count, lanemap)
        level = np.zeros(count)
        for channel in range(build.channels):
            chosen = positions[channel]
            delay = self.skew[channel] * self.sample_rate
            analog = signal.sample(indices[chosen], delay, self.sample_rate)
            if channel in self.dead:
                analog = 0.0 * analog
            level[chosen] = self.gain[channel] * analog * mid + self.offset[channel]
        if self.noise:
            level += self.noise * self.rng.normal(size=count)

        if self.thresholds.strides[0] == 0:
            # every channel has the same thresholds
            codes = np.searchsorted(self.thresholds[0], level, side="right").astype(np.int64)
            codes[(channel_of < 0) | (channel_of >= build.channels)] = 0
        else:
            codes = np.zeros(count, dtype=np.int64)
            for channel in range(build.channels):
                chosen = positions[channel]
                codes[chosen] = np.searchsorted(self.thresholds[channel], level[chosen], side="right")
        overrange = (level >= mid - 0.5) | (level < -mid - 0.5)
        for channel, code in self.stuck.items():
            stuck = channel_of == channel
            codes[stuck] = code
            overrange[stuck] = False
        return codes, overrange

    def _positions(self, channel_of, first_sample, count, lanemap):
        # sample positions of each channel in ascending order, as a mask would select them
        channels = self.build.channels
        phases = np.asarray(lanemap)[(first_sample + np.arange(channels)) % channels]
        positions = []
        for channel in range(channels):
            phase = np.flatnonzero(phases == channel)
            if len(phase) == 1:
                positions.append(np.arange(int(phase[0]), count, channels))
            else:
                positions.append(np.flatnonzero(channel_of == channel))
        return positions

    def oracle(self):
        offset = np.round(self.offset * (1 << FRAC_BITS)).astype(np.int64)
        gain = np.round((1 << GAIN_FRAC) / self.gain).astype(np.int64)
        skew = np.round(self.skew * self.sample_rate * (1 << SKEW_FRAC)).astype(np.int64)
        return offset, gain, skew
