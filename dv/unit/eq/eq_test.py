#!/usr/bin/env python3
# =============================================================================
# eq_test.py : jcs_eq unit test scenarios, run and check
# =============================================================================
"""Write a command file for tb_eq, run the simulation and check its log
against eq_ref.py and the symbol rules of doc/eq.rst."""
import argparse
import os
import subprocess
import sys

import numpy as np

import eq_ref

ST_FREQ, ST_PHASE, ST_TRACK, ST_LOCKED = 1, 2, 3, 4

# desc.disc bits
DISC_TIMING, DISC_BRANCH, DISC_COMMIT, DISC_RESTART, DISC_DROP, DISC_LOCK = 1, 2, 4, 8, 16, 32

SPACING = 12
BOOST = 1365            # 4/3 in Q2.10
POLY = 0x2C1
SEEDS = [0x5A3, 0x1F0, 0x3C7, 0x0B9, 0x6E2, 0x24D, 0x7A1, 0x193, 0x4F6, 0x2B8, 0x61C, 0x0E5, 0x35A]
PHASE = 1
LEVEL = 2.0 ** 18       # absolute carrier amplitude of a unit symbol on a unit channel
SNR_DB = 30.0
NOISE_LATENCY_MAX = 400  # cycles from the last beat of a pass, doc/eq.rst
CSI_TRUTH_FACTOR = 4.0   # CSI against the true combined SNR, either way


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, branches, seed, mode=0, shift=3, bank=0, spacing=SPACING, level=LEVEL):
        self.branches = branches
        self.spacing = spacing
        self.bank = bank
        self.boost = {0: BOOST, 1: 1024, 2: 2047}[bank]
        self.mode = mode
        self.shift = shift
        self.rng = np.random.default_rng(seed)
        self.level = level
        self.commands = []
        self.passes = []
        self.count = eq_ref.num_carriers(mode)
        self.offsets = np.arange(self.count) - (self.count - 1) // 2
        self.n_fft = 2048 << mode
        self.generation = 0
        self.scale_now = eq_ref.CSI_SCALE
        self.scale_before = eq_ref.CSI_SCALE
        self.bits = eq_ref.pilot_bits(mode, POLY, SEEDS)
        k = np.arange(self.count) - (self.count - 1) / 2
        n_fft = 2048 << mode
        self.channel = [
            0.9 * (1 + 0.5 * np.exp(-2j * np.pi * k * 37 / n_fft)) * np.exp(0.7j),
            0.7 * (1 + 0.6 * np.exp(2j * np.pi * k * 23 / n_fft)) * np.exp(-2.1j),
        ]
        for number, boost in enumerate((BOOST, 1024, 2047)):
            if number == bank:
                self.commands.append(f"C {number} {spacing} {shift} {boost}")
            else:
                self.commands.append(f"C {number} {SPACING} {3 + number % 2} {boost}")

    def state(self, value):
        self.commands.append(f"S {value}")

    def nco(self, value):
        self.commands.append(f"N {value}")

    def branch_good(self, mask):
        self.commands.append(f"Q {mask}")

    def verdict(self, symbol, jump):
        """The loop's verdict on the error record of a window."""
        self.commands.append(f"J {symbol} {int(jump)}")

    def tready(self, mode, prob=0):
        self.commands.append(f"T {mode} {prob}")

    def gaps(self, prob):
        self.commands.append(f"G {prob}")

    def wait(self, cycles):
        self.commands.append(f"W {cycles}")

    def grid_hold(self, hold):
        self.commands.append(f"H {int(hold)}")

    def primary(self, branch):
        self.commands.append(f"Y {branch}")

    def profile_symbols(self, span):
        self.commands.append(f"Z {span}")

    def commit_scale(self, scale):
        """A commit that changes CSI_SCALE and the generation."""
        self.generation = (self.generation + 1) % 256
        self.scale_before = self.scale_now
        self.scale_now = scale
        self.commands.append(f"K {scale} {self.generation}")

    def scale_of(self, generation):
        return self.scale_now if generation == self.generation else self.scale_before

    def data_symbols(self):
        order = self.rng.choice([2, 4, 8])
        levels = np.arange(-order + 1, order, 2)
        scale = np.sqrt(2 * np.mean(levels.astype(float) ** 2))
        return (self.rng.choice(levels, self.count) + 1j * self.rng.choice(levels, self.count)) / scale

    def add_pass(self, symbol, present, disc=0, cut=-1, shift_applied=0, beats_from=None,
                 acc=0, offset=0, error=0.0, generation=None, levels=None, exponent_step=0,
                 carrier_shift=0, before=None):
        """acc, offset: A and r of the descriptor and rotator, 1/4096 sample.
        error: timing error left on the rotated carriers, samples.
        levels: per branch (signal amplitude, noise amplitude), default (1, 1).
        exponent_step: added to every block exponent, mantissas scaled down.
        carrier_shift: received spectrum moved up by whole carriers, as in a
        window collected before an integer carrier correction.
        before: (share, channels) for a channel step inside the window, the
        carriers seeing share * old channel + (1 - share) * the current one."""
        if generation is None:
            generation = self.generation
        sp = eq_ref.scattered(self.mode, symbol, self.spacing, self.shift, PHASE)
        pilot = (self.boost / 1024.0) * (1 - 2 * self.bits)
        x = np.where(sp, pilot, self.data_symbols())
        ramp = np.exp(2j * np.pi * self.offsets * error / self.n_fft)
        carriers = {}
        known = {}
        noise_rms = 10 ** (-SNR_DB / 20) / np.sqrt(2)
        for b in range(self.branches):
            if not (present if beats_from is None else beats_from) >> b & 1:
                continue
            exponent = int(self.rng.integers(3, 6)) + exponent_step
            gain, noise_gain = (levels or {}).get(b, (1.0, 1.0))
            noise = noise_gain * noise_rms * (self.rng.standard_normal(self.count)
                                              + 1j * self.rng.standard_normal(self.count))
            channel = self.channel[b]
            if before is not None:
                channel = before[0] * before[1][b] + (1 - before[0]) * channel
            signal = np.roll(gain * channel * ramp * x, carrier_shift)
            if carrier_shift > 0:
                signal[:carrier_shift] = 0
            elif carrier_shift < 0:
                signal[carrier_shift:] = 0
            y = (signal + noise) * self.level / 2.0 ** exponent
            carriers[b] = {
                "y_i": np.clip(np.round(y.real), -eq_ref.FFT_MAX, eq_ref.FFT_MAX).astype(np.int64),
                "y_q": np.clip(np.round(y.imag), -eq_ref.FFT_MAX, eq_ref.FFT_MAX).astype(np.int64),
                "exponent": exponent,
                "sp": sp.astype(np.int64),
                "sign": self.bits.copy(),
            }
            # Receiver that knows the channel
            received = (carriers[b]["y_i"] + 1j * carriers[b]["y_q"]) * 2.0 ** exponent
            known[b] = (received / (self.level * gain * self.channel[b] * ramp),
                        np.abs(gain * self.channel[b]) ** 2 / noise_gain ** 2)
        record = {
            "symbol": symbol, "present": present, "disc": disc, "cut": cut,
            "shift": shift_applied, "carriers": carriers, "reference": acc + offset,
            "csi_scale": self.scale_of(generation), "sent": x, "data": ~sp, "known": known,
            "offset": offset,
        }
        self.passes.append(record)
        used = sorted(carriers)
        lines = [f"P {symbol} {self.mode} {shift_applied} {self.bank} {present} {disc} "
                 f"{self.count * len(used)} {cut} {acc} {offset} {generation}"]
        for k in range(self.count):
            for b in used:
                c = carriers[b]
                lines.append(f"{b} {k} {c['y_i'][k]} {c['y_q'][k]} {c['exponent']} "
                             f"{c['sp'][k]} {c['sign'][k]} 0")
        self.commands.append("\n".join(lines))

    def soft_restart_mid_packet(self, beats):
        self.commands.append(f"R {beats}")

    def hard_reset_mid_packet(self, beats):
        self.commands.append(f"X {beats}")

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.commands + ["E"]) + "\n")


