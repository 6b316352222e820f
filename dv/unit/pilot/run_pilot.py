#!/usr/bin/env python3
# =============================================================================
# run_pilot.py : jcs_pilot unit tests, stimulus, simulation and checks
# =============================================================================
import argparse
import math
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pilot_ref as ref  # noqa: E402

Q12 = 4096.0


class Check:
    def __init__(self, name):
        self.name = name
        self.failures = 0

    def expect(self, condition, message):
        if not condition:
            self.failures += 1
            print(f"MISMATCH {message}")

    def finish(self):
        if self.failures:
            print(f"TEST FAILED: {self.name}, {self.failures} mismatches")
            return 1
        print(f"TEST PASSED: {self.name}")
        return 0


def simulate(binary, work, name, seed):
    stim = os.path.join(work, f"{name}.stim")
    out = os.path.join(work, f"{name}.out")
    cmd = [binary, f"+stim={stim}", f"+out={out}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}"]
    run = subprocess.run(cmd, capture_output=True, text=True)
    latency = {}
    for line in run.stdout.splitlines():
        if line.startswith("LATENCY"):
            _, name, value = line.split()
            latency.setdefault(name, []).append(int(value))
        else:
            print(line)
    for name, values in sorted(latency.items()):
        print(f"latency {name}: {min(values)} to {max(values)} cycles")
    if run.returncode != 0 or "TEST FAILED" in run.stdout or "%Error" in run.stdout + run.stderr:
        print(run.stderr.strip())
        print("TEST FAILED: simulation did not complete")
        sys.exit(1)
    return ref.read_results(out)


def branch_list(branches, count):
    return [(b, yi, yq) for b, (yi, yq) in enumerate(branches[:count])]


def complex_of(parts):
    return [yi + 1j * yq for yi, yq in parts]


# -----------------------------------------------------------------------------
# Timing error at the set-point, all twelve pairs
# -----------------------------------------------------------------------------
def test_setpoint(args):
    pilots = ref.PilotSet()
    stim = ref.Stimulus(os.path.join(args.work, "setpoint.stim"), pilots, gap_prob=0.05)
    rng = np.random.default_rng(11)
    expected = []
    symbol = 100
    for mode in range(3):
        for guard in range(4):
            r = [0.0, 3.25, -7.5][(mode + guard) % 3]
            ng = ref.guard_len(mode, guard)
            phase = int(rng.integers(0, pilots.period))
            parts = []
            for _ in range(args.branches):
                x = ref.transmit(pilots, mode, symbol, phase, rng)
                y = ref.receive(x, mode, -(ng / 2 + r), snr_db=30, common=rng.uniform(0, 6.3),
                                rng=rng)
                parts.append(ref.quantize(y))
            stim.symbol(branch_list(parts, args.branches), symbol, mode, guard, phase=phase,
                        r_q12=int(round(r * Q12)))
            expected.append((symbol, mode, guard,
                             ref.terr_ref(complex_of(parts), pilots, mode, guard, symbol, phase, r)))
            symbol += 1
    stim.close()
    _, err, _ = simulate(args.binary, args.work, "setpoint", args.seed)
    check = Check("timing error at the set-point, twelve mode and guard pairs")
    check.expect(len(err) == len(expected), f"{len(err)} records for {len(expected)} symbols")
    worst = 0.0
    for row, (symbol, mode, guard, want) in zip(err, expected):
        e = ref.err_dict(row)
        got = e["terr"] / Q12
        worst = max(worst, abs(got - want))
        print(f"mode {mode + 1} guard 1/{4 << guard:<2} terr {got:+.4f} reference {want:+.4f}")
        check.expect(e["symbol"] == symbol and e["terr_ok"] == 1, f"symbol {symbol} flags {e}")
        check.expect(abs(got - want) <= 0.002, f"mode {mode} guard {guard}: {got} vs {want}")
        check.expect(abs(got) <= 0.05, f"mode {mode} guard {guard}: {got} away from zero")
    print(f"largest difference from the reference {worst:.5f} samples")
    return check.finish()


