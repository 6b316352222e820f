# =============================================================================
# scenarios.py : named stimulus for the top-level tests
# =============================================================================
import numpy as np

from .signal import Path, Scenario
from .sync import Gains, Settings

TWO_PATH = [Path(0.0, 0.0), Path(90.0, -6.0, 1.1)]


def static_m3g8():
    """Static two-path channel, window held by zero loop gains."""
    sc = Scenario(mode=2, guard=1, symbols=20, snr_db=30.0, cfo=0.37,
                  paths=TWO_PATH, seed=11)
    return sc, held_settings()


def held_settings():
    """Timing gains zero in both sets and the widest lock thresholds."""
    settings = Settings(hold_window=True, terr_thr=65535 / 4096,
                        cerr_thr=65535 / 2 ** 18 * 2 * np.pi)
    return settings


def pair(mode, guard, symbols=None):
    """Clean single-path signal for one mode and guard pair."""
    count = symbols or 18
    sc = Scenario(mode=mode, guard=guard, symbols=count, ppm=5.0, cfo=1.6,
                  seed=100 + 4 * mode + guard)
    return sc, Settings()


def stream(mode=0, guard=3):
    sc = Scenario(mode=mode, guard=guard, symbols=30, snr_db=30.0, ppm=-7.0,
                  cfo=-2.2, seed=21)
    return sc, Settings()


def reset():
    """Long mode 1 run for a reset and a soft restart in mid-traffic."""
    sc = Scenario(mode=0, guard=3, symbols=48, snr_db=30.0, ppm=4.0, cfo=1.2, seed=51)
    return sc, Settings()


def branch_drop():
    """Variant D, independent two-path channels, the second branch stops."""
    paths = [[Path(0.0, 0.0), Path(20.0, -8.0, 0.4)],
             [Path(0.0, -1.0, 2.0), Path(35.0, -6.0, 2.9)]]
    sc = Scenario(mode=0, guard=1, symbols=30, snr_db=25.0, ppm=6.0, cfo=-0.8,
                  branches=2, branch_paths=paths, seed=61)
    return sc, Settings()


def use_case_1(ppm):
    """Mode 3, guard 1/8, static two-path channel at 25 dB SNR."""
    sc = Scenario(mode=2, guard=1, symbols=66, snr_db=25.0, ppm=ppm, cfo=4.3,
                  paths=TWO_PATH, seed=31 if ppm > 0 else 32)
    return sc, Settings()


def use_case_3(mode, guard, trial):
    """AWGN at 5 dB SNR, random start, carrier and sampling offsets."""
    seed = 1000 + 100 * (4 * mode + guard) + trial
    sc = Scenario(mode=mode, guard=guard, symbols=18, snr_db=5.0,
                  ppm=(-1) ** trial * 10.0, cfo=-3.0 + 1.3 * trial, seed=seed)
    return sc, Settings()


def use_case_4():
    """A 40-sample delay step in mode 3, guard 1/8."""
    sc = Scenario(mode=2, guard=1, symbols=46, snr_db=30.0, ppm=3.0, cfo=0.8,
                  delay_step=(30, 40.0), seed=41)
    return sc, Settings()


def range_step(sign):
    """Delay step of 90% of the timing range, mode 2, guard 1/32."""
    sc = Scenario(mode=1, guard=3, symbols=40, snr_db=30.0, ppm=2.0, cfo=0.3,
                  delay_step=(26, sign * 153.6), seed=71 if sign > 0 else 72)
    return sc, Settings()


def echo_m1g32():
    """Mode 1, guard 1/32, echo at 90% of the guard."""
    sc = Scenario(mode=0, guard=3, symbols=40, snr_db=30.0, ppm=-3.0, cfo=0.6,
                  paths=[Path(0.0, 0.0), Path(57.6, -6.0, 2.2)], seed=81)
    return sc, Settings()


def echo_appear():
    """Mode 2, guard 1/8, a -6 dB echo at 200 samples appears while locked."""
    paths = [Path(0.0, 0.0), Path(200.0, -6.0, 0.7, appears=24)]
    sc = Scenario(mode=1, guard=1, symbols=40, snr_db=30.0, ppm=4.0, cfo=-0.9,
                  paths=paths, seed=91)
    return sc, Settings()


