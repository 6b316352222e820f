# =============================================================================
# equalizer.py : pilot store, interpolation, one-tap equalizer, MER
# =============================================================================
import functools

import numpy as np

from . import ofdm

# Frequency interpolator
TAPS = 12
FIRST_TAP = -5
PASSBAND = 0.75 * np.pi  # rad per grid step
FIR_SHIFT = 3            # pilot shift of the design, others interpolate linearly


def ls_taps(positions, target):
    """Least-squares taps at grid positions for a flat passband at target."""
    positions = np.asarray(positions, dtype=float)
    gram = 2 * PASSBAND * np.sinc(PASSBAND * (positions[:, None] - positions[None, :]) / np.pi)
    cross = 2 * PASSBAND * np.sinc(PASSBAND * (positions - target) / np.pi)
    return np.linalg.solve(gram, cross)


@functools.lru_cache(maxsize=None)
def interpolator(carriers, shift):
    """First grid index and taps of every carrier.

    The window of a carrier near a band edge is moved inward to stay inside
    the grid, with its own design for the shifted positions.
    """
    size = (carriers - 1) // shift + 1
    first = np.zeros(carriers, dtype=np.int64)
    taps = np.zeros((carriers, TAPS))
    designs = {}
    for k in range(carriers):
        g, c = divmod(k, shift)

        # Grid carriers, and carriers above the last one
        if c == 0:
            first[k] = g
            taps[k, 0] = 1.0
            continue
        if g >= size - 1:
            first[k] = size - 1
            taps[k, 0] = 1.0
            continue
        lo = int(np.clip(g + FIRST_TAP, 0, size - TAPS))
        key = (g - lo, c)
        if key not in designs:
            designs[key] = ls_taps(np.arange(TAPS), g - lo + c / shift)
        first[k] = lo
        taps[k] = designs[key]
    index = first[:, None] + np.arange(TAPS)[None, :]
    return np.minimum(index, size - 1), taps


class Equalizer:
    """Newest pilot of every grid carrier, least-squares FIR in frequency."""

    def __init__(self, cfg, mode):
        self.cfg = cfg
        self.mode = mode
        self.k = np.arange(ofdm.num_carriers(mode))
        self.grid = self.k[self.k % cfg.shift == 0]
        self.store = np.zeros(self.grid.size, dtype=complex)
        self.seen = np.zeros(self.grid.size, dtype=bool)
        self.values = ofdm.pilot_values(cfg, mode)

    def update(self, carriers, symbol, phase):
        sp = ofdm.sp_mask(self.cfg, self.mode, symbol, phase)
        slot = self.k[sp] // self.cfg.shift
        self.store[slot] = carriers[sp] / self.values[sp]
        self.seen[slot] = True

    def turn(self, factor):
        """Turn the stored pilots by a per-carrier phasor."""
        self.store *= factor[self.grid]

    @property
    def ready(self):
        return bool(self.seen.all())

    @property
    def profile_ready(self):
        return self.ready

    def channel(self, r=0.0):
        """Estimate of every carrier, interpolated about the window's half-guard point.

        The store is referred to a point r samples from the window's half-guard
        point. It is turned to that point for the interpolation and back, so the
        passband is centred on the paths that guard centering has placed.
        """
        if self.cfg.shift != FIR_SHIFT:
            position = self.k / self.cfg.shift
            grid = np.arange(self.grid.size)
            return (np.interp(position, grid, self.store.real)
                    + 1j * np.interp(position, grid, self.store.imag))

        index, taps = interpolator(self.k.size, self.cfg.shift)
        turn = np.exp(2j * np.pi * ofdm.carrier_offsets(self.mode) * r
                      / ofdm.fft_size(self.mode))
        centred = self.store * np.conj(turn[self.grid])
        return np.sum(taps * centred[index], axis=1) * turn

    def equalize(self, carriers, r=0.0):
        h = self.channel(r)
        power = np.abs(h) ** 2
        out = carriers * np.conj(h) / np.maximum(power, 1e-30)
        return out, power


def mer_db(received, ideal):
    error = np.sum(np.abs(received - ideal) ** 2)
    return 10 * np.log10(np.sum(np.abs(ideal) ** 2) / max(error, 1e-30))


# -----------------------------------------------------------------------------
# Noise power and maximal-ratio combining over the branches in use
# -----------------------------------------------------------------------------
def warm_up(cfg):
    """Passes a branch store needs before the branch is combined."""
    ratio, rest = divmod(cfg.spacing, cfg.shift)
    return ratio if rest == 0 and 1 <= ratio <= 3 else 4