# -----------------------------------------------------------------------------
# Pull-in readings across +-90% of the range
# -----------------------------------------------------------------------------
def test_pullin(args):
    pilots = ref.PilotSet()
    stim = ref.Stimulus(os.path.join(args.work, "pullin.stim"), pilots, gap_prob=0.02)
    rng = np.random.default_rng(12)
    expected = []
    symbol = 7
    cases = [(1, guard, t) for guard in range(4) for t in np.linspace(-0.9, 0.9, 7)]
    cases += [(0, 3, -0.9), (0, 3, 0.9), (2, 1, -0.9), (2, 1, 0.9)]
    if args.branches == 2:
        # one branch in the stream, both in the descriptor
        cases.append((1, 2, 0.5))
    for number, (mode, guard, fraction) in enumerate(cases):
        count = 1 if args.branches == 2 and number == len(cases) - 1 else args.branches
        n = ref.fft_size(mode)
        true = fraction * n / (2 * pilots.spacing)
        r = 1.5
        start = -(ref.guard_len(mode, guard) / 2 + r) + true
        phase = int(rng.integers(0, pilots.period))
        parts = []
        for _ in range(count):
            x = ref.transmit(pilots, mode, symbol, phase, rng)
            y = ref.receive(x, mode, start, snr_db=30, common=rng.uniform(0, 6.3), rng=rng)
            parts.append(ref.quantize(y))
        stim.symbol(branch_list(parts, count), symbol, mode, guard, phase=phase,
                    r_q12=int(round(r * Q12)), mask=(1 << args.branches) - 1)
        want = ref.terr_ref(complex_of(parts), pilots, mode, guard, symbol, phase, r)
        expected.append((mode, guard, true, want))
        symbol += 1
    stim.close()
    _, err, _ = simulate(args.binary, args.work, "pullin", args.seed)
    check = Check("timing error pull-in readings across +-90% of the range")
    check.expect(len(err) == len(expected), f"{len(err)} records for {len(expected)} symbols")
    for row, (mode, guard, true, want) in zip(err, expected):
        got = ref.err_dict(row)["terr"] / Q12
        print(f"mode {mode + 1} guard 1/{4 << guard:<2} true {true:+9.3f} terr {got:+9.4f} "
              f"reference {want:+9.4f}")
        check.expect(abs(got - want) <= 0.005, f"{got} vs reference {want}")
        check.expect(abs(got - true) <= 0.1, f"{got} vs true {true}")
    return check.finish()


# -----------------------------------------------------------------------------
# Echo sweep in mode 3
# -----------------------------------------------------------------------------
def test_echo(args):
    pilots = ref.PilotSet()
    stim = ref.Stimulus(os.path.join(args.work, "echo.stim"), pilots)
    rng = np.random.default_rng(13)
    mode, guard = 2, 1
    delays = [16, 50, 100, 200, 300, 400, 512, 700, 1000]
    expected = []
    for number, delay in enumerate(delays):
        symbol = 40 + number
        phase = int(rng.integers(0, pilots.period))
        parts = []
        for _ in range(args.branches):
            x = ref.transmit(pilots, mode, symbol, phase, rng)
            y = ref.receive(x, mode, -ref.guard_len(mode, guard) / 2,
                            paths=((0.0, 1.0), (delay, 0.5 * np.exp(1j * rng.uniform(0, 6.3)))),
                            snr_db=40, common=rng.uniform(0, 6.3), rng=rng)
            parts.append(ref.quantize(y))
        stim.symbol(branch_list(parts, args.branches), symbol, mode, guard, phase=phase)
        equal = np.mean([np.mean(ref.slope_terms(y, pilots, mode, guard, symbol, phase, 0.0))
                         for y in complex_of(parts)]) * ref.fft_size(mode) / (2 * math.pi * 12)
        expected.append((delay, ref.terr_ref(complex_of(parts), pilots, mode, guard, symbol,
                                             phase, 0.0), equal))
    stim.close()
    _, err, _ = simulate(args.binary, args.work, "echo", args.seed)
    check = Check("timing error with a -6 dB echo in mode 3")
    check.expect(len(err) == len(expected), f"{len(err)} records for {len(expected)} symbols")
    for row, (delay, want, equal) in zip(err, expected):
        got = ref.err_dict(row)["terr"] / Q12
        print(f"echo at {delay:5d} samples: terr {got:+.4f} reference {want:+.4f}, "
              f"estimate error {got:+.4f} samples from the first path "
              f"(equal weights would read {equal:+.4f})")
        check.expect(abs(got - want) <= 0.005, f"delay {delay}: {got} vs {want}")
        check.expect(abs(got) < 1 / 16, f"delay {delay}: error {got} over 1/16 sample")
    return check.finish()


