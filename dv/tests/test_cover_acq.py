"""Sequencer settings at the edges of their fields, against the bit-true model"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
from test_acq import Case, check, error, fast_cfg, qam, report, states_seen  # noqa: E402
from hd_model.params import get_build  # noqa: E402


def clean_16qam(build, count, seed):
    rng = np.random.default_rng(seed)
    spec = get_build(build)
    y = np.array([qam(rng, 1, count, noise=8) for _ in range(spec.npol)])
    e = np.array([error(rng, count, 40) for _ in range(spec.npol)])
    return y, e


@pytest.mark.parametrize("build", ["large", "small"])
def test_metric_window_below_minimum(build, tmp_path):
    """METRIC_WIN of 2 is raised to the minimum of 5 (32-symbol windows) in every metric."""
    y, e = clean_16qam(build, 1800, 31)
    case = Case(build, fast_cfg(build, metric_win=2), y, e)
    want, _ = check(case, f"win_min_{build}", tmp_path)
    sizes = sorted({int(w["W"]) for w in want["windows"]})
    report(f"[acq] window sizes {sizes}, states {states_seen(want)}")
    assert sizes == [32]
    assert states_seen(want)[-1] == "LOCKED"


def test_zero_state_limits(tmp_path):
    """ACQ_T_SETTLE and ACQ_T_WHITEN of 0 are taken as 1."""
    y, e = clean_16qam("large", 1800, 32)
    case = Case("large", fast_cfg("large", t_settle=0, t_whiten=0), y, e)
    want, _ = check(case, "zero_limits", tmp_path)
    one = Case("large", fast_cfg("large", t_settle=1, t_whiten=1), y, e).model()
    report(f"[acq] states {states_seen(want)}")
    assert states_seen(want)[:4] == ["IDLE", "SETTLE", "WHITEN", "CMA"]
    assert np.array_equal(want["state"], one["state"]), "limits of 0 and 1 give different state sequences"


def test_order_code_above_maximum(tmp_path):
    """An order code of 7 is taken as the build's highest order."""
    y, e = clean_16qam("large", 1200, 33)
    cfg = fast_cfg("large")
    cfg["slicer"]["order"] = 7
    case = Case("large", cfg, y, e)
    want, _ = check(case, "order_7", tmp_path)
    report(f"[acq] states {states_seen(want)}")
