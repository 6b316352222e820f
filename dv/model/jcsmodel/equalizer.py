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
