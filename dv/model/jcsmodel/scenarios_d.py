# =============================================================================
# scenarios_d.py : variant D stimulus
# =============================================================================
import dataclasses

import numpy as np

from .combine import DualScenario
from .scenarios import TWO_PATH
from .signal import Path
from .sync import Settings

# Independent channels, second branch with its own echo and phase
PATHS_A = [Path(0.0, 0.0), Path(20.0, -8.0, 0.4)]
PATHS_B = [Path(0.0, -1.0, 2.0), Path(35.0, -6.0, 2.9)]
TWO_PATH_B = [Path(0.0, -0.5, 1.7), Path(60.0, -7.0, 0.3)]


def mrc():
    """Both branches in use at 25 dB SNR, mode 1, guard 1/8."""
    sc = DualScenario(mode=0, guard=1, symbols=30, snr_db=25.0, ppm=6.0, cfo=-0.8,
                      branch_paths=[PATHS_A, PATHS_B], seed=61)
    return sc, Settings()


def drop(branch, rejoin):
    """Strobes of one branch stop mid-symbol, optionally return and rejoin."""
    period = 8 * (2048 + 256)
    stop = int(20.4 * period)
    events = [(stop, branch, False)]
    if rejoin:
        events.append((int(25.6 * period), branch, True))
    sc = DualScenario(mode=0, guard=1, symbols=42, snr_db=25.0, ppm=6.0, cfo=-0.8,
                      branch_paths=[PATHS_A, PATHS_B], events=tuple(events),
                      seed=62 + branch)
    return sc, Settings()


def use_case_1(ppm, weak=None):
    """Use case 1 with a second branch: independent, 20 dB below, or noise only.

    "low" has the second branch 20 dB below with the noise floor of the first,
    "agc" the same branch brought to full scale by its own gain control.
    """
    snr = [25.0, 25.0]
    noise_only = ()
    if weak in ("low", "agc"):
        snr = [25.0, 5.0]
    elif weak == "noise":
        noise_only = (1,)
    sc = DualScenario(mode=2, guard=1, symbols=90, snr_db=25.0, ppm=ppm, cfo=4.3,
                      branch_paths=[TWO_PATH, TWO_PATH_B], branch_snr_db=snr,
                      noise_only=noise_only, common_noise=weak == "low",
                      seed=31 if ppm > 0 else 32, judged=40)
    return sc, Settings()


def hold_mode3():
    """The use case 1 channels on a shorter file, judged as a feature run."""
    sc, settings = use_case_1(20.0)
    return dataclasses.replace(sc, symbols=40, judged=0), settings


def use_case_2(branches):
    """Gain switches, IF retunes, table reloads and branch enables while locked."""
    rng = np.random.default_rng(90 + branches)
    kinds = ["gain", "if", "table", "csi"] + (["branches"] if branches > 1 else [])
    changes = []
    force, mask = 0, 3
    symbol = 18
    while symbol < 42:
        kind = kinds[rng.integers(len(kinds))]
        if kind == "gain":
            force = (force + 1 + int(rng.integers(2))) % 3
            value = force
        elif kind == "if":
            value = int(rng.choice([-1, 1]) * rng.integers(1024, 8192))
        elif kind == "csi":
            value = int(rng.choice([0x80, 0x100, 0x200, 0x300]))
        elif kind == "branches":
            mask = 1 if mask == 3 else 3
            value = mask
        else:
            value = 0
        changes.append((symbol, kind, value))
        symbol += int(rng.integers(1, 4))
    sc = DualScenario(mode=0, guard=1, symbols=46, snr_db=25.0, ppm=6.0, cfo=-0.8,
                      branches=branches, branch_paths=[PATHS_A, PATHS_B][:branches],
                      changes=tuple(changes), seed=91 + branches)
    return sc, Settings()


def guard_change():
    """The broadcaster changes guard 1/8 to 1/16 while the block is locked."""
    sc = DualScenario(mode=0, guard=1, symbols=44, snr_db=25.0, ppm=6.0, cfo=-0.8,
                      branches=1, paths=PATHS_A, guard_change=(20, 2), seed=95)
    return sc, Settings()


def control(branches, symbols=None):
    """Long mode 1 run for resets, restarts, refusals and the distant IF word."""
    count = symbols or (46 if branches == 1 else 64)
    sc = DualScenario(mode=0, guard=1, symbols=count, snr_db=25.0,
                      ppm=4.0, cfo=1.2, branches=branches,
                      branch_paths=[PATHS_A, PATHS_B][:branches], seed=52 + branches)
    return sc, Settings()


def loss_all(branches):
    """Clean mode 1, guard 1/4 signal on every branch, all of which stop once.

    The file holds a lock, the loss, a reacquisition within 16 symbols and the
    packets after it.
    """
    paths = [[Path(0.0, 0.0)], [Path(0.0, -1.0, 2.0)]]
    sc = DualScenario(mode=0, guard=0, symbols=48, ppm=4.0, cfo=1.2, branches=branches,
                      branch_paths=paths[:branches], seed=58 + branches)
    return sc, Settings()


def restart(branches, symbols=96):
    """Clean mode 1, guard 1/32 signal on every branch, for soft restarts.

    The file holds a lock and a reacquisition after every soft restart (six,
    or thirteen in the longer file), each within the 12 symbol periods of the
    acquisition timeline.
    """
    paths = [[Path(0.0, 0.0)], [Path(0.0, -1.0, 2.0)]]
    sc = DualScenario(mode=0, guard=3, symbols=symbols, snr_db=25.0, ppm=4.0, cfo=1.2,
                      branches=branches, branch_paths=paths[:branches], seed=36 + branches)
    return sc, Settings()


