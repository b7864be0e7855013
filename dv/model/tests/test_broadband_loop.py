from broadband_loop import LoopRun, parser

WINDOWS = 64
SWEEPS_FROM = 48
LIMIT_DBFS = -50.0


def test_settled_level_on_flat_band_noise():
    # W = 12 carries four times the estimation noise of W = 16, so the limit is far above target 1
    # and the restart limits are raised four times, as software does at a small W
    args = parser().parse_args(["--kind", "flat", "--window-log2", "12", "--windows", str(WINDOWS),
                                "--sweep-every", "8", "--tones", "100.3,1003.3,1799.8", "--mu-shift", "4,8,8",
                                "--cfg", "restart_offset=128", "--cfg", "restart_gain=2048",
                                "--cfg", "restart_skew=2048"])
    run = LoopRun(args)
    while run.seen < WINDOWS:
        run.window()
    levels = [level for window, level in run.totals.spurs if window >= SWEEPS_FROM]
    assert len(levels) == 3
    assert max(levels) < LIMIT_DBFS
    assert not run.core.faults.bits and not run.totals.restarts
