# =============================================================================
# eq_ref.py : NumPy reference of the jcs_eq channel estimate and equalizer
# =============================================================================
"""Floating-point reference of jcs_eq, written from doc/eq.rst.

The pilot store, hold in time and interpolation in frequency (the
least-squares filter at pilot shift 3, linear otherwise) are modelled in
floating point on the carrier values as delivered (word times 2^exponent). Every entry keeps the window reference (A + r) of its own symbol
and is turned to the current window when it is used. The grid transfer is
modelled bit for bit for entries that have never been turned, and within the
rotation bound of doc/eq.rst for the others.
"""
import numpy as np

OUT_ONE = 4096          # output LSB per unit amplitude, Q3.12
OUT_MAX = 32767
CSI_MAX = 4095
CSI_SCALE = 256         # reset value of the CSI_SCALE register
CSI_FRAC = 8
WEIGHT_TOLERANCE = 2.0 ** -5   # relative error of a noise weight
TURN_ERROR = 3          # store mantissa LSB per part and rotation
GRID_N = 2048
FFT_MAX = (1 << 17) - 1


def num_carriers(mode):
    return 1404 * (1 << mode) + 1


def pattern_period(spacing, shift):
    for period in (1, 2, 3):
        if spacing == period * shift:
            return period
    return 4


