import numpy as np
import pytest

from sco_model.build import Build
from sco_model.fixed import make_entry
from sco_model.generation import Generation
from sco_model.plant import Plant
from sco_model.spur import SPUR_LIMIT, ActiveRecorder, tone_sweep
from sco_model.tables import TablePool

PICOSECOND = 1e-12
TONES_MHZ = (251.7, 1003.3, 1799.8)


def small_plant(build, seed=5):
    rng = np.random.default_rng(seed)
    channels = build.channels
    return Plant(build, skew=rng.uniform(-2.0, 2.0, channels) * PICOSECOND,
                 gain=1.0 + rng.uniform(-0.01, 0.01, channels),
                 offset=rng.uniform(-4.0, 4.0, channels), noise=0.3, seed=seed + 1)


def exact_generation(build, plant):
    offset, gain, skew = plant.oracle()
    return Generation.reset(build).with_changes(offset=offset, gain=gain, skew=skew)


def worst(reports):
    return max(report.worst[2] for report in reports)


@pytest.fixture(scope="module")
def setup():
    build = Build(16, 12)
    plant = small_plant(build)
    return build, plant, exact_generation(build, plant)


def test_exact_coefficients_pass(setup):
    build, plant, generation = setup
    reports = tone_sweep(build, plant, generation, TablePool(build), frequencies=TONES_MHZ)
    assert [round(report.tone / 1e6, 1) for report in reports] == list(TONES_MHZ)
    assert worst(reports) < SPUR_LIMIT - 10


def test_default_coefficients_fail(setup):
    build, plant, _ = setup
    reports = tone_sweep(build, plant, Generation.reset(build), TablePool(build), frequencies=TONES_MHZ)
    assert worst(reports) > SPUR_LIMIT


@pytest.mark.parametrize("field, change", [("gain", lambda value: value * 101 // 100),
                                           ("skew", lambda value: value + 2000)])
def test_one_wrong_coefficient_fails(setup, field, change):
    build, plant, generation = setup
    values = list(getattr(generation, field))
    values[5] = change(values[5])
    wrong = generation.with_changes(**{field: values})
    reports = tone_sweep(build, plant, wrong, TablePool(build), frequencies=TONES_MHZ)
    assert worst(reports) > SPUR_LIMIT


def test_active_table_is_applied(setup):
    # a table that adds 4 LSB to every code of one channel is an offset error of 4 LSB
    build, plant, generation = setup
    pool = TablePool(build)
    channel = 3
    tables = generation.set_of[channel] * build.lanes_per_channel + np.arange(build.lanes_per_channel)
    pool.entries[tables, :] = make_entry(64)
    pool.known[tables, :] = True
    offset = list(generation.offset)
    offset[channel] += 64
    moved = generation.with_changes(offset=offset)
    with_table = moved.with_changes(valid=1 << generation.set_of[channel])
    without = tone_sweep(build, plant, moved, pool, frequencies=TONES_MHZ[:1])
    corrected = tone_sweep(build, plant, with_table, pool, frequencies=TONES_MHZ[:1])
    assert worst(without) > worst(corrected) + 10
    assert worst(corrected) < SPUR_LIMIT


class FakeCore:
    def __init__(self, build):
        self.generation = Generation.reset(build)
        self.tables = TablePool(build)
        self.resets = []
        self.tokens = []

    def _token(self, cycle, generation, software):
        self.generation = generation
        self.tokens.append(cycle)

    def mask_at(self, cycle):
        return 0x4 if cycle >= 200 else 0


def test_recorder_takes_the_generation_and_tables_active_at_a_point():
    build = Build(4, 10)
    core = FakeCore(build)
    recorder = ActiveRecorder(core)
    first = Generation.reset(build).with_changes(offset=[1, 2, 3, 4])
    core.tables.entries[0, 10] = make_entry(5)
    core._token(100, first, False)
    core.tables.entries[0, 10] = make_entry(-7)
    second = first.with_changes(offset=[4, 3, 2, 1])
    core._token(300, second, False)

    generation, tables, mask = recorder.at(99)
    assert generation == Generation.reset(build) and mask == 0
    generation, tables, mask = recorder.at(250)
    assert generation == first and mask == 0x4
    assert tables.entries[0, 10] == make_entry(5)
    generation, tables, _ = recorder.at(300)
    assert generation == second and tables.entries[0, 10] == make_entry(-7)

    core.resets.append((400, 420))
    with pytest.raises(ValueError):
        recorder.at(500)


def test_recorder_follows_the_core_model():
    from sco_model.core import CoreModel

    build = Build(4, 10)
    core = CoreModel(build, keep_output=False)
    recorder = ActiveRecorder(core)
    generation, tables, mask = recorder.at(0)
    assert generation == core.generation and mask == 0
    assert tables is not core.tables


def test_alias_gap_leaves_no_constant_per_channel():
    from sco_model.build import SAMPLE_RATE
    from sco_model.plant import BandNoise

    period = 1 << 17
    indices = np.arange(period)
    plain = BandNoise(5e6, 1800e6, -9.0, 3, period=period).sample(indices, 0.0, SAMPLE_RATE)
    gapped = BandNoise(5e6, 1800e6, -9.0, 3, period=period, gap=SAMPLE_RATE / 32).sample(
        indices, 0.0, SAMPLE_RATE)
    assert np.abs(plain.reshape(-1, 16).mean(axis=0)).max() > 1e-3
    assert np.abs(gapped.reshape(-1, 16).mean(axis=0)).max() < 1e-9


def test_healthy_sweep_converts_every_channel_and_fills_nothing(setup):
    from types import SimpleNamespace

    from sco_model.spur import sweep_points

    build, plant, generation = setup
    broken = Plant(build, skew=plant.skew, gain=plant.gain, offset=plant.offset, noise=0.3,
                   stuck={5: build.mid_code + 100}, dead=(9,), seed=6)

    class Active:
        def at(self, cycle):
            return generation, TablePool(build), (1 << 5) | (1 << 9)

    case = SimpleNamespace(build=build, sweeps=[("end", 0)], active=Active())
    settings = {"frequencies_mhz": [251.7]}
    filled = [report for _, _, report in sweep_points(case, {"sweep": settings}, broken)]
    healthy = [report for _, _, report in sweep_points(case, {"sweep": dict(settings, healthy=True)}, broken)]
    assert worst(healthy) < SPUR_LIMIT - 10
    assert worst(filled) > worst(healthy) + 10
    # the plant of the case is left as it was
    assert broken.stuck == {5: build.mid_code + 100} and broken.dead == (9,)
