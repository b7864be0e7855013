import numpy as np
import pytest

from sco_model.build import Build
from sco_model.cases import build_case
from sco_model.coef import Event, cfg_reset
from sco_model.health import (LOG_FAULT_OVERRUN, LOG_KIND_BOUND, LOG_KIND_HOLD, LOG_ROLLBACK_METRIC,
                              LOG_TABLE_RETIRE, LOG_WINDOW_BYPASS, LOG_WINDOW_CLIP, LOG_WINDOW_DC,
                              LOG_WINDOW_GAP, LOG_WINDOW_OUT_OF_BAND, LOG_WINDOW_PARITY,
                              LOG_WINDOW_SATURATION, LOG_WINDOW_SILENT, LOG_WINDOW_TOKEN, EventLog,
                              FaultRegister, WindowEvents, window_verdict)
from sco_model.stats import window_snapshot

BUILD = Build(16, 12)
W = 10
FRAMES = 1 << W


def tones(cycles_per_sample, amplitude, count=FRAMES):
    m = np.arange(count * 32, dtype=float)
    total = sum(np.cos(2 * np.pi * f * m + 0.7 * k) for k, f in enumerate(cycles_per_sample))
    return np.round(amplitude * total).astype(np.int64).reshape(count, 32)


def verdict(samples, overrange=None, events=None):
    overrange = np.zeros(samples.shape, bool) if overrange is None else overrange
    snapshot = window_snapshot(BUILD, samples, np.ones(FRAMES, bool), overrange, W, [True] * 16,
                               (0, 0, False))
    return window_verdict(BUILD, cfg_reset(12), snapshot, [True] * 16, W, events or WindowEvents())


def test_band_limited_traffic_is_valid():
    assert verdict(tones([0.013, 0.047, 0.11], 3000)).valid


@pytest.mark.parametrize("events, reason", [
    (WindowEvents(gap=True, token=True, bypass=True, parity_chan=3), LOG_WINDOW_GAP),
    (WindowEvents(token=True, bypass=True, parity_chan=3), LOG_WINDOW_TOKEN),
    (WindowEvents(bypass=True, parity_chan=3), LOG_WINDOW_BYPASS),
    (WindowEvents(parity_chan=3), LOG_WINDOW_PARITY),
])
def test_event_reasons_in_order(events, reason):
    result = verdict(tones([0.013, 0.047], 3000), events=events)
    assert (result.valid, result.reason) == (False, reason)
    assert result.chan == (3 if reason == LOG_WINDOW_PARITY else 0)


def test_saturation():
    samples = np.tile(np.array([32767, -32768] * 16), (FRAMES, 1))
    assert verdict(samples).reason == LOG_WINDOW_SATURATION


def test_clipping_limit():
    samples = tones([0.013, 0.047], 3000)
    overrange = np.zeros(samples.shape, bool)
    # (M_I * P * 2^W) >> CLIP_SHIFT over-range samples are allowed, one more is not
    limit = (16 * 2 * FRAMES) >> 12
    overrange.flat[:limit] = True
    assert verdict(samples, overrange).valid
    overrange.flat[limit] = True
    assert verdict(samples, overrange).reason == LOG_WINDOW_CLIP


def test_silent_and_dc():
    assert verdict(np.zeros((FRAMES, 32), np.int64)).reason == LOG_WINDOW_SILENT
    assert verdict(np.full((FRAMES, 32), 1000)).reason == LOG_WINDOW_DC
    # a variance just above the silent limit is traffic
    assert verdict(tones([0.02], 128)).valid


def test_out_of_band():
    assert verdict(tones([0.4], 8000)).reason == LOG_WINDOW_OUT_OF_BAND
    assert verdict(tones([0.15], 8000)).valid


def test_log_writes_in_table_order():
    log = EventLog(BUILD, lambda cycle: 7)
    event = Event(decision=True, kind_hold=[False, True, False], bound_hit=[True, False, False],
                  rollback=True, rollback_code=LOG_ROLLBACK_METRIC, retire=[c == 5 for c in range(16)])
    log.fault(100, 5)
    log.coef_events(100, event)
    log.window(100, LOG_WINDOW_CLIP)
    log.fault(101, 5)
    log.run_until(200)
    assert log.written == [(101, LOG_WINDOW_CLIP, 0, 7), (102, LOG_KIND_HOLD, 1, 7),
                           (103, LOG_KIND_BOUND, 0, 7), (104, LOG_ROLLBACK_METRIC, 0, 7),
                           (105, LOG_TABLE_RETIRE, 5, 7), (106, LOG_FAULT_OVERRUN, 0, 7)]
    # the second overrun arrived while its entry was pending
    assert log.lost == 1


def test_fault_bits_and_clear():
    faults = FaultRegister()
    faults.event(10, 5)
    assert faults.advance(10) == 0
    assert faults.advance(11) == 1 << 5
    faults.clear(20, 1 << 5)
    faults.event(20, 1)
    assert faults.advance(21) == 1 << 1


def core_case(steps, level="core"):
    spec = {"name": "health", "level": level, "seed": 3, "step": steps}
    return build_case(BUILD, spec)


TRAFFIC = {"kind": "tone", "frequency_mhz": 211.7, "level_dbfs": -3.0}


def reasons(case):
    return [(record.verdict.valid, record.verdict.reason) for record in case.core.windows]


def test_gap_token_and_bypass_windows():
    steps = [{"do": "cfg", "window_log2": W},
             {"do": "traffic", "signal": TRAFFIC, "frames": 3000, "gaps": [[500, 1]]},
             {"do": "windows", "count": 1},
             {"do": "traffic", "frames": 1000},
             {"do": "ctrl", "bypass_skew": True},
             {"do": "windows", "count": 2}]
    case = core_case(steps)
    assert reasons(case) == [(False, LOG_WINDOW_GAP), (False, LOG_WINDOW_TOKEN), (False, LOG_WINDOW_BYPASS)]
    logs = [line for line in case.core.event_lines() if line.startswith("log")]
    assert [line.split()[2] for line in logs] == ["07", "09", "08"]
    tokens = [line for line in case.core.event_lines() if line.startswith("token")]
    assert len(tokens) == 1 and tokens[0].split()[2] == "1" and tokens[0].endswith("0 0 1")


def test_overrun_freezes():
    steps = [{"do": "cfg", "window_log2": W},
             {"do": "ctrl", "adapt_en": True},
             {"do": "traffic", "signal": TRAFFIC, "frames": 2000, "ready": [[1000, 3]]},
             {"do": "windows", "count": 1}]
    case = core_case(steps)
    lines = case.core.event_lines()
    assert [line.split()[2:4] for line in lines if line.startswith("log")] == [["35", "0"]]
    status = [line for line in lines if line.startswith("status")][0].split()
    assert status[4:] == ["0", "1", "0", "20"]
    assert case.core.windows[0].outcome.event.row == 7
