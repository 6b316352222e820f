# =============================================================================
# sync.py : closed-loop synchronization model, one transaction per symbol
# =============================================================================
import dataclasses

import numpy as np

from . import ddc
from . import ofdm
from .equalizer import Equalizer

SEARCH, FREQ, PHASE, TRACK, LOCKED = range(5)
STATE_NAMES = ["SEARCH", "FREQ", "PHASE", "TRACK", "LOCKED"]
PAIRS = [(m, g) for m in range(3) for g in range(4)]
MAINLOBE = 2.0  # samples around the strongest path treated as that path


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Gains:
    t_kp: float = 0.5        # timing proportional, per symbol
    t_kd: float = 0.5        # timing differential into the Farrow rate
    c_kp: float = 0.5        # carrier proportional
    c_ki: float = 0.25       # carrier integral
    r_k: float = 0.25        # guard centering, share of the offset per symbol


@dataclasses.dataclass
class Settings:
    if_word: int = ofdm.IF_WORD
    threshold: float = 4.0   # peak against the mean metric of its period
    floor: float = 0.2       # absolute floor of the normalized peak
    confirm: int = 3
    average: int = 2         # log2 of pulse centres averaged
    search_range: int = 16   # integer carrier offset, carrier spacings
    gain_acq: Gains = dataclasses.field(default_factory=Gains)
    gain_trk: Gains = dataclasses.field(
        default_factory=lambda: Gains(t_kp=0.5, t_kd=0.25, c_kp=0.25, c_ki=0.06, r_k=0.1))
    hold_window: bool = False  # every loop gain zero
    delay: int = 2
    slope_average: int = 4
    rate_limit_ppm: float = 60.0
    gc_threshold: float = 0.1  # significant path power against the strongest
    r_step_limit: float = 4.0  # samples per symbol
    phase_votes: int = 1
    terr_thr: float = 0.25   # samples
    cerr_thr: float = 0.25   # radians
    energy_thr: float = 1.5
    lock_count: int = 3
    loss_count: int = 8
    hysteresis: float = 4.0  # loss thresholds against the lock thresholds


@dataclasses.dataclass
class Window:
    number: int
    state: int
    mode: int
    guard: int
    start_adc: float         # first sample, ADC samples from the file start
    shift: int
    acc: float               # A(n), samples
    terr: float = float("nan")
    cerr: float = float("nan")
    carriers: np.ndarray = None
    csi: np.ndarray = None
    output: bool = False


# -----------------------------------------------------------------------------
# Acquisition
# -----------------------------------------------------------------------------
def pair_metric(r, n, ng):
    """Normalized guard correlation over ng products ending at each sample."""
    c = np.zeros(r.size, dtype=complex)
    e = np.zeros(r.size)
    c[n:] = r[n:] * np.conj(r[:-n])
    e[n:] = 0.5 * (np.abs(r[n:]) ** 2 + np.abs(r[:-n]) ** 2)
    cs = np.concatenate([[0], np.cumsum(c)])
    es = np.concatenate([[0], np.cumsum(e)])
    p = np.zeros(r.size, dtype=complex)
    en = np.zeros(r.size)
    p[ng - 1:] = cs[ng:] - cs[:-ng]
    en[ng - 1:] = es[ng:] - es[:-ng]
    valid = np.arange(r.size) >= n + ng
    metric = np.where(valid, np.abs(p) / np.maximum(en, 1e-30), 0.0)
    return p, metric