# -----------------------------------------------------------------------------
# Integer carrier-offset search at 5 dB SNR
# -----------------------------------------------------------------------------
def test_ioff(args):
    pilots = ref.PilotSet()
    stim = ref.Stimulus(os.path.join(args.work, "ioff.stim"), pilots, gap_prob=0.02)
    rng = np.random.default_rng(14)
    offsets = [-16, -11, -3, 0, 4, 9, 16]
    expected = []
    symbol = 1
    for mode in range(3):
        guard = (mode + 1) % 4
        for d in offsets:
            phase = int(rng.integers(0, pilots.period))
            start = -ref.guard_len(mode, guard) / 2 + rng.uniform(-6, 6)
            parts = []
            for _ in range(args.branches):
                x = ref.transmit(pilots, mode, symbol, phase, rng)
                y = ref.receive(x, mode, start, offset=d, snr_db=5, common=rng.uniform(0, 6.3),
                                rng=rng)
                parts.append(ref.quantize(y))
            stim.symbol(branch_list(parts, args.branches), symbol, mode, guard, phase=phase,
                        phase_ok=0, state=ref.ST_FREQ)
            expected.append((mode, d, ref.ioff_ref(complex_of(parts), pilots, mode)))
            symbol += 1
    stim.close()
    _, err, _ = simulate(args.binary, args.work, "ioff", args.seed)
    check = Check("integer carrier-offset search at 5 dB SNR")
    check.expect(len(err) == len(expected), f"{len(err)} records for {len(expected)} symbols")
    for row, (mode, d, want) in zip(err, expected):
        e = ref.err_dict(row)
        print(f"mode {mode + 1} offset {d:+3d}: ioff {e['ioff']:+3d} ok {e['ioff_ok']} "
              f"reference {want:+3d} terr_ok {e['terr_ok']}")
        check.expect(want == d, f"reference search missed {d} (found {want})")
        check.expect(e["ioff"] == d and e["ioff_ok"] == 1 and e["phase_ok"] == 0,
                     f"offset {d}: {e}")
        check.expect(e["terr_ok"] == 0, "terr_ok without the pattern phase")
    return check.finish()