# -----------------------------------------------------------------------------
# Test-signal conventions
# -----------------------------------------------------------------------------
def pilot_bits(mode, poly, seeds):
    """LFSR bit w_k of every carrier, reloaded at each segment start."""
    count = num_carriers(mode)
    segment = 108 * (1 << mode)
    bits = np.zeros(count, dtype=np.int64)
    state = 0
    for k in range(count):
        if k % segment == 0 and k // segment < 13:
            state = seeds[k // segment]
        bits[k] = state & 1
        feedback = bin(state & poly).count("1") & 1
        state = (feedback << 10) | (state >> 1)
    return bits


def scattered(mode, symbol, spacing, shift, phase):
    period = spacing // shift
    k = np.arange(num_carriers(mode))
    return (k % spacing) == shift * ((symbol + phase) % period)


# -----------------------------------------------------------------------------
# Channel estimate and equalizer
# -----------------------------------------------------------------------------
LS_PITCH = 3            # pilot shift of the least-squares interpolation
LS_TAPS = 12
LS_PASSBAND = 0.75 * np.pi


def ls_filter(position):
    """Least-squares taps for a flat passband of +-0.75 pi rad per grid
    step, estimating at `position` within a window of 12 grid values."""
    taps = np.arange(LS_TAPS)
    lag = taps[:, None] - taps[None, :]
    matrix = 2 * LS_PASSBAND * np.sinc(LS_PASSBAND * lag / np.pi)
    target = 2 * LS_PASSBAND * np.sinc(LS_PASSBAND * (taps - position) / np.pi)
    return np.linalg.solve(matrix, target)


def least_squares(stored, exponent, count, centre):
    """H(3g + c) = sum h_c(i) O(start + i), the window of 12 grid values
    moved inward at both band edges, and H(3g) = O(g). The grid values are
    turned by conj(centre) before the filter and the estimate back by centre,
    so that the passband sits on the paths."""
    grids = (count - 1) // LS_PITCH + 1
    stored = stored[:grids] * np.conj(centre[::LS_PITCH])
    value = np.zeros(count, dtype=complex)
    precision = np.zeros(count)
    filters = {}
    for k in range(count):
        g, c = divmod(k, LS_PITCH)
        if c == 0 or g == grids - 1:
            value[k] = stored[g] * centre[k]
            precision[k] = exponent[g]
            continue
        start = min(max(g - 5, 0), grids - LS_TAPS)
        position = g - start + c / LS_PITCH
        if position not in filters:
            filters[position] = ls_filter(position)
        h = filters[position]
        window = slice(start, start + LS_TAPS)
        value[k] = np.sum(h * stored[window]) * centre[k]
        precision[k] = np.max(exponent[window]) + np.log2(np.sum(np.abs(h)))
    return value, precision


class Store:
    """Newest pilot observation per grid carrier of one branch."""

    def __init__(self):
        self.value = np.zeros(GRID_N, dtype=complex)      # absolute, sign removed
        self.exponent = np.zeros(GRID_N, dtype=np.int64)  # stored exponent, e + 2
        self.word_i = np.zeros(GRID_N, dtype=np.int64)    # 16-bit mantissa
        self.word_q = np.zeros(GRID_N, dtype=np.int64)
        self.reference = np.zeros(GRID_N, dtype=np.int64)  # A + r of the entry's symbol
        self.turns = np.zeros(GRID_N, dtype=np.int64)      # rotations since written
        self.last = 0                                       # A + r of the last pass

    def update(self, carriers, pitch, reference=0):
        """carriers: dict with y_i, y_q (int arrays), exponent, sp, sign.
        reference: A + r of the pass, 1/4096 sample."""
        if reference != self.last:
            self.turns += 1
        self.last = reference
        idx = np.nonzero(carriers["sp"])[0]
        grid = idx // pitch
        sign = np.where(carriers["sign"][idx] != 0, -1, 1)
        y_i = carriers["y_i"][idx] * sign
        y_q = carriers["y_q"][idx] * sign
        exponent = carriers["exponent"]
        self.value[grid] = (y_i + 1j * y_q) * 2.0 ** exponent
        self.exponent[grid] = exponent + 2
        self.word_i[grid] = np.minimum(y_i >> 2, 32767)
        self.word_q[grid] = np.minimum(y_q >> 2, 32767)
        self.reference[grid] = reference
        self.turns[grid] = 0

    def residual(self, carriers, pitch, reference, mode):
        """Noise residual R and pilot count Np of a pass, before the pass
        writes its pilots: T - 2|C| over the pilots and the entries they
        replace, each entry turned to the window of this pass."""
        count = num_carriers(mode)
        idx = np.nonzero(carriers["sp"])[0]
        grid = idx // pitch
        sign = np.where(carriers["sign"][idx] != 0, -1, 1)
        exponent = carriers["exponent"]
        new = (carriers["y_i"][idx] + 1j * carriers["y_q"][idx]) * sign * 2.0 ** exponent
        f = grid * pitch - (count - 1) // 2
        movement = (reference - self.reference[grid]) / 4096.0
        old = self.value[grid] * np.exp(2j * np.pi * f * movement / (2048 << mode))
        total = np.sum(np.abs(new) ** 2) + np.sum(np.abs(old) ** 2)
        cross = np.sum(new * np.conj(old))
        return max(total - 2 * abs(cross), 4.0 ** (exponent + 2)), len(idx)

    def turn(self, mode, pitch):
        """Factor that refers every entry to the window of the last pass:
        exp(j 2 pi f D / N), f the carrier's offset from the band centre."""
        count = num_carriers(mode)
        f = np.arange(GRID_N) * pitch - (count - 1) // 2
        movement = (self.last - self.reference) / 4096.0
        return np.exp(2j * np.pi * f * movement / (2048 << mode))

    def estimate(self, count, pitch, mode=0, offset=0):
        """Interpolated channel per carrier, and the precision exponent: the
        larger stored exponent of the observations in use plus log2 of the
        sum of the magnitudes of their coefficients."""
        stored = self.value * self.turn(mode, pitch)
        if pitch == LS_PITCH:
            f = np.arange(count) - (count - 1) // 2
            centre = np.exp(2j * np.pi * f * offset / 4096.0 / (2048 << mode))
            return least_squares(stored, self.exponent, count, centre)
        k = np.arange(count)
        left = k // pitch
        phase = k % pitch
        right = left + 1
        has_right = right * pitch <= count - 1
        right = np.where(has_right, right, left)
        frac = np.where(has_right, phase / pitch, 0.0)
        value = stored[left] + (stored[right] - stored[left]) * frac
        exponent = np.maximum(self.exponent[left], self.exponent[right])
        return value, exponent

    def grid_words(self, last_grid, reference, mode=0, pitch=3):
        """The grid transfer of doc/eq.rst: mantissa * 2^(e - reference),
        saturated to 18 bits, zero beyond the last grid carrier. Returns the
        expected words and the allowed error per word."""
        words = np.zeros((GRID_N, 2), dtype=np.int64)
        bound = np.zeros(GRID_N)
        factor = self.turn(mode, pitch)
        for g in range(last_grid + 1):
            distance = int(self.exponent[g]) - reference
            if self.turns[g] == 0:
                for n, mantissa in enumerate((int(self.word_i[g]), int(self.word_q[g]))):
                    if distance < 0:
                        word = mantissa >> min(-distance, 15)
                    else:
                        word = mantissa << min(distance, 40)
                    words[g, n] = max(-FFT_MAX - 1, min(FFT_MAX, word))
                continue
            value = (self.word_i[g] + 1j * self.word_q[g]) * factor[g] * 2.0 ** distance
            for n, part in enumerate((value.real, value.imag)):
                words[g, n] = int(max(-FFT_MAX - 1, min(FFT_MAX, np.floor(part + 0.5))))
            bound[g] = TURN_ERROR * self.turns[g] * 2.0 ** distance + 1
        return words, bound


class Noise:
    """Smoothed noise power of one branch: sigma^2 = Rs / (2 Ns).

    The filter gain is 2^-k with k = min(3, floor(log2 m)), m the index of the
    measurement since the last drop, counted again from 1 after the first
    period measurements. A measurement with R w > 16 Np is an outlier and is
    left out, unless it is the (period + 2)-th in a row, which loads. An
    outlier with R below 1/16 of the previous outlier's starts a new row.
    """

    def __init__(self, period=4):
        self.period = period
        self.outliers = 0
        self.clear()

    def clear(self):
        self.measured = False
        self.taken = 0
        self.row = 0
        self.row_residual = 0.0
        self.smooth_residual = 0.0
        self.smooth_count = 0.0

    def measure(self, residual, count):
        if count == 0:
            return
        if self.measured and residual * self.weight() > 16 * count:
            drop = self.row > 0 and 16 * residual < self.row_residual
            self.row = 1 if drop else self.row + 1
            self.row_residual = residual
            self.outliers += 1
            if self.row <= self.period + 1:
                return
            self.taken = 0
        self.row = 0
        index = self.taken + 1
        if index > self.period:
            index -= self.period
        gain = 2.0 ** -min(3, int(np.floor(np.log2(index))))
        if not self.measured or gain == 1.0:
            self.smooth_residual = residual
            self.smooth_count = float(count)
        else:
            self.smooth_residual += (residual - self.smooth_residual) * gain
            self.smooth_count += (count - self.smooth_count) * gain
        self.measured = True
        self.taken = min(self.taken + 1, 15)

    def weight(self):
        return 2.0 * self.smooth_count / self.smooth_residual


def equalize(branch_carriers, estimates, used, boost, csi_scale=CSI_SCALE, weights=None):
    """Expected I, Q (output LSB), CSI, the precision figure A and the
    largest disagreement of one branch's own output with the combined one.

    branch_carriers[b]: carriers of branch b; estimates[b]: (H, exponent);
    weights[b]: 1 / sigma_b^2.
    """
    count = len(next(iter(branch_carriers.values()))["y_i"])
    numerator = np.zeros(count, dtype=complex)
    power = np.zeros(count)
    precision = np.full(count, np.inf)
    singles = []
    for b in used:
        carriers = branch_carriers[b]
        y = (carriers["y_i"] + 1j * carriers["y_q"]) * 2.0 ** carriers["exponent"]
        channel, exponent = estimates[b]
        weight = 1.0 if weights is None else weights[b]
        numerator = numerator + weight * np.conj(channel) * y
        power = power + weight * np.abs(channel) ** 2
        a = np.abs(channel) / 2.0 ** exponent
        precision = np.minimum(precision, a)
        own = np.abs(channel) ** 2
        singles.append(np.conj(channel) * y / np.where(own > 0, own, 1))
    scale = (boost / 1024.0) * OUT_ONE
    z = numerator / np.where(power > 0, power, 1) * scale
    spread = np.zeros(count)
    for single in singles:
        spread = np.maximum(spread, np.abs(single * scale - z))
    z_i = np.clip(np.floor(z.real + 0.5), -OUT_MAX - 1, OUT_MAX)
    z_q = np.clip(np.floor(z.imag + 0.5), -OUT_MAX - 1, OUT_MAX)
    csi = np.minimum(np.floor(power * csi_scale / 2.0 ** CSI_FRAC), CSI_MAX)
    return z_i, z_q, csi, z, precision, spread


def tolerance(reference, precision, spread=0.0):
    """Error bound of doc/eq.rst: 2 + |Z| (24 / A + 2^-12) + 2^-4 max |Z_b - Z|."""
    return 2.0 + np.abs(reference) * (24.0 / precision + 2.0 ** -12) + 2.0 ** -4 * spread


def tolerance_csi(reference, precision):
    """CSI bound of doc/eq.rst: 2 + CSI (24 / A + 2^-12 + 2^-5)."""
    return 2.0 + reference * (24.0 / precision + 2.0 ** -12 + WEIGHT_TOLERANCE)
