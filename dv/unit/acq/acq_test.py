#!/usr/bin/env python3
# =============================================================================
# acq_test.py : jcs_acq unit tests, signals, simulation and checks
# =============================================================================
import argparse
import os
import subprocess
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from acq_ref import Reference, metrics, metrics_dual, wrap_turn  # noqa: E402
from acq_signal import fft_size, guard_len, make_signal, write_samples  # noqa: E402

SNR_DB = 5.0
SEARCH_BUDGET = 6          # symbols from the first sample to confirmation
START_TOL = 2              # samples between the design and the reference
WORD_TOL = 2.5e-4           # carrier spacings between the design and the reference
METRIC_TOL = 64            # Q0.16 LSB
TRUE_CFO_TOL = 0.05        # carrier spacings against the generated offset
CHANGE_BUDGET = 16         # symbols from a guard change to the new confirmation
CONFIRM_LATENCY = 52       # cycles from the emitting strobe to acq.confirmed, plus the pair
DUAL_LATENCY = 53          # the same in variant D, one stage more for the branch sums
BEAT_LATENCY = 3           # cycles from a strobe to the first window beat
EMIT_TOL = 3               # samples between the design's and the reference's emission
TIE_TOL = 8                # Q0.16 LSB, reference metrics that the design may rank either way
JUMP_SHIFT = 8             # applied shifts beyond this flag the next window as a timing jump
PULSE_SNR_DB = 15.0        # SNR of the pulse-extent test
PULSE_TOL = 8              # samples between the design's and the reference's pulse extent
PLACE_TOL = 4              # samples of the first window from Ng/2 of the strongest path
REJOIN_MUTE = 1003         # ADC strobes branch 1 misses in the rejoin test
REJOIN_WARM = 32           # Fs samples of warm-up before a branch joins a running timeline


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
def simulate(binary, work, files, plusargs):
    log = os.path.join(work, "acq.log")
    cmd = [binary, f"+log={log}", "+verilator+rand+reset+2", "+verilator+seed+7"]
    cmd += [f"+samples{b}={f}" for b, f in enumerate(files)]
    cmd += [f"+{k}={v}" for k, v in plusargs.items()]
    run = subprocess.run(cmd, capture_output=True, text=True)
    text = run.stdout + run.stderr
    events = []
    if os.path.exists(log):
        with open(log) as f:
            for line in f:
                parts = line.split()
                if parts:
                    events.append((parts[0], [int(v) if v.lstrip("-").isdigit() else v
                                              for v in parts[1:]]))
    return run.returncode, text, events


def sim_ok(rc, text):
    return rc == 0 and "TB DONE errors=0" in text


def of_kind(events, kind):
    return [v for k, v in events if k == kind]


def reference(i, q, **kwargs):
    rho, theta = metrics(i, q)
    return Reference().run(rho, theta, **kwargs)


