# =============================================================================
# sync.py : closed-loop synchronization model, one transaction per symbol
# =============================================================================
import dataclasses

import numpy as np

from . import ddc
from . import ofdm
from .equalizer import BranchEqualizer

SEARCH, FREQ, PHASE, TRACK, LOCKED = range(5)
STATE_NAMES = ["SEARCH", "FREQ", "PHASE", "TRACK", "LOCKED"]
PAIRS = [(m, g) for m in range(3) for g in range(4)]


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Gains:
    t_kp: float = 0.75       # timing proportional, per symbol
    t_kd: float = 0.5        # Farrow rate, share of the remaining rate error
    c_kp: float = 0.0625     # carrier proportional
    c_ki: float = 0.25       # carrier integral
    r_k: float = 0.5         # guard centering


@dataclasses.dataclass
class Settings:
    if_word: int = ofdm.IF_WORD
    acq_factor: float = 0.5  # valid peak against the largest last peak of all pairs
    floor: float = 0.2       # absolute floor of the normalized peak
    confirm: int = 3
    average: int = 2         # log2 of pulse centres averaged
    search_range: int = 16   # integer carrier offset, carrier spacings
    gain_acq: Gains = dataclasses.field(default_factory=Gains)
    gain_trk: Gains = dataclasses.field(
        default_factory=lambda: Gains(t_kp=0.5, t_kd=0.25, c_kp=0.03125, c_ki=0.1875,
                                      r_k=0.0625))
    hold_window: bool = False  # timing gains zero, lock thresholds open
    delay: int = 2
    slope_entries: int = 16
    gc_threshold: float = 0.0625  # significant path power against the strongest
    terr_thr: float = 2.0    # samples
    cerr_thr: float = 2 * np.pi / 32  # radians
    energy_thr: float = 1.25
    lock_count: int = 2
    loss_count: int = 8
    timeouts: tuple = (None, 4, 5, 16, None)
    jump_thr: float = 8.0    # samples, open-loop slope against its average
    hold_symbols: int = 8    # guard centering held after a jump