# -----------------------------------------------------------------------------
# Pattern phase and energy ratio
# -----------------------------------------------------------------------------
def test_phase(args):
    pilots = ref.PilotSet()
    stim = ref.Stimulus(os.path.join(args.work, "phase.stim"), pilots, gap_prob=0.02)
    rng = np.random.default_rng(15)
    expected = []
    symbol = 65530
    for trial in range(12):
        mode = trial % 3
        guard = trial % 4
        true_phase = int(rng.integers(0, pilots.period))
        tracking = trial % 2 == 1
        snr = 5 if not tracking else 20
        parts = []
        for _ in range(args.branches):
            x = ref.transmit(pilots, mode, symbol, true_phase, rng)
            y = ref.receive(x, mode, -ref.guard_len(mode, guard) / 2 + rng.uniform(-3, 3),
                            snr_db=snr, common=rng.uniform(0, 6.3), rng=rng)
            parts.append(ref.quantize(y))
        ctl_phase = true_phase if tracking else int(rng.integers(0, pilots.period))
        stim.symbol(branch_list(parts, args.branches), symbol, mode, guard,
                    state=ref.ST_TRACK if tracking else ref.ST_PHASE, phase=ctl_phase,
                    phase_ok=int(tracking))
        energy = ref.energy_ref(complex_of(parts), pilots, mode, symbol, ctl_phase)
        expected.append((symbol, mode, true_phase, tracking, energy,
                         ref.phase_ref(complex_of(parts), pilots, mode, symbol)))
        symbol = (symbol + 1) % 65536
    stim.close()
    _, err, _ = simulate(args.binary, args.work, "phase", args.seed)
    check = Check("scattered-pilot pattern phase and energy ratio")
    check.expect(len(err) == len(expected), f"{len(err)} records for {len(expected)} symbols")
    for row, (symbol, mode, true_phase, tracking, energy, want) in zip(err, expected):
        e = ref.err_dict(row)
        got = e["energy"] / Q12
        print(f"symbol {symbol:5d} mode {mode + 1} phase {true_phase}: found {e['phase']} "
              f"ok {e['phase_ok']} reference {want}, energy {got:.4f} reference {energy:.4f}")
        check.expect(abs(got - energy) <= 0.02 * energy + 2 / Q12, f"energy {got} vs {energy}")
        check.expect(e["symbol"] == symbol, f"symbol {e['symbol']} for {symbol}")
        if tracking:
            check.expect(e["phase_ok"] == 0, "phase_ok outside PHASE")
        else:
            check.expect(want == true_phase, f"reference phase {want} for {true_phase}")
            check.expect(e["phase"] == true_phase and e["phase_ok"] == 1, f"phase {e}")
    return check.finish()


