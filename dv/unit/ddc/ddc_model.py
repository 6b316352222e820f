#!/usr/bin/env python3
# =============================================================================
# ddc_model.py : jcs_ddc reference model, stimulus and log checks
# =============================================================================
"""Usage: ddc_model.py stim <test> <hex file>
          ddc_model.py check <test> <log file> <coefficient package>"""
import re
import sys

import numpy as np

FS = 8.126984127e6
ADC_RATE = 8 * FS
IF_RESET = 0x3000_0000
CADENCE = 6
ACCEPT_TO_FARROW = 51      # accepted ADC strobe to Farrow input, cycles
FARROW_TO_FS = 12          # Farrow trigger to fs.valid, cycles
SLICE_MAX = 1024
POS_FRAC = 31
STEP_SHIFT = 20
GROUP_DELAY = 55           # ADC samples: Farrow input j sits at ADC sample 4 j + 55


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def make_stimulus(test, path):
    rng = np.random.default_rng({"tone": 1, "nco": 2, "farrow": 3, "reset": 4,
                                 "monitor": 5}[test])
    count = {"tone": 14000, "nco": 8000, "farrow": 14000, "reset": 9000,
             "monitor": 6000}[test]
    if_hz = IF_RESET / 2**32 * ADC_RATE
    n = np.arange(count)
    x = np.zeros(count)
    for offset, amp in tone_plan(test):
        x += amp * np.cos(2 * np.pi * (if_hz + offset) / ADC_RATE * n + rng.uniform(0, 2 * np.pi))
    if test != "tone":
        x += rng.normal(0, 60, count)
    codes = np.clip(np.round(x), -2048, 2047).astype(int)
    with open(path, "w", encoding="ascii") as out:
        for value in codes:
            out.write(f"{0x1000 | (value & 0xfff):04x}\n")


def tone_plan(test):
    if test == "tone":
        return [(0.7e6, 700.0), (-2.1e6, 500.0), (6.5e6, 400.0)]
    return [(0.45e6, 500.0), (-1.3e6, 400.0), (2.5e6, 250.0), (-7.0e6, 200.0)]


# -----------------------------------------------------------------------------
# Coefficients and tables
# -----------------------------------------------------------------------------
def read_package(path):
    text = open(path, encoding="ascii").read()
    tables = {}
    for name in ("FIR1_COEF", "FIR2_COEF"):
        match = re.search(name + r"\s*\[\d+\]\s*=\s*'\{([^}]*)\}", text)
        tables[name] = [int(v) for v in match.group(1).replace("\n", " ").split(",")]
    frac = int(re.search(r"COEF_FRAC\s*=\s*(\d+)", text).group(1))
    return tables, frac


def full_taps(half):
    return np.array(half[:-1] + half[-1:] + half[-2::-1], dtype=np.int64)


def sine_wave():
    quarter = np.round(32767 * np.sin(2 * np.pi * (np.arange(1024) + 0.5) / 4096)).astype(np.int64)
    full = np.concatenate([quarter, quarter[::-1], -quarter, -quarter[::-1]])
    return full