def acquire(r, settings):
    """Earliest confirmed pair: (sample index, mode, guard, centre, frac)."""
    candidates = []
    for mode, guard in PAIRS:
        n = ofdm.fft_size(mode)
        ng = ofdm.guard_len(mode, guard)
        period = n + ng
        p, metric = pair_metric(r, n, ng)
        blocks = r.size // period
        run = 0
        history = []
        for b in range(-(-(n + 2 * ng) // period), blocks):
            seg = metric[b * period:(b + 1) * period]
            peak = int(np.argmax(seg))
            value = seg[peak]
            good = value >= max(settings.floor, settings.threshold * np.mean(seg))
            if history and good and history[-1][2]:
                move = (peak - history[-1][0] + period // 2) % period - period // 2
                run = run + 1 if abs(move) <= max(2, ng // 4) else 0
            elif not good:
                run = 0
            history.append((peak, value, good, b))
            if run + 1 >= settings.confirm:
                time = (b + 1) * period
                recent = history[-settings.confirm:]
                score = np.mean([h[1] for h in recent])
                candidates.append((time, -score, mode, guard, recent, p, metric, period))
                break
    if not candidates:
        return None
    first = min(c[0] for c in candidates)
    tied = [c for c in candidates if c[0] <= first]
    time, _, mode, guard, recent, p, metric, period = min(tied, key=lambda c: c[1])

    count = min(len(recent), 1 << settings.average)
    centres = []
    corr = 0j
    for peak, value, _, b in recent[-count:]:
        index = b * period + peak
        lo = index
        while lo > 0 and metric[lo - 1] >= 0.5 * value:
            lo -= 1
        hi = index
        while hi < metric.size - 1 and metric[hi + 1] >= 0.5 * value:
            hi += 1
        centre = 0.5 * (lo + hi)
        centres.append(centre - b * period)
        corr += p[int(round(centre))]
    ref = np.mean(centres)
    last_block = recent[-1][3]
    centre = ref + last_block * period
    frac = np.angle(corr) / (2 * np.pi)
    return time, mode, guard, centre, frac


# -----------------------------------------------------------------------------
# Pilot measurements
# -----------------------------------------------------------------------------
def wrap(angle):
    return (angle + np.pi) % (2 * np.pi) - np.pi


def slope_weights(count):
    i = np.arange(1, count + 1)
    return i * (count + 1 - i) * 6.0 / (count * (count + 1) * (count + 2))


def timing_error(carriers, cfg, mode, guard, symbol, phase, r=0.0):
    n = ofdm.fft_size(mode)
    ng = ofdm.guard_len(mode, guard)
    sp = np.flatnonzero(ofdm.sp_mask(cfg, mode, symbol, phase))
    signs = np.sign(ofdm.pilot_values(cfg, mode)[sp])
    pilots = carriers[sp] * signs
    diff = np.angle(pilots[1:] * np.conj(pilots[:-1]))
    theta_r = 2 * np.pi * (ng / 2 + r) * cfg.spacing / n
    terms = wrap(diff + theta_r)
    slope = np.sum(slope_weights(terms.size) * terms)
    return slope * n / (2 * np.pi * cfg.spacing)


def pattern_energy(carriers, cfg, mode, symbol):
    energy = np.array([np.sum(np.abs(carriers[ofdm.sp_mask(cfg, mode, symbol, p)]) ** 2)
                       for p in range(cfg.period)])
    return energy


def delay_profile(store, cfg, mode, threshold):
    """First and last significant paths, samples from the strongest."""
    size = 2048
    power = np.abs(np.fft.ifft(store, size)) ** 2
    strongest = int(np.argmax(power))
    offsets = (np.flatnonzero(power >= threshold * power[strongest]) - strongest
               + size // 2) % size - size // 2
    delays = offsets * ofdm.fft_size(mode) / (cfg.shift * size)
    delays[np.abs(delays) <= MAINLOBE] = 0.0
    return delays.min(), delays.max()


def integer_offset(bins_now, bins_prev, cfg, mode, search):
    n = ofdm.fft_size(mode)
    cp_bins = (ofdm.carrier_offsets(mode)[cfg.cp[mode]])
    best, best_metric = 0, -1.0
    for offset in range(-search, search + 1):
        index = (cp_bins + offset) % n
        metric = abs(np.sum(bins_now[index] * np.conj(bins_prev[index])))
        if metric > best_metric:
            best, best_metric = offset, metric
    return best


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
class SyncModel:
    """Down-converter, window generator, pilots, loops and equalizer."""

    def __init__(self, adc, cfg=None, settings=None):
        self.cfg = cfg or ofdm.default_pilot_config()
        self.s = settings or Settings()
        self.z2 = ddc.mix_decimate(adc, self.s.if_word)
        self.out = np.zeros(self.z2.size // 2 + 16, dtype=complex)
        self.nco_start = [0]
        self.nco_phase = [0.0]
        self.nco_corr = [0.0]
        self.j = 0
        self.position = 2.0
        self.rate = 0.0
        self.windows = []
        self.trace = []

    # Timeline --------------------------------------------------------------
    def rotation(self, index):
        starts = np.array(self.nco_start)
        seg = np.searchsorted(starts, index, side="right") - 1
        phase = (np.array(self.nco_phase)[seg]
                 + np.array(self.nco_corr)[seg] * 4 * (index - starts[seg]) / 2 ** 32)
        return np.exp(-2j * np.pi * phase)

    def set_nco(self, corr):
        index = int(np.floor(self.position))
        phase = self.nco_phase[-1] + self.nco_corr[-1] * 4 * (index - self.nco_start[-1]) / 2 ** 32
        self.nco_start.append(index)
        self.nco_phase.append(phase)
        self.nco_corr.append(corr)

    def advance(self, end):
        """Produce corrected-timeline samples up to index end (exclusive)."""
        count = end - self.j
        if count <= 0:
            return count >= 0
        inc = 2.0 * (1 + self.rate * 2.0 ** -32)
        position = self.position + inc * np.arange(count)
        if position[-1] + 3 >= self.z2.size:
            return False
        lo = int(np.floor(position[0])) - 1
        hi = int(np.floor(position[-1])) + 3
        local = self.z2[lo:hi] * self.rotation(np.arange(lo, hi))
        self.out[self.j:end] = ddc.farrow_cubic(local, position - lo)
        self.j = end
        self.position += inc * count
        return True

    # Main loop ---------------------------------------------------------------
    def run(self, max_windows=None):
        s = self.s
        longest = (8192 + 2048) * (s.confirm + 2)
        if not self.advance(min(longest, self.z2.size // 2 - 8)):
            self.advance(self.z2.size // 2 - 8)
        found = acquire(self.out[:self.j], s)
        if found is None:
            self.acquired = None
            return self.windows
        time, mode, guard, centre, frac = found
        self.acquired = (time, mode, guard)
        n = ofdm.fft_size(mode)
        ng = ofdm.guard_len(mode, guard)
        period = n + ng
        lsb = ofdm.spacing_lsb(mode)

        # Rewind to the confirmation and load the fractional offset
        self.position = 2.0 + 2.0 * time
        self.j = time
        corr = round(frac * lsb)
        self.set_nco(corr)
        start = centre + 1 + ng / 2
        while start < time:
            start += period
        start = int(round(start))

        state = FREQ
        phase = 0
        phase_votes = []
        clean_from = 0
        acc = 0.0
        applied = []          # (shift + step) per boundary, samples
        pending = None        # command for the next boundary
        carrier_prev = None
        bins_prev = None
        cerr_prev = 0.0
        ol_hist = []
        rate_effect = 0.0
        r = 0.0
        profiles = []
        good = 0
        bad = 0
        eq = Equalizer(self.cfg, mode)
        number = 0
        while max_windows is None or number < max_windows:
            if not self.advance(start + n):
                break
            window = self.out[start:start + n]
            bins = np.fft.fft(window) / np.sqrt(ofdm.num_carriers(mode))
            carriers = bins[ofdm.carrier_bins(mode)]
            start_position = self.position - (self.j - start) * 2.0 * (1 + self.rate * 2.0 ** -32)
            record = Window(number, state, mode, guard, 4 * start_position,
                            applied[-1][0] if applied else 0, acc)

            # Boundary: apply the command of the previous symbol
            shift, step = 0, 0
            if pending is not None:
                shift, step, rate, nco = pending
                shift = max(shift, -ng)
                self.rate = rate
                if nco != self.nco_corr[-1]:
                    self.set_nco(nco)
            self.position += 2.0 * step / 4096
            applied.append((shift, step))
            acc_next = acc + shift + step / 4096
            next_start = start + n + ng + shift
            pending = None

            # Measurements of this symbol
            gains = s.gain_trk if state == LOCKED else s.gain_acq
            if s.hold_window:
                gains = Gains(0, 0, 0, 0, 0)
            nco = self.nco_corr[-1]
            if state == FREQ:
                if bins_prev is not None:
                    offset = integer_offset(bins, bins_prev, self.cfg, mode, s.search_range)
                    pending = (0, 0, self.rate, nco + offset * lsb)
                    clean_from = number + 2
                    state = PHASE
            elif state == PHASE:
                if number >= clean_from:
                    energy = pattern_energy(carriers, self.cfg, mode, number)
                    phase_votes.append(int(np.argmax(energy)))
                    if len(phase_votes) >= s.phase_votes and \
                            len(set(phase_votes[-s.phase_votes:])) == 1:
                        phase = phase_votes[-1]
                        state = TRACK
            else:
                terr = timing_error(carriers, self.cfg, mode, guard, number, phase, r)
                ramp = np.exp(2j * np.pi * ofdm.carrier_offsets(mode) * (ng / 2 - acc) / n)
                rotated = carriers * ramp
                cp = self.cfg.cp[mode]
                cerr = 0.0
                if carrier_prev is not None:
                    cerr = float(np.angle(np.sum(rotated[cp] * np.conj(carrier_prev[cp]))))
                energy = pattern_energy(carriers, self.cfg, mode, number)
                ratio = energy[phase] / max(np.mean(np.delete(energy, phase)), 1e-30)
                record.terr, record.cerr = terr, cerr

                # Timing loop with Smith predictor and rate estimator
                in_flight = sum(a + b / 4096 for a, b in applied[-(s.delay - 1):]) if s.delay > 1 else 0
                predicted = terr + in_flight
                command = -gains.t_kp * predicted
                total = int(round(command * 4096))
                cmd_shift = (total + 2048) >> 12
                cmd_step = total - cmd_shift * 4096
                ol_hist.append(terr - r - acc - rate_effect)
                rate = self.rate
                if len(ol_hist) > s.slope_average:
                    slope = (ol_hist[-1] - ol_hist[-1 - s.slope_average]) / s.slope_average
                    limit = s.rate_limit_ppm * 1e-6 * 2 ** 32
                    target = -slope / period * 2 ** 32
                    if abs(target) <= limit:
                        rate = self.rate + gains.t_kd * (target - self.rate)

                # Carrier PI in velocity form
                nu = cerr / (2 * np.pi) * n / period
                nu_prev = cerr_prev / (2 * np.pi) * n / period
                nco_next = nco + (gains.c_kp * (nu - nu_prev) + gains.c_ki * nu) * lsb
                cerr_prev = cerr
                pending = (cmd_shift, cmd_step, rate, nco_next)

                # Lock detectors
                ok = abs(terr) < s.terr_thr and abs(cerr) < s.cerr_thr and ratio > s.energy_thr
                fail = (abs(terr) > s.hysteresis * s.terr_thr or abs(cerr) > s.hysteresis * s.cerr_thr
                        or ratio < s.energy_thr)
                good = good + 1 if ok else 0
                bad = bad + 1 if fail else 0
                if state == TRACK and good >= s.lock_count:
                    state = LOCKED
                elif state == LOCKED and bad >= s.loss_count:
                    state = SEARCH

                # Equalizer
                eq.update(rotated, number, phase)
                if eq.ready:
                    profiles.append(delay_profile(eq.store, self.cfg, mode, s.gc_threshold))
                    recent = np.array(profiles[-self.cfg.period:])
                    steady = (len(recent) == self.cfg.period
                              and np.ptp(recent, axis=0).max() <= MAINLOBE)
                    if steady:
                        first, last = profiles[-1]
                        move = gains.r_k * (-(first + last) / 2 - r)
                        r += float(np.clip(move, -s.r_step_limit, s.r_step_limit))
                        self.trace.append((number, first, last, r))
                if state == LOCKED and eq.ready:
                    record.carriers, record.csi = eq.equalize(rotated)
                    record.output = True
                carrier_prev = rotated
            record.state = state
            self.windows.append(record)
            if state == SEARCH:
                break
            bins_prev = bins
            acc = acc_next
            rate_effect += self.rate * 2.0 ** -32 * period
            start = next_start
            number += 1
        return self.windows