# -----------------------------------------------------------------------------
# Rotator, pilot flags and carrier error
# -----------------------------------------------------------------------------
def test_rotator(args):
    pilots = ref.PilotSet()
    stim = ref.Stimulus(os.path.join(args.work, "rotator.stim"), pilots, gap_prob=0.05)
    rng = np.random.default_rng(16)
    plan = []
    symbol = 300
    step = 0.0021
    tau = 2.3
    sequences = [(0, 1, 6), (1, 3, 3), (2, 0, 3)]
    for mode, guard, length in sequences:
        n = ref.fft_size(mode)
        acc = int(rng.integers(0, n * 4096))
        common = rng.uniform(0, 6.3)
        prev = None
        for number in range(length):
            phase = int(rng.integers(0, pilots.period))
            disc = 1 if (mode == 0 and number == 3) else 0
            bank = 1 if (mode == 0 and number == 4) else 0
            start = -ref.guard_len(mode, guard) / 2 + acc / 4096 + tau
            parts = []
            for b in range(args.branches):
                x = ref.transmit(pilots, mode, symbol, phase, rng)
                y = ref.receive(x, mode, start, paths=((0.0, 1.0 - 0.3 * b),), snr_db=30,
                                common=common + 0.7 * b, rng=rng)
                parts.append(ref.quantize(y))
            # r must not change the rotation
            stim.symbol(branch_list(parts, args.branches), symbol, mode, guard, acc=acc,
                        bank=bank, disc=disc, phase=phase,
                        r_q12=int(rng.integers(-64 * 4096, 64 * 4096)))
            cerr = None
            continuous = prev is not None and disc == 0 and prev[3] == bank
            if continuous:
                cerr = ref.cerr_ref(complex_of(prev[0]), complex_of(parts), pilots, mode,
                                    prev[1], acc, guard)
            plan.append((symbol, mode, guard, acc, phase, parts, cerr))
            prev = (parts, acc, symbol, bank)
            symbol += 1
            move = int(rng.integers(-40, 40)) * 4096 + int(rng.integers(-4096, 4096))
            acc = (acc + move) % (n * 4096)
            common += step * 2 * math.pi
    # In D, a symbol read from branch A alone although its descriptor names
    # both branches is measured from A; the carrier error needs two symbols of
    # the same branch set.
    if args.branches == 2:
        mode, guard = 0, 1
        common = 0.4
        acc = 12345
        prev = None
        for number in range(3):
            start = -ref.guard_len(mode, guard) / 2 + acc / 4096 + tau
            parts = []
            for b in range(2 if number == 0 else 1):
                x = ref.transmit(pilots, mode, symbol, 0, rng)
                y = ref.receive(x, mode, start, snr_db=30, common=common + b, rng=rng)
                parts.append(ref.quantize(y))
            stim.symbol(branch_list(parts, len(parts)), symbol, mode, guard, acc=acc, mask=3)
            cerr = None
            if number == 2:
                cerr = ref.cerr_ref(complex_of(prev), complex_of(parts), pilots, mode, acc, acc,
                                    guard)
            plan.append((symbol, mode, guard, acc, 0, parts, cerr))
            prev = parts
            symbol += 1
            common += step * 2 * math.pi

    # A soft restart in the middle of a symbol drops the rest of it, and the
    # next symbol has no carrier error because the history is gone.
    # A reset in the middle of a symbol does the same.
    mode, guard = 0, 2
    cut = 700
    cut_symbols = []
    for number in range(4):
        x = ref.transmit(pilots, mode, symbol, 0, rng)
        y = ref.receive(x, mode, -ref.guard_len(mode, guard) / 2, snr_db=30, rng=rng)
        parts = [ref.quantize(y) for _ in range(args.branches)]
        stim.symbol(branch_list(parts, args.branches), symbol, mode, guard,
                    restart_at=cut if number == 0 else None,
                    reset_at=cut if number == 2 else None)
        if number % 2 == 0:
            cut_symbols.append(symbol)
        else:
            plan.append((symbol, mode, guard, 0, 0, parts, None))
        symbol += 1
    cut_rows = (cut + 1) * args.branches
    stim.close()
    rot, err, _ = simulate(args.binary, args.work, "rotator", args.seed)
    check = Check("rotator, pilot flags and carrier error")
    check.expect(len(err) == len(plan), f"{len(err)} records for {len(plan)} symbols")
    position = 0
    worst = 0.0
    total = 0
    for number, (symbol, mode, guard, acc, phase, parts, cerr) in enumerate(plan):
        if symbol - 1 in cut_symbols:
            # carriers accepted before the restart may leave the pipeline or not
            left = [row for row in rot[position:] if row[10] == symbol - 1]
            check.expect(len(left) <= cut_rows, f"{len(left)} carriers after the restart")
            position += len(left)
        k_total = ref.num_carriers(mode)
        sp = pilots.sp_mask(mode, symbol, phase)
        cp = pilots.cp_mask(mode)
        bits = pilots.lfsr_bits(mode)
        count = k_total * len(parts)
        rows = np.array(rot[position:position + count])
        position += count
        if len(rows) != count:
            check.expect(False, f"symbol {symbol}: {len(rows)} rotated carriers")
            continue
        for b, (yi, yq) in enumerate(parts):
            mine = rows[rows[:, 0] == b]
            want_i, want_q = ref.rotate_ref(yi, yq, mode, guard, acc)
            want_i = np.clip(want_i, -ref.FFT_MAX - 1, ref.FFT_MAX)
            want_q = np.clip(want_q, -ref.FFT_MAX - 1, ref.FFT_MAX)
            error = np.maximum(np.abs(mine[:, 2] - want_i), np.abs(mine[:, 3] - want_q))
            worst = max(worst, float(error.max()))
            total += int(np.sum(error > 2.5))
            check.expect(np.array_equal(mine[:, 1], np.arange(k_total)), "carrier order")
            check.expect(np.array_equal(mine[:, 4], sp.astype(int)), f"sp flags symbol {symbol}")
            check.expect(np.array_equal(mine[:, 5], bits), f"sp_sign symbol {symbol}")
            check.expect(np.array_equal(mine[:, 6], cp.astype(int)), f"cp flags symbol {symbol}")
            check.expect(mine[0, 7] == int(b == 0) and mine[-1, 8] == int(b == len(parts) - 1),
                         "sos and eos")
            check.expect(np.all(mine[:, 10] == symbol), "descriptor symbol")
        e = ref.err_dict(err[number]) if number < len(err) else {}
        if cerr is None:
            print(f"symbol {symbol} mode {mode + 1}: cerr_ok {e.get('cerr_ok')} (no reference)")
            check.expect(e.get("cerr_ok") == 0, f"symbol {symbol}: cerr_ok across a break")
        else:
            print(f"symbol {symbol} mode {mode + 1}: cerr {e.get('cerr')} ok {e.get('cerr_ok')} "
                  f"reference {cerr:.1f} LSB (step {step * ref.ANG_TURN:.1f})")
            check.expect(e.get("cerr_ok") == 1 and abs(e.get("cerr", 0) - cerr) <= 4,
                         f"symbol {symbol}: cerr {e}")
    print(f"rotated carriers: largest error {worst:.2f} LSB, {total} over 2.5 LSB")
    check.expect(position == len(rot), f"{len(rot) - position} extra rotated carriers")
    check.expect(total == 0, "rotated carriers off the reference")
    return check.finish()


