import numpy as np
import pytest

from sco_model.build import SAMPLE_RATE, Build
from sco_model.datapath import fine_samples, offset_gain, skew_correct
from sco_model.plant import BandNoise, Multitone, Plant, dbfs_amplitude
from sco_model.spur import FULL_SCALE, fold, interleaving_frequencies, measure

RECORD = 1 << 15


class Level:
    def __init__(self, value):
        self.value = value

    def sample(self, indices, delay, sample_rate):
        return np.full(len(indices), self.value)


def test_quantizer_levels_and_rails():
    build = Build(4, 10)
    plant = Plant(build)
    lsb = 1.0 / build.mid_code
    for level, code, over in [(0.0, 512, False), (3 * lsb, 515, False), (-512 * lsb, 0, False),
                              (511.4 * lsb, 1023, False), (511.5 * lsb, 1023, True),
                              (-512.5 * lsb, 0, False), (-512.6 * lsb, 0, True), (2.4 * lsb, 514, False),
                              (2.5 * lsb, 515, False)]:
        codes, overrange = plant.convert(Level(level), 0, 4)
        assert (codes == code).all() and (overrange == over).all(), level


def test_reference_error_moves_one_threshold():
    build = Build(4, 10)
    errors = np.zeros((4, build.codes - 1))
    errors[1, 515 - 1] = 0.3
    plant = Plant(build, reference_error=errors)
    codes, _ = plant.convert(Level(2.7 / build.mid_code), 0, 4)
    assert codes.tolist() == [515, 514, 515, 515]


def test_gain_offset_and_skew_per_channel():
    build = Build(4, 12)
    plant = Plant(build, gain=[1.0, 1.5, 1.0, 1.0], offset=[0, 0, -3, 0], skew=[0, 0, 0, 1 / SAMPLE_RATE])
    ramp = Multitone(1e6, 0.5)
    codes, _ = plant.convert(ramp, 0, 8)
    analog = 0.5 * np.cos(2 * np.pi * 1e6 * (np.arange(8) + np.array([0, 0, 0, 1] * 2)) / SAMPLE_RATE)
    scale = np.array([1.0, 1.5, 1.0, 1.0] * 2)
    shift = np.array([0, 0, -3, 0] * 2)
    assert codes.tolist() == (np.round(analog * scale * 2048 + shift) + 2048).astype(int).tolist()


def test_stuck_and_dead_channels():
    build = Build(4, 12)
    plant = Plant(build, offset=[0, 0, 5, 0], stuck={1: 1234}, dead=(2,))
    codes, overrange = plant.convert(Multitone(50e6, 1.2), 0, 64)
    assert (codes[1::4] == 1234).all() and not overrange[1::4].any()
    assert (codes[2::4] == 2048 + 5).all()
    assert overrange[0::4].any()


def test_band_noise_matches_tone_sum():
    noise = BandNoise(100e6, 400e6, -10.0, seed=3, period=1 << 10)
    frequencies = noise.bins * SAMPLE_RATE / noise.period
    indices = np.arange(50, 90)
    delay = 0.37
    direct = np.zeros(len(indices))
    for frequency, weight in zip(frequencies, noise.weights):
        direct += np.real(weight * np.exp(2j * np.pi * frequency * (indices + delay) / SAMPLE_RATE))
    assert np.allclose(noise.sample(indices, delay, SAMPLE_RATE), direct)
    full = noise.sample(np.arange(noise.period), 0.0, SAMPLE_RATE)
    assert 20 * np.log10(np.sqrt(np.mean(full ** 2)) * np.sqrt(2)) == pytest.approx(-10.0, abs=1e-9)


def test_fold_and_spur_list():
    assert fold(13.0e9, SAMPLE_RATE) == pytest.approx(0.2e9)
    assert fold(7.0e9, SAMPLE_RATE) == pytest.approx(5.8e9)
    spurs = dict(interleaving_frequencies(1e9, 4))
    assert spurs["offset 2fs/M"] == pytest.approx(6.4e9)
    assert spurs["image 1fs/M+f"] == pytest.approx(4.2e9)
    assert spurs["image 3fs/M+f"] == pytest.approx(2.2e9)
    assert spurs["image 1fs/M-f"] == pytest.approx(2.2e9)


@pytest.mark.parametrize("tone_bin, spur_bin, level", [(1001, 2 * RECORD // 16 - 1001, -80.0),
                                                       (1001.3, 3 * RECORD // 16 + 1001.3, -72.0),
                                                       (1001, RECORD // 2, -75.0)])
def test_measure_reads_known_spur(tone_bin, spur_bin, level):
    step = SAMPLE_RATE / RECORD
    n = np.arange(RECORD)
    samples = FULL_SCALE * dbfs_amplitude(-1.0) * np.cos(2 * np.pi * tone_bin * n / RECORD)
    if spur_bin == RECORD // 2:
        samples += FULL_SCALE * dbfs_amplitude(level) / np.sqrt(2) * (-1.0) ** n
    else:
        samples += FULL_SCALE * dbfs_amplitude(level) * np.cos(2 * np.pi * spur_bin * n / RECORD + 0.3)
    report = measure(samples, 16, tone=tone_bin * step)
    assert report.tone_dbfs == pytest.approx(-1.0, abs=0.01)
    near = [spur for spur in report.spurs if abs(spur[1] / step - spur_bin) < 1]
    assert near and near[0][2] == pytest.approx(level, abs=0.05)
    others = [spur[2] for spur in report.spurs if abs(spur[1] / step - spur_bin) >= 8]
    assert max(others) < -110


def run_datapath(build, plant, frequency, skew_registers=None, count=RECORD):
    lanes = np.arange(build.lanes) % build.channels
    offset, gain, skew = plant.oracle()
    if skew_registers is not None:
        skew = np.asarray(skew_registers)
    codes, _ = plant.convert(Multitone(frequency, dbfs_amplitude(-1.0)), 0, count + 8 * build.lanes)
    codes = codes.reshape(-1, build.lanes)
    y = offset_gain(build, fine_samples(build, codes, 0), offset[lanes], gain[lanes])
    z = skew_correct(y, np.ones(len(y), dtype=bool), np.broadcast_to(skew[lanes], y.shape))
    return z[4:4 + count // build.lanes].ravel()


@pytest.mark.parametrize("channels, width", [(16, 12), (4, 10), (8, 14)])
def test_ideal_plant_has_no_interleaving_spur(channels, width):
    build = Build(channels, width)
    plant = Plant(build, noise=0.5, seed=4)
    frequency = 4987 * SAMPLE_RATE / RECORD
    report = measure(run_datapath(build, plant, frequency), channels, tone=frequency)
    floor = {10: -85.0, 12: -95.0, 14: -105.0}[width]
    assert report.worst[2] < floor


def test_skew_sign_convention():
    build = Build(8, 12)
    tau = np.resize([3e-12, -2e-12, 1e-12, -2e-12], 8)
    plant = Plant(build, skew=tau, noise=0.3, seed=2)
    frequency = 3001 * SAMPLE_RATE / RECORD
    _, _, skew = plant.oracle()
    levels = {}
    for name, registers in (("plus", skew), ("zero", 0 * skew), ("minus", -skew)):
        levels[name] = measure(run_datapath(build, plant, frequency, registers), 8, tone=frequency).worst[2]
    assert skew[0] == round(3e-12 * SAMPLE_RATE * 65536) == 2517
    assert levels["plus"] < levels["zero"] - 30
    assert levels["minus"] > levels["zero"] + 3
