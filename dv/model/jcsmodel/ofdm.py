# =============================================================================
# ofdm.py : ISDB-T-like frame constants, pilots and mapping
# =============================================================================
import dataclasses

import numpy as np

FS_HZ = 8.126984127e6
IF_WORD = 0x3000_0000
NUM_SEGMENTS = 13
LFSR_W = 11


# -----------------------------------------------------------------------------
# Frame sizes
# -----------------------------------------------------------------------------
def fft_size(mode):
    return 2048 << mode


def guard_len(mode, guard):
    return fft_size(mode) >> (2 + guard)


def num_carriers(mode):
    return (1404 << mode) + 1


def segment_size(mode):
    return 108 << mode


def carrier_offsets(mode):
    """Frequency of every carrier in carrier spacings from DC."""
    k = np.arange(num_carriers(mode))
    return k - (num_carriers(mode) - 1) // 2


def carrier_bins(mode):
    return carrier_offsets(mode) % fft_size(mode)


def spacing_lsb(mode):
    """One carrier spacing in NCO LSB."""
    return 1 << (18 - mode)


# -----------------------------------------------------------------------------
# Pilot configuration
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class PilotConfig:
    spacing: int
    shift: int
    poly: int
    seeds: dict                       # mode -> 13 segment seeds
    boost_q: int                      # unsigned Q2.10
    cp: dict                          # mode -> ascending carrier indices

    @property
    def boost(self):
        return self.boost_q / 1024.0

    @property
    def period(self):
        return self.spacing // self.shift


def invented_cp_table(mode, count, seed):
    """Continual-pilot positions, spread over the band, off the pilot grid."""
    rng = np.random.default_rng(seed)
    k_max = num_carriers(mode) - 1
    edges = np.linspace(1, k_max - 1, count + 1)
    table = []
    for lo, hi in zip(edges[:-1], edges[1:]):
        candidates = [k for k in range(int(np.ceil(lo)), int(hi)) if k % 3 != 0]
        table.append(int(rng.choice(candidates)))
    return np.array(sorted(set(table)), dtype=int)


def default_pilot_config():
    """Invented test values: spacing 12, shift 3, boost 4/3."""
    seeds = {0: [0x2D1, 0x6B4, 0x13F, 0x5E8, 0x0A7, 0x79C, 0x342,
                 0x4F5, 0x18B, 0x660, 0x23E, 0x7A9, 0x0C4],
             1: [0x615, 0x0B2, 0x3D8, 0x74F, 0x286, 0x51A, 0x1E3,
                 0x6C7, 0x03D, 0x498, 0x7F1, 0x15C, 0x2A6],
             2: [0x5A3, 0x1C7, 0x6E2, 0x0F9, 0x734, 0x2B8, 0x44D,
                 0x19E, 0x7C1, 0x35A, 0x60F, 0x0D6, 0x52B]}
    cp = {0: invented_cp_table(0, 48, 11),
          1: invented_cp_table(1, 96, 12),
          2: invented_cp_table(2, 192, 13)}
    return PilotConfig(spacing=12, shift=3, poly=0x1AD, seeds=seeds,
                       boost_q=1365, cp=cp)


def lfsr_bits(cfg, mode):
    """Pilot sign bit w_k of every carrier, reloaded at each segment."""
    size = segment_size(mode)
    bits = np.zeros(num_carriers(mode), dtype=int)
    state = 0
    for k in range(num_carriers(mode)):
        if k % size == 0 and k // size < NUM_SEGMENTS:
            state = cfg.seeds[mode][k // size]
        bits[k] = state & 1
        feedback = bin(state & cfg.poly).count("1") & 1
        state = (feedback << (LFSR_W - 1)) | (state >> 1)
    return bits


def sp_offset(cfg, symbol, phase):
    return cfg.shift * ((symbol + phase) % cfg.period)


def sp_mask(cfg, mode, symbol, phase=0):
    k = np.arange(num_carriers(mode))
    return k % cfg.spacing == sp_offset(cfg, symbol, phase)


def cp_mask(cfg, mode):
    mask = np.zeros(num_carriers(mode), dtype=bool)
    mask[cfg.cp[mode]] = True
    return mask


def pilot_values(cfg, mode):
    return cfg.boost * (1.0 - 2.0 * lfsr_bits(cfg, mode))


# -----------------------------------------------------------------------------
# Data mapping
# -----------------------------------------------------------------------------
MODULATIONS = {"qpsk": 2, "16qam": 4, "64qam": 6}


def qam_points(modulation):
    bits = MODULATIONS[modulation]
    side = 1 << (bits // 2)
    levels = 2.0 * np.arange(side) - (side - 1)
    points = (levels[:, None] + 1j * levels[None, :]).ravel()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def random_data(rng, modulation, count):
    points = qam_points(modulation)
    return points[rng.integers(0, points.size, count)]


def slice_points(values, modulation):
    points = qam_points(modulation)
    index = np.argmin(np.abs(values[:, None] - points[None, :]), axis=1)
    return points[index]
