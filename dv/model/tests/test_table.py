import numpy as np
import pytest

from sco_model.build import Build
from sco_model.fixed import entry_delta, entry_parity_error
from sco_model.table import TableJob, smooth, table_entries, table_pairs, table_program
from sco_model.table_vectors import run_counts, synthetic_counts, table_cases, thresholds


def flat_counts(build, run_log2):
    lanes = build.lanes_per_channel
    per_code = (1 << run_log2) // lanes // build.codes
    counts = np.full(build.codes, per_code, dtype=np.int64)
    return [counts.copy() for _ in range(lanes)], counts.copy()


def monotone(delta):
    return all(b - a >= -16 for a, b in zip(delta, delta[1:]))


@pytest.mark.parametrize("build", [Build(16, 12), Build(4, 10), Build(16, 14)])
def test_ideal_flat_histogram_gives_zero_table(build):
    run_log2 = build.code_width + 8
    lanes, ensemble = flat_counts(build, run_log2)
    entries, trace = table_entries(build, lanes, ensemble, TableJob(0, run_log2))
    assert not any(trace.theta)
    assert trace.beta == 0
    assert not entries.any()


def test_smoothing_keeps_a_constant_and_a_step_settles():
    assert smooth([5] * 64, 3) == [5 << 8] * 64
    step = smooth([0] * 32 + [100] * 32, 1)
    assert step[0] < 100 and step[-1] == 100 << 8
    assert all(b >= a for a, b in zip(step, step[1:]))


@pytest.mark.parametrize("build", [Build(16, 12), Build(4, 10)])
def test_every_case_is_monotone_with_even_parity(build):
    for tag, job, lanes, ensemble in table_cases(build, 5):
        pairs, trace = table_pairs(build, lanes, ensemble, job)
        entries = pairs.reshape(-1)
        assert not entry_parity_error(entries).any(), tag
        delta = [int(d) for d in entry_delta(entries)]
        assert delta == trace.delta, tag
        assert monotone(delta), tag
        assert all(-128 <= d <= 127 for d in delta), tag


def test_monotone_rule_raises_a_falling_table():
    build = Build(4, 10)
    rng = np.random.default_rng(9)
    raised = 0
    for _ in range(4):
        lanes, ensemble = synthetic_counts(build, rng, 18, "narrow")
        trace = table_program(build, lanes, ensemble, TableJob(0, 18, 1, 0, 1))
        raised += sum(d != r for d, r in zip(trace.delta, trace.raw))
        assert monotone(trace.delta)
    assert raised


def test_thresholds_force_zero_widths():
    build = Build(4, 10)
    rng = np.random.default_rng(4)
    levels = thresholds(build, rng, 0.18)
    lanes, ensemble = run_counts(build, rng, levels, 0, 18, lambda r, n: 150.0 * r.normal(size=n))
    trace = table_program(build, lanes, ensemble, TableJob(0, 18, 65535, 0, 2))
    assert not any(trace.excited) and not any(trace.theta)
    trace = table_program(build, lanes, ensemble, TableJob(0, 18, 0, 1 << 15, 2))
    assert not any(trace.excited)
    trace = table_program(build, lanes, ensemble, TableJob(0, 18, 0, 0, 2))
    assert not trace.excited[0] and not trace.excited[-1]


def widths(trace, build):
    # largest signed width of every intermediate
    x = [k - build.mid_code for k in range(build.codes)]
    edges = np.cumsum([0] + trace.detrended[:-1])
    values = dict(fu=trace.fu, fy24=[v << 24 for v in trace.fy], edge=list(edges), trend=trace.trend,
                  detrended=trace.detrended, s0=[trace.s0],
                  s1=[trace.s1], t0=[trace.t0], sxx=[trace.sxx], sxc=[trace.sxc],
                  beta_dividend=[trace.sxc << 16],
                  term=[(c - trace.cm) << 16 for c in trace.center]
                  + [trace.beta * (v - trace.xm) for v in x])
    return {name: max(int(v).bit_length() for v in series) + 1 for name, series in values.items()}


