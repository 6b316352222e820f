# =============================================================================
# equalizer.py : pilot store, interpolation, one-tap equalizer, MER
# =============================================================================
import numpy as np

from . import ofdm


class Equalizer:
    """Newest pilot of every grid carrier, linear in frequency."""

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

    def channel(self):
        position = self.k / self.cfg.shift
        return (np.interp(position, np.arange(self.grid.size), self.store.real)
                + 1j * np.interp(position, np.arange(self.grid.size), self.store.imag))

    def equalize(self, carriers):
        h = self.channel()
        power = np.abs(h) ** 2
        out = carriers * np.conj(h) / np.maximum(power, 1e-30)
        return out, power


def mer_db(received, ideal):
    error = np.sum(np.abs(received - ideal) ** 2)
    return 10 * np.log10(np.sum(np.abs(ideal) ** 2) / max(error, 1e-30))


# -----------------------------------------------------------------------------
# Variant D: one store per branch, maximal-ratio combining
# -----------------------------------------------------------------------------
def warm_up(cfg):
    """Passes a branch store needs before the branch is combined."""
    ratio, rest = divmod(cfg.spacing, cfg.shift)
    return ratio if rest == 0 and 1 <= ratio <= 3 else 4


class BranchEqualizer:
    """Pilot store and warm-up count per branch, combined over the branches in use.

    The branches present in a pass come from present(), a callable of the
    owner, and the CSI scale of its generation relative to the reset value
    from csi_scale(). Of the branches with a valid store, those good() marks
    coherent are combined, and all of them when none is. A branch is combined once its count of consecutive passes before
    this one reaches the warm-up, and a pass without it clears the count.
    """

    def __init__(self, cfg, mode, branches, present, csi_scale=lambda: 1.0, primary=None,
                 good=None):
        self.cfg = cfg
        self.good = good
        self.csi_scale = csi_scale
        self.choose = primary
        self.mode = mode
        self.stores = [Equalizer(cfg, mode) for _ in range(branches)]
        self.count = [0] * branches
        self.present = present
        self.used = []
        self.passes = []

    def update(self, carriers, symbol, phase):
        present = self.present()
        valid = [b for b in present if self.count[b] >= warm_up(self.cfg)]
        good = self.good() if self.good is not None else valid
        self.used = [b for b in valid if b in good] or valid
        for b, store in enumerate(self.stores):
            if b in present:
                store.update(carriers[b], symbol, phase)
                self.count[b] += 1
            else:
                self.count[b] = 0
        self.passes.append((symbol, tuple(present), tuple(self.used)))

    def turn(self, factor):
        for store in self.stores:
            store.turn(factor)

    @property
    def ready(self):
        return bool(self.used)

    @property
    def primary(self):
        if self.choose is not None:
            return self.choose()
        present = self.present()
        return present[0] if present else 0

    @property
    def store(self):
        return self.stores[self.primary].store

    def equalize(self, carriers):
        numerator = np.zeros(carriers.shape[-1], dtype=complex)
        power = np.zeros(carriers.shape[-1])
        for b in self.used:
            h = self.stores[b].channel()
            numerator += np.conj(h) * carriers[b]
            power += np.abs(h) ** 2
        return numerator / np.maximum(power, 1e-30), power * self.csi_scale()