def word_error(a, b, mode):
    span = 1 << (18 - mode)
    return (a - b + span // 2) % span - span // 2


def window_error(first_win, mode, guard, starts, base=0):
    """First window start against the generated signal, in samples after the
    point Ng/2 into the guard of the nearest symbol of the pair."""
    offsets = [first_win[1] - (p - base) for p, m, g in starts if (m, g) == (mode, guard)]
    return min(offsets, key=abs) - guard_len(mode, guard) // 2


def check_confirm(tag, got, ref, mode, guard, starts, cfo, errors, base=0, spread=0,
                  latency_base=CONFIRM_LATENCY, rho=None):
    """got: CONFIRM fields and the first WIN fields; ref: reference event.
    Given the reference metric rho, an emission further than EMIT_TOL from the
    reference's passes when the design's candidate ties with the reference's
    within TIE_TOL."""
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    conf, first_win = got
    if (conf[1], conf[2]) != (mode, guard):
        errors.append(f"{tag}: confirmed mode {conf[1]} guard {conf[2]}, sent {mode} {guard}")
        return
    if ref is None or (ref["mode"], ref["guard"]) != (mode, guard):
        errors.append(f"{tag}: reference did not confirm the sent pair")
        return
    if first_win is None:
        errors.append(f"{tag}: no window after confirmation")
        return
    if abs(first_win[1] - ref["start"]) > START_TOL:
        errors.append(f"{tag}: first window at {first_win[1]}, reference {ref['start']}")
    if abs(word_error(conf[3], ref["frac_word"], mode)) > WORD_TOL * (1 << (18 - mode)):
        errors.append(f"{tag}: frac_word {conf[3]}, reference {ref['frac_word']}")
    # the strobe 52 + pair cycles before acq.confirmed is the emitting sample,
    # which may differ by a few samples from the reference where the
    # quantized metric breaks a tie differently
    latency = latency_base + 4 * mode + guard
    backs = [k for k in range(4) if conf[5 + k] == latency]
    if not backs:
        errors.append(f"{tag}: confirmation latencies {conf[5:]}, none is {latency}")
    elif abs(conf[0] - backs[0] - ref["t"]) > EMIT_TOL:
        half = (n + ng) // 2
        pair = 4 * mode + guard
        tie = rho is not None and (rho[pair, conf[0] - backs[0] - half]
                                   >= rho[pair, ref["t"] - half] - TIE_TOL / 65536.0)
        if not tie:
            errors.append(f"{tag}: peak emitted at {conf[0] - backs[0]}, reference {ref['t']}")
    if abs(conf[4] - int(round(ref["metric"] * 65536))) > METRIC_TOL:
        errors.append(f"{tag}: metric {conf[4]}, reference {ref['metric'] * 65536:.0f}")
    # against the generated signal
    offsets = [first_win[1] - (p - base) for p, m, g in starts if (m, g) == (mode, guard)]
    offset = min(offsets, key=abs)
    if not spread <= offset <= ng:
        errors.append(f"{tag}: window starts {offset} samples after the guard start, "
                      f"ISI-free from {spread} to {ng}")
    frac = conf[3] / float(1 << (18 - mode))
    if abs(wrap_turn(frac - cfo)) > TRUE_CFO_TOL:
        errors.append(f"{tag}: frac offset {frac:.4f} against {cfo:.4f} sent")


def check_latency(tag, events, branches, errors):
    got = {}
    for v in of_kind(events, "LATENCY"):
        if v[0] == "beat":
            got[("beat", v[1])] = v[2]
        else:
            got[("boundary", 0)] = v[1]
    expect = {("beat", b): BEAT_LATENCY + b for b in range(branches)}
    expect[("boundary", 0)] = BEAT_LATENCY + branches
    if got != expect:
        errors.append(f"{tag}: latencies {got}, expected {expect}")


# -----------------------------------------------------------------------------
# Trials
# -----------------------------------------------------------------------------
def trial_detect(args):
    binary, work, pair, seed, extra = args[:5]
    ppm = args[5] if len(args) > 5 else 0.0
    echo = args[6] if len(args) > 6 else None
    os.makedirs(work, exist_ok=True)
    mode, guard = pair >> 2, pair & 3
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    rng = np.random.default_rng(seed * 131 + pair)
    offset = int(rng.integers(0, n + ng))
    cfo = float(rng.uniform(-3.45, 3.45))
    level = 400.0 * 20.0 ** float(rng.uniform(0.0, 1.0))
    i, q, starts = make_signal([(mode, guard, 8)], seed * 131 + pair, SNR_DB, cfo, offset,
                               rms=level, ppm=ppm, echo=echo)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    rc, text, events = simulate(binary, work, [path], extra)
    tag = f"pair {pair} seed {seed} level {level:.0f}"
    errors = []
    if not sim_ok(rc, text):
        return tag, [f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}"], None
    refs = reference(i, q, stop_after_confirm=True)
    ref = refs[0] if refs else None
    confirms = of_kind(events, "CONFIRM")
    if not confirms:
        return tag, [f"{tag}: MISS, no confirmation"], None
    conf = confirms[0]
    symbols = conf[0] / (n + ng)
    detected = symbols if (conf[1], conf[2]) == (mode, guard) and symbols <= SEARCH_BUDGET else None
    if conf[0] > SEARCH_BUDGET * (n + ng):
        errors.append(f"{tag}: confirmed after {conf[0] / (n + ng):.2f} symbols")
    wins = of_kind(events, "WIN")
    if detected is not None:
        detected = (detected, window_error(wins[0], mode, guard, starts) if wins else None)
    check_confirm(tag, (conf, wins[0] if wins else None), ref, mode, guard, starts, cfo, errors,
                  spread=echo[0] if echo else 0)
    for a, b in zip(wins, wins[1:]):
        if b[1] - a[1] != n + ng:
            errors.append(f"{tag}: windows {a[0]} and {b[0]} are {b[1] - a[1]} apart")
    if of_kind(events, "CHANGE"):
        errors.append(f"{tag}: unexpected change report")
    check_latency(tag, events, 1, errors)
    return tag, errors, detected


def run_detect(binary, work, seeds, jobs, extra=None, need_all=True):
    jobs_list = [(binary, os.path.join(work, f"p{p}_s{s}"), p, s, extra or {})
                 for s in seeds for p in range(12)]
    with Pool(jobs) as pool:
        results = pool.map(trial_detect, jobs_list)
    errors = []
    times = []
    offsets = []
    for tag, errs, detected in results:
        errors += errs
        if detected is None:
            print(f"{tag}: MISSED")
        else:
            times.append(detected[0])
            print(f"{tag}: confirmed after {detected[0]:.2f} symbols, first window "
                  f"{detected[1]} samples from Ng/2")
            if detected[1] is not None:
                offsets.append(detected[1])
    hits = len(times)
    print(f"detected {hits} of {len(results)} trials ({100.0 * hits / len(results):.1f}%)")
    if times:
        print(f"confirmation after {np.mean(times):.2f} symbols on average, "
              f"{np.percentile(times, 95):.2f} at the 95th percentile, {max(times):.2f} at most")
    if offsets:
        offsets = np.array(offsets, dtype=float)
        print(f"first window error: mean {np.mean(offsets):+.1f}, RMS "
              f"{np.sqrt(np.mean(offsets ** 2)):.1f}, worst {offsets[np.argmax(abs(offsets))]:+.0f} "
              f"samples over {len(offsets)} windows")
    if not need_all:
        misses = [e for e in errors if "MISS" in e or "confirmed mode" in e or "symbols" in e]
        other = [e for e in errors if e not in misses]
        for e in misses:
            print("miss:", e)
        return other + ([] if hits >= 0.95 * len(results) else ["detection rate below 95%"])
    return errors


def test_detect(binary, work, jobs):
    return run_detect(binary, work, [1, 2], jobs)


def test_sweep(binary, work, jobs):
    return run_detect(binary, work, [11, 12, 13, 14, 15, 16], jobs, need_all=False)


def test_cadence(binary, work, jobs):
    errors = []
    for pair, seed, plusargs in ((1, 5, {"jitter": 1}), (6, 6, {"jitter": 1}),
                                 (3, 7, {"spacing": 22})):
        tag, errs, detected = trial_detect((binary, os.path.join(work, f"p{pair}"), pair, seed,
                                            plusargs))
        errors += errs + ([] if detected is not None else [f"{tag}: not detected"])
    return errors


def test_echo(binary, work, jobs):
    """Two-path channel, echo of -3 dB at half the guard: the pulse widens and
    the window must still start in the ISI-free part of the guard."""
    errors = []
    for pair, seed in ((5, 21), (9, 22)):
        ng = guard_len(pair >> 2, pair & 3)
        tag, errs, detected = trial_detect((binary, os.path.join(work, f"p{pair}"), pair, seed,
                                            {}, 0.0, (ng // 2, 0.7)))
        errors += errs + ([] if detected is not None else [f"{tag}: not detected"])
    return errors


def test_pulse_side(binary, work, jobs):
    """DR-15: mode 3 guard 1/4, a -6 dB path 1600 samples after the strongest
    one, and one 1131 samples before it. The pulse extent must show the side
    of the weaker path, and the first window must sit Ng/2 after the guard
    start of the strongest path."""
    mode, guard = 2, 0
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    errors = []
    for name, paths, strongest, side in (("late", [(0, 1.0), (1600, 0.5)], 0, 1),
                                         ("early", [(0, 0.5), (1131, 1.0)], 1131, -1)):
        sub = os.path.join(work, name)
        os.makedirs(sub, exist_ok=True)
        i, q, starts = make_signal([(mode, guard, 13)], 151 + side, PULSE_SNR_DB, 0.27, 3000,
                                   paths=paths)
        path = os.path.join(sub, "b0.hex")
        write_samples(path, i, q)
        rc, text, events = simulate(binary, sub, [path], {})
        tag = f"{name} path"
        if not sim_ok(rc, text):
            errors.append(f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}")
            continue
        rho, theta = metrics(i, q)
        refs = Reference().run(rho, theta, pulses=True, reacquire_on_change=False)
        ref_pulses = [(e["t"], e["lead"], e["trail"]) for e in refs if e["kind"] == "pulse"]
        pulses = of_kind(events, "PULSE")
        wins = of_kind(events, "WIN")
        print(f"{tag}: design pulses {[(p[1], p[2]) for p in pulses]}")
        print(f"{tag}: reference pulses {[(p[1], p[2]) for p in ref_pulses]}")
        if len(pulses) < 4:
            errors.append(f"{tag}: {len(pulses)} pulse reports")
        if len(pulses) != len(ref_pulses):
            errors.append(f"{tag}: {len(pulses)} pulse reports, reference {len(ref_pulses)}")
        for got, ref in zip(pulses, ref_pulses):
            if abs(got[1] - ref[1]) > PULSE_TOL or abs(got[2] - ref[2]) > PULSE_TOL:
                errors.append(f"{tag}: lead {got[1]} trail {got[2]}, reference {ref[1]} {ref[2]}")
            if side * (got[2] - got[1]) <= ng // 8:
                errors.append(f"{tag}: lead {got[1]} trail {got[2]} do not show the side")
        if not wins:
            errors.append(f"{tag}: no window")
        else:
            offset = window_error(wins[0], mode, guard,
                                  [(p + strongest, m, g) for p, m, g in starts])
            print(f"{tag}: first window {offset} samples from Ng/2 of the strongest path")
            if abs(offset) > PLACE_TOL:
                errors.append(f"{tag}: first window {offset} samples from Ng/2 of the "
                              "strongest path")
    return errors


def guard_change_case(binary, work, mode, g1, g2, ppm, plusargs):
    os.makedirs(work, exist_ok=True)
    n = fft_size(mode)
    segments = [(mode, g1, 9), (mode, g2, 18)]
    cfo = 0.21
    i, q, starts = make_signal(segments, 77, SNR_DB, cfo, 1000, ppm=ppm)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    rc, text, events = simulate(binary, work, [path], dict(plusargs, reacquire_on_change=1))
    if not sim_ok(rc, text):
        return [f"simulation failed: {text.strip().splitlines()[-3:]}"]
    refs = reference(i, q, reacquire_on_change=True)
    errors = []
    got = [(k, v) for k, v in events if k in ("CONFIRM", "CHANGE")]
    print("design:", [(k, v[0], v[1], v[2]) for k, v in got])
    print("reference:", [(e["kind"], e["t"], e["mode"], e["guard"]) for e in refs])
    kinds = [(k, v[1], v[2]) for k, v in got]
    expect = [("CONFIRM", mode, g1), ("CHANGE", mode, g2), ("CONFIRM", mode, g2)]
    if kinds != expect:
        return [f"events {kinds}, expected {expect}"]
    ref_kinds = [({"confirmed": "CONFIRM", "change": "CHANGE"}[e["kind"]], e["mode"], e["guard"])
                 for e in refs]
    if ref_kinds != expect:
        errors.append(f"reference events {ref_kinds}")
    change_at = [p for p, m, g in starts if g == g2][0]
    period = n + guard_len(mode, g2)
    reconfirm = got[2][1][0]
    symbols = (reconfirm - change_at) / period
    print(f"new guard confirmed {symbols:.2f} symbols after the change")
    if symbols > CHANGE_BUDGET:
        errors.append(f"reacquired after {symbols:.2f} symbols")
    wins = [v for k, v in events if k == "WIN" and v[1] > reconfirm]
    ref2 = refs[2] if len(refs) > 2 else None
    check_confirm("after change", (got[2][1], wins[0] if wins else None), ref2, mode, g2,
                  starts, cfo, errors)
    if wins and wins[0][9] != 1:
        errors.append("first window after reacquisition without disc.restart")
    return errors


def test_frac_corr(binary, work, jobs):
    """frac_word is the offset left under the NCO correction in force when it
    is reported. Mode 2, guard 1/16 to 1/4, true offset 1.37 carrier
    spacings. In the first case a correction of 1.9 spacings is held. In the
    second the correction moves from 1.9 to 1.6 spacings between the second
    and third peaks of the new pair, as the carrier loop moves it, so the
    angles of the averaged peaks were taken under another correction."""
    mode, g1, g2 = 1, 2, 0
    n = fft_size(mode)
    period = n + guard_len(mode, g2)
    true_cfo, corr_a, corr_b = 1.37, 1.9, 1.6
    spacing = 1 << (18 - mode)
    word_a, word_b = int(round(corr_a * spacing)), int(round(corr_b * spacing))
    errors = []
    for name, moved in (("held", False), ("moved", True)):
        sub = os.path.join(work, name)
        os.makedirs(sub, exist_ok=True)
        i, q, starts = make_signal([(mode, g1, 9), (mode, g2, 14)], 78, SNR_DB,
                                   true_cfo - corr_a, 1000)
        nco = np.full(len(i), word_a, dtype=np.int64)
        plusargs = {"reacquire_on_change": 1, "nco_before": word_a, "nco_after": word_a}
        if moved:
            rho, theta = metrics(i, q)
            refs = Reference().run(rho, theta, nco=nco)
            changes = [e for e in refs if e["kind"] == "change" and e["guard"] == g2]
            if not changes:
                errors.append(f"{name}: reference saw no change to guard {g2}")
                continue
            at = changes[0]["t"] - period // 2 - period + 10
            x = (i + 1j * q).astype(complex)
            x[at:] *= np.exp(2j * np.pi * (corr_a - corr_b) * np.arange(len(x) - at) / n)
            i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
            q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
            nco[at:] = word_b
            plusargs.update(nco_after=word_b, nco_switch_at=at)
        path = os.path.join(sub, "b0.hex")
        write_samples(path, i, q)
        rc, text, events = simulate(binary, sub, [path], plusargs)
        if not sim_ok(rc, text):
            errors.append(f"{name}: simulation failed: {text.strip().splitlines()[-3:]}")
            continue
        rho, theta = metrics(i, q)
        refs = Reference().run(rho, theta, nco=nco)
        got = [(k, v) for k, v in events if k in ("CONFIRM", "CHANGE")]
        print(f"{name}: design {[(k, v[0], v[1], v[2], v[3]) for k, v in got]}")
        print(f"{name}: reference {[(e['kind'], e['t'], e['frac_word']) for e in refs]}")
        # A false first confirmation of another pair is possible at 5 dB and is
        # reported again by a change, so only the sent pairs are judged here.
        kinds = [(k, v[1], v[2]) for k, v in got]
        ref_kinds = [({"confirmed": "CONFIRM", "change": "CHANGE"}[e["kind"]], e["mode"],
                      e["guard"]) for e in refs]
        if kinds != ref_kinds:
            errors.append(f"{name}: events {kinds}, reference {ref_kinds}")
            continue
        if ("CHANGE", mode, g2) not in kinds or kinds[-1] != ("CONFIRM", mode, g2):
            errors.append(f"{name}: events {kinds}, no change to the second guard")
        for (kind, v), ref in zip(got, refs):
            if (v[1], v[2]) not in ((mode, g1), (mode, g2)):
                continue
            left = true_cfo - nco[min(v[0], len(nco) - 1)] / spacing
            frac = v[3] / float(spacing)
            if abs(wrap_turn(frac - left)) > TRUE_CFO_TOL:
                errors.append(f"{name}: {kind} at {v[0]} frac offset {frac:.4f}, "
                              f"{wrap_turn(left):.4f} left under the correction")
            if abs(word_error(v[3], ref["frac_word"], mode)) > WORD_TOL * spacing:
                errors.append(f"{name}: {kind} frac_word {v[3]}, reference {ref['frac_word']}")
    return errors


def test_guard_change(binary, work, jobs):
    return guard_change_case(binary, work, 1, 2, 0, 0.0, {})


def test_ppm(binary, work, jobs):
    """DR-7: sampling offsets of +-20 ppm with the Farrow cadence of repeats
    and skips, acquisition and a guard change."""
    errors = []
    for name, pair, seed, ppm in (("plus", 9, 3, 20.0), ("minus", 6, 4, -20.0)):
        tag, errs, detected = trial_detect((binary, os.path.join(work, name), pair, seed,
                                            {"jitter": 1}, ppm))
        errors += errs + ([] if detected is not None else [f"{tag}: not detected"])
    errors += guard_change_case(binary, os.path.join(work, "minus_change"), 0, 3, 1, -20.0,
                                {"jitter": 1})
    errors += guard_change_case(binary, os.path.join(work, "plus_change"), 1, 1, 3, 20.0,
                                {"jitter": 1})
    return errors


def clip(shift, ng):
    return max(shift, -ng)


def test_shift(binary, work, jobs):
    """Window shifts and steps, given as one-cycle commands and as commands
    held up to sync.boundary, as jcs_loop gives them. Windows 10 and later
    get no command, so nothing may be applied at their boundaries."""
    errors = []
    for name, level in (("pulse", 0), ("level", 1)):
        errors += [f"{name}: {e}" for e in shift_case(binary, os.path.join(work, name), level)]
    return errors


def shift_case(binary, work, level):
    os.makedirs(work, exist_ok=True)
    mode, guard = 0, 1
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    i, q, starts = make_signal([(mode, guard, 20)], 31, SNR_DB, -0.3, 700)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    commands = {1: (5, 0), 2: (-3, 100), 3: (-300, -50), 4: (0, 4095), 5: (2, 0),
                6: (-256, 0), 7: (37, -4096), 8: (-2048, 7), 9: (1000, 0)}
    jumps = {5}
    cmd_path = os.path.join(work, "cmds.txt")
    with open(cmd_path, "w") as f:
        for k, (s, p) in commands.items():
            f.write(f"{k} {s} {p} {int(k in jumps)}\n")
    refs = reference(i, q, stop_after_confirm=True)
    commit_sample = refs[0]["start"] + 5 * (n + ng) + 100 if refs else 0
    rc, text, events = simulate(binary, work, [path], {"cmds": cmd_path,
                                                      "commit_at": commit_sample,
                                                      "cmd_level": level})
    if not sim_ok(rc, text):
        return [f"simulation failed: {text.strip().splitlines()[-3:]}"]
    errors = []
    wins = of_kind(events, "WIN")
    bnds = {v[0]: v for v in of_kind(events, "BND")}
    if not refs or len(wins) < 11:
        return [f"only {len(wins)} windows"]
    if wins[0][1] != refs[0]["start"]:
        errors.append(f"first window at {wins[0][1]}, reference {refs[0]['start']}")
    acc = 0
    modulus = n * 4096
    commit = of_kind(events, "COMMIT")
    for k, (a, b) in enumerate(zip(wins, wins[1:])):
        shift, step = commands.get(k, (0, 0))
        applied = clip(shift, ng)
        acc = (acc + applied * 4096 + step) % modulus
        if b[1] - a[1] != n + ng + applied:
            errors.append(f"window {k + 1} at {b[1]}, expected {a[1] + n + ng + applied}")
        bnd = bnds.get(k)
        if bnd is None or bnd[1:4] != [applied, step, acc]:
            errors.append(f"boundary {k}: {bnd}, expected shift {applied} step {step} acc {acc}")
        if b[4] != applied or b[5] != acc:
            errors.append(f"descriptor {k + 1}: shift {b[4]} acc {b[5]}")
        if bnd and bnd[4] != a[1] + n - 1:
            errors.append(f"boundary {k} after sample {bnd[4]}, window ended at {a[1] + n - 1}")
        first_new = commit and a[1] <= commit[0][0] < b[1]
        if b[10] != int(bool(first_new)):
            errors.append(f"descriptor {k + 1}: disc.commit {b[10]}")
        if b[9] != 0 or b[11] != 0:
            errors.append(f"descriptor {k + 1}: restart {b[9]} branch_set {b[11]}")
        if b[13] != int(abs(applied) > JUMP_SHIFT or k in jumps):
            errors.append(f"descriptor {k + 1}: disc.timing {b[13]} after a shift of {applied}")
        if commit and b[1] > commit[0][0] and (b[6], b[7]) != (commit[0][1], 1):
            errors.append(f"descriptor {k + 1}: generation {b[6]} bank {b[7]}")
    if not commit:
        errors.append("no commit landed")
    return errors


def test_branch_loss(binary, work, jobs):
    errors = []
    mode, guard = 1, 1
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    for lost in (1, 0):
        sub = os.path.join(work, f"lose{lost}")
        os.makedirs(sub, exist_ok=True)
        files = []
        for b in range(2):
            i, q, starts = make_signal([(mode, guard, 10)], 55, SNR_DB, 0.12, 333,
                                       noise_seed=900 + b)
            files.append(os.path.join(sub, f"b{b}.hex"))
            write_samples(files[-1], i, q)
            if b == 0:
                i0, q0 = i, q
        refs = reference(i0, q0, stop_after_confirm=True)
        if not refs:
            errors.append("reference did not confirm")
            continue
        lose_at = refs[0]["start"] + (n + ng) + n // 2
        rc, text, events = simulate(binary, sub, files, {"lose_branch": lost, "lose_at": lose_at})
        tag = f"branch {lost} lost"
        if not sim_ok(rc, text):
            errors.append(f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}")
            continue
        wins = of_kind(events, "WIN")
        aborts = of_kind(events, "ABORT")
        if [a[1] for a in aborts] != [1 << lost]:
            errors.append(f"{tag}: aborts {aborts}")
        if not of_kind(events, "LOST"):
            errors.append(f"{tag}: no lost event")
        for a, b in zip(wins, wins[1:]):
            if b[1] - a[1] != n + ng:
                errors.append(f"{tag}: windows {a[0]} and {b[0]} are {b[1] - a[1]} apart")
            if b[0] != a[0] + 1:
                errors.append(f"{tag}: window numbers {a[0]} then {b[0]}")
        after = [w for w in wins if w[1] > lose_at]
        before = [w for w in wins if w[1] <= lose_at]
        if len(after) < 3:
            errors.append(f"{tag}: {len(after)} windows after the loss")
        else:
            if after[0][8] != 3 - (1 << lost) or after[0][11] != 1:
                errors.append(f"{tag}: first window after the loss branches {after[0][8]} "
                              f"branch_set {after[0][11]}")
            if any(w[11] for w in after[1:]):
                errors.append(f"{tag}: branch_set repeated")
        if any(w[8] != 3 for w in before):
            errors.append(f"{tag}: windows before the loss without both branches")
        if of_kind(events, "CHANGE"):
            errors.append(f"{tag}: change reported after the loss")
        check_latency(tag, events, 2, errors)
        print(f"{tag}: {len(before)} windows before, {len(after)} after, aborts {aborts}")
    return errors


def dropout_case(binary, work, branches, where):
    """Every branch stops in the middle of window 1 or Ng/4 after its
    boundary, or a commit disables every branch there, then the branches
    return after two commits and are acquired afresh."""
    os.makedirs(work, exist_ok=True)
    mode, guard = 0, 0
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    cfo = 0.21
    files = []
    signals = []
    for b in range(branches):
        i, q, starts = make_signal([(mode, guard, 20)], 57, SNR_DB, cfo, 1500,
                                   noise_seed=600 + b)
        files.append(os.path.join(work, f"b{b}.hex"))
        write_samples(files[-1], i, q)
        signals.append((i, q))

    def run_reference(first):
        if branches == 1:
            i, q = signals[0]
            rho, theta = metrics(i[first:], q[first:])
            return Reference().run(rho, theta, stop_after_confirm=True), rho
        on = np.ones(len(signals[0][0]) - first, dtype=bool)
        rho, theta, stronger = metrics_dual([(i[first:], q[first:], on) for i, q in signals])
        return Reference().run(rho, theta, stop_after_confirm=True, stronger=stronger), rho

    refs, _ = run_reference(0)
    if not refs:
        return [f"{where}: reference did not confirm"]
    start = refs[0]["start"]
    if where == "mid-window":
        lose_at = start + (n + ng) + n // 2
        return_at = lose_at + 2 * (n + ng) + 777
    else:
        lose_at = start + (n + ng) + n + ng // 4
        return_at = lose_at + 5 * (n + ng) // 2
    if where == "disabled":
        plusargs = {"disable_at": lose_at, "return_at": return_at}
    else:
        plusargs = {"lose_all": 1, "lose_at": lose_at, "return_at": return_at}
    rc, text, events = simulate(binary, work, files, plusargs)
    tag = f"{where}, {branches} branch(es)"
    if not sim_ok(rc, text):
        return [f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}"]
    errors = []
    marker = [k for k, (kind, v) in enumerate(events) if kind == "RETURN"]
    if not marker:
        return [f"{tag}: no return in the log"]
    before, after = events[:marker[0]], events[marker[0] + 1:]
    full = (1 << branches) - 1
    drops = of_kind(before, "DROPOUT")
    lost = 0 if where == "disabled" else full
    if len(drops) != 1 or drops[0][1] != lost:
        errors.append(f"{tag}: dropouts {drops}, one with lost branches {lost} expected")
    elif where == "mid-window" and drops[0][2] != full:
        errors.append(f"{tag}: open window not aborted in the cycle of acq.dropout")
    elif where != "mid-window" and of_kind(before, "ABORT"):
        errors.append(f"{tag}: abort between windows {of_kind(before, 'ABORT')}")
    cuts = of_kind(before, "CUT")
    if len(cuts) != (1 if where == "mid-window" else 0):
        errors.append(f"{tag}: cut windows {cuts}")
    if of_kind(after, "DROPOUT"):
        errors.append(f"{tag}: dropout after the return")
    wins = of_kind(before, "WIN")
    if [w[0] for w in wins] != [0, 1]:
        errors.append(f"{tag}: windows before the loss {[w[0] for w in wins]}")
    if [b[0] for b in of_kind(before, "BND")] != [0, 1][:1 + (where != "mid-window")]:
        errors.append(f"{tag}: boundaries before the return {of_kind(before, 'BND')}")
    refs2, rho2 = run_reference(return_at)
    confirms = of_kind(after, "CONFIRM")
    wins = of_kind(after, "WIN")
    if not confirms:
        return errors + [f"{tag}: no confirmation after the return"]
    if wins and wins[0][1] < confirms[0][0]:
        errors.append(f"{tag}: window at {wins[0][1]} before the new confirmation")
    check_confirm(f"{tag}, after the return", (confirms[0], wins[0] if wins else None),
                  refs2[0] if refs2 else None, mode, guard, starts, cfo, errors,
                  base=return_at, rho=rho2,
                  latency_base=CONFIRM_LATENCY if branches == 1 else DUAL_LATENCY)
    if wins and (wins[0][0] != 0 or wins[0][9] != 1 or wins[0][8] != full):
        errors.append(f"{tag}: first window after the return: symbol {wins[0][0]} "
                      f"restart {wins[0][9]} branches {wins[0][8]}")
    for a, b in zip(wins, wins[1:]):
        if b[1] - a[1] != n + ng:
            errors.append(f"{tag}: windows {a[0]} and {b[0]} are {b[1] - a[1]} apart")
    confirm_symbols = confirms[0][0] / float(n + ng)
    if confirm_symbols > SEARCH_BUDGET:
        errors.append(f"{tag}: confirmed {confirm_symbols:.2f} symbols after the return")
    print(f"{tag}: lost at {lose_at}, back at {return_at}, confirmed "
          f"{confirm_symbols:.2f} symbols after the return, {len(wins)} windows")
    return errors


def test_dropout(binary, work, jobs):
    errors = []
    for where in ("mid-window", "between windows", "disabled"):
        errors += dropout_case(binary, os.path.join(work, where.split()[0]), 1, where)
    return errors


def dropout_edge(binary, work, branches):
    """Every branch lost 1 to 4 cycles after the last sample of window 1. The
    window ends either at a boundary, when a branch sent its last beat, or as
    one cut window, never both and never neither."""
    os.makedirs(work, exist_ok=True)
    mode, guard = 0, 0
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    files = []
    for b in range(branches):
        i, q, _ = make_signal([(mode, guard, 10)], 57, SNR_DB, 0.21, 1500, noise_seed=600 + b)
        files.append(os.path.join(work, f"b{b}.hex"))
        write_samples(files[-1], i, q)
        if b == 0:
            refs = reference(i, q, stop_after_confirm=True)
    if not refs:
        return ["reference did not confirm"]
    lose_at = refs[0]["start"] + (n + ng) + n
    errors = []
    for after in (1, 2, 3, 4):
        sub = os.path.join(work, f"after{after}")
        os.makedirs(sub, exist_ok=True)
        plusargs = {"lose_all": 1, "lose_at": lose_at, "lose_after": after}
        rc, text, events = simulate(binary, sub, files, plusargs)
        tag = f"{branches} branch(es), lost {after} cycles after the last sample"
        if not sim_ok(rc, text):
            errors.append(f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}")
            continue
        bnd = [v for v in of_kind(events, "BND") if v[0] == 1]
        cuts = of_kind(events, "CUT")
        lasts = [v for v in of_kind(events, "LASTBEAT") if v[0] == 1]
        if len(of_kind(events, "DROPOUT")) != 1:
            errors.append(f"{tag}: dropouts {of_kind(events, 'DROPOUT')}")
        if len(bnd) + len(cuts) != 1:
            errors.append(f"{tag}: window 1 ended by {len(bnd)} boundaries and {len(cuts)} cuts")
        elif bnd and not lasts:
            errors.append(f"{tag}: boundary without a last beat")
        elif cuts and lasts:
            errors.append(f"{tag}: cut after a last beat of branch {lasts[0][1]}")
        print(f"{tag}: {'boundary' if bnd else 'cut'}, last beats of branches "
              f"{[v[1] for v in lasts]}")
    return errors


def test_dropout_edge(binary, work, jobs):
    return dropout_edge(binary, work, 1)


def test_dropout_edge_d(binary, work, jobs):
    return dropout_edge(binary, work, 2)


def pause_case(binary, work, branches):
    """Every branch inactive for 1 sample in window 1 and 3 samples in window 2,
    not lost: the timeline runs on, so every window keeps its place."""
    os.makedirs(work, exist_ok=True)
    mode, guard = 0, 0
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    files = []
    for b in range(branches):
        i, q, _ = make_signal([(mode, guard, 12)], 57, SNR_DB, 0.21, 1500, noise_seed=600 + b)
        files.append(os.path.join(work, f"b{b}.hex"))
        write_samples(files[-1], i, q)
        if b == 0:
            refs = reference(i, q, stop_after_confirm=True)
    if not refs:
        return ["reference did not confirm"]
    start = refs[0]["start"]
    errors = []
    for at, length in ((start + (n + ng) + n // 3, 1), (start + 2 * (n + ng) + n // 2, 3)):
        sub = os.path.join(work, f"pause{length}")
        os.makedirs(sub, exist_ok=True)
        plusargs = {"lose_all": 1, "pause_at": at, "pause_len": length}
        rc, text, events = simulate(binary, sub, files, plusargs)
        tag = f"{branches} branch(es), {length} sample(s) inactive at {at}"
        if not sim_ok(rc, text):
            errors.append(f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}")
            continue
        wins = of_kind(events, "WIN")
        for kind in ("DROPOUT", "LOST", "ABORT", "CUT"):
            if of_kind(events, kind):
                errors.append(f"{tag}: {kind} {of_kind(events, kind)}")
        if len(wins) < 4 or wins[0][1] != start:
            errors.append(f"{tag}: windows {[w[:2] for w in wins]}")
        for a, b in zip(wins, wins[1:]):
            if b[1] - a[1] != n + ng or b[0] != a[0] + 1:
                errors.append(f"{tag}: windows {a[0]} at {a[1]} and {b[0]} at {b[1]}")
        print(f"{tag}: {len(wins)} windows, spacing "
              f"{sorted({b[1] - a[1] for a, b in zip(wins, wins[1:])})}")
    return errors


def test_pause(binary, work, jobs):
    return pause_case(binary, work, 1)


def test_pause_d(binary, work, jobs):
    return pause_case(binary, work, 2)


def test_dropout_d(binary, work, jobs):
    errors = []
    for where in ("mid-window", "between windows"):
        errors += dropout_case(binary, os.path.join(work, where.split()[0]), 2, where)
    return errors


def test_pattern(binary, work, jobs):
    """Pattern count across the wrap of the 16-bit symbol number with period 3,
    then period 4 after a commit that switches the pilot bank."""
    os.makedirs(work, exist_ok=True)
    mode, guard = 0, 3
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    i, q, starts = make_signal([(mode, guard, 40)], 41, SNR_DB, 0.1, 500)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    refs = reference(i, q, stop_after_confirm=True)
    if not refs:
        return ["reference did not confirm"]
    preset = 65530
    commit_window = 20
    periods = {0: 12 // 4, 1: 12 // 3, 2: 12 // 6}
    commit_sample = refs[0]["start"] + commit_window * (n + ng) + 100
    rc, text, events = simulate(binary, work, [path], {
        "symbol_preset": preset, "commit_at": commit_sample,
        "spacing0": 12, "shift0": 4, "spacing1": 12, "shift1": 3, "spacing2": 12, "shift2": 6})
    if not sim_ok(rc, text):
        return [f"simulation failed: {text.strip().splitlines()[-3:]}"]
    errors = []
    wins = of_kind(events, "WIN")
    if len(wins) < commit_window + 6:
        return [f"only {len(wins)} windows"]
    wrapped = False
    for k, w in enumerate(wins):
        symbol = 0 if k == 0 else (preset + k - 1) % 65536
        period = periods[w[7]]
        if w[0] != symbol:
            errors.append(f"window {k}: symbol {w[0]}, expected {symbol}")
        if w[12] != k % period:
            errors.append(f"window {k} (symbol {w[0]}, bank {w[7]}): pattern {w[12]}, "
                          f"expected {k % period}")
        if w[13] != 0:
            errors.append(f"window {k}: disc.timing set without a shift")
        wrapped = wrapped or (k > 0 and w[0] == 0)
    banks = sorted({w[7] for w in wins})
    print(f"{len(wins)} windows, symbols {wins[1][0]} to {wins[-1][0]}, banks {banks}, "
          f"patterns {''.join(str(w[12]) for w in wins)}")
    if not wrapped:
        errors.append("the symbol number did not wrap")
    if banks != [0, 1]:
        errors.append(f"banks {banks}, expected a switch from 0 to 1")
    return errors


def test_branch_quality(binary, work, jobs):
    """Variant D: the correlated branches are those in use that
    ctl.branch_good marks, else all in use. Branch 0 carries noise only and is
    marked bad, then no branch is marked and branch 1 carries noise only, then
    branch 0 fades to noise while running and is marked bad at the fade, then
    branch 0 carries noise only and both are marked good. Where one branch
    alone carries the signal, peak_branch must name it."""
    errors = []
    mode, guard = 1, 1
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    cfo = 0.12
    signal = make_signal([(mode, guard, 14)], 57, SNR_DB, cfo, 333, noise_seed=901)
    noise = make_signal([(mode, guard, 14)], 58, -40.0, cfo, 333, noise_seed=902)
    i, q, starts = signal
    refs = reference(i, q, stop_after_confirm=True)
    if not refs:
        return ["reference did not confirm"]
    fade = refs[0]["start"] + 3 * (n + ng) + n // 3
    faded = (np.concatenate([i[:fade], noise[0][fade:]]),
             np.concatenate([q[:fade], noise[1][fade:]]))
    long_signal = make_signal([(mode, guard, 24)], 57, SNR_DB, cfo, 333, noise_seed=901)
    long_noise = make_signal([(mode, guard, 24)], 58, -40.0, cfo, 333, noise_seed=902)
    cases = (("branch 0 noise, marked bad", (noise[:2], signal[:2]), {"good_init": 2}),
             ("branch 1 noise, none marked", (signal[:2], noise[:2]), {"good_init": 0}),
             ("branch 0 fades, marked bad", (faded, signal[:2]),
              {"good_init": 3, "good_at": fade, "good_after": 2}),
             ("branch 0 noise, both marked good", (long_noise[:2], long_signal[:2]),
              {"good_init": 3}))
    for index, (tag, branches, plusargs) in enumerate(cases):
        sub = os.path.join(work, f"case{index}")
        os.makedirs(sub, exist_ok=True)
        files = []
        for b, (bi, bq) in enumerate(branches):
            files.append(os.path.join(sub, f"b{b}.hex"))
            write_samples(files[-1], bi, bq)
        rc, text, events = simulate(binary, sub, files, plusargs)
        if not sim_ok(rc, text):
            errors.append(f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}")
            continue
        confirms = of_kind(events, "CONFIRM")
        wins = of_kind(events, "WIN")
        pulses = of_kind(events, "PULSE")
        if not confirms or (confirms[0][1], confirms[0][2]) != (mode, guard):
            errors.append(f"{tag}: confirmations {confirms}")
            continue
        if not wins:
            errors.append(f"{tag}: no window")
            continue
        offset = window_error(wins[0], mode, guard, long_signal[2] if index == 3 else starts)
        if abs(offset) > PLACE_TOL:
            errors.append(f"{tag}: first window {offset} samples from Ng/2")
        if of_kind(events, "CHANGE"):
            errors.append(f"{tag}: change reported")
        late = [p for p in pulses if p[0] > fade + n + ng]
        print(f"{tag}: confirmed at {confirms[0][0]}, first window {offset} samples from Ng/2, "
              f"{len(pulses)} pulse reports, {len(late)} more than a symbol after sample {fade}")
        if index == 2 and len(late) < 3:
            errors.append(f"{tag}: {len(late)} pulse reports after the fade")
        if confirms[0][0] > SEARCH_BUDGET * (n + ng):
            errors.append(f"{tag}: confirmed after {confirms[0][0] / (n + ng):.2f} symbols")
        signal_branch = {0: 1, 1: 0, 3: 1}.get(index)
        if signal_branch is not None and confirms[0][9] != signal_branch:
            errors.append(f"{tag}: peak_branch {confirms[0][9]}, signal on branch "
                          f"{signal_branch}")
    return errors


def noise_only(count, rms, seed):
    """Samples of a branch whose antenna is dead while its ADC strobes."""
    rng = np.random.default_rng(seed)
    i = np.clip(np.round(rms * rng.standard_normal(count)), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(rms * rng.standard_normal(count)), -32768, 32767).astype(np.int64)
    return i, q


def trial_dual(args):
    """Variant D: the signal on one branch, on the other or on both, each at
    5 dB with its own noise. Acquisition runs on the summed correlation and
    reports the branch that correlates more strongly."""
    binary, work, name, pair, seed, carriers = args
    os.makedirs(work, exist_ok=True)
    mode, guard = pair >> 2, pair & 3
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    rng = np.random.default_rng(seed * 17 + pair)
    offset = int(rng.integers(0, n + ng))
    cfo = float(rng.uniform(-3.45, 3.45))
    level = 3000.0
    branches = []
    for b in range(2):
        if b in carriers:
            i, q, starts = make_signal([(mode, guard, 8)], seed, SNR_DB, cfo, offset, rms=level,
                                       noise_seed=1000 * seed + b)
            branches.append((i, q))
        else:
            branches.append(None)
    count = len(next(x for x in branches if x is not None)[0])
    branches = [x if x is not None else noise_only(count, level, 2000 * seed + b)
                for b, x in enumerate(branches)]
    files = []
    for b, (i, q) in enumerate(branches):
        files.append(os.path.join(work, f"b{b}.hex"))
        write_samples(files[-1], i, q)
    rc, text, events = simulate(binary, work, files, {})
    tag = f"{name} pair {pair} seed {seed}"
    if not sim_ok(rc, text):
        return tag, [f"{tag}: simulation failed: {text.strip().splitlines()[-3:]}"]
    on = np.ones(count, dtype=bool)
    rho, theta, stronger = metrics_dual([(i, q, on) for i, q in branches])
    refs = Reference().run(rho, theta, stop_after_confirm=True, stronger=stronger)
    ref = refs[0] if refs else None
    errors = []
    confirms = of_kind(events, "CONFIRM")
    if not confirms:
        return tag, [f"{tag}: no confirmation"]
    conf = confirms[0]
    wins = of_kind(events, "WIN")
    symbols = conf[0] / (n + ng)
    if symbols > SEARCH_BUDGET:
        errors.append(f"{tag}: confirmed after {symbols:.2f} symbols")
    check_confirm(tag, (conf, wins[0] if wins else None), ref, mode, guard, starts, cfo, errors,
                  latency_base=DUAL_LATENCY, rho=rho)
    if ref is not None and conf[9] != ref["branch"]:
        errors.append(f"{tag}: peak_branch {conf[9]}, reference {ref['branch']}")
    if len(carriers) == 1 and conf[9] != carriers[0]:
        errors.append(f"{tag}: peak_branch {conf[9]}, signal on branch {carriers[0]}")
    if of_kind(events, "CHANGE"):
        errors.append(f"{tag}: unexpected change report")
    frac = conf[3] / float(1 << (18 - mode))
    print(f"{tag}: confirmed mode {conf[1]} guard {conf[2]} after {symbols:.2f} symbols, "
          f"peak_branch {conf[9]}, frac offset {frac:+.4f} against {wrap_turn(cfo):+.4f}, "
          f"first window at {wins[0][1] if wins else None}, reference "
          f"{ref['start'] if ref else None}")
    return tag, errors


def test_dual(binary, work, jobs):
    """Variant D acquisition on either branch: branch 0 at noise only, branch 1
    at noise only, and both branches at 5 dB with independent noise."""
    cases = [("branch 0 noise", 1, 41, (1,)), ("branch 0 noise", 10, 42, (1,)),
             ("branch 1 noise", 6, 43, (0,)), ("branch 1 noise", 3, 44, (0,)),
             ("both 5 dB", 5, 45, (0, 1)), ("both 5 dB", 8, 46, (0, 1))]
    jobs_list = [(binary, os.path.join(work, f"c{k}"), name, pair, seed, carriers)
                 for k, (name, pair, seed, carriers) in enumerate(cases)]
    with Pool(jobs) as pool:
        results = pool.map(trial_dual, jobs_list)
    errors = []
    for tag, errs in results:
        errors += errs
    return errors


def test_sweep_dual(binary, work, jobs):
    """Variant D, twelve pairs and six seeds, the signal at 5 dB on one branch
    and noise only on the other, alternating with the seed."""
    jobs_list = [(binary, os.path.join(work, f"p{p}_s{s}"), "noise on the other branch", p, s,
                  (s % 2,)) for s in range(21, 27) for p in range(12)]
    with Pool(jobs) as pool:
        results = pool.map(trial_dual, jobs_list)
    misses = [tag for tag, errs in results if errs]
    for tag, errs in results:
        for e in errs:
            print("miss:", e)
    hits = len(results) - len(misses)
    print(f"acquired with every check passed in {hits} of {len(results)} trials "
          f"({100.0 * hits / len(results):.1f}%)")
    return [] if hits >= 0.95 * len(results) else ["rate below 95%"]


def test_reacquire(binary, work, jobs):
    """acq.reacquire in the middle of a window: the window is aborted inside
    the collecting span, and the pair is confirmed again at its next peak."""
    os.makedirs(work, exist_ok=True)
    mode, guard = 1, 3
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    i, q, starts = make_signal([(mode, guard, 14)], 93, SNR_DB, 0.31, 1500)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    refs = reference(i, q, stop_after_confirm=True)
    if not refs:
        return ["reference did not confirm"]
    at = refs[0]["start"] + 2 * (n + ng) + n // 2
    rc, text, events = simulate(binary, work, [path], {"reacquire_at": at})
    if not sim_ok(rc, text):
        return [f"simulation failed: {text.strip().splitlines()[-3:]}"]
    errors = []
    marker = [k for k, (kind, v) in enumerate(events) if kind == "REACQUIRE"]
    if not marker:
        return ["no reacquire in the log"]
    before, after = events[:marker[0]], events[marker[0] + 1:]
    if len(of_kind(before, "WIN")) != 3:
        errors.append(f"{len(of_kind(before, 'WIN'))} windows before the reacquire")
    aborts = of_kind(after, "ABORT")
    if not aborts or aborts[0][0] != at or aborts[0][1] != 1:
        errors.append(f"open window not aborted at the reacquire: {aborts[:1]}")
    confirms = of_kind(after, "CONFIRM")
    wins = of_kind(after, "WIN")
    if not confirms or (confirms[0][1], confirms[0][2]) != (mode, guard):
        return errors + [f"confirmations after the reacquire {confirms}"]
    if confirms[0][0] - at > n + ng:
        errors.append(f"confirmed {confirms[0][0] - at} samples after the reacquire")
    if not wins or wins[0][0] != 0 or wins[0][9] != 1:
        errors.append(f"first window after the reacquire {wins[:1]}")
    else:
        offset = window_error(wins[0], mode, guard, starts)
        if abs(offset) > PLACE_TOL:
            errors.append(f"first window after the reacquire {offset} samples from Ng/2")
    print(f"reacquire at {at}, abort {aborts[:1]}, confirmed at {confirms[0][0]}")
    return errors


def rejoin_run(binary, work, adc_path, count, plusargs):
    log = os.path.join(work, "rejoin.log")
    cmd = [binary, f"+log={log}", f"+adc={adc_path}", f"+count={count}",
           "+verilator+rand+reset+2", "+verilator+seed+9"]
    cmd += [f"+{k}={v}" for k, v in plusargs.items()]
    run = subprocess.run(cmd, capture_output=True, text=True)
    text = run.stdout + run.stderr
    if not sim_ok(run.returncode, text):
        return None, f"simulation failed: {text.strip().splitlines()[-3:]}"
    events = []
    with open(log) as f:
        for line in f:
            parts = line.split()
            events.append((parts[0], [int(v) for v in parts[1:]]))
    return events, None


def test_rejoin(binary, work, jobs):
    """Variant D through two down-converters fed the same ADC data: branch 1
    misses strobes, is lost, disabled and enabled again. After the rejoin its
    window samples must equal branch 0's bit for bit, which holds only if its
    down-converter kept the same timeline and had warmed up. In the first case
    the strobes return long before the enabling commit, in the second 10
    strobes before it and 40 strobes before a window starts."""
    os.makedirs(work, exist_ok=True)
    mode, guard = 0, 0
    n = fft_size(mode)
    period = (n + guard_len(mode, guard)) * 8
    i, q, _ = make_signal([(mode, guard, 14)], 61, 20.0, 0.2, 900)
    x = (i + 1j * q).astype(complex)
    size = len(x)
    spectrum = np.fft.fft(x)
    wide = np.zeros(size * 8, dtype=complex)
    wide[:size // 2] = spectrum[:size // 2]
    wide[-(size - size // 2):] = spectrum[size // 2:]
    up = np.fft.ifft(wide) * 8
    adc = np.real(up * np.exp(2j * np.pi * 0.1875 * np.arange(len(up))))
    adc = np.clip(np.round(adc * 400.0 / np.sqrt(np.mean(adc ** 2))), -2048, 2047).astype(int)
    path = os.path.join(work, "adc.hex")
    with open(path, "w") as f:
        for v in adc:
            f.write(f"{v & 0xFFF:03x}\n")

    # window starts without a loss
    events, failure = rejoin_run(binary, work, path, len(adc), {})
    if failure:
        return [f"no loss: {failure}"]
    starts = [w[1] for w in of_kind(events, "WIN")]
    if len(starts) < 8:
        return [f"only {len(starts)} windows without a loss"]
    mute_at = int(7.3 * period)
    late_start = starts[5] - 40
    cases = (("long outage", REJOIN_MUTE, 8 * period, 9 * period),
             ("strobes back at the commit", late_start - 10 - mute_at, 8 * period, late_start))
    errors = []
    for tag, mute_count, disable_at, enable_at in cases:
        events, failure = rejoin_run(binary, work, path, len(adc), {
            "mute_at": mute_at, "mute_count": mute_count, "disable_at": disable_at,
            "enable_at": enable_at})
        if failure:
            errors.append(f"{tag}: {failure}")
            continue
        errors += [f"{tag}: {e}" for e in rejoin_check(events, mode, mute_at, len(adc))]
    return errors


def rejoin_check(events, mode, mute_at, count):
    n = fft_size(mode)
    errors = []
    lands = of_kind(events, "LAND")
    wins = of_kind(events, "WIN")
    compares = {v[0]: v[1:] for v in of_kind(events, "CMP")}
    actives = of_kind(events, "ACTIVE")
    print("lands", lands, "lost", of_kind(events, "LOST"), "active", actives)
    for w in wins:
        print("window", w, "compared, mismatches, strobe skew", compares.get(w[0]))
    if not of_kind(events, "CONFIRM"):
        return ["no confirmation"]
    if [v[1] for v in of_kind(events, "LOST") if v[0] < count - 8] != [2]:
        errors.append(f"lost events {of_kind(events, 'LOST')}")
    if len(lands) != 2:
        return errors + [f"commits {lands}"]
    enable_at = lands[1][0]
    before = [w for w in wins if w[1] + 8 * n < mute_at]
    after = [w for w in wins if w[1] > enable_at and w[2] == 3]
    gone = [w for w in wins if mute_at < w[1] < enable_at]
    if not before or any(w[2] != 3 for w in before):
        errors.append(f"windows before the loss {before}")
    if not gone or any(w[2] != 1 for w in gone[1:]):
        errors.append(f"windows while branch 1 is out {gone}")
    if len(after) < 3:
        errors.append(f"{len(after)} windows with both branches after the rejoin")
    rejoined = [a for a in actives if a[0] >= enable_at and a[1] == 3]
    if rejoined:
        warm_strobes = rejoined[0][0] - enable_at
        print(f"branch 1 in use {warm_strobes} strobes after the enabling commit")
        if warm_strobes < 8 * (REJOIN_WARM - 1):
            errors.append(f"branch 1 in use {warm_strobes} strobes after the enabling commit")
    else:
        errors.append("branch 1 never in use again")
    for w in before + after:
        got = compares.get(w[0])
        if got is None or got[0] != n or got[1] != 0 or got[2] != 0:
            errors.append(f"window {w[0]}: compared, mismatches, strobe skew {got}")
    if after and after[0][3] != 1:
        errors.append("first window after the rejoin without disc.branch_set")
    return errors


def reset_case(binary, work, kind):
    os.makedirs(work, exist_ok=True)
    mode, guard = 1, 3
    n = fft_size(mode)
    ng = guard_len(mode, guard)
    cfo = -0.17
    i, q, starts = make_signal([(mode, guard, 16)], 91, SNR_DB, cfo, 2000)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    refs = reference(i, q, stop_after_confirm=True)
    if not refs:
        return ["reference did not confirm"]
    at = refs[0]["start"] + 2 * (n + ng) + 1000
    rc, text, events = simulate(binary, work, [path], {f"{kind}_at": at})
    if not sim_ok(rc, text):
        return [f"simulation failed: {text.strip().splitlines()[-3:]}"]
    errors = []
    marker = [i for i, (k, v) in enumerate(events) if k == kind.upper()]
    if not marker:
        return [f"no {kind} in the log"]
    before, after = events[:marker[0]], events[marker[0] + 1:]
    if len(of_kind(before, "WIN")) != 3:
        errors.append(f"{len(of_kind(before, 'WIN'))} windows before the {kind}")
    aborts = of_kind(after, "ABORT")
    if kind == "restart" and [a[1] for a in aborts[:1]] != [1]:
        errors.append(f"open window not aborted at the restart: {aborts}")
    refs2 = reference(i[at:], q[at:], stop_after_confirm=True)
    confirms = of_kind(after, "CONFIRM")
    wins = of_kind(after, "WIN")
    if not confirms:
        return errors + [f"no confirmation after the {kind}"]
    check_confirm(f"after {kind}", (confirms[0], wins[0] if wins else None),
                  refs2[0] if refs2 else None, mode, guard, starts, cfo, errors, base=at)
    if wins and (wins[0][0] != 0 or wins[0][9] != 1):
        errors.append(f"first window after the {kind}: symbol {wins[0][0]} restart {wins[0][9]}")
    print(f"{kind} at sample {at}, reacquired at {confirms[0][0]} after it")
    return errors


def test_reset(binary, work, jobs):
    return reset_case(binary, work, "reset")


def test_restart(binary, work, jobs):
    return reset_case(binary, work, "restart")


def test_spacing_assert(binary, work, jobs):
    """Samples 20 cycles apart must trip the sample-spacing assertion."""
    os.makedirs(work, exist_ok=True)
    i, q, _ = make_signal([(0, 3, 2)], 3, SNR_DB, 0.0, 0)
    path = os.path.join(work, "b0.hex")
    write_samples(path, i, q)
    rc, text, _ = simulate(binary, work, [path], {"spacing": 20})
    if rc != 0 and "accesses are pending" in text:
        print("assertion fired as expected")
        return []
    return [f"sample-spacing assertion did not fire (exit {rc})"]


TESTS = {
    "detect": test_detect,
    "sweep": test_sweep,
    "cadence": test_cadence,
    "guard_change": test_guard_change,
    "ppm": test_ppm,
    "echo": test_echo,
    "shift": test_shift,
    "branch_loss": test_branch_loss,
    "dropout": test_dropout,
    "dropout_d": test_dropout_d,
    "dropout_edge": test_dropout_edge,
    "pause": test_pause,
    "pause_d": test_pause_d,
    "dropout_edge_d": test_dropout_edge_d,
    "reset": test_reset,
    "restart": test_restart,
    "spacing_assert": test_spacing_assert,
    "pattern": test_pattern,
    "pulse_side": test_pulse_side,
    "branch_quality": test_branch_quality,
    "reacquire": test_reacquire,
    "rejoin": test_rejoin,
    "frac_corr": test_frac_corr,
    "dual": test_dual,
    "sweep_dual": test_sweep_dual,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--bin", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    errors = TESTS[args.test](args.bin, args.work, args.jobs)
    for e in errors:
        print("ERROR", e)
    if errors:
        print(f"TEST FAILED {args.test}: {len(errors)} errors")
        return 1
    print(f"TEST PASSED {args.test}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
