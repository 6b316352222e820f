# =============================================================================
# scenarios_multipath.py : echoes against forced gains and the guard
# =============================================================================
import numpy as np

from .combine import DualScenario
from .signal import Path, Scenario
from .sync import Settings


def phase(seed):
    """Seeded phase of the second path."""
    return float(np.random.default_rng(seed).uniform(0.0, 2.0 * np.pi))


# -----------------------------------------------------------------------------
# Tracking gain set forced before the signal
# -----------------------------------------------------------------------------
# The change is scheduled 0.3 of a useful part into transmitted symbol 0. The
# file starts late enough in that symbol for its ADC sample to be negative, so
# the testbench commits it as soon as the ADC files start.
def force_echo():
    """Mode 1, guard 1/4, 30 dB, -6 dB echo at 221 samples, gain_force = 2."""
    seed = 402
    start = float(np.random.default_rng(seed + 1).uniform(1200.0, 2500.0))
    sc = DualScenario(mode=0, guard=0, symbols=44, snr_db=30.0, ppm=-3.4, cfo=0.31,
                      branches=1, paths=[Path(0.0, 0.0), Path(221.0, -6.0, phase(seed))],
                      changes=((0, "gain", 2),), start=start, seed=seed)
    return sc, Settings()


# -----------------------------------------------------------------------------
# Two paths of equal power
# -----------------------------------------------------------------------------
def equal_paths(distance):
    """Mode 1, guard 1/16, 30 dB, two static paths of equal power."""
    seed = 410 + distance
    sc = Scenario(mode=0, guard=2, symbols=40, snr_db=30.0, ppm=2.7, cfo=-0.38,
                  paths=[Path(0.0, 0.0), Path(float(distance), 0.0, phase(seed))], seed=seed)
    return sc, Settings()


# -----------------------------------------------------------------------------
# Echo far inside the guard
# -----------------------------------------------------------------------------
def early_echo():
    """Mode 1, guard 1/4, 30 dB, a -6 dB path 452 samples before the stronger one."""
    seed = 420
    sc = Scenario(mode=0, guard=0, symbols=44, snr_db=30.0, ppm=4.1, cfo=0.22,
                  paths=[Path(452.0, 0.0), Path(0.0, -6.0, phase(seed))], seed=seed)
    return sc, Settings()


NAMES = {
    "force_echo": force_echo,
    "equal_paths_13": lambda: equal_paths(13),
    "equal_paths_47": lambda: equal_paths(47),
    "early_echo": early_echo,
}


def lookup(name):
    return NAMES[name]()
