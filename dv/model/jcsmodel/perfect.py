# =============================================================================
# perfect.py : reference receiver with perfect timing and frequency
# =============================================================================
import numpy as np

from . import ddc
from . import ofdm
from .equalizer import Equalizer, mer_db


def fft_carriers(window, mode):
    return np.fft.fft(window)[ofdm.carrier_bins(mode)] / np.sqrt(ofdm.num_carriers(mode))


def perfect_receiver(adc, truth, cfg=None):
    """Equalized carriers of every symbol whose window lies in the file.

    The window is placed at the centre of the ISI-free region, the carrier
    offset and the sampling rate are taken from the truth, and the channel
    comes from the same pilot store and interpolation as the design.
    """
    cfg = cfg or ofdm.default_pilot_config()
    sc = truth["scenario"]
    eps = truth["eps"]
    z2 = ddc.mix_decimate(adc)
    t = truth["t0"] + 4 * np.arange(z2.size) / (8 * (1 + eps))
    z2 = z2 * np.exp(-2j * np.pi * truth["residual_fs"] * t)

    results = []
    eq = None
    for row, sym in zip(truth["rows"], truth["symbols"]):
        mode = sym.mode
        n = ofdm.fft_size(mode)
        if eq is None:
            eq = Equalizer(cfg, mode)
        start = 0.5 * (row["isi_lo"] + row["isi_hi"])
        position = (start + 8 * (1 + eps) * np.arange(n)) / 4
        if position[0] < 16 or position[-1] > z2.size - 16:
            continue
        carriers = fft_carriers(ddc.interp_sinc(z2, position), mode)
        delta = (start - row["useful_start"]) / (8 * (1 + eps))
        carriers *= np.exp(-2j * np.pi * ofdm.carrier_offsets(mode) * delta / n)
        eq.update(carriers, sc.first_symbol + sym.index, 0)
        if not eq.ready:
            continue
        out, csi = eq.equalize(carriers)
        data = sym.kind == 0
        results.append(dict(index=sym.index, carriers=out, csi=csi,
                            mer=mer_db(out[data], sym.carriers[data])))
    return results


def run_mer(results):
    if not results:
        return float("nan")
    return float(np.mean([r["mer"] for r in results]))