# -----------------------------------------------------------------------------
# Delay-profile scanner
# -----------------------------------------------------------------------------
def test_profile(args):
    pilots = ref.PilotSet()
    rng = np.random.default_rng(17)
    cases = [
        (26, [(10, 1.0), (200, 0.5), (2040, 0.18)]),
        (2, [(10, 1.0), (200, 0.5), (2040, 0.18)]),
        (64, [(2000, 0.9), (30, 0.7), (1990, 0.3)]),
        (255, [(700, 0.8), (1500, 0.79)]),
        (0, [(5, 1.0)]),
        (128, [(1024, 1.0), (0, 0.75), (2047, 0.71)]),
    ]
    mode = 0
    expected = []
    symbol = 500
    files = []
    for number, (threshold, paths) in enumerate(cases):
        stim = ref.Stimulus(os.path.join(args.work, f"profile{number}.stim"), pilots,
                            threshold=threshold)
        pi = rng.normal(0, 30, 2048)
        pq = rng.normal(0, 30, 2048)
        for bin_index, amplitude in paths:
            angle = rng.uniform(0, 6.3)
            pi[bin_index] += amplitude * 100000 * math.cos(angle)
            pq[bin_index] += amplitude * 100000 * math.sin(angle)
        pi = np.round(pi).astype(int)
        pq = np.round(pq).astype(int)
        for s in range(3):
            x = ref.transmit(pilots, mode, symbol + s, 0, rng)
            y = ref.receive(x, mode, -ref.guard_len(mode, 1) / 2, snr_db=30, rng=rng)
            stim.symbol([(0, *ref.quantize(y))], symbol + s, mode, 1)
            if s == 0:
                stim.profile(pi, pq)
        stim.close()
        files.append(f"profile{number}")
        expected.append(ref.scan_ref(pi, pq, threshold, mode, pilots.shift))
    check = Check("delay-profile scanner")
    for number, name in enumerate(files):
        _, err, _ = simulate(args.binary, args.work, name, args.seed)
        peak, first, last = expected[number]
        check.expect(len(err) == 3, f"{len(err)} records")
        if len(err) != 3:
            continue
        e = [ref.err_dict(row) for row in err]
        print(f"case {number}: threshold {cases[number][0]:3d} strongest bin {peak:4d}: "
              f"first {e[1]['prof_first']:+5d} last {e[1]['prof_last']:+5d} "
              f"(reference {first:+5d} {last:+5d}) prof_ok {[x['prof_ok'] for x in e]}")
        check.expect(e[0]["prof_ok"] == 0 and e[1]["prof_ok"] == 1 and e[2]["prof_ok"] == 0,
                     "prof_ok sequence")
        check.expect(e[1]["prof_first"] == first and e[1]["prof_last"] == last,
                     f"case {number}: extents")
    return check.finish()