@pytest.mark.parametrize("build", [Build(16, 14), Build(4, 10)])
def test_widths_of_the_program(build):
    worst = {}
    for tag, job, lanes, ensemble in table_cases(build, 2):
        if job.run_log2 < 22 and tag not in ("narrow1", "narrow7", "rail_low"):
            continue
        for name, bits in widths(table_program(build, lanes, ensemble, job), build).items():
            worst[name] = max(worst.get(name, 0), bits)
    print(f"\n[{build}] widths: {worst}")
    assert worst.pop("beta_dividend") <= 66
    assert max(worst.values()) <= 48, worst


def plant_residual(seed, shift, run_log2=18, dnl=0.18, rms=150.0):
    """Width error left by the table, over the excited codes, and the bow of the centers."""
    build = Build(4, 10)
    rng = np.random.default_rng(seed)
    levels = thresholds(build, rng, dnl)
    lanes, ensemble = run_counts(build, rng, levels, 0, run_log2,
                                 lambda r, n: rms * r.normal(size=n))
    trace = table_program(build, lanes, ensemble, TableJob(0, run_log2, 64, 8, shift))
    excited = np.flatnonzero(trace.excited)
    width_error = np.zeros(build.codes)
    width_error[1:-1] = np.diff(levels[0]) - 1.0
    left = np.asarray(trace.detrended)[excited] / 65536.0 - width_error[excited]
    true_center = np.zeros(build.codes)
    codes = np.arange(1, build.codes - 1)
    true_center[1:-1] = (levels[0][:-1] + levels[0][1:]) / 2 - (codes - build.mid_code)
    error = np.asarray(trace.delta)[excited] / 16.0 - true_center[excited]
    error -= np.polyval(np.polyfit(excited, error, 1), excited)
    return (float(np.sqrt(np.mean(left ** 2))), float(np.sqrt(np.mean(error ** 2))),
            float(np.sqrt(np.mean(width_error[excited] ** 2))))


def test_bias_of_the_smoothing_pole():
    results = {shift: np.mean([plant_residual(seed, shift) for seed in (1, 2, 3, 4)], axis=0)
               for shift in (2, 4)}
    for shift, (left, bow, before) in results.items():
        print(f"\npole 2^-{shift}: DNL {before:.3f} -> {left:.3f} LSB RMS, centers {bow:.3f} LSB RMS")
    # the requirement's residual DNL at 2^18 samples in the (4, 10) build
    assert results[2][0] < 0.1
    assert results[4][1] > 2 * results[2][1]


@pytest.mark.parametrize("build", [Build(4, 10), Build(16, 12)])
def test_width_trend_follows_the_recurrence(build):
    # a tone's arcsine histogram, which curves at the scale of the smoothing near its edges
    codes = build.codes
    x = (np.arange(codes) - build.mid_code) / (0.9 * build.mid_code)
    counts = np.round(200 / np.sqrt(np.maximum(1e-9, 1 - x ** 2))).astype(int)
    counts[np.abs(x) >= 1] = 0
    counts[0] = counts[-1] = 0
    lanes = [counts // 2, counts - counts // 2]
    trace = table_program(build, lanes, counts, TableJob(0, 20, 64, 8, 2))

    theta = trace.theta
    trend = [0] * codes
    trend[-1] = theta[-1]
    for k in range(codes - 2, -1, -1):
        trend[k] = trend[k + 1] + ((theta[k] - trend[k + 1] + 8) >> 4)
    assert trace.trend == trend
    assert trace.detrended == [t - s for t, s in zip(theta, trend)]
    assert any(trend) and trace.detrended[-1] == 0

    # the centers are summed from the widths less their trend
    edge = np.cumsum([0] + trace.detrended[:-1])
    expected = [min(max((int(e) + (d >> 1) + 128) >> 8, -(1 << 15)), (1 << 15) - 1)
                for e, d in zip(edge, trace.detrended)]
    assert trace.center == expected
