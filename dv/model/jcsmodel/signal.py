# =============================================================================
# signal.py : test-signal generator with channel and truth
# =============================================================================
import dataclasses

import numpy as np

from . import ofdm


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
@dataclasses.dataclass
class Path:
    delay: float = 0.0        # Fs samples
    gain_db: float = 0.0
    phase: float = 0.0        # radians
    doppler_hz: float = 0.0   # maximum Doppler, Rayleigh fading when non-zero
    appears: int = None       # transmitted symbol from which the path is present


@dataclasses.dataclass
class Scenario:
    mode: int = 2
    guard: int = 1
    symbols: int = 40
    modulation: str = "64qam"
    snr_db: float = None      # None for a noiseless signal
    ppm: float = 0.0          # receiver clock offset, positive is fast
    cfo: float = 0.0          # carrier offset, carrier spacings of the first mode
    paths: list = dataclasses.field(default_factory=lambda: [Path()])
    branches: int = 1
    branch_paths: list = None  # per-branch path lists, overrides paths
    delay_step: tuple = None   # (symbol, samples), all paths move later
    step_offset: float = 0.0   # Fs samples from the guard start of the step symbol
    guard_change: tuple = None  # (symbol, new guard)
    start: float = None        # Fs samples into the first symbol, None for random
    first_symbol: int = 0      # transmitter symbol number of symbol 0
    backoff_db: float = 12.0   # IF rms below full scale
    gc_threshold: float = 0.0625  # significant path power relative to the strongest
    isi_all_branches: bool = False  # ISI-free region of the paths of every branch
    pilots: ofdm.PilotConfig = None  # loaded by firmware, None for the default file
    seed: int = 1


@dataclasses.dataclass
class SymbolTruth:
    index: int
    mode: int
    guard: int
    tx_start: float           # guard start, transmitter Fs samples
    carriers: np.ndarray      # transmitted X_k
    kind: np.ndarray          # 0 data, 1 scattered pilot, 2 continual pilot


def pilot_config(sc):
    return sc.pilots if sc.pilots is not None else ofdm.default_pilot_config()


# -----------------------------------------------------------------------------
# Transmitter
# -----------------------------------------------------------------------------
OVERSAMPLE = 8


def build_symbols(sc, cfg, rng):
    guard = sc.guard
    symbols = []
    start = 0.0
    values = ofdm.pilot_values(cfg, sc.mode)
    cp = ofdm.cp_mask(cfg, sc.mode)
    for n in range(sc.symbols):
        if sc.guard_change is not None and n >= sc.guard_change[0]:
            guard = sc.guard_change[1]
        number = sc.first_symbol + n
        sp = ofdm.sp_mask(cfg, sc.mode, number)
        x = ofdm.random_data(rng, sc.modulation, ofdm.num_carriers(sc.mode))
        kind = np.zeros(x.size, dtype=int)
        x[cp] = values[cp]
        kind[cp] = 2
        x[sp] = values[sp]
        kind[sp] = 1
        symbols.append(SymbolTruth(n, sc.mode, guard, start, x, kind))
        start += ofdm.fft_size(sc.mode) + ofdm.guard_len(sc.mode, guard)
    return symbols, start


def baseband(symbols):
    """Transmitted baseband at OVERSAMPLE Fs, exact on its grid."""
    pieces = []
    for sym in symbols:
        n_fft = ofdm.fft_size(sym.mode) * OVERSAMPLE
        ng = ofdm.guard_len(sym.mode, sym.guard) * OVERSAMPLE
        spectrum = np.zeros(n_fft, dtype=complex)
        spectrum[ofdm.carrier_offsets(sym.mode) % n_fft] = sym.carriers
        body = np.fft.ifft(spectrum) * n_fft / np.sqrt(sym.carriers.size)
        pieces.append(body[-ng:])
        pieces.append(body)
    return np.concatenate(pieces)


def interp_cubic(x, position):
    """Cubic Lagrange interpolation of x at fractional positions, zero outside."""
    base = np.floor(position).astype(np.int64)
    mu = position - base
    padded = np.concatenate([np.zeros(2, x.dtype), x, np.zeros(3, x.dtype)])
    base = np.clip(base, -2, x.size) + 2
    xm1, x0, x1, x2 = (padded[np.clip(base + d, 0, padded.size - 1)] for d in (-1, 0, 1, 2))
    return (xm1 * (-mu * (mu - 1) * (mu - 2) / 6)
            + x0 * ((mu + 1) * (mu - 1) * (mu - 2) / 2)
            + x1 * (-(mu + 1) * mu * (mu - 2) / 2)
            + x2 * ((mu + 1) * mu * (mu - 1) / 6))


def path_gain(path, t, rng):
    amplitude = 10 ** (path.gain_db / 20)
    if path.doppler_hz == 0:
        return amplitude * np.exp(1j * path.phase) * np.ones(t.size)
    count = 16
    alpha = 2 * np.pi * (np.arange(count) + rng.random(count)) / count
    phi = rng.random(count) * 2 * np.pi
    fd = path.doppler_hz / ofdm.FS_HZ
    g = np.zeros(t.size, dtype=complex)
    for a, p in zip(alpha, phi):
        g += np.exp(1j * (2 * np.pi * fd * np.cos(a) * t + p))
    return amplitude * g / np.sqrt(count)


