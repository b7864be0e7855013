import argparse
import bisect
import copy
from dataclasses import dataclass, field

import numpy as np

from .build import SAMPLE_RATE

FULL_SCALE = 32768
LOBE = 4
SPUR_LIMIT = -70.0
# -1 dBFS tones from 100 MHz to 1.8 GHz, each away from every k * fs / (2M)
SWEEP_MHZ = (100.3, 251.7, 397.1, 612.9, 777.7, 1003.3, 1188.9, 1402.9, 1555.5, 1650.1, 1799.8)
SWEEP_DBFS = -1.0
HARRIS = (0.35875, 0.48829, 0.14128, 0.01168)


def blackman_harris(count):
    phase = 2 * np.pi * np.arange(count) / count
    return (HARRIS[0] - HARRIS[1] * np.cos(phase) + HARRIS[2] * np.cos(2 * phase)
            - HARRIS[3] * np.cos(3 * phase))


def power_spectrum(samples, full_scale=FULL_SCALE):
    # one-sided power per bin relative to a full-scale sine, with a 4-term Blackman-Harris
    # window, so the 2 * LOBE + 1 bins of a main lobe add up to the tone power wherever it falls
    samples = np.asarray(samples, dtype=float)
    count = len(samples)
    window = blackman_harris(count)
    spectrum = np.abs(np.fft.rfft(samples * window)) ** 2
    spectrum[1:] *= 2.0
    if count % 2 == 0:
        spectrum[-1] /= 2.0
    return spectrum / (count * np.sum(window ** 2)) / (full_scale ** 2 / 2.0)


def fold(frequency, sample_rate):
    frequency = np.mod(frequency, sample_rate)
    return np.where(frequency > sample_rate / 2, sample_rate - frequency, frequency)