# -----------------------------------------------------------------------------
# CORDIC accuracy
# -----------------------------------------------------------------------------
def test_cordic(args):
    rng = np.random.default_rng(18)
    count = 20000
    radius = 2.0 ** rng.uniform(6, 17, count)
    radius[:16] = ref.FFT_MAX
    angle = rng.uniform(-math.pi, math.pi, count)
    angle[16:32] = np.arange(16) * math.pi / 8
    vi = np.clip(np.round(radius * np.cos(angle)), -ref.FFT_MAX, ref.FFT_MAX).astype(int)
    vq = np.clip(np.round(radius * np.sin(angle)), -ref.FFT_MAX, ref.FFT_MAX).astype(int)
    vi[32:48] = ref.FFT_MAX * np.array([1, -1] * 8)
    vq[32:48] = ref.FFT_MAX * np.array([1, 1, -1, -1] * 4)
    turn = rng.integers(0, ref.Z_TURN, count)
    path = os.path.join(args.work, "cordic.stim")
    with open(path, "w") as f:
        f.writelines(f"{a} {b} {c}\n" for a, b, c in zip(vi, vq, turn))
    _, _, out = simulate(args.binary, args.work, "cordic", args.seed)
    check = Check("CORDIC vectoring and rotation accuracy")
    vec = {row[1]: row[2:] for row in out if row[0] == "VEC"}
    rot = {row[1]: row[2:] for row in out if row[0] == "ROTC"}
    check.expect(len(vec) == count and len(rot) == count, "vector count")
    v = vi + 1j * vq
    got_angle = np.array([vec[j][0] for j in range(count)])
    got_mag = np.array([vec[j][1] for j in range(count)])
    want_angle = np.angle(v) / (2 * math.pi) * ref.ANG_TURN
    angle_error = (got_angle - want_angle + ref.ANG_TURN / 2) % ref.ANG_TURN - ref.ANG_TURN / 2
    mag_error = got_mag - ref.VEC_GAIN * np.abs(v)
    w = v * np.exp(2j * math.pi * turn / ref.Z_TURN) * ref.ROT_GAIN
    got_rot = np.array([rot[j][0] + 1j * rot[j][1] for j in range(count)])
    inside = (np.abs(w.real) < ref.FFT_MAX) & (np.abs(w.imag) < ref.FFT_MAX)
    rot_error = np.maximum(np.abs(got_rot.real - w.real), np.abs(got_rot.imag - w.imag))
    print(f"vectoring angle error: {np.max(np.abs(angle_error)):.3f} LSB max, "
          f"{np.sqrt(np.mean(angle_error ** 2)):.3f} LSB rms, |v| from 2^6 to 2^17.5")
    print(f"vectoring magnitude error: {np.max(np.abs(mag_error)):.3f} LSB max")
    print(f"rotation error: {np.max(rot_error[inside]):.3f} LSB max, "
          f"{np.sqrt(np.mean(rot_error[inside] ** 2)):.3f} LSB rms, {np.sum(~inside)} saturated")
    check.expect(np.max(np.abs(angle_error)) <= 1.0, "angle error")
    check.expect(np.max(np.abs(mag_error)) <= 1.5, "magnitude error")
    check.expect(np.max(rot_error[inside]) <= 1.0, "rotation error")
    saturated = got_rot[~inside]
    check.expect(np.all((np.abs(saturated.real) >= ref.FFT_MAX) |
                        (np.abs(saturated.imag) >= ref.FFT_MAX)), "saturation")
    return check.finish()