def periodic(scenario, symbols, period, present=1, first=0, disc=None):
    beats = scenario.count * bin(present).count("1")
    for n in range(first, first + symbols):
        scenario.add_pass(n, present, disc=(disc or {}).get(n, 0), shift_applied=(n % 7) - 3)
        scenario.wait(period - beats)


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scenario_static(seed):
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 160)
    s.gaps(32)
    periodic(s, 10, 5000)
    s.wait(4000)
    return s


def scenario_mrc(seed):
    s = Scenario(2, seed)
    s.state(ST_LOCKED)
    s.tready(0, 160)
    periodic(s, 2, 8000, present=1)
    periodic(s, 8, 8000, present=3, first=2)
    # Branch B missing from the pass although the descriptor still lists it
    s.add_pass(10, 3, disc=DISC_BRANCH, beats_from=1)
    s.wait(8000 - s.count)
    s.add_pass(11, 3, disc=DISC_BRANCH, beats_from=2)
    s.wait(8000 - s.count)
    periodic(s, 7, 8000, present=3, first=12)
    s.wait(6000)
    return s


def scenario_incoherent(seed):
    """Branch B noise only while its ADC strobes, marked incoherent and left
    out; then 20 dB below A and combined with its small weight; then at full
    level with no branch coherent, and with only B coherent."""
    s = Scenario(2, seed)
    s.state(ST_LOCKED)
    s.tready(0, 180)
    s.branch_good(1)
    noise_only = {1: (0.0, 25.0)}
    weak = {1: (0.1, 1.0)}
    for n in range(20):
        if n == 8:
            s.branch_good(3)
        if n == 14:
            s.branch_good(0)
        if n == 16:
            s.branch_good(2)
            s.primary(1)
        levels = noise_only if n < 6 else weak if n < 14 else None
        s.add_pass(n, 3, levels=levels, shift_applied=(n % 5) - 2)
        s.wait(8000 - 2 * s.count)
    s.wait(6000)
    return s


def scenario_noise_weight(seed):
    """Branch B with 10 dB more noise than A: weights, carriers and CSI
    against the reference. B leaves for two windows and rejoins behind the
    gate. The grid follows ctl.primary and takes spans of one and two
    symbols."""
    s = Scenario(2, seed)
    s.state(ST_LOCKED)
    s.tready(0, 180)
    noisy = {1: (1.0, np.sqrt(10.0))}
    for n in range(20):
        if n == 6:
            s.profile_symbols(1)
        if n == 7:
            s.primary(1)
        if n == 8:
            s.profile_symbols(2)
        if n == 10:
            s.primary(0)
        if n == 16:
            s.profile_symbols(0)
        present = 1 if n in (10, 11) else 3
        disc = DISC_BRANCH if n in (10, 12) else 0
        s.add_pass(n, present, disc=disc, levels=noisy, shift_applied=(n % 5) - 2)
        s.wait(8000 - s.count * bin(present).count("1"))
    s.wait(6000)
    return s


def scenario_channel_step(seed):
    """A delay step of 3.6 samples on both branches, which the residual takes
    for P outliers, then 20 dB more noise on branch B, taken at its sixth
    outlier in a row."""
    s = Scenario(2, seed)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    s.min_outliers = 3 * eq_ref.pattern_period(s.spacing, s.shift)
    for n in range(28):
        if n == 10:
            step = np.exp(-2j * np.pi * s.offsets * 3.6 / s.n_fft)
            s.channel = [h * step for h in s.channel]
        levels = {1: (1.0, 10.0)} if n >= 18 else None
        s.add_pass(n, 3, levels=levels, shift_applied=(n % 3) - 1)
        s.wait(8000 - 2 * s.count)
    s.wait(6000)
    return s


def scenario_landing(seed, branches=1):
    """Entry to TRACK from FREQ with an integer carrier correction: the
    landing window's carriers sit one carrier off, LOCKED comes before the
    pass that replaces its pilots, and every packet's CSI must stay within a
    few times of the true SNR."""
    s = Scenario(branches, seed)
    present = (1 << branches) - 1
    s.tready(0, 200)
    s.csi_truth = lambda symbol: True
    s.state(ST_FREQ)
    for n in range(16):
        if n == 2:
            s.nco(1 << 18)
            s.state(ST_TRACK)
        if n == 4:
            s.state(ST_LOCKED)
        s.add_pass(n, present, carrier_shift=1 if n == 2 else 0, shift_applied=(n % 5) - 2)
        s.wait(8000 - s.count * branches)
    s.wait(6000)
    return s


