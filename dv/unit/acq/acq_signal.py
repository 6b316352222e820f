# =============================================================================
# acq_signal.py : ISDB-T-like test signals for the acquisition testbench
# =============================================================================
import numpy as np

LFSR_W = 11
NUM_SEGMENTS = 13

# Invented pilot parameters of the unit tests
PILOT_POLY = 0x505
PILOT_SEEDS = [0x3A5, 0x1F1, 0x7C2, 0x0D9, 0x64B, 0x2E7, 0x51C,
               0x13A, 0x6F0, 0x48D, 0x35E, 0x0A3, 0x7F9]
PILOT_SPACING = 12
PILOT_SHIFT = 3
PILOT_BOOST = 4.0 / 3.0


def fft_size(mode):
    return 2048 << mode


def guard_len(mode, guard):
    return fft_size(mode) >> (2 + guard)


def num_carriers(mode):
    return (1404 << mode) + 1


def continual_pilots(mode):
    rng = np.random.default_rng(1000 + mode)
    count = (64, 128, 256)[mode] - 8
    return np.sort(rng.choice(num_carriers(mode), count, replace=False))


def pilot_signs(mode):
    size = 108 << mode
    k_total = num_carriers(mode)
    signs = np.zeros(k_total, dtype=np.int64)
    state = 0
    for k in range(k_total):
        segment = min(k // size, NUM_SEGMENTS - 1)
        if k % size == 0 and k // size < NUM_SEGMENTS:
            state = PILOT_SEEDS[segment]
        signs[k] = state & 1
        feedback = bin(state & PILOT_POLY).count("1") & 1
        state = (feedback << (LFSR_W - 1)) | (state >> 1)
    return signs


def ofdm_symbols(mode, guard, count, rng, first_symbol=0):
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    k_total = num_carriers(mode)
    period = PILOT_SPACING // PILOT_SHIFT
    signs = pilot_signs(mode)
    cp = continual_pilots(mode)
    k = np.arange(k_total)
    bins = (k - (k_total - 1) // 2) % n
    out = []
    for s in range(first_symbol, first_symbol + count):
        carriers = (rng.choice([-1.0, 1.0], k_total)
                    + 1j * rng.choice([-1.0, 1.0], k_total)) / np.sqrt(2.0)
        sp = (k % PILOT_SPACING) == PILOT_SHIFT * (s % period)
        pilot = np.zeros(k_total, dtype=bool)
        pilot[sp] = True
        pilot[cp] = True
        carriers[pilot] = PILOT_BOOST * (1 - 2 * signs[pilot])
        spectrum = np.zeros(n, dtype=complex)
        spectrum[bins] = carriers
        body = np.fft.ifft(spectrum) * n / np.sqrt(k_total)
        out.append(np.concatenate([body[n - ng:], body]))
    return np.concatenate(out)


def resample(x, ratio, over=8):
    """Samples of x at times n * ratio, by band-limited upsampling and linear
    interpolation between the upsampled points."""
    size = len(x)
    spectrum = np.fft.fft(x)
    wide = np.zeros(size * over, dtype=complex)
    half = size // 2
    wide[:half] = spectrum[:half]
    wide[-(size - half):] = spectrum[half:]
    fine = np.fft.ifft(wide) * over
    count = int((size - 2) / ratio)
    t = np.arange(count) * ratio * over
    return np.interp(t, np.arange(size * over), fine.real) + 1j * np.interp(
        t, np.arange(size * over), fine.imag)


def make_signal(segments, seed, snr_db, cfo, start_offset, rms=3000.0, noise_seed=None,
                ppm=0.0, echo=None, paths=None):
    """segments: list of (mode, guard, symbols). Returns the 16-bit samples and
    the index of every symbol start (guard start) after the start offset. A
    sampling offset of ppm makes receiver sample n fall at transmitter time
    n (1 + ppm 1e-6). An echo (delay, gain) adds a second path, and paths, a
    list of (delay, gain), replaces the direct path by all of them."""
    rng = np.random.default_rng(seed)
    noise_rng = rng if noise_seed is None else np.random.default_rng(noise_seed)
    pieces = []
    starts = []
    position = 0
    for mode, guard, count in segments:
        n = fft_size(mode)
        ng = guard_len(mode, guard)
        pieces.append(ofdm_symbols(mode, guard, count, rng))
        for s in range(count):
            starts.append((position + s * (n + ng), mode, guard))
        position += count * (n + ng)
    x = np.concatenate(pieces)
    if echo is not None:
        delay, gain = echo
        x = x + gain * np.concatenate([np.zeros(delay, dtype=complex), x[:len(x) - delay]])
    if paths is not None:
        x = sum(gain * np.concatenate([np.zeros(delay, dtype=complex), x[:len(x) - delay]])
                for delay, gain in paths)
    mode0 = segments[0][0]
    t = np.arange(len(x))
    x = x * np.exp(2j * np.pi * cfo * t / fft_size(mode0))
    if ppm != 0.0:
        ratio = 1.0 + ppm * 1e-6
        x = resample(x, ratio)
        starts = [(p / ratio, m, g) for p, m, g in starts]
    power = np.mean(np.abs(x) ** 2)
    noise_power = power / (10.0 ** (snr_db / 10.0))
    x = x + np.sqrt(noise_power / 2.0) * (noise_rng.standard_normal(len(x))
                                          + 1j * noise_rng.standard_normal(len(x)))
    x = x[start_offset:]
    x = x * rms / np.sqrt(np.mean(np.abs(x) ** 2) / 2.0)
    i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    starts = [(int(round(p)) - start_offset, m, g) for p, m, g in starts if p >= start_offset]
    return i, q, starts


def write_samples(path, i, q):
    with open(path, "w") as f:
        for a, b in zip(i, q):
            f.write(f"{int(a) & 0xFFFF:04x}{int(b) & 0xFFFF:04x}\n")