# -----------------------------------------------------------------------------
# Other pilot patterns: P = 3, 2 and 1
# -----------------------------------------------------------------------------
def test_patterns(args, first=1000):
    banks = [ref.PilotSet(spacing=9, shift=3, seed=21), ref.PilotSet(spacing=8, shift=4, seed=22),
             ref.PilotSet(spacing=5, shift=5, seed=23)]
    stim = ref.Stimulus(os.path.join(args.work, "patterns.stim"), banks, gap_prob=0.02)
    rng = np.random.default_rng(19)
    plan = []
    symbol = first
    for bank, pilots in enumerate(banks):
        for number in range(6):
            mode = number % 3
            guard = (number + bank) % 4
            true_phase = int(rng.integers(0, pilots.period))
            searching = number >= 3
            true = rng.uniform(-0.5, 0.5) * ref.fft_size(mode) / (2 * pilots.spacing)
            start = -ref.guard_len(mode, guard) / 2 + true
            parts = []
            for _ in range(args.branches):
                x = ref.transmit(pilots, mode, symbol, true_phase, rng)
                y = ref.receive(x, mode, start, snr_db=10 if searching else 30,
                                common=rng.uniform(0, 6.3), rng=rng)
                parts.append(ref.quantize(y))
            stim.symbol(branch_list(parts, args.branches), symbol, mode, guard, bank=bank,
                        state=ref.ST_PHASE if searching else ref.ST_TRACK, phase=true_phase)
            want = ref.terr_ref(complex_of(parts), pilots, mode, guard, symbol, true_phase, 0.0)
            plan.append((bank, pilots, symbol, mode, true_phase, searching, true, want))
            symbol += 1
    stim.close()
    rot, err, _ = simulate(args.binary, args.work, "patterns", args.seed)
    check = Check("pilot patterns with P = 3, 2 and 1")
    check.expect(len(err) == len(plan), f"{len(err)} records for {len(plan)} symbols")
    position = 0
    for row, (bank, pilots, symbol, mode, phase, searching, true, want) in zip(err, plan):
        e = ref.err_dict(row)
        count = ref.num_carriers(mode) * args.branches
        rows = np.array(rot[position:position + count])
        position += count
        mine = rows[rows[:, 0] == 0]
        sp = pilots.sp_mask(mode, symbol, phase).astype(int)
        got = e["terr"] / Q12
        print(f"bank {bank} spacing {pilots.spacing} shift {pilots.shift} mode {mode + 1}: "
              f"terr {got:+9.4f} reference {want:+9.4f} true {true:+9.3f}, "
              f"phase {e['phase']} ok {e['phase_ok']} true {phase}")
        check.expect(np.array_equal(mine[:, 4], sp), f"sp flags symbol {symbol}")
        check.expect(np.array_equal(mine[:, 5], pilots.lfsr_bits(mode)), f"signs {symbol}")
        check.expect(np.array_equal(mine[:, 6], pilots.cp_mask(mode).astype(int)),
                     f"cp flags symbol {symbol}")
        if searching:
            check.expect(e["phase_ok"] == 1 and e["phase"] == phase, f"phase {e}")
        else:
            check.expect(abs(got - want) <= 0.002 and abs(got - true) <= 0.05, f"terr {e}")
    return check.finish()


TESTS = {
    "setpoint": test_setpoint,
    "pullin": test_pullin,
    "echo": test_echo,
    "ioff": test_ioff,
    "phase": test_phase,
    "rotator": test_rotator,
    "profile": test_profile,
    "cordic": test_cordic,
    "patterns": test_patterns,
    # P = 3 with symbol numbers crossing 2^14, where (symbol + phase) mod 3
    # needs every bit of the symbol number
    "patterns_high": lambda args: test_patterns(args, first=16381),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--binary", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--branches", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    sys.exit(TESTS[args.test](args))


if __name__ == "__main__":
    main()