def scenario_step_inside(seed, branches=1):
    """A delay step of 76 samples late in window 10, so that window's pilots
    mix both channels and the residual stays high for P + 1 passes, and a
    timing error of 0.15 samples on the pass after them, as the loops leave
    while they follow the step. The weights and the CSI of every packet whose
    store does not span the step must hold."""
    s = Scenario(branches, seed)
    present = (1 << branches) - 1
    s.state(ST_LOCKED)
    s.tready(0, 200)
    period = eq_ref.pattern_period(s.spacing, s.shift)
    s.csi_truth = lambda symbol: not 10 <= symbol < 10 + period
    s.min_outliers = (period + 3) * branches
    for n in range(22):
        before = None
        if n == 10:
            old = list(s.channel)
            step = np.exp(-2j * np.pi * s.offsets * 76 / s.n_fft)
            s.channel = [h * step for h in s.channel]
            before = (0.7, old)
        error = 0.15 if n == 11 + period else 0.0
        s.add_pass(n, present, before=before, error=error, shift_applied=(n % 3) - 1)
        s.wait(8000 - s.count * branches)
    s.wait(6000)
    return s


def far_paths(scenario, branch, late, phase):
    """The stronger path at the reference and one 6 dB weaker 448 samples
    before it (after it when late), as jcs_pilot delivers them once guard
    centering has set r to 224 samples (-224 when late), so the paths sit
    at -r +- 224 samples, within the N/8 = 256 that guard 1/4 admits."""
    k = np.arange(scenario.count) - (scenario.count - 1) / 2
    delay = 448 if late else -448
    scenario.channel[branch] = 0.8 * (1 + 0.5 * np.exp(-2j * np.pi * k * delay / scenario.n_fft
                                                      + 1j * phase))
    return -delay // 2 * 4096


def scenario_delay_spread(seed):
    """Two paths 448 samples apart at guard 1/4 in mode 1, placed as the
    closed loop places them. The estimate noise of one pilot per grid carrier
    costs about 1.8 dB at boost 4/3, so the design must come within 3 dB of a
    receiver that knows the channel."""
    s = Scenario(1, seed)
    offset = far_paths(s, 0, False, 1.0)
    s.known_margin = 3.0
    s.state(ST_LOCKED)
    s.tready(0, 160)
    s.gaps(32)
    beats = s.count
    for n in range(10):
        s.add_pass(n, 1, shift_applied=(n % 7) - 3, offset=offset)
        s.wait(5000 - beats)
    s.wait(4000)
    return s


def scenario_delay_spread_d(seed):
    """The mirror of eq_delay_spread in variant D, the weaker path 448
    samples after the stronger one on both branches, r = -224 samples."""
    s = Scenario(2, seed)
    offset = far_paths(s, 0, True, 2.0)
    far_paths(s, 1, True, -0.7)
    s.known_margin = 3.0
    s.state(ST_LOCKED)
    s.tready(0, 160)
    beats = 2 * s.count
    for n in range(10):
        s.add_pass(n, 3, shift_applied=(n % 7) - 3, offset=offset)
        s.wait(5000 - beats)
    s.wait(4000)
    return s


def scenario_busy(seed):
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(2)
    periodic(s, 5, 5000)
    s.add_pass(5, 1)
    s.tready(1)
    s.wait(5000 - s.count)
    periodic(s, 3, 5000, first=6)
    s.tready(0, 160)
    s.wait(4000)
    periodic(s, 3, 5000, first=9)
    s.wait(4000)
    return s


def scenario_unlocked(seed):
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    periodic(s, 7, 5000)
    s.state(ST_TRACK)
    periodic(s, 2, 5000, first=7)
    s.state(ST_LOCKED)
    periodic(s, 2, 5000, first=9)
    s.state(ST_PHASE)
    periodic(s, 1, 5000, first=11)
    s.state(ST_LOCKED)
    periodic(s, 8, 5000, first=12, disc={17: DISC_COMMIT, 18: DISC_LOCK})
    s.wait(4000)
    return s


def scenario_mode3(seed):
    s = Scenario(1, seed, mode=2, shift=4, bank=2)
    s.state(ST_LOCKED)
    s.tready(0, 220)
    periodic(s, 5, 16000)
    s.wait(8000)
    return s


def scenario_mode2(seed):
    s = Scenario(2, seed, mode=1, shift=3, bank=1)
    s.state(ST_LOCKED)
    s.tready(0, 128)
    s.gaps(16)
    periodic(s, 6, 20000, present=3)
    s.wait(12000)
    return s


def scenario_pitch15(seed):
    s = Scenario(2, seed, shift=15, spacing=30)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    periodic(s, 4, 8000, present=3)
    s.wait(6000)
    return s


def scenario_restart(seed):
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 160)
    periodic(s, 5, 5000)
    s.add_pass(5, 1)
    s.soft_restart_mid_packet(300)
    periodic(s, 5, 5000, first=6)
    s.add_pass(11, 1, cut=700)
    s.wait(5000 - 700)
    periodic(s, 5, 5000, first=12)
    s.add_pass(17, 1)
    s.hard_reset_mid_packet(200)
    periodic(s, 6, 5000, first=18)
    s.wait(4000)
    return s


def scenario_rotate(seed):
    """Mode 2 window 153.6 samples late, pulled in at one boundary, then moves
    of r that the window follows and a small step."""
    s = Scenario(1, seed, mode=1)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    late = 153.6
    acc, offset, error = 0, 0, late
    for n in range(16):
        disc = 0
        if n == 6:
            acc -= round(late * 4096)
            error = 0.0
            disc = DISC_TIMING
        if n == 9:
            acc -= round(20.5 * 4096)
            offset += round(20.5 * 4096)
        if n == 12:
            acc += round(0.3 * 4096)
            error += round(0.3 * 4096) / 4096
        s.add_pass(n, 1, disc=disc, acc=acc, offset=offset, error=error,
                   shift_applied=-154 if n == 6 else 0)
        s.wait(12000 - s.count)
    s.wait(8000)
    return s


def scenario_drift(seed):
    """A far from zero after a long drift and crossing its modulo-8192 wrap.
    Phase steps correct a timing error of 0.02 samples RMS and follow, one
    symbol late, a drift left by the Farrow rate: 1 ppm up to symbol 13, then
    20 ppm, as if the rate word were not used (mode 1)."""
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    acc = round(8195.0 * 4096)
    offset = round(-3.25 * 4096)
    error = 0.0
    for n in range(28):
        s.add_pass(n, 1, acc=acc, offset=offset, error=error)
        s.wait(5000 - s.count)
        drift = 2560 * (1e-6 if n < 13 else 20e-6)
        step = round((drift + s.rng.normal(0, 0.02)) * 4096) if n > 0 else 0
        acc += step
        error += step / 4096 - drift
    s.wait(4000)
    return s


