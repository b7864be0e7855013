import math

import numpy as np
import pytest

from sco_model.build import Build
from sco_model.coef import CoefUnit, cfg_reset, residual_spread
from sco_model.generation import Generation
from sco_model.plant import Multitone, Plant, dbfs_amplitude
from sco_model.solver import (FLAG_VAR_MEAN, FLAG_VAR_POWER, KIND_GAIN, KIND_OFFSET, KIND_SKEW,
                              window_program)
from sco_model.solver_vectors import broadband, plant_errors, plant_snapshot

W = 12
BUILD = Build(16, 12)


def config(**changes):
    cfg = cfg_reset(BUILD.code_width)
    cfg["window_log2"] = W
    cfg.update(changes)
    return cfg


class Window:
    """Statistics built from chosen slot quantities, identical in both halves."""

    def __init__(self, build=BUILD, window_log2=W, power=4_000_000 << 16, rho1=0.5, rho2=0.1):
        self.build = build
        self.window_log2 = window_log2
        channels = build.channels
        self.mean_scale = 1 << (build.lanes_per_channel.bit_length() - 1 + window_log2 + 2)
        self.m = [0] * channels
        self.v = [power] * channels
        self.energy = [int(2 * power * (1 - rho1))] * channels
        self.c1 = [int(power * rho1)] * channels
        self.c2 = [int(power * rho2)] * channels
        self.flags = [0] * channels

    def view(self):
        channels = self.build.channels
        rows = []
        for s in range(channels):
            m = self.m
            rows.append([
                m[s] * self.mean_scale,
                self.v[s] + m[s] * m[s],
                self.energy[s] + (m[s] - m[s - 1]) ** 2,
                self.c1[s] + m[s] * m[s - 1],
                self.c2[s] + m[s] * m[s - 2],
                0,
                0,
            ])
        return rows

    def snapshots(self, second=None):
        """Full and half snapshots. ``second`` gives the view B when the halves differ."""
        first = self.view()
        second = first if second is None else second.view()
        full = [[(a + b) // 2 for a, b in zip(ra, rb)] for ra, rb in zip(first, second)]
        half = [[a // 2 for a in row] for row in first]
        return full, half

    def run(self, cfg=None, included=None, lanemap=None, gain=None, second=None):
        channels = self.build.channels
        full, half = self.snapshots(second)
        return window_program(self.build, full, half, self.flags,
                              included or [True] * channels,
                              lanemap or list(range(channels)),
                              gain or [131072] * channels,
                              cfg or config(window_log2=self.window_log2))


def even(window):
    for name in ("m", "v", "energy", "c1", "c2"):
        setattr(window, name, [4 * (x // 4) for x in getattr(window, name)])
    return window


def test_uniform_window_proposes_nothing():
    p = even(Window()).run()
    assert not p.fault and p.held == [False, False, False]
    assert p.resid == [[0] * 16] * 3


def test_offset_residual_mapped_to_channel():
    w = Window()
    w.m = [0] * 16
    w.m[3] = 1600
    lanemap = list(reversed(range(16)))
    p = even(w).run(lanemap=lanemap)
    mean = math.floor(1600 / 16)
    assert not p.held[KIND_OFFSET]
    assert p.resid[KIND_OFFSET][12] == 1600 - mean
    assert p.resid[KIND_OFFSET][0] == -mean
    assert sum(p.resid[KIND_OFFSET]) == 1600 - 16 * mean


def test_offset_plausibility_boundary():
    limit = 256 << (20 - 12)
    mean = next(m for m in range(limit, 2 * limit) if m - m // 16 == limit)
    for value, held in ((mean, False), (mean + 1, True)):
        w = Window()
        w.m = [0] * 16
        w.m[2] = value
        p = w.run(cfg=config(plaus_offset=256))
        assert p.trace["o"]["F"][2] - limit == int(held)
        assert p.held[KIND_OFFSET] == held
        assert p.reasons["offset"] == (["plausibility slot 2"] if held else [])


def test_offset_halves_boundary():
    shift = BUILD.lanes_per_channel.bit_length() - 1 + W - 1
    states = set()
    for delta in range(230, 245):
        first = Window(power=1 << 30)
        second = Window(power=1 << 30)
        first.m = [0] * 16
        second.m = [0] * 16
        first.m[5] = 8 * delta
        second.m[5] = -8 * delta
        p = first.run(second=second)
        o = p.trace["o"]
        diff = o["A"][5] - o["B"][5]
        v = p.trace["quantities"]["F"]["v"][5]
        assert p.held[KIND_OFFSET] == (diff * diff > (48 * v) >> shift)
        states.add(p.held[KIND_OFFSET])
    assert states == {False, True}


def test_flags_hold_their_kinds():
    w = even(Window())
    w.flags[4] = FLAG_VAR_MEAN
    p = w.run()
    assert p.held == [True, False, False]
    w.flags[4] = FLAG_VAR_POWER
    p = w.run()
    assert p.held == [False, True, True]


def test_flags_of_excluded_slot_ignored():
    w = even(Window())
    w.flags[4] = FLAG_VAR_MEAN | FLAG_VAR_POWER
    included = [s != 4 for s in range(16)]
    p = w.run(included=included)
    assert p.held == [False, False, False]


def test_gain_residual_and_sign():
    w = Window()
    w.v[7] = w.v[7] * 11 // 10
    w.energy[7] = w.energy[7] * 11 // 10
    gain = [131072 + 100 * c for c in range(16)]
    p = even(w).run(gain=gain)
    u = p.trace["u"]["F"]
    total = sum(p.trace["quantities"]["F"]["v"])
    assert u[7] == pytest.approx(16 * 2 ** 20 * p.trace["quantities"]["F"]["v"][7] / total, abs=1)
    assert not p.held[KIND_GAIN]
    g7 = math.isqrt(2 ** 60 // u[7])
    assert p.resid[KIND_GAIN][7] == gain[7] * (g7 - 2 ** 20)
    assert p.resid[KIND_GAIN][7] < 0 < p.resid[KIND_GAIN][0]


def test_gain_plausibility_boundary():
    for scale, held in ((1.12, False), (1.15, True)):
        w = Window()
        w.v[2] = int(w.v[2] * scale)
        p = even(w).run(cfg=config(plaus_gain=8192))
        u = p.trace["u"]["F"][2]
        assert p.held[KIND_GAIN] == (abs(u - 2 ** 20) > 16 * 8192) == held


def test_gain_halves_check():
    first, second = Window(), Window()
    second.v[9] = int(second.v[9] * 1.4)
    p = first.run(second=second, cfg=config(half_k=48, plaus_gain=65535))
    u = p.trace["u"]
    limit = 48 << (42 - W - 1)
    assert p.held[KIND_GAIN] == any((a - b) ** 2 > limit for a, b in zip(u["A"], u["B"]))
    assert p.held[KIND_GAIN]


def test_zero_power_holds_gain_without_fault():
    w = even(Window(power=0))
    w.energy = [0] * 16
    w.c1 = [0] * 16
    w.c2 = [0] * 16
    p = w.run()
    assert not p.fault
    assert p.held[KIND_GAIN] and p.held[KIND_SKEW]


def skew_window(gaps):
    """Energies of a signal with lag-1 correlation set by the slot gaps (in Ts)."""
    w = Window(power=1 << 32)
    for s, gap in enumerate(gaps):
        w.energy[s] = int(w.energy[s] * gap * gap)
    return w


def test_skew_long_gap_gives_late_channel():
    gaps = [1.0] * 16
    gaps[6] = 1.01
    gaps[7] = 0.99
    p = even(skew_window(gaps)).run()
    assert not p.held[KIND_SKEW]
    resid = p.resid[KIND_SKEW]
    assert resid[6] == max(resid)
    assert resid[6] == pytest.approx(0.01 * 2 ** 20, rel=0.05)
    assert sum(resid) == pytest.approx(0, abs=16)


def test_skew_plausibility_boundary():
    for gap, held in ((1.09, False), (1.11, True)):
        gaps = [1.0] * 16
        gaps[3] = gap
        gaps[4] = 2 - gap
        p = even(skew_window(gaps)).run(cfg=config(plaus_skew=6554, plaus_offset=65535))
        ell = p.trace["ell"]
        assert p.held[KIND_SKEW] == any(abs(x) > 16 * 6554 for x in ell.values()) == held


def test_skew_non_positive_energy_holds():
    w = even(skew_window([1.0] * 16))
    w.energy[8] = 0
    p = w.run()
    assert p.held[KIND_SKEW] and not p.fault
    assert not p.held[KIND_OFFSET]


def test_two_excluded_slots_hold_skew():
    w = even(Window())
    included = [s not in (3, 9) for s in range(16)]
    p = w.run(included=included)
    assert p.held == [False, False, True] and not p.fault
    assert p.resid[KIND_OFFSET][3] == 0 and p.resid[KIND_OFFSET][9] == 0


def test_no_included_slot_is_a_fault():
    p = even(Window()).run(included=[False] * 16)
    assert p.fault
    assert p.resid == [[0] * 16] * 3


def test_double_link_closes_ring():
    gaps = [1.0] * 16
    gaps[4] = 1.02
    gaps[5] = 1.0
    gaps[6] = 0.98
    w = even(skew_window(gaps))
    for s in range(16):
        w.c2[s] = w.c2[s] - (w.c2[s] % 2)
    included = [s != 5 for s in range(16)]
    p = w.run(included=included)
    assert not p.held[KIND_SKEW]
    assert p.trace["P1"] == [s for s in range(16) if s not in (5, 6)]
    assert "ell_d" in p.trace
    assert sum(p.trace["ell"].values()) + p.trace["ell_d"] in range(-16, 16)
    assert p.resid[KIND_SKEW][5] == 0


# noise


def noise_window(rho1, rho2, power):
    w = Window(power=power, rho1=rho1, rho2=rho2)
    return even(w)


def yule_walker(rho1, rho2):
    return (1 - rho2) * (1 + rho2 - 2 * rho1 ** 2) / (1 - rho1 ** 2)


def test_lambda_ar_between_floor_and_cap():
    power = 5_000 << 16
    p = noise_window(0.5, 0.1, power).run(cfg=config(noise_cap=65535))
    parts = p.trace["lambda_parts"]
    assert p.trace["lambda"] == parts["lambda_ar"]
    assert parts["lambda_ar"] == pytest.approx(power * yule_walker(0.5, 0.1), rel=1e-3)


def test_lambda_cap():
    p = noise_window(0.5, 0.1, 5_000_000 << 16).run(cfg=config(noise_cap=1024))
    assert p.trace["lambda"] == 1024 << (40 - 24)
    assert p.trace["lambda_parts"]["lambda_ar"] > p.trace["lambda"]


def test_lambda_floor():
    p = noise_window(0.99, 0.97, 4 << 16).run()
    assert p.trace["lambda"] == (1 << 24) // 12


def test_lambda_zero_variance_takes_floor():
    w = even(Window(power=0))
    p = w.run()
    assert p.trace.get("lambda", (1 << 24) // 12) == (1 << 24) // 12


def test_lambda_negative_b_gives_zero_ar():
    p = noise_window(0.95, -0.9, 5_000_000 << 16).run()
    parts = p.trace["lambda_parts"]
    assert parts["b"] <= 0 and parts["r"] == 0
    assert p.trace["lambda"] == (1 << 24) // 12


# plant level


def correlation(a, b):
    a = np.asarray(a, dtype=float)
    b = np.asarray(b, dtype=float)
    return float(np.corrcoef(a - a.mean(), b - b.mean())[0, 1])


def test_plant_proposal_moves_toward_errors():
    rng = np.random.default_rng(7)
    skew, gain, offset = plant_errors(BUILD, rng, skew_ps=4.0, gain_error=0.02, offset_lsb=8.0)
    plant = Plant(BUILD, skew=skew, gain=gain, offset=offset, noise=0.5, seed=3)
    snap = plant_snapshot(BUILD, plant, broadband(BUILD, -20.0), Generation.reset(BUILD), W,
                          [True] * 16)
    p = window_program(BUILD, snap.full, snap.half, snap.flags, [True] * 16, list(range(16)),
                       [131072] * 16, config(plaus_offset=65535, half_k=255))
    assert not p.fault
    want_offset, want_gain, want_skew = plant.oracle()
    scaled = (
        (p.resid[KIND_OFFSET], 2 ** (20 - BUILD.code_width), want_offset),
        (p.resid[KIND_GAIN], 2 ** 20, want_gain - 131072),
        (p.resid[KIND_SKEW], 2 ** 4, want_skew),
    )
    for resid, unit, want in scaled:
        step = np.asarray(resid) / unit
        want = want - np.mean(want)
        assert correlation(step, want) > 0.7
        assert np.linalg.norm(want - step) < 0.85 * np.linalg.norm(want)


def iterate_skew(stuck, windows, window_log2=W, datapath=False):
    skew = np.zeros(16)
    skew[4] = 4e-12
    skew[6] = -4e-12
    cfg = config(window_log2=window_log2, kind_en=0b0100)
    unit = CoefUnit(BUILD)
    included = [s not in stuck for s in range(16)]
    excluded = [not x for x in included]
    rng = np.random.default_rng(5)
    signal = Multitone(rng.uniform(108e6, 1794e6, 24), dbfs_amplitude(-26.0),
                       rng.uniform(0.0, 2 * np.pi, 24))
    frame = 0
    for window in range(windows):
        # without the datapath the plant samples at its skew less the committed correction
        if datapath:
            plant = Plant(BUILD, skew=skew, noise=0.5, seed=window, stuck=stuck)
            generation = unit.generation()
        else:
            residual = skew - np.asarray(unit.active.skew) / 65536 / 12.8e9
            plant = Plant(BUILD, skew=residual, noise=0.5, seed=window, stuck=stuck)
            generation = Generation.reset(BUILD)
        snap = plant_snapshot(BUILD, plant, signal, generation, window_log2, included,
                              first_frame=frame)
        frame += (1 << window_log2) + 4096 + 29
        p = window_program(BUILD, snap.full, snap.half, snap.flags, included, list(range(16)),
                           [131072] * 16, cfg)
        metric = residual_spread(BUILD, snap.full, included)
        unit.decide(cfg, True, False, True, None if p.fault else p, metric, excluded=excluded)
    want = skew * 12.8e9 * 65536
    error = (np.asarray(unit.active.skew) - want)[included]
    return error - error.mean()


def test_double_link_converges_without_ramp():
    error = iterate_skew({5: 2100}, 6)
    rms_ps = np.sqrt(np.mean(error ** 2)) / 65536 / 12.8e9 * 1e12
    assert rms_ps < 0.05
    ramp = np.polyfit(np.arange(len(error)), error, 1)[0] * len(error) / 65536 / 12.8e9 * 1e12
    assert abs(ramp) < 0.05


def test_double_link_through_datapath_correction():
    error = iterate_skew({5: 2100}, 6, datapath=True)
    rms_ps = np.sqrt(np.mean(error ** 2)) / 65536 / 12.8e9 * 1e12
    assert rms_ps < 0.05


def test_skew_halves_check():
    first = even(skew_window([1.0] * 16))
    gaps = [1.0] * 16
    gaps[10] = 1.1
    gaps[11] = 0.9
    second = even(skew_window(gaps))
    p = first.run(second=second, cfg=config(plaus_skew=65535))
    eps = p.trace["eps"]
    limit = 48 << (42 - W - 1)
    failing = [s for s in p.trace["P1"] if (eps["A"][s] - eps["B"][s]) ** 2 > limit]
    assert failing == [10, 11]
    assert p.held == [False, False, True]


def test_skew_non_positive_energy_in_one_half():
    first = even(skew_window([1.0] * 16))
    second = even(skew_window([1.0] * 16))
    second.energy[3] = 0
    p = first.run(second=second, cfg=config(half_k=255))
    assert p.held[KIND_SKEW]
    assert any("view B" in reason for reason in p.reasons["skew"])


def double_link_window(gap_before, gap_after):
    gaps = [1.0] * 16
    gaps[4] = gap_before
    gaps[6] = gap_after
    w = Window(power=1 << 32, rho1=0.5, rho2=0.1)
    for s, gap in enumerate(gaps):
        w.energy[s] = int(w.energy[s] * gap * gap)
    # lag-2 covariance of the double interval from slot 4 to slot 6
    w.c2[6] = int(w.v[6] * (1 - (1 - 0.1) * ((gap_before + gap_after) / 2) ** 2))
    return even(w)


def test_double_gap_plausibility():
    included = [s != 5 for s in range(16)]
    quiet = double_link_window(1.0, 1.0).run(included=included)
    assert not quiet.held[KIND_SKEW]
    wide = double_link_window(1.2, 1.2).run(included=included, cfg=config(plaus_skew=65535))
    assert not wide.held[KIND_SKEW]
    limit = abs(wide.trace["ell_d"]) // 32 - 1
    held = double_link_window(1.2, 1.2).run(included=included, cfg=config(plaus_skew=limit))
    assert held.held[KIND_SKEW]
    assert "plausibility double gap" in held.reasons["skew"]


def test_double_gap_non_positive_energy():
    included = [s != 5 for s in range(16)]
    w = double_link_window(1.0, 1.0)
    w.c2[6] = w.v[6] + 4
    p = w.run(included=included)
    assert p.held[KIND_SKEW] and not p.fault
    assert p.reasons["skew"] == ["non-positive E2'"]