class LockDetector:
    """Consecutive good symbols to lock, consecutive bad ones to unlock."""

    def __init__(self, settings):
        self.s = settings
        self.clear()

    def clear(self):
        self.locked = False
        self.count = 0

    def update(self, good, bad):
        if self.locked:
            self.count = self.count + 1 if bad else 0
            if self.count >= max(1, self.s.loss_count):
                self.locked, self.count = False, 0
        else:
            self.count = self.count + 1 if good else 0
            if self.count >= max(1, self.s.lock_count):
                self.locked, self.count = True, 0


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
    """Earliest confirmed pair: (sample index, mode, guard, centre, frac).

    A peak is valid when it reaches the threshold factor times the largest last
    peak of all pairs, so the threshold follows the signal.
    """
    events = []
    metrics = {}
    for mode, guard in PAIRS:
        n = ofdm.fft_size(mode)
        ng = ofdm.guard_len(mode, guard)
        period = n + ng
        p, metric = pair_metric(r, n, ng)
        metrics[(mode, guard)] = (p, metric, period)
        for b in range(-(-(n + 2 * ng) // period), r.size // period):
            seg = metric[b * period:(b + 1) * period]
            peak = int(np.argmax(seg))
            events.append(((b + 1) * period, mode, guard, b, peak, float(seg[peak])))
    events.sort()

    last = {}
    history = {pair: [] for pair in PAIRS}
    run = {pair: 0 for pair in PAIRS}
    candidates = []
    done = set()
    for time, mode, guard, b, peak, value in events:
        pair = (mode, guard)
        largest = max(last.values()) if last else 0.0
        last[pair] = value
        if pair in done:
            continue
        p, metric, period = metrics[pair]
        ng = ofdm.guard_len(mode, guard)
        good = value >= max(settings.floor, settings.acq_factor * largest)
        previous = history[pair]
        if previous and good and previous[-1][2]:
            move = (peak - previous[-1][0] + period // 2) % period - period // 2
            run[pair] = run[pair] + 1 if abs(move) <= max(2, ng // 4) else 0
        elif not good:
            run[pair] = 0
        previous.append((peak, value, good, b))
        if run[pair] + 1 >= settings.confirm:
            recent = previous[-settings.confirm:]
            score = np.mean([h[1] for h in recent])
            candidates.append((time, -score, mode, guard, recent, p, metric, period))
            done.add(pair)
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
    """Significant paths in samples from the strongest, within half the profile span."""
    size = 2048
    power = np.abs(np.fft.ifft(store, size) * size) ** 2
    strongest = int(np.argmax(power))
    offsets = (np.flatnonzero(power >= threshold * power[strongest]) - strongest
               + size // 2) % size - size // 2
    scale = (1 << mode) / cfg.shift
    return [round(o * scale) for o in offsets]


def guard_coherence(samples, lo, hi, n):
    """Normalized lag-n correlation of samples lo to hi (exclusive)."""
    lo, hi = int(round(lo)), int(round(hi))
    if lo < 0 or hi + n > samples.size or hi <= lo:
        return 0.0
    a = samples[lo:hi]
    b = samples[lo + n:hi + n]
    energy = 0.5 * np.sum(np.abs(a) ** 2 + np.abs(b) ** 2)
    return float(np.abs(np.sum(a * np.conj(b))) / max(energy, 1e-30))


def resolve_sides(offsets, samples, guard_start, n, ng, span):
    """Place every path whose side the profile leaves open.

    The profile repeats every span samples. A path at o can also be at o - span
    or o + span when that lies within the guard. The guard correlation tells the
    two apart: only a path after the strongest one correlates just after the
    strongest path's guard, and only one before it just before that guard.
    """
    placed = []
    for o in offsets:
        other = o - span if o > 0 else o + span
        if o == 0 or abs(other) > ng:
            placed.append(o)
            continue
        late, early = (o, other) if o > 0 else (other, o)
        after = guard_coherence(samples, guard_start + ng, guard_start + ng + late, n)
        before = guard_coherence(samples, guard_start + early, guard_start, n)
        placed.append(late if after >= before else early)
    return min(placed), max(placed)


def integer_offset(carriers, cfg, mode, search):
    """Offset whose continual-pilot positions hold the largest magnitude sum."""
    num = carriers.size
    table = cfg.cp[mode]
    metric = []
    for offset in range(-search, search + 1):
        index = table + offset
        index = index[(index >= 0) & (index < num)]
        metric.append(np.sum(np.abs(carriers[index])))
    return int(np.argmax(metric)) - search


def energy_ratio(carriers, cfg, mode, symbol, phase):
    """Mean scattered-pilot power over the mean power of the other carriers."""
    power = np.abs(carriers) ** 2
    sp = ofdm.sp_mask(cfg, mode, symbol, phase)
    other = ~sp & ~ofdm.cp_mask(cfg, mode)
    return np.mean(power[sp]) / max(np.mean(power[other]), 1e-30)


def carrier_error(rotated, previous, table):
    """Mean wrapped phase change of the continual pilots."""
    return float(np.mean(np.angle(rotated[table] * np.conj(previous[table]))))


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
class SyncModel:
    """Down-converter, window generator, pilots, loops and equalizer."""

    # Per-symbol measurements, replaced by combine.DualModel in variant D
    measure_timing = staticmethod(timing_error)
    measure_offset = staticmethod(integer_offset)
    measure_pattern = staticmethod(pattern_energy)
    measure_energy = staticmethod(energy_ratio)
    measure_carrier = staticmethod(carrier_error)

    def make_equalizer(self, cfg, mode):
        return BranchEqualizer(cfg, mode, 1, lambda: [0])

    def __init__(self, adc, cfg=None, settings=None):
        self.cfg = cfg or ofdm.default_pilot_config()
        self.s = settings or Settings()
        adcs = adc if isinstance(adc, (list, tuple)) else [adc]
        self.z2s = [ddc.mix_decimate(a, self.s.if_word) for a in adcs]
        self.outs = [np.zeros(z.size // 2 + 16, dtype=complex) for z in self.z2s]
        self.z2 = self.z2s[0]
        self.out = self.outs[0]
        self.nco_start = [0]
        self.nco_phase = [0.0]
        self.nco_corr = [0.0]
        self.j = 0
        self.position = 2.0
        self.rate = 0.0
        self.windows = []
        self.keep_raw = False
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
        turn = self.rotation(np.arange(lo, hi))
        for z2, out in zip(self.z2s, self.outs):
            out[self.j:end] = ddc.farrow_cubic(z2[lo:hi] * turn, position - lo)
        self.j = end
        self.position += inc * count
        return True

    def window_carriers(self, start, carriers, mode):
        """Carriers the measurements see, one branch here."""
        return carriers

    def at_boundary(self, nco):
        """NCO correction after the configuration landing at this boundary."""
        return nco

    def loop_gains(self, state):
        return self.s.gain_trk if state == LOCKED else self.s.gain_acq

    # Main loop ---------------------------------------------------------------
    def run(self, max_windows=None, max_runs=4):
        """Acquire and track, reacquiring after every return to SEARCH."""
        self.acquired = None
        self.runs = []
        for _ in range(max_runs):
            if not self.run_once(max_windows):
                break
        return self.windows

    def run_once(self, max_windows):
        s = self.s
        origin = self.j
        self.rate = 0.0
        if self.nco_corr[-1] != 0:
            self.set_nco(0)
        longest = (8192 + 2048) * (s.confirm + 2)
        limit = self.z2.size // 2 - 8
        self.advance(min(origin + longest, limit))
        found = acquire(self.out[origin:self.j], s)
        if found is None:
            return False
        time, mode, guard, centre, frac = found
        time += origin
        centre += origin
        if self.acquired is None:
            self.acquired = (time, mode, guard)
        self.runs.append((time, mode, guard))
        n = ofdm.fft_size(mode)
        ng = ofdm.guard_len(mode, guard)
        period = n + ng
        lsb = ofdm.spacing_lsb(mode)

        # Rewind to the confirmation and load the fractional offset
        self.position -= 2.0 * (self.j - time)
        self.j = time
        self.set_nco(round(frac * lsb))
        start = centre + 1 + ng / 2
        while start < time:
            start += period
        start = int(round(start))

        state = FREQ
        in_state = 0
        phase = 0
        clean_from = 0
        acc = 0.0
        applied = []          # a(m), samples
        corrections = []      # c(m), samples
        rates = [0.0]         # rate after each boundary
        pending = None        # (shift, step, rate, nco, r) for the next boundary
        carrier_prev = None
        moved_prev = None
        jumps = []
        e_abs_prev = None
        slopes = []
        f_prev = 0.0
        r = 0.0
        guard_far = False
        profile_used = False
        profile = None
        detectors = [LockDetector(s) for _ in range(3)]
        eq = self.make_equalizer(self.cfg, mode)
        number = 0
        while max_windows is None or number < max_windows:
            if not self.advance(start + n):
                break
            window = self.out[start:start + n]
            bins = np.fft.fft(window) / np.sqrt(ofdm.num_carriers(mode))
            carriers = self.window_carriers(start, bins[ofdm.carrier_bins(mode)], mode)
            start_position = self.position - (self.j - start) * 2.0 * (1 + self.rate * 2.0 ** -32)
            record = Window(number, state, mode, guard, 4 * start_position,
                            int(round(applied[-1])) if applied else 0, acc)
            record.raw = carriers if self.keep_raw else None
            record.r = r

            # Boundary at the end of this window
            shift, step = 0, 0
            nco = self.nco_corr[-1]
            if pending is not None:
                shift, step, rate, nco, r = pending
                shift = max(shift, -ng)
                self.rate = rate
            nco = self.at_boundary(nco)
            if nco != self.nco_corr[-1]:
                self.set_nco(nco)
            self.position += 2.0 * step / 4096
            applied.append(shift + step / 4096)
            rates.append(self.rate)
            corrections.append(applied[-1] + (ng * rates[-1] + n * rates[-2]) * 2.0 ** -32)
            next_start = start + n + ng + shift
            pending = None
            in_state += 1

            # Measurements of this symbol
            gains = self.loop_gains(state)
            if s.hold_window:
                gains = dataclasses.replace(gains, t_kp=0.0, t_kd=0.0, r_k=0.0)
            nco = self.nco_corr[-1]
            r_window = record.r
            offsets = ofdm.carrier_offsets(mode)
            rotated = carriers * np.exp(2j * np.pi * offsets * (ng / 2 + r_window) / n)

            # Stored pilots and the previous continual pilots follow the window
            # movement since their symbol, less the move of the set-point, so a
            # store that spans a window shift stays consistent.
            moved = acc + r_window
            if moved_prev is not None and moved != moved_prev:
                turn = np.exp(2j * np.pi * offsets * (moved - moved_prev) / n)
                eq.turn(turn)
                if carrier_prev is not None:
                    carrier_prev = carrier_prev * turn
            moved_prev = moved
            if state == FREQ:
                offset = self.measure_offset(carriers, self.cfg, mode, s.search_range)
                pending = (0, 0, self.rate, nco + offset * lsb, r)
                clean_from = number + 2
                state, in_state = PHASE, 0
            elif state == PHASE:
                if number >= clean_from:
                    energy = self.measure_pattern(carriers, self.cfg, mode, number)
                    phase = int(np.argmax(energy))
                    state, in_state = TRACK, 0
                    for d in detectors:
                        d.clear()
                    slopes, e_abs_prev, f_prev, carrier_prev = [], None, 0.0, None
                    profile = None
                    guard_far = False
                    profile_used = False
            else:
                terr = self.measure_timing(carriers, self.cfg, mode, guard, number, phase, r)
                # No carrier error across a timing discontinuity of this window
                cerr = None
                discontinuity = abs(record.shift) > 8 or (number - 2) in jumps
                if carrier_prev is not None and not discontinuity:
                    cerr = self.measure_carrier(rotated, carrier_prev, self.cfg.cp[mode])
                ratio = self.measure_energy(carriers, self.cfg, mode, number, phase)
                record.terr, record.cerr = terr, cerr if cerr is not None else float("nan")

                # A channel step shows as a jump of the open-loop slope. Its store
                # is mixed, and guard centering holds for the store span plus the
                # lag of the profile.
                e_abs = terr - r
                if e_abs_prev is not None:
                    jump = e_abs - e_abs_prev - corrections[-s.delay]
                    if abs(jump - (np.mean(slopes) if slopes else 0.0)) > s.jump_thr:
                        jumps.append(number)
                mixed = any(number - j < s.hold_symbols for j in jumps)
                record.disc_timing = mixed

                # Guard centering from the profile of the previous symbol
                r_new = r
                if profile is not None and not mixed:
                    first, last = profile
                    goal = float(np.clip(-(first + last) / 2, -ng / 2, ng / 2))
                    guard_far = abs(goal - r) > s.terr_thr
                    # One update moves r by at most N/64, so the next error,
                    # which reads the move before the window follows, stays
                    # inside the estimator's range.
                    move = float(np.clip(gains.r_k * (-(first + last) / 2 - r), -n / 64, n / 64))
                    r_new = float(np.clip(r + move, -ng / 2, ng / 2))
                    self.trace.append((number, first, last, r_new))
                    profile_used = True
                eq.update(rotated, number, phase, record.state == LOCKED)
                profile = None
                if eq.profile_ready and not mixed:
                    paths = delay_profile(eq.store, self.cfg, mode, s.gc_threshold)
                    guard_start = start + r_window - ng / 2
                    profile = resolve_sides(paths, self.out, guard_start, n, ng,
                                            n / self.cfg.shift)

                # Timing controller with Smith predictor
                in_flight = sum(applied[len(applied) - (s.delay - 1):]) if s.delay > 1 else 0.0
                u = -gains.t_kp * (e_abs + r + in_flight) - (r_new - r)
                total = int(np.clip(round(u * 4096), -2048 * 4096, 2047 * 4096))
                cmd_shift = (total + 2048) >> 12
                cmd_step = total - cmd_shift * 4096

                # Farrow rate from the open-loop slope
                rate = self.rate
                if e_abs_prev is not None:
                    slope = e_abs - e_abs_prev - corrections[-s.delay]
                    average = np.mean(slopes) if slopes else 0.0
                    if slopes and abs(slope - average) > 1.0:
                        slope = average
                    slopes = (slopes + [float(np.clip(slope, -2.0, 2.0))])[-s.slope_entries:]
                if slopes:
                    target = -np.mean(slopes) / period * 2 ** 32
                    rate = self.rate + gains.t_kd * (target - self.rate)
                e_abs_prev = e_abs

                # Carrier PI in velocity form
                if cerr is not None:
                    f = cerr / (2 * np.pi) * n / period * lsb
                    nco = nco + gains.c_ki * f + gains.c_kp * (f - f_prev)
                    f_prev = f
                pending = (cmd_shift, cmd_step, rate, nco, r_new)

                # Lock detectors
                # In LOCKED the set-point move of the last boundary is no error
                seen = terr - (r - r_window) if state == LOCKED else terr
                detectors[0].update(abs(seen) <= s.terr_thr, abs(seen) > 2 * s.terr_thr)
                if cerr is not None:
                    detectors[1].update(abs(cerr) <= s.cerr_thr, abs(cerr) > 2 * s.cerr_thr)
                detectors[2].update(ratio >= s.energy_thr, ratio < s.energy_thr * 7 / 8)
                locked = all(d.locked for d in detectors)
                # At guard 1/4 the first windows can lie outside the ISI-free
                # region, so LOCKED waits for a profile there.
                waiting = guard == 0 and not profile_used
                if state == TRACK and locked and not guard_far and not waiting:
                    state, in_state = LOCKED, 0
                elif state == LOCKED and not locked:
                    state = SEARCH

                # Equalizer output
                if record.state == LOCKED and state == LOCKED and eq.ready:
                    record.carriers, record.csi = eq.equalize(rotated)
                    record.output = True
                carrier_prev = rotated
            timeout = s.timeouts[state]
            if timeout is not None and in_state >= timeout and state != SEARCH:
                state = SEARCH
            self.windows.append(record)
            if state == SEARCH:
                self.advance(next_start)
                return True
            acc = acc + shift + step / 4096
            start = next_start
            number += 1
        return False