class NoiseMeter:
    """Pilot residual against the stored observations, smoothed over passes.

    The filter gain falls from 1 to 1/8 as measurements accumulate, and the
    filter is loaded again at measurement P + 1, the first whose stored
    entries were all written in LOCKED. A residual per pilot above eight
    times the smoothed one is an outlier and stays out, unless it is the
    (P + 2)-th in a row, which loads the filter. An outlier with a residual
    below 1/16 of the previous outlier's starts a new row.
    """

    OUTLIER = 16

    def __init__(self, warm):
        self.warm = warm
        self.clear()

    def clear(self):
        self.residual = None
        self.pilots = None
        self.count = 0
        self.outliers = 0
        self.last_outlier = 0.0

    @property
    def measured(self):
        return self.residual is not None

    def update(self, new, old):
        """new and old are the pilots of one pass and the entries they replace."""
        total = np.sum(np.abs(new) ** 2) + np.sum(np.abs(old) ** 2)
        cross = np.abs(np.sum(new * np.conj(old)))
        residual = max(total - 2 * cross, 1e-30)
        if self.measured and residual * self.weight > self.OUTLIER * new.size:
            drop = self.outliers > 0 and 16 * residual < self.last_outlier
            self.outliers = 1 if drop else self.outliers + 1
            self.last_outlier = residual
            if self.outliers <= self.warm + 1:
                return
            self.residual, self.pilots, self.count, self.outliers = \
                residual, float(new.size), 1, 0
            return
        self.outliers = 0
        self.count += 1
        m = self.count if self.count <= self.warm else self.count - self.warm
        gain = 2.0 ** -min(3, int(np.floor(np.log2(m))))
        if self.residual is None:
            self.residual, self.pilots = residual, float(new.size)
        else:
            self.residual += (residual - self.residual) * gain
            self.pilots += (new.size - self.pilots) * gain

    @property
    def weight(self):
        """1 / sigma^2, sigma^2 the noise power of one carrier."""
        return 2 * self.pilots / self.residual


class BranchEqualizer:
    """Pilot store, warm-up count and noise power per branch, combined over U.

    The branches present in a pass come from present(), a callable of the
    owner, and the CSI scale of its generation relative to the reset value
    from csi_scale(). good() gives the branches the previous record found
    coherent. A branch is usable when its count of consecutive passes before
    this one reaches the warm-up and its noise has been measured in LOCKED, and
    U holds the coherent usable branches, or every usable one when none is
    coherent. An incoherent branch beside a coherent branch with a valid store
    restarts its count at this pass. Variant S is the case of one branch.
    """

    def __init__(self, cfg, mode, branches, present, csi_scale=lambda: 1.0, primary=None,
                 good=None):
        self.cfg = cfg
        self.good = good
        self.csi_scale = csi_scale
        self.choose = primary
        self.mode = mode
        self.stores = [Equalizer(cfg, mode) for _ in range(branches)]
        self.meters = [NoiseMeter(warm_up(cfg)) for _ in range(branches)]
        self.count = [0] * branches
        self.present = present
        self.used = []
        self.stored = []
        self.weights = {}
        self.passes = []

    def update(self, carriers, symbol, phase, locked=True, measure=True):
        """One pass, locked when it starts in LOCKED. A pass with measure
        False takes no noise measurement, as the pass that replaces the
        pilots of the landing window of an integer carrier correction."""
        carriers = np.atleast_2d(carriers)
        present = self.present()
        good = self.good() if self.good is not None else present
        valid = [b for b in present if self.count[b] >= warm_up(self.cfg)]
        coherent = [b for b in valid if b in good]
        restart = [b for b in present if b not in good and coherent]
        valid = [b for b in valid if b not in restart]
        for b in restart:
            self.count[b] = 0
            self.meters[b].clear()

        # Outside LOCKED the loops still move the window and the carrier, so
        # no branch keeps or takes a noise measurement.
        if not locked:
            for meter in self.meters:
                meter.clear()
        usable = [b for b in valid if self.meters[b].measured]
        self.used = [b for b in usable if b in good] or usable
        self.stored = coherent or valid
        self.weights = {b: self.meters[b].weight for b in self.used}

        # Store, noise measurement and warm-up count of every branch
        sp = ofdm.sp_mask(self.cfg, self.mode, symbol, phase)
        slot = np.flatnonzero(sp) // self.cfg.shift
        self.last_slot = slot
        for b, store in enumerate(self.stores):
            if b in present:
                if b in valid and locked and measure:
                    self.meters[b].update(carriers[b][sp] / store.values[sp], store.store[slot])
                store.update(carriers[b], symbol, phase)
                self.count[b] += 1
            else:
                self.count[b] = 0
                self.meters[b].clear()
        self.passes.append((symbol, tuple(present), tuple(self.used)))

    def turn(self, factor):
        for store in self.stores:
            store.turn(factor)

    @property
    def ready(self):
        """A symbol is output only with a usable branch."""
        return bool(self.used)

    @property
    def profile_ready(self):
        """The grid branch's store holds this pass and the warm-up before it."""
        return self.count[self.primary] >= warm_up(self.cfg)

    @property
    def primary(self):
        if self.choose is not None:
            return self.choose()
        present = self.present()
        return present[0] if present else 0

    @property
    def store(self):
        return self.stores[self.primary].store

    def equalize(self, carriers, r=0.0):
        carriers = np.atleast_2d(carriers)
        numerator = np.zeros(carriers.shape[-1], dtype=complex)
        power = np.zeros(carriers.shape[-1])
        for b in self.used:
            h = self.stores[b].channel(r)
            numerator += self.weights[b] * np.conj(h) * carriers[b]
            power += self.weights[b] * np.abs(h) ** 2
        return numerator / np.maximum(power, 1e-30), power * self.csi_scale()
