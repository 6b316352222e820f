# =============================================================================
# perfect.py : reference receiver with perfect timing and frequency
# =============================================================================
import numpy as np

from . import ddc
from . import ofdm
from .equalizer import Equalizer, mer_db


def fft_carriers(window, mode):
    return np.fft.fft(window)[ofdm.carrier_bins(mode)] / np.sqrt(ofdm.num_carriers(mode))


def perfect_windows(adc, truth):
    """Carriers of every symbol whose window lies in the file, by symbol.

    The window is placed at the centre of the ISI-free region, and the carrier
    offset and the sampling rate are taken from the truth. The carriers are
    referred to the half-guard point of the window, midway between the first
    and last paths, where the block's are after guard centering.
    """
    eps = truth["eps"]
    z2 = ddc.mix_decimate(adc)
    t = truth["t0"] + 4 * np.arange(z2.size) / (8 * (1 + eps))
    z2 = z2 * np.exp(-2j * np.pi * truth["residual_fs"] * t)
    result = {}
    for row, sym in zip(truth["rows"], truth["symbols"]):
        n = ofdm.fft_size(sym.mode)
        start = 0.5 * (row["isi_lo"] + row["isi_hi"])
        position = (start + 8 * (1 + eps) * np.arange(n)) / 4
        if position[0] < 16 or position[-1] > z2.size - 16:
            continue
        carriers = fft_carriers(ddc.interp_sinc(z2, position), sym.mode)
        result[sym.index] = carriers * np.exp(2j * np.pi * ofdm.carrier_offsets(sym.mode)
                                              * row["ng"] / 2 / n)
    return result


def true_noise(windows, symbols):
    """Noise power of one carrier, from the transmitted carriers of the run.

    The channel of every carrier is its least-squares gain over all symbols,
    which holds for a static channel, and the noise is what remains.
    """
    index = sorted(windows)
    received = np.array([windows[i] for i in index])
    sent = np.array([symbols[i].carriers for i in index])
    gain = np.sum(received * np.conj(sent), axis=0) / np.sum(np.abs(sent) ** 2, axis=0)
    return float(np.mean(np.abs(received - gain * sent) ** 2))


def perfect_receiver(adc, truth, cfg=None):
    """Equalized carriers of one branch with perfect timing and frequency.

    The channel comes from the same pilot store and interpolation as the
    design.
    """
    return ideal_mrc([adc], truth, cfg)


def ideal_mrc(adcs, truth, cfg=None):
    """Maximal-ratio combining with perfect timing, frequency and noise powers.

    Each branch is weighted by the inverse of its true noise power, and its
    channel comes from its own pilot store. CSI is the combined SNR.
    """
    cfg = cfg or ofdm.default_pilot_config()
    sc = truth["scenario"]
    symbols = truth["symbols"]
    windows = [perfect_windows(adc, truth) for adc in adcs]
    weights = [1 / max(true_noise(w, symbols), 1e-30) for w in windows]
    stores = [Equalizer(cfg, sc.mode) for _ in adcs]
    results = []
    for sym in symbols:
        if any(sym.index not in w for w in windows):
            continue
        numerator = 0
        power = 0
        for w, weight, store in zip(windows, weights, stores):
            store.update(w[sym.index], sc.first_symbol + sym.index, 0)
            h = store.channel()
            numerator = numerator + weight * np.conj(h) * w[sym.index]
            power = power + weight * np.abs(h) ** 2
        if not all(store.ready for store in stores):
            continue
        out = numerator / np.maximum(power, 1e-30)
        data = sym.kind == 0
        results.append(dict(index=sym.index, carriers=out, csi=power,
                            mer=mer_db(out[data], sym.carriers[data])))
    return results


def run_mer(results):
    if not results:
        return float("nan")
    return float(np.mean([r["mer"] for r in results]))