def echo_sweep(delay):
    """Mode 3, guard 1/8, 25 dB, a -6 dB echo at the given delay."""
    sc = Scenario(mode=2, guard=1, symbols=44, snr_db=25.0, ppm=-10.0, cfo=1.9,
                  paths=[Path(0.0, 0.0), Path(float(delay), -6.0, 2.6)],
                  seed=200 + delay // 100)
    return sc, Settings()


def range_step_m1(sign):
    """Delay step of 90% of the timing range, mode 1, guard 1/32."""
    sc = Scenario(mode=0, guard=3, symbols=40, snr_db=30.0, ppm=2.0, cfo=0.3,
                  delay_step=(26, sign * 76.8), seed=73 if sign > 0 else 74)
    return sc, Settings()


def quarter_guard_echo(side):
    """Mode 3, guard 1/4, a -6 dB echo 1600 samples after or 1131 before the strongest path."""
    if side > 0:
        paths = [Path(0.0, 0.0), Path(1600.0, -6.0, 1.3)]
    else:
        paths = [Path(1131.0, 0.0), Path(0.0, -6.0, 1.3)]
    sc = Scenario(mode=2, guard=0, symbols=34, snr_db=30.0, ppm=3.0, cfo=0.4,
                  paths=paths, seed=95 if side > 0 else 96)
    return sc, Settings()


def guard_change(ppm, symbols=36, at=16):
    """Mode 2, guard 1/8 to 1/16 at 20 dB, at the given sampling offset."""
    sc = Scenario(mode=1, guard=1, symbols=symbols, snr_db=20.0, ppm=ppm, cfo=0.7,
                  guard_change=(at, 2), seed=97 if ppm > 0 else 98)
    return sc, Settings()


def drift():
    """Mode 1, guard 1/4 at 20 ppm, long enough to move the window over 20 samples."""
    sc = Scenario(mode=0, guard=0, symbols=420, snr_db=30.0, ppm=20.0, cfo=-0.4, seed=99)
    return sc, Settings()


def state_events(change=True):
    """Mode 2, guard 1/8, for events keyed to a state, with a guard change to 1/16."""
    sc = Scenario(mode=1, guard=1, symbols=70 if change else 32, snr_db=25.0, ppm=-6.0,
                  cfo=1.1, guard_change=(30, 2) if change else None, seed=94)
    return sc, Settings()


def lookup(name):
    if name == "echo_appear":
        return echo_appear()
    if name.startswith("echo_sweep_"):
        return echo_sweep(int(name[11:]))
    if name in ("range_m1_pos", "range_m1_neg"):
        return range_step_m1(1 if name.endswith("pos") else -1)
    if name in ("quarter_late", "quarter_early"):
        return quarter_guard_echo(1 if name.endswith("late") else -1)
    if name in ("gchange_pos", "gchange_neg"):
        return guard_change(20.0 if name.endswith("pos") else -20.0)
    if name == "drift":
        return drift()
    if name in ("state_events", "state_events_loss"):
        return state_events(name == "state_events")
    if name.startswith("c_"):
        from . import scenarios_corner
        return scenarios_corner.lookup(name)
    if name.startswith(("d_", "uc2_", "ctl_")):
        from . import scenarios_d
        return scenarios_d.lookup(name)
    if name == "static_m3g8":
        return static_m3g8()
    if name.startswith("pair_m"):
        return pair(int(name[6]) - 1, int(name[8]))
    if name == "stream":
        return stream()
    if name == "branch_drop":
        return branch_drop()
    if name == "reset":
        return reset()
    if name == "uc1_pos":
        return use_case_1(20.0)
    if name == "uc1_neg":
        return use_case_1(-20.0)
    if name.startswith("uc3_m"):
        return use_case_3(int(name[5]) - 1, int(name[7]), int(name[9:]))
    if name == "range_pos":
        return range_step(1)
    if name == "range_neg":
        return range_step(-1)
    if name == "echo_m1g32":
        return echo_m1g32()
    if name == "uc4":
        return use_case_4()
    raise KeyError(name)