def lobe_power(spectrum, center):
    count = 2 * (len(spectrum) - 1)
    bins = np.arange(center - LOBE, center + LOBE + 1)
    bins = np.abs(bins)
    bins = np.where(bins > count // 2, count - bins, bins)
    return float(np.sum(spectrum[np.unique(bins)]))


def interleaving_frequencies(tone, channels, sample_rate=SAMPLE_RATE):
    spurs = []
    for k in range(1, channels):
        base = k * sample_rate / channels
        spurs.append((f"offset {k}fs/M", float(fold(base, sample_rate))))
        spurs.append((f"image {k}fs/M+f", float(fold(base + tone, sample_rate))))
        spurs.append((f"image {k}fs/M-f", float(fold(base - tone, sample_rate))))
    return spurs


@dataclass
class SpurReport:
    tone: float
    tone_dbfs: float
    spurs: list = field(default_factory=list)
    skipped: list = field(default_factory=list)

    @property
    def worst(self):
        return max(self.spurs, key=lambda spur: spur[2]) if self.spurs else None

    def summary(self):
        label, frequency, level = self.worst
        return (f"tone {self.tone / 1e6:.3f} MHz at {self.tone_dbfs:.2f} dBFS, worst interleaving "
                f"spur {level:.2f} dBFS ({label}, {frequency / 1e6:.3f} MHz)")


def common_offset(build, plant):
    """The converter's common offset in output units, as the block passes it. The block's offsets
    sum to zero and its gains average 1.0, so the mean of the plant's offsets reaches the output
    unchanged."""
    return float(np.mean(plant.offset)) * build.output_lsb


def measure(samples, channels, sample_rate=SAMPLE_RATE, tone=None, full_scale=FULL_SCALE, common=0.0):
    # a spur within two lobes of the tone cannot be told from it and is listed as skipped
    spectrum = power_spectrum(np.asarray(samples, dtype=float) - common, full_scale)
    count = len(samples)
    step = sample_rate / count
    if tone is None:
        search = spectrum.copy()
        search[:2 * LOBE + 1] = 0
        tone_bin = int(np.argmax(search))
        tone = tone_bin * step
    tone_bin = int(round(float(fold(tone, sample_rate)) / step))
    report = SpurReport(tone=tone, tone_dbfs=10 * np.log10(lobe_power(spectrum, tone_bin)))
    seen = set()
    for label, frequency in interleaving_frequencies(tone, channels, sample_rate):
        center = int(round(frequency / step))
        if center in seen:
            continue
        seen.add(center)
        if abs(center - tone_bin) <= 2 * LOBE:
            report.skipped.append((label, frequency))
            continue
        level = 10 * np.log10(max(lobe_power(spectrum, center), 1e-30))
        report.spurs.append((label, frequency, level))
    return report


def capture_stream(valid, data, first, count):
    frames = slice(first, first + count)
    if not np.all(valid[frames]):
        raise ValueError(f"frames {first}..{first + count - 1} are not all valid")
    return data[frames].ravel()


class ActiveRecorder:
    """Keeps every generation a core model makes active, with a copy of the table pool taken at its
    token. The active sets are never written while active, so the copy holds their contents for as
    long as the generation lasts."""

    def __init__(self, core):
        self.core = core
        self.cycles = [0]
        self.history = [(core.generation, copy.deepcopy(core.tables))]
        token = core._token

        def recorded(cycle, generation, software):
            token(cycle, generation, software)
            self.cycles.append(cycle)
            self.history.append((generation, copy.deepcopy(core.tables)))

        core._token = recorded

    def at(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        if any(self.cycles[index] <= start <= cycle for start, _ in self.core.resets):
            # a reset returns the core to a generation that is not recorded here
            raise ValueError(f"a reset lies between the last token and cycle {cycle}")
        generation, tables = self.history[index]
        return generation, tables, self.core.mask_at(cycle)


def tone_sweep(build, plant, generation, tables, mask=0, frequencies=SWEEP_MHZ, level=SWEEP_DBFS):
    """Reports of the interleaving spurs of one generation, its tables and exclusion mask, on
    single tones through the plant, with nothing adapting."""
    from .core import RECORD_FRAMES, Stream
    from .plant import Multitone, dbfs_amplitude

    reports = []
    frames = RECORD_FRAMES + 2
    for frequency in frequencies:
        tone = Multitone(frequency * 1e6, dbfs_amplitude(level), 0.3)
        codes, overrange = plant.convert(tone, 0, frames * build.lanes)
        stream = Stream(build, tables, lambda cycles: np.full(len(cycles), mask, np.int64))
        done = stream.present(0, codes.reshape(frames, -1), np.ones(frames, bool),
                              overrange.reshape(frames, -1), generation)
        # the first frame lacks the frame before it, and the last one is held for the mask
        reports.append(measure(done["z"][1:RECORD_FRAMES + 1].ravel(), build.channels,
                               tone=frequency * 1e6, common=common_offset(build, plant)))
    return reports


def sweep_points(case, spec, plant):
    """Spur reports of the active generation at each sweep point of a core scenario's model run."""
    settings = spec.get("sweep", {})
    frequencies = settings.get("frequencies_mhz", SWEEP_MHZ)
    level = settings.get("level_dbfs", SWEEP_DBFS)
    if settings.get("healthy"):
        # the committed coefficients alone, with every channel converting and nothing filled
        plant = copy.copy(plant)
        plant.stuck = {}
        plant.dead = ()
    for name, cycle in case.sweeps:
        generation, tables, mask = case.active.at(cycle)
        if settings.get("healthy"):
            mask = 0
        for report in tone_sweep(case.build, plant, generation, tables, mask, frequencies, level):
            yield name, cycle, report


def main():
    from .build import Build
    from .cases import CaseBuilder, build_case, load_case
    from .stimulus import read_expected

    parser = argparse.ArgumentParser(description="measure interleaving spurs")
    parser.add_argument("--build", required=True, help="M,N")
    parser.add_argument("--case", required=True, help="scenario whose measure windows are used")
    parser.add_argument("--capture", help="captured output in the expect.txt format")
    args = parser.parse_args()

    build = Build.parse(args.build)
    spec = load_case(args.case)
    case = build_case(build, spec)
    if args.capture:
        valid, _, data = read_expected(args.capture, build.lanes)
    else:
        valid, data = case.expected.valid, case.expected.data
    plant = CaseBuilder(build, spec).plant
    print(f"common offset {common_offset(build, plant):.3f} output LSB, removed before the window")
    worst = -np.inf
    for window in case.measures:
        samples = capture_stream(valid, data, window["first"], window["count"])
        report = measure(samples, build.channels, tone=window.get("tone"), common=window["common"])
        worst = max(worst, report.worst[2])
        print(f"{window['name']}: {report.summary()}")
    if case.sweeps:
        for name, cycle, report in sweep_points(case, spec, plant):
            worst = max(worst, report.worst[2])
            print(f"sweep {name} (cycle {cycle}): {report.summary()}")
    print(f"worst {worst:.2f} dBFS")


if __name__ == "__main__":
    main()