def shift_commit():
    """Window steps of a few samples, each met by a pending commit."""
    sc = DualScenario(mode=0, guard=1, symbols=40, snr_db=30.0, ppm=6.0, cfo=-0.8,
                      branches=1, paths=PATHS_A, delay_step=(18, 3.6), seed=97)
    return sc, Settings()


def cross(branches, delay):
    """A delay step answered by phase steps that cross whole 2 Fs samples."""
    sc = DualScenario(mode=0, guard=1, symbols=40, snr_db=30.0, ppm=6.0, cfo=-0.8,
                      branches=branches, branch_paths=[PATHS_A, PATHS_B][:branches],
                      delay_step=(18, delay), seed=98 + branches)
    return sc, Settings()


def quiet(branch):
    """One branch receives noise only while its ADC strobes, the other the signal.

    The file holds the 40 judged symbols after a lock that comes up to 20
    windows after the first window.
    """
    sc = DualScenario(mode=0, guard=1, symbols=66, snr_db=25.0, ppm=6.0, cfo=-0.8,
                      branch_paths=[PATHS_A, PATHS_B], noise_only=(branch,),
                      seed=64 + 2 * branch, judged=40)
    return sc, Settings()


# Acquisition set: one trial per pair, each branch on its own flat channel
ACQ_SYMBOLS = 18


def acquisition(mode, guard, quiet_branch=None):
    """AWGN at 5 dB SNR on both branches, or one branch at noise only."""
    pair = 4 * mode + guard
    rng = np.random.default_rng(2000 + pair)
    paths = [[Path(0.0, 0.0, float(rng.uniform(0, 2 * np.pi)))],
             [Path(0.0, -1.0, float(rng.uniform(0, 2 * np.pi)))]]
    noise_only = () if quiet_branch is None else (quiet_branch,)
    sc = DualScenario(mode=mode, guard=guard, symbols=ACQ_SYMBOLS, snr_db=5.0,
                      ppm=(-1) ** pair * 10.0, cfo=-3.0 + 0.5 * pair,
                      branch_paths=paths, noise_only=noise_only,
                      seed=2000 + 20 * pair + (0 if quiet_branch is None else 10))
    return sc, Settings()


def echo_other_branch():
    """Mode 1, guard 1/32, echo at 90% of the guard, -25 dB on branch 0 and -3 dB on 1."""
    paths = [[Path(0.0, 0.0), Path(57.6, -25.0, 1.3)],
             [Path(0.0, -2.0, 0.4), Path(57.6, -5.0, 2.6)]]
    sc = DualScenario(mode=0, guard=3, symbols=40, snr_db=25.0, ppm=-3.0, cfo=0.6,
                      branch_paths=paths, isi_all_branches=True, seed=84)
    return sc, Settings()


def csi_ioff():
    """Mode 1, guard 1/32, no noise on flat channels, a carrier offset of 1.2 spacings."""
    paths = [[Path(0.0, 0.0)], [Path(0.0, -1.0, 2.0)]]
    sc = DualScenario(mode=0, guard=3, symbols=30, ppm=1.5, cfo=1.2, branch_paths=paths,
                      seed=444)
    return sc, Settings()


NAMES = {
    "d_csi_ioff_pos": csi_ioff,
    "d_quiet_b0": lambda: quiet(0),
    "d_quiet_b1": lambda: quiet(1),
    "d_dr18": echo_other_branch,
    "uc2_shift": shift_commit,
    "ctl_s": lambda: control(1),
    "ctl_d": lambda: control(2),
    "ctl_s_reset": lambda: control(1, 64),
    "ctl_d_reset": lambda: control(2, 80),
    "ctl_loss_s": lambda: loss_all(1),
    "ctl_restart_s": lambda: restart(1),
    "ctl_restart_d": lambda: restart(2),
    "ctl_race_s": lambda: restart(1, 200),
    "ctl_race_d": lambda: restart(2, 200),
    "ctl_loss_d": lambda: loss_all(2),
    "d_hold_m3": hold_mode3,
    "uc2_cross_s_skip": lambda: cross(1, 3.3),
    "uc2_cross_s_repeat": lambda: cross(1, -3.3),
    "uc2_cross_d_skip": lambda: cross(2, 3.3),
    "uc2_cross_d_repeat": lambda: cross(2, -3.3),
    "uc2_s": lambda: use_case_2(1),
    "uc2_d": lambda: use_case_2(2),
    "uc2_guard": guard_change,
    "d_mrc": mrc,
    "d_drop_b0": lambda: drop(0, False),
    "d_drop_b1": lambda: drop(1, False),
    "d_rejoin_b0": lambda: drop(0, True),
    "d_rejoin_b1": lambda: drop(1, True),
    "d_uc1_pos": lambda: use_case_1(20.0),
    "d_uc1_neg": lambda: use_case_1(-20.0),
    "d_uc1_low": lambda: use_case_1(20.0, "low"),
    "d_uc1_noise": lambda: use_case_1(20.0, "noise"),
    "d_uc1_agc": lambda: use_case_1(20.0, "agc"),
}


def lookup(name):
    if name.startswith("d_acq_"):
        # d_acq_m<m>g<g>, or d_acq_quiet_m<m>g<g> with the quiet branch alternating
        mode, guard = int(name[-3]) - 1, int(name[-1])
        quiet_branch = (4 * mode + guard) % 2 if "quiet" in name else None
        return acquisition(mode, guard, quiet_branch)
    return NAMES[name]()