def scenario_csi(seed):
    """CSI_SCALE commits, symbols of the old generation in flight, saturation,
    and the timing discontinuity held over the pilot-store span."""
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 220)
    for n in range(6):
        s.add_pass(n, 1, disc=DISC_TIMING if n == 3 else 0)
        s.wait(5000 - s.count)
    s.commit_scale(64)
    s.add_pass(6, 1, generation=0)
    s.wait(5000 - s.count)
    periodic(s, 2, 5000, first=7)
    s.commit_scale(0x1234)
    periodic(s, 2, 5000, first=9)
    s.commit_scale(1)
    periodic(s, 2, 5000, first=11)
    s.commit_scale(0xFFFF)
    periodic(s, 1, 5000, first=13)
    s.wait(4000)
    return s


def scenario_grid_skip(seed):
    """Grid transfer held by the FFT side across two passes."""
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    periodic(s, 6, 5000)
    s.add_pass(6, 1)
    s.wait(300)
    s.grid_hold(True)
    s.wait(5000 - s.count - 300)
    periodic(s, 2, 5000, first=7)
    s.grid_hold(False)
    s.wait(3000)
    periodic(s, 3, 5000, first=9)
    s.wait(4000)
    return s


def scenario_loss(seed):
    """Branch B lost mid-window, out for two windows, enabled again, with the
    window moving at every boundary. The pass without B carries no
    discontinuity from upstream."""
    s = Scenario(2, seed)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    acc, error = 0, 0.0
    for n in range(16):
        present, beats_from, disc = 3, None, 0
        if n == 6:
            beats_from = 1
        if n in (7, 8):
            present = 1
            disc = DISC_BRANCH if n == 7 else 0
        if n == 9:
            disc = DISC_BRANCH
        move = int(s.rng.integers(-6 * 4096, 6 * 4096)) if n else 0
        acc += move
        error += move / 4096
        s.add_pass(n, present, disc=disc, beats_from=beats_from, acc=acc, error=error)
        s.wait(8000 - s.count * bin(present if beats_from is None else beats_from).count("1"))
    s.wait(6000)
    return s


def scenario_rejoin_step(seed):
    """Branch B disabled for four windows and enabled again, with r moving
    and the window following it, and a 0.4-sample step of A + r at the
    second and third windows of B's warm-up."""
    s = Scenario(2, seed)
    s.state(ST_LOCKED)
    s.tready(0, 128)
    acc, offset, error = 0, 0, 0.0
    for n in range(20):
        present = 1 if 8 <= n < 12 else 3
        disc = DISC_BRANCH if n in (8, 12) else 0
        if 4 <= n < 13:
            acc += 2400
            offset -= 2400
        if n in (13, 14):
            acc += 1635
            error += 1635 / 4096
        s.add_pass(n, present, disc=disc, acc=acc, offset=offset, error=error)
        s.wait(8000 - s.count * bin(present).count("1"))
    s.wait(6000)
    return s


def scenario_turn_peak(seed):
    """Pilots near full scale turned by window moves of +-37.3 samples, so
    that rotated parts exceed 16 bits and take one more exponent bit."""
    s = Scenario(1, seed, level=2.0 ** 19.3)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    s.minimum_raises = 1
    acc, error = 0, 0.0
    for n in range(12):
        move = round((37.3 if n % 2 else -37.3) * 4096) if n else 0
        acc += move
        error += move / 4096
        s.add_pass(n, 1, acc=acc, error=error, disc=DISC_TIMING if n else 0)
        s.wait(5000 - s.count)
    s.wait(4000)
    return s


def scenario_verdict(seed):
    """Loop verdicts after each pass, two of them jumps, one next to a
    timing discontinuity from upstream."""
    s = Scenario(1, seed)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    for n in range(18):
        s.add_pass(n, 1, disc=DISC_TIMING if n == 12 else 0)
        s.wait(400)
        s.verdict(n, n in (5, 10))
        s.wait(5000 - s.count - 400)
    s.wait(4000)
    return s


def scenario_exponent_rise(seed):
    """Block exponent four higher from window 6 on the same channel, so the
    grid transfer scales the older pilots down by a right shift. A delay of
    three samples turns the channel through every quadrant, so negative
    mantissas are shifted as well."""
    s = Scenario(1, seed)
    s.channel[0] = s.channel[0] * np.exp(2j * np.pi * s.offsets * 3 / s.n_fft)
    s.state(ST_LOCKED)
    s.tready(0, 200)
    for n in range(12):
        s.add_pass(n, 1, exponent_step=4 if n >= 6 else 0)
        s.wait(5000 - s.count)
    s.wait(4000)
    return s


SCENARIOS = {
    "eq_static": (scenario_static, 11),
    "eq_mrc": (scenario_mrc, 12),
    "eq_busy": (scenario_busy, 13),
    "eq_unlocked": (scenario_unlocked, 14),
    "eq_restart": (scenario_restart, 15),
    "eq_mode3": (scenario_mode3, 16),
    "eq_mode2": (scenario_mode2, 17),
    "eq_pitch15": (scenario_pitch15, 18),
    "eq_rotate": (scenario_rotate, 19),
    "eq_drift": (scenario_drift, 20),
    "eq_csi": (scenario_csi, 21),
    "eq_grid_skip": (scenario_grid_skip, 22),
    "eq_loss": (scenario_loss, 23),
    "eq_turn_peak": (scenario_turn_peak, 24),
    "eq_incoherent": (scenario_incoherent, 25),
    "eq_verdict": (scenario_verdict, 26),
    "eq_rejoin_step": (scenario_rejoin_step, 27),
    "eq_exponent_rise": (scenario_exponent_rise, 28),
    "eq_noise_weight": (scenario_noise_weight, 29),
    "eq_channel_step": (scenario_channel_step, 30),
    "eq_delay_spread": (scenario_delay_spread, 31),
    "eq_delay_spread_d": (scenario_delay_spread_d, 32),
    "eq_landing": (scenario_landing, 33),
    "eq_landing_d": (lambda seed: scenario_landing(seed, 2), 34),
    "eq_step_inside": (scenario_step_inside, 35),
    "eq_step_inside_d": (lambda seed: scenario_step_inside(seed, 2), 36),
}


