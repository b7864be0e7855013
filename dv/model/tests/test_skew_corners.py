import numpy as np
import pytest

from sco_model.build import Build
from sco_model.core import closed_loop
from sco_model.plant import Multitone, dbfs_amplitude
from sco_model.spur import SPUR_LIMIT
from targets import MULTITONE_MHZ, MULTITONE_PHASES, TARGET_MHZ, draw_plant, sweep

WINDOW_LOG2 = 12
WINDOWS = 16


@pytest.mark.parametrize("pattern", ["half", "wave"])
def test_committed_coefficients_meet_target_at_skew_corners(pattern):
    # the second-order skew term is a gain error that grows with frequency, so the top of the
    # band fails here when the loop's gains absorb it at the multitone alone
    build = Build(16, 12)
    plant = draw_plant(build, 1, 0.3, pattern)
    traffic = Multitone(np.array(MULTITONE_MHZ) * 1e6, dbfs_amplitude(-22.0), MULTITONE_PHASES)
    core = closed_loop(build, plant, traffic, WINDOW_LOG2, WINDOWS)
    rows = sweep(build, plant, core.coef.generation(), core.tables, TARGET_MHZ)
    frequency, level, label, spur = max(rows, key=lambda row: row[1])
    assert level < SPUR_LIMIT, f"{level:.1f} dBFS at {spur:.1f} MHz ({label}) for a tone at {frequency:.1f} MHz"