# -----------------------------------------------------------------------------
# Channel, IF and quantization
# -----------------------------------------------------------------------------
def generate(sc, cfg=None):
    """Return (adc samples per branch, truth dictionary)."""
    cfg = cfg or pilot_config(sc)
    rng = np.random.default_rng(sc.seed)
    symbols, length = build_symbols(sc, cfg, rng)
    x8 = baseband(symbols)

    n0 = ofdm.fft_size(sc.mode)
    ng0 = ofdm.guard_len(sc.mode, sc.guard)
    t0 = sc.start if sc.start is not None else rng.random() * (n0 + ng0)
    eps = sc.ppm * 1e-6
    branch_paths = sc.branch_paths or [sc.paths] * sc.branches
    max_delay = max(p.delay for paths in branch_paths for p in paths)
    if sc.delay_step is not None:
        max_delay += max(0.0, sc.delay_step[1])
    count = int((length - t0 - max_delay - 4) * OVERSAMPLE * (1 + eps))
    m = np.arange(count)
    t = t0 + m / (OVERSAMPLE * (1 + eps))

    step_time = None
    if sc.delay_step is not None:
        step_time = symbols[sc.delay_step[0]].tx_start + sc.step_offset

    adc = []
    for paths in branch_paths:
        y = np.zeros(count, dtype=complex)
        for path in paths:
            delay = np.full(count, path.delay)
            if step_time is not None:
                delay[t >= step_time] += sc.delay_step[1]
            part = path_gain(path, t, rng) * interp_cubic(x8, OVERSAMPLE * (t - delay))
            if path.appears is not None:
                part[t - delay < symbols[path.appears].tx_start] = 0
            y += part
        y *= np.exp(2j * np.pi * sc.cfo / n0 * t)
        power = np.mean(np.abs(y) ** 2)
        real = np.real(y * np.exp(2j * np.pi * 1.5 * t))

        # Real noise whose in-band share sets the SNR over the K carriers
        if sc.snr_db is not None:
            k0 = ofdm.num_carriers(sc.mode)
            sigma2 = power / 4 / 10 ** (sc.snr_db / 10) * OVERSAMPLE * n0 / k0
            real += np.sqrt(sigma2) * rng.standard_normal(count)
        scale = 2047 / 10 ** (sc.backoff_db / 20) / np.sqrt(np.mean(real ** 2))
        adc.append(np.clip(np.round(real * scale), -2048, 2047).astype(np.int64))

    truth = make_truth(sc, symbols, branch_paths, t0, eps, step_time)
    return adc, truth


def significant(paths, threshold):
    power = np.array([10 ** (p.gain_db / 10) for p in paths])
    return [p for p, w in zip(paths, power) if w >= threshold * power.max()]


def make_truth(sc, symbols, branch_paths, t0, eps, step_time):
    """Per-symbol timing in ADC samples, counted from the first file sample."""
    rows = []
    for sym in symbols:
        present = [p for p in branch_paths[0] if p.appears is None or sym.index >= p.appears]
        paths = significant(present, sc.gc_threshold)
        strongest = max(present, key=lambda p: p.gain_db)

        # Each branch's paths are significant against its own strongest path.
        if sc.isi_all_branches:
            paths = [p for branch in branch_paths for p in significant(
                [q for q in branch if q.appears is None or sym.index >= q.appears],
                sc.gc_threshold)]
        n = ofdm.fft_size(sym.mode)
        ng = ofdm.guard_len(sym.mode, sym.guard)
        step = 0.0
        if step_time is not None and sym.tx_start >= step_time:
            step = sc.delay_step[1]
        first = min(p.delay for p in paths) + step
        last = max(p.delay for p in paths) + step
        to_adc = lambda time: (time - t0) * OVERSAMPLE * (1 + eps)
        rows.append(dict(
            index=sym.index, mode=sym.mode, guard=sym.guard, n=n, ng=ng,
            guard_start=to_adc(sym.tx_start + first),
            useful_start=to_adc(sym.tx_start + ng + first),
            isi_lo=to_adc(sym.tx_start + last),
            isi_hi=to_adc(sym.tx_start + ng + first),
            strong_start=to_adc(sym.tx_start + ng + strongest.delay + step),
        ))
    residual = sc.cfo / ofdm.fft_size(sc.mode) - 1.5 * eps
    word = round((1.5 + sc.cfo / ofdm.fft_size(sc.mode)) / (1 + eps)
                 / OVERSAMPLE * 2 ** 32)
    return dict(symbols=symbols, rows=rows, t0=t0, eps=eps,
                residual_fs=residual, true_word=word, scenario=sc)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def write_adc(path, samples):
    with open(path, "w") as f:
        f.write("\n".join(f"{int(v) & 0xFFF:03x}" for v in samples))
        f.write("\n")


def write_truth(path, truth):
    sc = truth["scenario"]
    with open(path, "w") as f:
        f.write(f"# mode {sc.mode} guard {sc.guard} ppm {sc.ppm} cfo {sc.cfo} "
                f"snr {sc.snr_db} seed {sc.seed}\n")
        f.write(f"# true_word {truth['true_word']:#010x} residual_fs {truth['residual_fs']:.9e}\n")
        f.write("# symbol mode guard n ng guard_start useful_start isi_lo isi_hi "
                "strong_start (ADC samples)\n")
        for r in truth["rows"]:
            f.write(f"{r['index']} {r['mode']} {r['guard']} {r['n']} {r['ng']} "
                    f"{r['guard_start']:.3f} {r['useful_start']:.3f} "
                    f"{r['isi_lo']:.3f} {r['isi_hi']:.3f} {r['strong_start']:.3f}\n")