# -----------------------------------------------------------------------------
# Log
# -----------------------------------------------------------------------------
def read_log(path):
    log = {"B": [], "V": [], "G": [], "PS": [], "RS": [], "RR": [], "EJ": [], "NW": [],
           "END": None}
    with open(path) as handle:
        for line in handle:
            f = line.split()
            if not f:
                continue
            if f[0] == "B":
                log["B"].append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4])))
            elif f[0] == "V":
                log["V"].append((int(f[1]), f[2]))
            elif f[0] == "G":
                log["G"].append(tuple(int(v) for v in f[1:]))
            elif f[0] == "PS":
                log["PS"].append((int(f[1]), int(f[2])))
            elif f[0] in ("RS", "RR"):
                log[f[0]].append(int(f[1]))
            elif f[0] == "NW":
                log["NW"].append(tuple(int(v) for v in f[1:]))
            elif f[0] == "EJ":
                log["EJ"].append((int(f[1]), int(f[2]), int(f[3])))
            elif f[0] == "END":
                log["END"] = int(f[1])
    return log


def packets_of(log):
    """Complete packets (ending in TLAST); a packet cut by a hard reset is dropped."""
    packets = []
    current = []
    resets = sorted(log["RR"])
    for beat in log["B"]:
        if current and any(current[-1][0] <= r < beat[0] for r in resets):
            current = []
        current.append(beat)
        if beat[3]:
            packets.append(current)
            current = []
    return packets


def mer_db(received, ideal):
    error = np.sum(np.abs(received - ideal) ** 2)
    return 10 * np.log10(np.sum(np.abs(ideal) ** 2) / max(error, 1e-30))


