# =============================================================================
# ddc.py : floating-point down-converter and resamplers
# =============================================================================
import numpy as np
from scipy import signal as sps

from . import ofdm

STAGE1_TAPS = 17
STAGE2_TAPS = 45
BAND_EDGE = 2.79e6 / ofdm.FS_HZ
FOLD_EDGE = 5.34e6 / ofdm.FS_HZ


def stage_filters():
    """Equiripple decimate-by-2 filters, 8 Fs to 4 Fs and 4 Fs to 2 Fs."""
    first = sps.remez(STAGE1_TAPS, [0, BAND_EDGE, 2.0, 4.0], [1, 0], weight=[1, 20], fs=8.0)
    second = sps.remez(STAGE2_TAPS, [0, BAND_EDGE, FOLD_EDGE, 2.0], [1, 0], weight=[1, 10],
                       fs=4.0)
    return first, second


def mix_decimate(adc, if_word=ofdm.IF_WORD):
    """Mix the real IF to baseband and decimate to 2 Fs.

    Returns samples whose index i sits at ADC sample 4 i, the FIR group
    delays removed, so the 2 Fs timeline is aligned with the ADC file.
    """
    m = np.arange(adc.size, dtype=np.int64)
    phase = (m * np.int64(if_word)) & 0xFFFF_FFFF
    z = adc * np.exp(-2j * np.pi * phase / 2 ** 32)
    first, second = stage_filters()
    delay1 = (STAGE1_TAPS - 1) // 2
    delay2 = (STAGE2_TAPS - 1) // 2
    z4 = np.convolve(z, first)[delay1:delay1 + adc.size:2]
    z2 = np.convolve(z4, second)[delay2:delay2 + z4.size:2]
    return z2 * 2.0


def farrow_cubic(x, position):
    """Catmull-Rom cubic (Keys, a = -1/2) at 2 Fs positions."""
    base = np.floor(position).astype(np.int64)
    mu = position - base
    base = np.clip(base, 1, x.size - 3)
    xm1, x0, x1, x2 = x[base - 1], x[base], x[base + 1], x[base + 2]
    c1 = x1 - xm1
    c2 = 2 * xm1 - 5 * x0 + 4 * x1 - x2
    c3 = 3 * (x0 - x1) + x2 - xm1
    return x0 + 0.5 * mu * (c1 + mu * (c2 + mu * c3))


def interp_sinc(x, position, half=12):
    """Windowed-sinc interpolation, used only by the ideal receiver."""
    base = np.floor(position).astype(np.int64)
    mu = position - base
    out = np.zeros(position.size, dtype=complex)
    window_beta = 8.0
    for d in range(-half + 1, half + 1):
        index = np.clip(base + d, 0, x.size - 1)
        arg = d - mu
        taper = np.i0(window_beta * np.sqrt(np.clip(1 - (arg / half) ** 2, 0, 1))) / np.i0(window_beta)
        out += x[index] * np.sinc(arg) * taper
    return out