# -----------------------------------------------------------------------------
# Log
# -----------------------------------------------------------------------------
class Log:
    def __init__(self, path):
        self.adc = []
        self.reset = set()
        self.restart = set()
        self.boundary = {}
        self.land = set()
        self.changes = []
        self.phase = []
        self.fs = []
        self.health = []
        self.end = None
        for line in open(path, encoding="ascii"):
            f = line.split()
            if not f:
                continue
            kind, cycle = f[0], int(f[1])
            v = [int(t) for t in f[2:]]
            if kind == "A":
                self.adc.append((cycle, v[0]))
            elif kind == "X":
                self.reset.add(cycle)
            elif kind == "R":
                self.restart.add(cycle)
            elif kind == "B":
                self.boundary[cycle] = (v[0], v[1])
            elif kind == "L":
                self.land.add(cycle)
            elif kind == "C":
                self.changes.append((cycle, v))
            elif kind == "P":
                self.phase.append((cycle, v[0]))
            elif kind == "F":
                self.fs.append((cycle, v[0], v[1]))
            elif kind == "M":
                self.health.append((cycle, v[0], v[1]))
            elif kind == "E":
                self.end = cycle
        if self.end is None:
            raise SystemExit("log has no end line, the simulation did not finish")


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
def clip(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def fir(samples, taps, frac):
    """Decimate by two: outputs at odd input index n >= len(taps) - 1."""
    out = []
    length = len(taps)
    for n in range(length - 1, len(samples)):
        if n % 2 == 0:
            continue
        window = samples[n - length + 1:n + 1][::-1]
        acc = int(np.dot(taps, window)) + (1 << (frac - 1))
        out.append((n, clip(acc >> frac, 16)))
    return out


def horner(xm1, x0, x1, x2, mu):
    c1 = x1 - xm1
    c2 = clip(2 * xm1 - 5 * x0 + 4 * x1 - x2, 18)
    c3 = clip(3 * (x0 - x1) + x2 - xm1, 18)
    s2 = clip(((c2 << 16) + (1 << 15) + c3 * mu) >> 16, 18)
    s1 = clip(((c1 << 16) + (1 << 15) + s2 * mu) >> 16, 18)
    return clip(((x0 << 17) + (1 << 16) + s1 * mu) >> 17, 16)


class Model:
    def __init__(self, log, package):
        tables, self.frac = read_package(package)
        self.fir1 = full_taps(tables["FIR1_COEF"])
        self.fir2 = full_taps(tables["FIR2_COEF"])
        self.sine = sine_wave()
        self.log = log
        self.expected_fs = []
        self.expected_phase = []
        self.expected_health = []
        self.steps = []          # (output count, advance, slice) per position update
        self.outputs_killed = 0

    def signals(self):
        end = self.log.end + 2
        sig = {k: np.zeros(end, dtype=np.int64) for k in
               ("collecting", "corr", "rate", "ifw", "en", "loss")}
        names = ("collecting", "corr", "rate", "ifw", "en", "loss")
        changes = sorted(self.log.changes)
        for index, (cycle, values) in enumerate(changes):
            stop = changes[index + 1][0] if index + 1 < len(changes) else end
            for name, value in zip(names, values):
                sig[name][cycle:stop] = value
        self.sig = sig

    def run(self):
        self.signals()
        log, sig = self.log, self.sig
        end = log.end + 2
        strobe = np.zeros(end, dtype=bool)
        data = np.zeros(end, dtype=np.int64)
        for cycle, value in log.adc:
            strobe[cycle] = True
            data[cycle] = value

        # register state
        adc_reg = False
        adc_val = 0
        since = CADENCE
        primed = False
        armed = False
        slot = 1
        misses = 0
        active = False
        lost = False
        lost_pulse = False
        nominal = IF_RESET
        word_due = IF_RESET
        word = IF_RESET
        rate_active = 0
        pending = 0
        health = (0, 0)
        fs_health = (0, 0)
        segment = None

        for c in range(end - 1):
            rst = c in log.reset
            restart = c in log.restart
            boundary = c in log.boundary
            # word and rate follow the boundary by one cycle
            boundary_late = (c - 1) in log.boundary and (c - 1) not in log.reset
            command, step = log.boundary.get(c, (0, 0))
            land = c in log.land
            en = bool(sig["en"][c])
            collecting = bool(sig["collecting"][c])

            # fs.active and fs.lost leave a register fed by the monitor's own
            if fs_health != health:
                self.expected_health.append((c, fs_health[0], fs_health[1]))
                health = fs_health
            fs_health = (0, 0) if rst else (int(active and not lost), int(lost_pulse))

            # accept gate
            accept = (adc_reg or primed) and since == CADENCE
            if segment is not None and accept and not (rst or restart):
                segment.sample(c, adc_val, word, self)
            if segment is not None:
                segment.tick(c, rate_active, pending, self)
                pending -= segment.slice_taken

            # output gating of this cycle's fs strobe candidates
            if segment is not None:
                segment.emit(c, en and not lost and not restart and not rst, self)

            # next register values
            if rst or restart:
                if segment is not None:
                    self.outputs_killed += segment.kill()
                segment = Segment(self)
                since = CADENCE
                primed = False
            elif accept:
                since = 1
                primed = True
            elif since != CADENCE:
                since += 1

            if rst or restart or not en:
                armed, slot, misses, active = False, 1, 0, False
                lost, lost_pulse = False, False
            else:
                on_cadence = armed and adc_reg and slot == CADENCE
                missed = armed and not adc_reg and slot == CADENCE
                limit = max(int(sig["loss"][c]), 1)
                declare = missed and not lost and misses + 1 >= limit
                armed = armed or adc_reg
                slot = 1 if (adc_reg or slot == CADENCE) else slot + 1
                if adc_reg:
                    misses = 0
                elif missed and misses != 255:
                    misses += 1
                if on_cadence:
                    active = True
                elif missed or adc_reg:
                    active = False
                lost_pulse = declare
                lost = lost or declare

            nominal_next = int(sig["ifw"][c]) if land else nominal
            # the NCO registers its word inputs, so the word lags the rate by a cycle
            if rst:
                nominal, word_due, word, rate_active = IF_RESET, IF_RESET, IF_RESET, 0
            else:
                word = word_due
                if boundary_late or not collecting:
                    word_due = (nominal_next + int(sig["corr"][c])) & 0xFFFF_FFFF
                    rate_active = int(sig["rate"][c])
                nominal = nominal_next
            if rst or restart:
                pending = 0
            elif boundary and command:
                pending += step

            adc_reg = False if rst else bool(strobe[c])
            if strobe[c]:
                adc_val = int(data[c])


class Segment:
    """Data path from one reset or soft restart to the next."""

    def __init__(self, model):
        self.phase = 0
        self.mixed = []            # (accept cycle, i, q)
        self.fir1_in_i = []
        self.fir1_in_q = []
        self.fir1_cycle = []
        self.arrivals = {}         # cycle -> farrow input index
        self.farrow = []           # (i, q)
        self.fir1_out = []
        self.wait = 4
        self.fraction = 0
        self.pending_fs = []       # (cycle, i, q)
        self.slice_taken = 0
        self.outputs = 0
        self.model = model

    def sample(self, cycle, value, word, model):
        model.expected_phase.append((cycle + 1, self.phase))
        index = (self.phase >> 20) & 0xFFF
        cos_value = model.sine[(index + 1024) & 0xFFF]
        negsin = model.sine[(index + 2048) & 0xFFF]
        mix_i = (value * int(cos_value) + 1024) >> 11
        mix_q = (value * int(negsin) + 1024) >> 11
        self.phase = (self.phase + word) & 0xFFFF_FFFF
        self.fir1_in_i.append(mix_i)
        self.fir1_in_q.append(mix_q)
        self.fir1_cycle.append(cycle)
        n = len(self.fir1_in_i) - 1
        taps1 = model.fir1
        if n >= len(taps1) - 1 and n % 2 == 1:
            wi = np.array(self.fir1_in_i[n - len(taps1) + 1:n + 1][::-1], dtype=np.int64)
            wq = np.array(self.fir1_in_q[n - len(taps1) + 1:n + 1][::-1], dtype=np.int64)
            half = 1 << (model.frac - 1)
            yi = clip((int(np.dot(taps1, wi)) + half) >> model.frac, 16)
            yq = clip((int(np.dot(taps1, wq)) + half) >> model.frac, 16)
            self.fir1_out.append((yi, yq))
            b = len(self.fir1_out) - 1
            taps2 = model.fir2
            if b >= len(taps2) - 1 and b % 2 == 1:
                wi = np.array([v[0] for v in self.fir1_out[b - len(taps2) + 1:b + 1]][::-1],
                              dtype=np.int64)
                wq = np.array([v[1] for v in self.fir1_out[b - len(taps2) + 1:b + 1]][::-1],
                              dtype=np.int64)
                zi = clip((int(np.dot(taps2, wi)) + half) >> model.frac, 16)
                zq = clip((int(np.dot(taps2, wq)) + half) >> model.frac, 16)
                self.farrow.append((zi, zq))
                self.arrivals[cycle + ACCEPT_TO_FARROW] = len(self.farrow) - 1

    def tick(self, cycle, rate_active, pending, model):
        self.slice_taken = 0
        j = self.arrivals.pop(cycle, None)
        if j is None:
            return
        if self.wait != 1:
            self.wait -= 1
            return
        mu = self.fraction >> (POS_FRAC - 16)
        x = self.farrow
        yi = horner(x[j - 3][0], x[j - 2][0], x[j - 1][0], x[j][0], mu)
        yq = horner(x[j - 3][1], x[j - 2][1], x[j - 1][1], x[j][1], mu)
        self.pending_fs.append((cycle + FARROW_TO_FS, yi, yq))
        part = max(-SLICE_MAX, min(SLICE_MAX, pending))
        self.slice_taken = part
        position = self.fraction + rate_active + (part << STEP_SHIFT)
        advance = 2 + (position >> POS_FRAC)
        self.fraction = position & ((1 << POS_FRAC) - 1)
        self.wait = advance
        model.steps.append((self.outputs, advance, part, rate_active))
        self.outputs += 1

    def emit(self, cycle, gate, model):
        while self.pending_fs and self.pending_fs[0][0] == cycle + 1:
            out = self.pending_fs.pop(0)
            if gate:
                model.expected_fs.append(out)

    def kill(self):
        killed = len(self.pending_fs)
        self.pending_fs = []
        self.arrivals = {}
        return killed


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
class Checker:
    def __init__(self, name):
        self.name = name
        self.errors = 0

    def expect(self, condition, message):
        if not condition:
            self.errors += 1
            if self.errors <= 20:
                print(f"ERROR {self.name}: {message}")

    def compare(self, what, got, want):
        self.expect(len(got) == len(want), f"{what}: {len(got)} seen, {len(want)} expected")
        for index, (g, w) in enumerate(zip(got, want)):
            if g != w:
                self.expect(False, f"{what} #{index}: seen {g}, expected {w}")
                break


def check_intervals(chk, log, regular):
    """Gaps between fs strobes with no reset or restart between them."""
    breaks = sorted(log.reset | log.restart)
    counts = {}
    for (a, *_), (b, *_) in zip(log.fs, log.fs[1:]):
        if any(a <= r < b for r in breaks):
            continue
        counts[b - a] = counts.get(b - a, 0) + 1
    print(f"fs strobe gaps: {dict(sorted(counts.items()))}")
    if regular:
        chk.expect(set(counts) <= {24, 48, 72}, f"fs strobe gaps outside 24, 48, 72: {counts}")
    return counts


def tone_fit(chk, log, model):
    """Least-squares fit of the in-band tones, against 8 a |H| at the stated delay."""
    from scipy import signal as sps
    fs_values = np.array([complex(f[1], f[2]) for f in log.fs])
    first_adc = log.adc[0][0]
    # with rate and step at zero, output k sits at Farrow position 1 + 2 k
    times = GROUP_DELAY + 4 * (1 + 2 * np.arange(len(fs_values)))
    skip = 20
    plan = [p for p in tone_plan("tone") if abs(p[0]) < 2.79e6]
    basis = np.stack([np.exp(2j * np.pi * f / ADC_RATE * times) for f, _ in plan], axis=1)
    coef, *_ = np.linalg.lstsq(basis[skip:], fs_values[skip:], rcond=None)
    residual = fs_values[skip:] - basis[skip:] @ coef
    power = np.mean(np.abs(basis[skip:] @ coef) ** 2)
    floor_db = 10 * np.log10(np.mean(np.abs(residual) ** 2) / power)

    # input phases from the stimulus itself
    adc = np.array([a[1] for a in log.adc], dtype=float)
    n = np.arange(len(adc))
    if_hz = IF_RESET / 2**32 * ADC_RATE
    h1 = full_taps(read_package(sys.argv[4])[0]["FIR1_COEF"]) / 2**model.frac
    h2 = full_taps(read_package(sys.argv[4])[0]["FIR2_COEF"]) / 2**model.frac
    for (offset, amp), value in zip(plan, coef):
        ref = np.exp(-2j * np.pi * (if_hz + offset) / ADC_RATE * n)
        analytic = 2 * np.mean(adc * ref)        # a e^{j theta}
        gain1 = abs(sps.freqz(h1, worN=[offset], fs=ADC_RATE)[1][0])
        gain2 = abs(sps.freqz(h2, worN=[offset], fs=ADC_RATE / 2)[1][0])
        want = 8 * analytic * gain1 * gain2 * 32767 / 32768
        err_db = 20 * np.log10(abs(value) / abs(want))
        err_rad = np.angle(value / want)
        print(f"tone {offset / 1e6:+.2f} MHz: amplitude {abs(value):.1f} LSB, expected "
              f"{abs(want):.1f}, error {err_db:+.3f} dB, phase error {err_rad:+.4f} rad")
        chk.expect(abs(err_db) < 0.05, f"tone {offset} amplitude off by {err_db:.3f} dB")
        chk.expect(abs(err_rad) < 0.02, f"tone {offset} phase off by {err_rad:.4f} rad")
    print(f"residual after in-band tones: {floor_db:.1f} dB")
    chk.expect(floor_db < -60, f"residual {floor_db:.1f} dB, out-of-band tone not removed")


def main():
    if sys.argv[1] == "stim":
        make_stimulus(sys.argv[2], sys.argv[3])
        return
    test, log_path, package = sys.argv[2], sys.argv[3], sys.argv[4]
    log = Log(log_path)
    model = Model(log, package)
    model.run()
    chk = Checker(test)

    chk.compare("NCO phase", log.phase, model.expected_phase)
    chk.compare("fs samples", log.fs, model.expected_fs)
    chk.compare("activity", log.health, model.expected_health)
    print(f"{len(log.adc)} ADC strobes, {len(log.phase)} accepted, {len(log.fs)} fs samples, "
          f"{model.outputs_killed} flushed in flight")
    chk.expect(len(log.fs) > 50, "too few fs samples to judge")
    gaps = check_intervals(chk, log, test != "monitor")

    if test == "tone":
        # Slots after the last strobe take fills, so only the strobes are checked
        taken = {cycle for cycle, _ in log.phase}
        missing = [c for c, _ in log.adc if not any(c + k in taken for k in range(1, 5))]
        chk.expect(not missing, "an ADC strobe was not accepted")
        chk.expect(gaps.get(48, 0) == len(log.fs) - 1, "fs strobes not 48 cycles apart at rate 0")
        tone_fit(chk, log, model)
    if test == "nco":
        words = {b - a for (_, a), (_, b) in zip(log.phase, log.phase[1:])}
        print(f"{len(words)} distinct phase increments seen")
        chk.expect(len(words) > 10, "word changes not exercised")
    if test in ("farrow", "reset"):
        skips = sum(1 for s in model.steps if s[1] == 3)
        repeats = sum(1 for s in model.steps if s[1] == 1)
        rate_only = {}
        for _, advance, part, rate in model.steps:
            if part == 0 and advance != 2:
                rate_only[(rate, advance)] = rate_only.get((rate, advance), 0) + 1
        print(f"skips {skips}, repeats {repeats}, crossings by rate alone {rate_only}")
        if test == "farrow":
            for rate in (85899, -85899, 214748, -214748):
                advance = 3 if rate > 0 else 1
                chk.expect(rate_only.get((rate, advance), 0) > 0,
                           f"no crossing by rate {rate} alone")
            chk.expect(skips > 10 and repeats > 10, "too few skips or repeats")
    if test == "monitor":
        lost = sum(1 for h in log.health if h[2] == 1)
        print(f"lost pulses {lost}")
        chk.expect(lost >= 2, "branch loss not exercised")

    if chk.errors:
        print(f"TEST FAILED: {test}, {chk.errors} errors")
        sys.exit(1)
    print(f"TEST PASSED: {test}")


if __name__ == "__main__":
    main()