# -----------------------------------------------------------------------------
# Expected behaviour
# -----------------------------------------------------------------------------
class Checker:
    MARGIN = 10

    def __init__(self, scenario, log):
        self.s = scenario
        self.log = log
        self.errors = []
        self.packets = packets_of(log)
        self.last_of = {}
        for packet in self.packets:
            self.last_of.setdefault(packet[0][2] & 0xFFFF, []).append(packet[-1][0])

    def error(self, text):
        if len(self.errors) < 30:
            print("ERROR:", text)
        self.errors.append(text)

    def run(self):
        s = self.s
        period = eq_ref.pattern_period(s.spacing, s.shift)
        stores = [eq_ref.Store() for _ in range(s.branches)]
        self.plain = [eq_ref.Store() for _ in range(s.branches)]
        warm = [0] * s.branches
        grid_known = False
        pending = True
        last_use = 0
        timing_left = 0
        owner = None            # pass writing or holding the buffer
        expected_packets = []
        expected_grid = []
        counts = {"out": 0, "unlocked": 0, "busy": 0, "flush": 0}
        states = self.timeline("ST", 0)
        goods = self.timeline("BG", (1 << s.branches) - 1)
        primaries = self.timeline("PR", 0)
        spans = self.timeline("SP", 0)
        ncos = self.timeline("NC", 0)
        freq_pass = False
        freq_nco = 0
        landing_left = 0
        noises = [eq_ref.Noise(period) for _ in range(s.branches)]
        residues = [[] for _ in range(s.branches)]
        self.pass_weights = []

        jump = None             # window whose record jumped, while it still flags
        events = [(c, 0, "RS", None) for c in self.log["RS"]]
        events += [(c, 0, "EJ", (number, flag)) for c, number, flag in self.log["EJ"]]
        events += [(c, 0, "RR", None) for c in self.log["RR"]]
        if len(self.log["PS"]) != len(s.passes):
            self.error(f"{len(self.log['PS'])} passes driven, {len(s.passes)} written")
            return
        events += [(c, 1, "PS", rec) for (c, _), rec in zip(self.log["PS"], s.passes)]
        events.sort(key=lambda e: (e[0], e[1]))

        for cycle, _, kind, rec in events:
            if kind == "EJ":
                if rec[1]:
                    jump = rec[0]
                continue
            if kind in ("RS", "RR"):
                jump = None
                # Restart inside a cut pass is part of that pass, handled below
                if kind == "RS" and owner is not None and owner["cut"] >= 0 \
                        and owner["start"] < cycle:
                    counts["flush"] += 1
                    expected_packets.remove(owner)
                    owner = None
                if kind == "RR" and owner is not None and owner in expected_packets:
                    done = self.done_cycle(owner)
                    if done is None or done > cycle:
                        expected_packets.remove(owner)
                    owner = None
                warm = [0] * s.branches
                grid_known = False
                freq_pass = False
                landing_left = 0
                pending = True
                last_use = 0
                timing_left = 0
                for noise in noises:
                    noise.clear()
                residues = [[] for _ in range(s.branches)]
                continue

            rec["start"] = cycle
            state = states(cycle)
            tracking = state in (ST_TRACK, ST_LOCKED)
            present = rec["present"]
            ready = 0
            warm_next = list(warm)
            for b in range(s.branches):
                if tracking and grid_known and present >> b & 1 and warm[b] >= period:
                    ready |= 1 << b
            # Usable branches have a valid store and a measured noise power.
            # Coherent usable branches are combined, or every usable one if none.
            coherent = ready & goods(cycle)
            stale = [bool(coherent) and not goods(cycle) >> b & 1 for b in range(s.branches)]
            usable = 0
            for b in range(s.branches):
                if ready >> b & 1 and noises[b].measured and not stale[b]:
                    usable |= 1 << b
            good = usable & goods(cycle)
            combine = good if good else usable
            rec["weights"] = {b: noises[b].weight() for b in range(s.branches)
                              if noises[b].measured}
            self.pass_weights.append(rec["weights"])
            # An incoherent branch beside a coherent one warms up again
            for b in range(s.branches):
                if present >> b & 1 and tracking:
                    warm_next[b] = min(warm[b] + 1, 7) if grid_known and not stale[b] else 1
                else:
                    warm_next[b] = 0
            # The pass that replaces the pilots of the landing window of an
            # integer carrier correction measures nothing
            landing = tracking and freq_pass and ncos(cycle) != freq_nco
            replace = landing_left == 1
            if state == ST_FREQ:
                freq_nco = ncos(cycle)
            freq_pass = state == ST_FREQ
            if landing:
                landing_left = period
            elif landing_left:
                landing_left -= 1
            locked = state == ST_LOCKED
            measure = [locked and bool(ready >> b & 1) and warm_next[b] > 1 and not replace
                       for b in range(s.branches)]
            for b in range(s.branches):
                if not locked or warm_next[b] <= 1:
                    noises[b].clear()

            # Buffer empty when the previous packet's last beat was accepted
            busy = False
            if owner is not None:
                done = self.done_cycle(owner)
                if done is None or done >= cycle + 2:
                    busy = True
                if done is not None and abs(done - cycle) < self.MARGIN:
                    self.error(f"symbol {rec['symbol']}: buffer release too close to pass start")

            locked = state == ST_LOCKED
            if not locked or usable == 0:
                fate = "unlocked"
            elif busy:
                fate = "busy"
            else:
                fate = "write"
            rec["fate"] = fate
            near = jump is not None and 0 < (rec["symbol"] - jump) % 65536 < period
            if not near:
                jump = None
            rec["disc_expected"] = int(pending or rec["disc"] != 0 or combine != last_use
                                       or timing_left != 0 or near)
            if rec["disc"] & DISC_TIMING:
                timing_left = period - 1
            elif timing_left:
                timing_left -= 1
            rec["use"] = [b for b in range(s.branches) if combine >> b & 1]
            rec["ready"] = [b for b in range(s.branches) if ready >> b & 1]
            if fate == "write":
                pending = False
                last_use = combine
                owner = rec
                expected_packets.append(rec)
                # A branch in use that brings no beats flags the packet
                if any(b not in rec["carriers"] for b in rec["use"]) and rec["cut"] < 0:
                    rec["disc_expected"] = 1
            else:
                pending = True
                counts[fate] += 1

            primary = primaries(cycle) if s.branches > 1 else 0
            rec["primary"] = primary
            send_grid = tracking and warm_next[primary] >= period and primary in rec["carriers"]
            # A branch that brings no carriers starts its warm-up again
            for b in range(s.branches):
                if b not in rec["carriers"] and rec["cut"] < 0:
                    warm_next[b] = 0
                    noises[b].clear()
            warm = warm_next
            grid_known = tracking

            if rec["cut"] >= 0:
                continue

            for b, carriers in rec["carriers"].items():
                if measure[b]:
                    residual = stores[b].residual(carriers, s.shift, rec["reference"], s.mode)
                stores[b].update(carriers, s.shift, rec["reference"])
                self.plain[b].update(carriers, s.shift)
                if measure[b]:
                    noises[b].measure(*residual)
                first = np.nonzero(carriers["sp"])[0]
                residues[b].append(int(first[0]) // s.shift if len(first) else 0)
            if fate == "write":
                rec["expected"] = self.expected_values(rec, stores)
                rec["plain"] = self.expected_values(rec, self.plain)[3]
                rec["all_ready"] = self.expected_values(rec, stores, rec["ready"])[3]
                if len(rec["use"]) > 1:
                    equal = dict(rec, weights={})
                    rec["equal"] = self.expected_values(equal, stores)[3]
            if send_grid:
                last_grid = (s.count - 1) // s.shift
                reference = rec["carriers"][primary]["exponent"]
                words, bound = stores[primary].grid_words(last_grid, reference, s.mode, s.shift)
                span = spans(cycle)
                if 0 < span < period:
                    kept = set(residues[primary][-span:])
                    outside = np.array([g % period not in kept for g in range(eq_ref.GRID_N)])
                    words[outside] = 0
                    bound[outside] = 0
                    rec["span"] = span
                expected_grid.append((rec, (words, bound)))

        outliers = sum(noise.outliers for noise in noises)
        print(f"noise outliers left out: {outliers}")
        if outliers < getattr(s, "min_outliers", 0):
            self.error(f"{outliers} noise outliers, at least {s.min_outliers} expected")
        counts["out"] = len(self.packets)
        self.check_weights()
        self.check_packets(expected_packets)
        self.check_events(counts)
        self.check_grid(expected_grid)

    def timeline(self, key, initial):
        changes = []
        with open(self.log["path"]) as handle:
            for line in handle:
                f = line.split()
                if f and f[0] == key:
                    changes.append((int(f[1]), int(f[2])))

        def value_at(cycle):
            value = initial
            for c, v in changes:
                if c <= cycle:
                    value = v
            return value
        return value_at

    def done_cycle(self, rec):
        ends = self.last_of.get(rec["symbol"])
        return ends[0] if ends else None

    def expected_values(self, rec, stores, branches=None):
        used = [b for b in (rec["use"] if branches is None else branches) if b in rec["carriers"]]
        estimates = {b: stores[b].estimate(self.s.count, self.s.shift, self.s.mode, rec["offset"])
                     for b in used}
        weights = rec["weights"] if all(b in rec["weights"] for b in used) else None
        return eq_ref.equalize(rec["carriers"], estimates, used, self.s.boost, rec["csi_scale"],
                               weights)

    def check_weights(self):
        """The noise weight each pass took, against the reference's."""
        groups = [self.log["NW"][n:n + self.s.branches]
                  for n in range(0, len(self.log["NW"]), self.s.branches)]
        if len(groups) != len(self.pass_weights):
            self.error(f"{len(groups)} passes logged weights, {len(self.pass_weights)} expected")
            return
        worst = 0.0
        checked = 0
        for number, (group, weights) in enumerate(zip(groups, self.pass_weights)):
            for _, b, mantissa, exponent, measured in group:
                if bool(measured) != (b in weights):
                    self.error(f"pass {number} branch {b}: measured {measured}, "
                               f"expected {int(b in weights)}")
                    continue
                if not measured:
                    continue
                got = mantissa / 2.0 ** 15 * 2.0 ** exponent
                error = abs(got / weights[b] - 1)
                worst = max(worst, error)
                checked += 1
                if error > eq_ref.WEIGHT_TOLERANCE:
                    self.error(f"pass {number} branch {b}: weight {got:.4e}, "
                               f"expected {weights[b]:.4e}")
        self.weight_worst = worst
        print(f"noise weights checked: {checked}, worst relative error: {worst:.5f} "
              f"(bound {eq_ref.WEIGHT_TOLERANCE:.5f})")

    # -------------------------------------------------------------------------
    def check_packets(self, expected):
        self.check_truth()
        got = [p[0][2] & 0xFFFF for p in self.packets]
        want = [rec["symbol"] for rec in expected]
        if got != want:
            self.error(f"packets for symbols {got}, expected {want}")
            return
        worst = 0.0
        for packet, rec in zip(self.packets, expected):
            self.check_packet(packet, rec)
            worst = max(worst, rec.get("worst", 0.0))
        print(f"packets: {len(expected)}, worst error / bound: {worst:.3f}")
        mer = [(rec["symbol"], rec["mer"], rec["mer_ref"], rec["mer_plain"])
               for rec in expected if "mer" in rec]
        if mer:
            print("MER in dB (symbol: design, reference, reference without store rotation):")
            print("  " + "  ".join(f"{n}: {a:.1f} {b:.1f} {c:.1f}" for n, a, b, c in mer))
            left_out = [(rec["symbol"], rec["mer"], rec["mer_all"]) for rec in expected
                        if "mer" in rec and rec["ready"] != rec["use"]]
            if left_out:
                print("MER in dB with a ready branch left out (symbol: design, reference "
                      "combining every ready branch):")
                print("  " + "  ".join(f"{n}: {a:.1f} {b:.1f}" for n, a, b in left_out))
            equal = [(rec["symbol"], rec["mer"], mer_db(rec["equal"][rec["data"]],
                                                        rec["sent"][rec["data"]] * eq_ref.OUT_ONE))
                     for rec in expected if "mer" in rec and "equal" in rec]
            if equal:
                print("MER in dB of combined symbols (symbol: design, reference with equal "
                      "weights):")
                print("  " + "  ".join(f"{n}: {a:.1f} {b:.1f}" for n, a, b in equal))
            ratios = [rec["weights"][0] / rec["weights"][1] for rec in expected
                      if len(rec.get("weights", {})) > 1]
            if ratios:
                print(f"reference weight ratio A / B: {min(ratios):.2f} to {max(ratios):.2f}")
            known = [(rec["symbol"], rec["mer"], rec["mer_known"]) for rec in expected
                     if "mer_known" in rec]
            if known:
                print("MER in dB (symbol: design, receiver that knows the channel):")
                print("  " + "  ".join(f"{n}: {a:.1f} {b:.1f}" for n, a, b in known))
            low = min(m[1] for m in mer)
            print(f"lowest MER of the design: {low:.2f} dB")

    def check_packet(self, packet, rec):
        count = self.s.count
        symbol = rec["symbol"]
        if len(packet) != count:
            self.error(f"symbol {symbol}: {len(packet)} beats, {count} expected")
            return
        tdata = np.array([b[1] for b in packet], dtype=object)
        tuser = np.array([b[2] for b in packet], dtype=object)
        tlast = np.array([b[3] for b in packet])
        index = np.array([(u >> 16) & 0x1FFF for u in tuser], dtype=np.int64)
        shift = np.array([(u >> 29) & 0xFFF for u in tuser], dtype=np.int64)
        shift = np.where(shift >= 2048, shift - 4096, shift)
        disc = np.array([(u >> 41) & 1 for u in tuser])
        if not np.array_equal(index, np.arange(count)):
            self.error(f"symbol {symbol}: carrier indices out of order")
        if not np.array_equal(tlast, (np.arange(count) == count - 1).astype(int)):
            self.error(f"symbol {symbol}: TLAST misplaced")
        if np.any(shift != rec["shift"]):
            self.error(f"symbol {symbol}: window shift field {shift[0]}, {rec['shift']} expected")
        if np.any(disc != rec["disc_expected"]):
            self.error(f"symbol {symbol}: discontinuity {disc[0]}, {rec['disc_expected']} expected")
        if any(d >> 44 for d in tdata):
            self.error(f"symbol {symbol}: TDATA[63:44] not zero")

        def signed16(v):
            return v - 65536 if v >= 32768 else v
        out_i = np.array([signed16(d & 0xFFFF) for d in tdata], dtype=float)
        out_q = np.array([signed16((d >> 16) & 0xFFFF) for d in tdata], dtype=float)
        csi = np.array([(d >> 32) & 0xFFF for d in tdata], dtype=float)
        z_i, z_q, csi_ref, z, precision, spread = rec["expected"]
        ideal = rec["sent"] * eq_ref.OUT_ONE
        data = rec["data"]
        rec["mer"] = mer_db(out_i[data] + 1j * out_q[data], ideal[data])
        rec["mer_ref"] = mer_db(z[data], ideal[data])
        rec["mer_plain"] = mer_db(rec["plain"][data], ideal[data])
        rec["mer_all"] = mer_db(rec["all_ready"][data], ideal[data])
        if rec["mer"] < rec["mer_ref"] - 0.2:
            self.error(f"symbol {symbol}: MER {rec['mer']:.2f} dB, reference {rec['mer_ref']:.2f} dB")
        margin = getattr(self.s, "known_margin", None)
        if margin is not None:
            # Maximal-ratio combining with the true channels and noise powers
            ratio = sum(w * z for z, w in rec["known"].values())
            ratio = ratio / sum(w for _, w in rec["known"].values())
            rec["mer_known"] = mer_db(ratio[data] * eq_ref.OUT_ONE, ideal[data])
            if rec["mer"] < rec["mer_known"] - margin:
                self.error(f"symbol {symbol}: MER {rec['mer']:.2f} dB, known channel "
                           f"{rec['mer_known']:.2f} dB")
        bound = eq_ref.tolerance(np.abs(z), precision, spread)
        bound_csi = eq_ref.tolerance_csi(csi_ref, precision)
        ratio = np.maximum.reduce([np.abs(out_i - z_i) / bound, np.abs(out_q - z_q) / bound,
                                   np.abs(csi - csi_ref) / bound_csi])
        rec["worst"] = float(ratio.max())
        bad = np.nonzero(ratio > 1)[0]
        for k in bad[:5]:
            self.error(f"symbol {symbol} carrier {k}: I {out_i[k]:.0f} Q {out_q[k]:.0f} "
                       f"CSI {csi[k]:.0f}, expected {z_i[k]:.0f} {z_q[k]:.0f} {csi_ref[k]:.0f} "
                       f"(bound {bound[k]:.1f}, CSI {bound_csi[k]:.1f})")
        if len(bad):
            self.error(f"symbol {symbol}: {len(bad)} carriers outside the bound")

    def check_truth(self):
        """Every packet of a symbol that the scenario names, against the true
        combined SNR of its branches, whatever the reference expects."""
        truth = getattr(self.s, "csi_truth", None)
        if truth is None:
            return
        self.truth_ratios = []
        by_symbol = {rec["symbol"]: rec for rec in self.s.passes}
        for packet in self.packets:
            rec = by_symbol.get(packet[0][2] & 0xFFFF)
            if rec is None or not truth(rec["symbol"]) or len(packet) != self.s.count:
                continue
            csi = np.array([(b[1] >> 32) & 0xFFF for b in packet], dtype=float)
            self.check_csi_truth(rec, csi[rec["data"]], rec["data"])
        print("median CSI over that of the true SNR (symbol: ratio):")
        print("  " + "  ".join(f"{n}: {r:.2f}" for n, r in self.truth_ratios))
        if not self.truth_ratios:
            self.error("no packet to compare with the true SNR")

    def check_csi_truth(self, rec, csi, data):
        """Median of CSI over the CSI of the true combined SNR, on the data
        carriers that do not saturate, within CSI_TRUTH_FACTOR either way."""
        snr = 10 ** (SNR_DB / 10) * (self.s.boost / 1024.0) ** 2
        power = sum(known[1] for known in rec["known"].values()) * snr
        true_csi = np.minimum(np.floor(power * rec["csi_scale"] / 2.0 ** eq_ref.CSI_FRAC),
                              eq_ref.CSI_MAX)
        if np.ndim(true_csi) == 0:
            true_csi = np.full(data.size, true_csi)
        true_csi = true_csi[data]
        keep = (true_csi < eq_ref.CSI_MAX) & (true_csi > 0)
        if not np.any(keep):
            self.error(f"symbol {rec['symbol']}: no carrier to compare CSI with the true SNR")
            return
        ratio = float(np.median(csi[keep] / true_csi[keep]))
        self.truth_ratios.append((rec["symbol"], ratio))
        if not 1 / CSI_TRUTH_FACTOR <= ratio <= CSI_TRUTH_FACTOR:
            self.error(f"symbol {rec['symbol']}: CSI {ratio:.3f} times that of the true SNR")

    def check_events(self, counts):
        got = {name: 0 for name in counts}
        for _, name in self.log["V"]:
            got[name] += 1
        print("events:", got)
        if got != counts:
            self.error(f"event counts {got}, expected {counts}")

    def check_grid(self, expected):
        transfers = []
        for beat in self.log["G"]:
            if beat[1] == 0:
                transfers.append([])
            if transfers:
                transfers[-1].append(beat)
        complete = [t for t in transfers if len(t) == eq_ref.GRID_N and t[-1][5] == 1]
        interrupts = sorted(self.log["RS"] + self.log["RR"])
        usable = []
        for rec, words in expected:
            end = rec["start"] + len(rec["carriers"]) * self.s.count
            if any(end <= r <= end + 4000 for r in interrupts):
                continue
            usable.append((rec, words))
        starts = sorted(rec["start"] for rec in self.s.passes)
        owner = {}
        for transfer in complete:
            before = [c for c in starts if c < transfer[0][0]]
            owner.setdefault(before[-1] if before else None, []).append(transfer)
        matched = 0
        skipped = 0
        busy_until = -1
        for rec, (words, bound) in usable:
            candidates = owner.get(rec["start"], [])
            # A pass that starts while the previous transfer runs sends none
            if busy_until >= rec["start"] - 2:
                if abs(busy_until - rec["start"]) < self.MARGIN:
                    self.error(f"symbol {rec['symbol']}: grid transfer ends too close to the pass")
                if candidates:
                    self.error(f"symbol {rec['symbol']}: grid transfer during the previous one")
                skipped += 1
                continue
            if len(candidates) != 1:
                self.error(f"symbol {rec['symbol']}: {len(candidates)} grid transfers")
                continue
            transfer = candidates[0]
            busy_until = transfer[-1][0]
            got = np.array([[b[2], b[3]] for b in transfer], dtype=np.int64)
            index = np.array([b[1] for b in transfer])
            exponent = {b[4] for b in transfer}
            reference = rec["carriers"][rec["primary"]]["exponent"]
            if not np.array_equal(index, np.arange(eq_ref.GRID_N)):
                self.error(f"symbol {rec['symbol']}: grid indices out of order")
            if exponent != {reference}:
                self.error(f"symbol {rec['symbol']}: grid exponent {exponent}, {reference} expected")
            # Words read after the next pass has started come from a store that
            # pass has already changed, so they are not compared
            later = [c for c in starts if c > rec["start"]]
            cycles = np.array([b[0] for b in transfer])
            read = cycles < (later[0] if later else cycles[-1] + 1)
            if not np.all(read):
                print(f"symbol {rec['symbol']}: {np.count_nonzero(~read)} grid words read "
                      f"after the next pass started, not compared")
            bad = np.nonzero(read & np.any(np.abs(got - words) > bound[:, None], axis=1))[0]
            if len(bad):
                g = bad[0]
                self.error(f"symbol {rec['symbol']}: {len(bad)} grid words differ, first {g}: "
                           f"{got[g].tolist()} expected {words[g].tolist()} within {bound[g]:.1f}")
            turned = bound > 0
            if np.any(turned):
                ratio = np.max(np.abs(got - words)[turned] / bound[turned, None])
                self.grid_worst = max(getattr(self, "grid_worst", 0.0), float(ratio))
            matched += 1
        extra = len(complete) - matched
        if extra > sum(1 for rec, _ in expected) - len(usable):
            self.error(f"{len(complete)} complete grid transfers, {len(usable)} expected")
        print(f"grid transfers checked: {matched}, skipped while busy: {skipped}, "
              f"worst turned word error / bound: {getattr(self, 'grid_worst', 0.0):.3f}")
        self.grid_skipped = skipped


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default="build/eq")
    args = parser.parse_args()

    build, seed = SCENARIOS[args.test]
    work = os.path.join(args.build, args.test)
    os.makedirs(work, exist_ok=True)
    scenario = build(seed)
    stim = os.path.join(work, "stim.txt")
    out = os.path.join(work, "sim.log")
    scenario.write(stim)
    run = subprocess.run([args.sim, f"+stim={stim}", f"+out={out}",
                          "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                         capture_output=True, text=True)
    print(run.stdout[-3000:], run.stderr[-3000:])
    if run.returncode != 0:
        print(f"ERROR: simulation exit {run.returncode}")
        return 1
    if "%Error" in run.stdout or "%Error" in run.stderr or "ERROR" in run.stdout:
        print("ERROR: simulation reported errors")
        return 1
    log = read_log(out)
    log["path"] = out
    if log["END"] is None:
        print("ERROR: simulation log incomplete")
        return 1
    checker = Checker(scenario, log)
    checker.run()
    raises = [int(line.split()[-1]) for line in run.stdout.splitlines()
              if line.startswith("rotator exponent raises")]
    if not raises:
        checker.error("no count of rotator exponent raises in the simulation output")
    elif raises[0] < getattr(scenario, "minimum_raises", 0):
        checker.error(f"{raises[0]} rotator exponent raises, the test needs some")
    else:
        print(f"rotator exponent raises: {raises[0]}")
    latency = [int(line.split()[-1]) for line in run.stdout.splitlines()
               if line.startswith("noise update latency")]
    if not latency:
        checker.error("no noise update latency in the simulation output")
    elif latency[0] > NOISE_LATENCY_MAX:
        checker.error(f"noise update ended {latency[0]} cycles after the last beat")
    else:
        print(f"noise update latency: {latency[0]} cycles (limit {NOISE_LATENCY_MAX})")
    if checker.errors:
        print(f"ERROR: {len(checker.errors)} errors")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
