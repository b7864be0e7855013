import numpy as np
import pytest

from sco_model.broadband import BANDS, BlockNoise, crossfade, docsis_band, flat_band
from sco_model.build import SAMPLE_RATE, Build
from sco_model.plant import Plant
from sco_model.spur import blackman_harris

KINDS = {"docsis": docsis_band, "flat": flat_band}
RECORD = 1 << 19
SEGMENT = 1 << 13
# in-band groups of 16 bins (25 MHz) of a 64-segment average stay within this of the mean, and
# the two halves of the band within TILT_DB of each other
FLAT_DB = 1.0
TILT_DB = 0.2
# more than 10 MHz outside the band the density is this far below the in-band density
EMPTY_DB = -80.0
LEVEL_DB = 0.05


def density(samples):
    window = blackman_harris(SEGMENT)
    segments = samples.reshape(-1, SEGMENT) * window
    spectrum = np.mean(np.abs(np.fft.rfft(segments, axis=1)) ** 2, axis=0)
    return np.arange(len(spectrum)) * SAMPLE_RATE / SEGMENT, spectrum


@pytest.mark.parametrize("kind", sorted(KINDS))
def test_spectrum_flat_in_band_and_empty_outside(kind):
    low, high, _ = BANDS[kind]
    samples = KINDS[kind](5).sample(np.arange(RECORD), 0.0, SAMPLE_RATE)
    frequency, spectrum = density(samples)
    step = SAMPLE_RATE / SEGMENT
    inside = (frequency > low + 4 * step) & (frequency < high - 4 * step)
    reference = np.mean(spectrum[inside])
    groups = spectrum[inside][:inside.sum() // 16 * 16].reshape(-1, 16).mean(axis=1)
    assert np.all(np.abs(10 * np.log10(groups / reference)) < FLAT_DB)
    halves = np.array_split(groups, 2)
    assert abs(10 * np.log10(np.mean(halves[0]) / np.mean(halves[1]))) < TILT_DB
    outside = (frequency < low - 10e6) | (frequency > high + 10e6)
    assert 10 * np.log10(spectrum[outside].max() / reference) < EMPTY_DB


@pytest.mark.parametrize("kind", sorted(KINDS))
def test_level(kind):
    level = BANDS[kind][2]
    samples = KINDS[kind](6).sample(np.arange(RECORD), 0.0, SAMPLE_RATE)
    # rms relative to a full-scale sine
    measured = 20 * np.log10(np.std(samples) * np.sqrt(2.0))
    assert abs(measured - level) < LEVEL_DB


def test_exact_at_skewed_instants():
    noise = docsis_band(7)
    delay = 0.0413
    indices = 3 + 16 * np.arange(200_000, 200_040)
    got = noise.sample(indices, delay, SAMPLE_RATE)
    instants = indices + delay
    expected = []
    for instant in instants:
        block = int(np.floor(instant / noise.block))
        falling, rising = crossfade(instant / noise.block - block)
        series = [np.real(np.sum(noise.spectrum(index) * np.exp(2j * np.pi * noise.bins * instant / noise.period)))
                  for index in (block, block + 1)]
        expected.append(falling * series[0] + rising * series[1])
    assert np.max(np.abs(got - np.array(expected))) < 1e-9


def test_power_complementary_crossfade():
    falling, rising = crossfade(np.linspace(0.0, 1.0, 101))
    assert np.allclose(falling ** 2 + rising ** 2, 1.0)
    assert falling[0] == 1.0 and abs(rising[0]) < 1e-12


def test_no_repetition_and_same_seed_same_record():
    window = 1 << 21
    indices = 5 + 16 * np.arange(window // 16)
    first = docsis_band(8).sample(indices, 0.02, SAMPLE_RATE)
    second = docsis_band(8).sample(indices + window, 0.02, SAMPLE_RATE)
    assert not np.array_equal(first, second)
    assert abs(np.corrcoef(first, second)[0, 1]) < 0.01

    # the same seed gives the same record, in any order of calls
    again = docsis_band(8)
    later = again.sample(indices + window, 0.02, SAMPLE_RATE)
    earlier = again.sample(indices, 0.02, SAMPLE_RATE)
    assert np.array_equal(earlier, first) and np.array_equal(later, second)
    assert not np.array_equal(docsis_band(9).sample(indices, 0.02, SAMPLE_RATE), first)


def test_docsis_band_never_clips_at_the_corners():
    # every gain and offset at the top of its range, one W = 16 window of 2^21 samples
    build = Build(16, 12)
    plant = Plant(build, skew=np.linspace(-4e-12, 4e-12, 16), gain=np.full(16, 1.02),
                  offset=np.full(16, 8.0), noise=0.3, seed=3)
    noise = docsis_band(10)
    chunk = 1 << 17
    peak = 0
    for first in range(0, 1 << 21, chunk):
        codes, overrange = plant.convert(noise, first, chunk)
        assert not overrange.any()
        peak = max(peak, int(np.abs(codes - build.mid_code).max()))
    assert peak < build.mid_code - 1


def test_block_size_option():
    noise = BlockNoise(108e6, 1794e6, -15.0, 4, block_log2=13)
    assert noise.period == 1 << 14
    samples = noise.sample(np.arange(1 << 16), 0.0, SAMPLE_RATE)
    assert abs(20 * np.log10(np.std(samples) * np.sqrt(2.0)) + 15.0) < 0.1
