# =============================================================================
# scenarios_corner.py : stimulus for the synchronization corner cases
# =============================================================================
from .signal import Path, Scenario
from .sync import Gains, Settings

# Echo appearing while locked
ECHO_APPEARS = 18
ECHO_SETTLE  = 28


def echo_appear():
    """Mode 1, guard 1/8, a -6 dB echo at 80% of the guard from symbol 18."""
    paths = [Path(0.0, 0.0), Path(204.8, -6.0, 0.9, appears=ECHO_APPEARS)]
    sc = Scenario(mode=0, guard=1, symbols=62, snr_db=25.0, ppm=6.0, cfo=-0.7,
                  paths=paths, seed=301)
    return sc, Settings()


# Echo-delay sweep in mode 3
def echo_sweep(delay):
    """Mode 3, guard 1/8, 25 dB, a -6 dB echo at the given delay."""
    sc = Scenario(mode=2, guard=1, symbols=40, snr_db=25.0, ppm=-12.0, cfo=2.3,
                  paths=[Path(0.0, 0.0), Path(float(delay), -6.0, 2.1)],
                  seed=310 + delay // 100)
    return sc, Settings()


# Step of 90% of the timing range
STEP_SYMBOL = 24


def range_step_m1(sign):
    """Mode 1, guard 1/32, channel step of 76.8 samples, N / (2 spacing) * 0.9."""
    sc = Scenario(mode=0, guard=3, symbols=42, snr_db=30.0, ppm=-4.0, cfo=0.45,
                  delay_step=(STEP_SYMBOL, sign * 76.8), seed=321 if sign > 0 else 322)
    return sc, Settings()


# Ambiguous profile paths at guard 1/4
def quarter_guard(side):
    """Mode 3, guard 1/4, -6 dB echo 1600 samples after or 1131 before the strongest path."""
    if side > 0:
        paths = [Path(0.0, 0.0), Path(1600.0, -6.0, 0.8)]
    else:
        paths = [Path(1131.0, 0.0), Path(0.0, -6.0, 0.8)]
    sc = Scenario(mode=2, guard=0, symbols=36, snr_db=25.0, ppm=5.0, cfo=-1.3,
                  paths=paths, seed=331 if side > 0 else 332)
    return sc, Settings()


# Guard change by the broadcaster at the sampling offset limits
GCHANGE_SYMBOL = 18


def guard_change(ppm):
    """Mode 2, guard 1/16 to 1/4 after lock, 20 dB."""
    sc = Scenario(mode=1, guard=2, symbols=40, snr_db=20.0, ppm=ppm, cfo=1.4,
                  guard_change=(GCHANGE_SYMBOL, 0), seed=341 if ppm > 0 else 342)
    return sc, Settings()


# Events keyed to a synchronization state
def state_events(change):
    """Mode 1, guard 1/8, with a guard change to 1/32 late in the file for the jump."""
    sc = Scenario(mode=0, guard=1, symbols=64 if change else 44, snr_db=25.0, ppm=-8.0,
                  cfo=0.8, guard_change=(40, 3) if change else None,
                  seed=351 if change else 352)
    return sc, Settings()


# Blind acquisition with a different seed set per mode
def seed_sets(mode):
    """Mode 1 or 2, guard 1/8, 15 dB, acquired blind with all three seed sets loaded."""
    sc = Scenario(mode=mode, guard=1, symbols=30 if mode == 0 else 24, snr_db=15.0,
                  ppm=9.0, cfo=-2.6, seed=361 + mode)
    return sc, Settings()


# MER after a pull-in and after a long drift
PULLIN_SYMBOL = 20


def pull_in(sign):
    """Mode 2, guard 1/32, channel step of 153.6 samples, 25 dB."""
    sc = Scenario(mode=1, guard=3, symbols=46, snr_db=25.0, ppm=3.0, cfo=0.6,
                  delay_step=(PULLIN_SYMBOL, sign * 153.6), seed=371 if sign > 0 else 372)
    return sc, Settings()


def drift():
    """Mode 1, guard 1/32 at +20 ppm, 500 symbols, the window moves by about 20 samples."""
    sc = Scenario(mode=0, guard=3, symbols=500, snr_db=25.0, ppm=20.0, cfo=-0.4, seed=381)
    return sc, Settings()


def drift_steps():
    """The same drift with t_kd zero in both gain sets, so A grows by the drift."""
    sc, _ = drift()
    settings = Settings(gain_acq=Gains(t_kd=0.0),
                        gain_trk=Gains(t_kp=0.5, t_kd=0.0, c_kp=0.03125, c_ki=0.1875,
                                       r_k=0.0625))
    return sc, settings


# -----------------------------------------------------------------------------
# Names
# -----------------------------------------------------------------------------
def lookup(name):
    """Scenario of a name starting with c_."""
    key = name[2:]
    if key == "echo_appear":
        return echo_appear()
    if key.startswith("sweep_"):
        return echo_sweep(int(key[6:]))
    if key in ("step_m1_pos", "step_m1_neg"):
        return range_step_m1(1 if key.endswith("pos") else -1)
    if key in ("quarter_late", "quarter_early"):
        return quarter_guard(1 if key.endswith("late") else -1)
    if key in ("gchange_pos", "gchange_neg"):
        return guard_change(20.0 if key.endswith("pos") else -20.0)
    if key in ("events_jump", "events_loss"):
        return state_events(key.endswith("jump"))
    if key in ("seeds_m1", "seeds_m2"):
        return seed_sets(int(key[-1]) - 1)
    if key in ("pullin_pos", "pullin_neg"):
        return pull_in(1 if key.endswith("pos") else -1)
    if key == "drift":
        return drift()
    if key == "drift_steps":
        return drift_steps()
    raise KeyError(name)
