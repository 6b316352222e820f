#!/usr/bin/env python3
# =============================================================================
# loop_ref.py : jcs_loop reference equations and test scenarios
# =============================================================================
"""Usage: loop_ref.py <scenario> <output file>. The script exits non-zero when
the reference misses a target of the scenario."""
import math
import random
import sys

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
SEARCH, FREQ, PHASE, TRACK, LOCKED = range(5)
STATE_NAMES = ["SEARCH", "FREQ", "PHASE", "TRACK", "LOCKED"]
AUTO, FORCE_ACQ, FORCE_TRK = 0, 1, 2

FREQ_LIMIT = 4
PHASE_LIMIT = 5
TRACK_LIMIT = 16
TRACK_LIMIT_LONG = 32
STORE_CLEAN = 5
SHORT_WINDOWS = 4
SWITCH_RECORDS = 2
MA_LEN = 16
OUTLIER = 4096
SLOPE_MAX = 8192
JUMP = 8 * 4096
HOLD_WINDOWS = 8
UNITY = 16384
SIDE_NONE, SIDE_AFTER, SIDE_BEFORE = range(3)
PROFILE_PERIOD = [683, 1365, 2731]   # N/3, rounded
SHORT_PERIOD = [171, 341, 683]       # N/12, rounded
AMBIGUOUS = [170, 341, 682]          # N/12, truncated
AMBIGUOUS_SHORT = [42, 85, 170]      # N/48, truncated
SINGLE_LOBE = [2, 4, 8]              # N/1024
NEVER_AMBIGUOUS = 4095

# 2^15 / (1 + 2^-(2+guard)) and 2^15 / count
GUARD_RECIP = [26214, 29127, 30840, 31775]
COUNT_RECIP = [0] + [round(32768 / k) for k in range(1, MA_LEN + 1)]

DEFAULT_ACQ = dict(t_kp=12288, t_kd=8192, c_kp=1024, c_ki=4096, r_k=8192)
DEFAULT_TRK = dict(t_kp=8192, t_kd=4096, c_kp=512, c_ki=3072, r_k=1024)
DEFAULT_LOCK = dict(terr_thr=8192, cerr_thr=8192, energy_thr=5120,
                    lock_count=2, loss_count=8)


def sat(x, width):
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    return max(lo, min(hi, x))


def wrap(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


def mulr(a, g, s):
    """Product of a signed operand and an unsigned gain, rounded, shifted by s."""
    return sat((a * g + (1 << (s - 1))) >> s, 32)


def rshift_round(v, s):
    return (v + (1 << (s - 1))) >> s


def guard_len(mode, guard):
    return (2048 << mode) >> (2 + guard)


class Config:
    def __init__(self):
        self.enable = 1
        self.gain_force = AUTO
        self.acq = dict(DEFAULT_ACQ)
        self.trk = dict(DEFAULT_TRK)
        self.delay = 2
        self.lock = dict(DEFAULT_LOCK)

    def line(self):
        a, t, k = self.acq, self.trk, self.lock
        fields = [self.enable, self.gain_force,
                  a["t_kp"], a["t_kd"], a["c_kp"], a["c_ki"], a["r_k"],
                  t["t_kp"], t["t_kd"], t["c_kp"], t["c_ki"], t["r_k"],
                  self.delay, k["terr_thr"], k["cerr_thr"], k["energy_thr"],
                  k["lock_count"], k["loss_count"]]
        return "K " + " ".join(str(v) for v in fields)


class Detector:
    def __init__(self):
        self.flag = 0
        self.count = 0

    def update(self, good, bad, lock_count, loss_count):
        if not self.flag:
            if good:
                self.count += 1
                if self.count >= max(lock_count, 1):
                    self.flag, self.count = 1, 0
            else:
                self.count = 0
        else:
            if bad:
                self.count += 1
                if self.count >= max(loss_count, 1):
                    self.flag, self.count = 0, 0
            else:
                self.count = 0


# -----------------------------------------------------------------------------
# Reference of the loop equations
# -----------------------------------------------------------------------------
class LoopRef:
    def __init__(self, cfg):
        self.cfg = cfg
        self.reset()

    def reset(self):
        self.state = SEARCH
        self.mode = 0
        self.guard = 0
        self.reacquire = 0
        self.ev_lock = 0
        self.ev_unlock = 0
        self.primary = 0
        self.grid_other = 0
        self.clear()

    def clear(self):
        self.nco = self.nco_next = 0
        self.rate = self.rate_next = 0
        self.r = self.r_next = 0
        self.r_move = 0
        self.seen = None
        self.cmd_valid = self.shift = self.step = 0
        self.sp_phase = self.sp_phase_ok = 0
        self.timing_jump = 0
        self.branch_good = 3
        self.switch_count = 0
        self.span = self.prof_span = 0
        self.short_failed = 0
        self.hold = 0
        self.skip_pending = self.skip_armed = 0
        self.store_wait = 0
        self.store_clean = 1
        self.carrier_skip = 0
        self.side = SIDE_NONE
        self.a_hist = [0, 0]
        self.c_hist = [0, 0, 0]
        self.last_bsym = 0
        self.bcount = 0
        self.landed = 0
        self.land_symbol = 0
        self.track_init()

    def track_init(self):
        self.det = [Detector(), Detector(), Detector()]
        self.eabs_prev = 0
        self.eabs_prev_valid = 0
        self.prev_sym = 0
        self.hist = [0] * MA_LEN
        self.wr = 0
        self.cnt = 0
        self.sum = 0
        self.ma = 0
        self.f4_prev = 0
        self.carrier_first = 1
        self.carrier_from = None
        self.guard_far = 0
        self.prof_seen = 0
        self.first = 1

    def locks(self):
        return [d.flag for d in self.det]

    def enter_search(self, pulse, firmware=False):
        if self.state == LOCKED and pulse:
            self.ev_unlock += 1
        if self.state != SEARCH:
            self.reacquire += 1
        self.state = SEARCH
        kept = 0 if firmware else self.nco
        self.clear()
        self.nco = self.nco_next = kept

    def gains(self):
        force = self.cfg.gain_force
        if force == FORCE_ACQ:
            chosen = self.cfg.acq
        elif force == FORCE_TRK:
            chosen = self.cfg.trk
        else:
            chosen = self.cfg.trk if self.state == LOCKED else self.cfg.acq
        # Guard centering in TRACK takes the acquisition r_k whatever the force
        if self.state == TRACK:
            chosen = dict(chosen, r_k=self.cfg.acq["r_k"])
        return chosen

    def delay(self):
        return max(self.cfg.delay, 1)

    # Events ------------------------------------------------------------------
    def restart(self):
        self.enter_search(False, firmware=True)

    def disable(self):
        self.enter_search(False, firmware=True)

    def confirmed(self, mode, guard, frac, peak=0):
        self.primary, self.switch_count, self.grid_other = peak, 0, 0
        if self.state != SEARCH or not self.cfg.enable:
            return
        self.state = FREQ
        self.mode, self.guard = mode, guard
        self.nco = self.nco_next = wrap(self.nco + frac, 32)
        self.bcount = 0

    def change(self, peak=0):
        self.primary, self.switch_count, self.grid_other = peak, 0, 0
        if self.state != SEARCH:
            self.enter_search(True)

    def dropout(self):
        # No branch left in use: a lost lock from any state, and a confirmation
        # in the same cycle is not taken
        self.enter_search(True)

    def pulse(self, lead, trail):
        margin = guard_len(self.mode, self.guard) >> 3
        spread = trail - lead
        self.side = SIDE_AFTER if spread > margin else SIDE_BEFORE if spread < -margin \
            else SIDE_NONE

    def clean(self, e):
        """No window of the profile's store was taken before the integer correction."""
        if not self.store_wait:
            return 1
        age = (e["symbol"] - self.land_symbol) & 0xFFFF
        need = STORE_CLEAN if e["span"] == 0 else e["span"] + 1
        return int(not self.skip_pending and age < 0x8000 and age >= need)

    def ambiguous(self, e):
        """A one-symbol profile with a path that can lie elsewhere."""
        m = self.mode
        limit = AMBIGUOUS_SHORT[m] if self.guard == 2 else SINGLE_LOBE[m] \
            if self.guard in (0, 1) else NEVER_AMBIGUOUS
        return e["first"] < -limit or e["last"] > limit

    def profile(self, e):
        """Profile extents with the side of ambiguous paths resolved."""
        m, span = self.mode, e["span"]
        first, last, ok = e["first"], e["last"], e["prof_ok"]
        if span == 0 and self.guard == 0:
            limit = AMBIGUOUS[m]
        elif span and self.guard == 2:
            limit = AMBIGUOUS_SHORT[m]
        elif span and self.guard in (0, 1):
            limit = SINGLE_LOBE[m]
        else:
            limit = NEVER_AMBIGUOUS
        period = SHORT_PERIOD[m] if span else PROFILE_PERIOD[m]
        amb_first = first < -limit
        amb_last = last > limit
        foldable = span == 0 or self.guard in (2, 3)
        if (amb_first or amb_last) and (self.side == SIDE_NONE or not foldable):
            ok = 0
        if not foldable:
            amb_first = amb_last = False
        if not self.store_clean:
            ok = 0
        clip = lambda v: max(-2048, min(2047, v))
        if amb_first and self.side == SIDE_AFTER:
            first = clip(first + period)
        if amb_last and self.side == SIDE_BEFORE:
            last = clip(last - period)
        return ok, min(first, last), max(first, last)

    def boundary(self, shift_applied, step_applied, symbol):
        rate_old = self.rate
        self.cmd_valid = self.shift = self.step = 0
        self.timing_jump = 0
        self.rate = self.rate_next
        self.nco = self.nco_next
        self.r_move = self.r_next - self.r
        self.r = self.r_next
        m, g = self.mode, self.guard
        a = shift_applied * 4096 + step_applied
        v = (rate_old << (2 + g)) + self.rate
        rd = rshift_round(v, 11 + g - m)
        self.a_hist = [a, self.a_hist[0]]
        self.c_hist = [a + rd, self.c_hist[0], self.c_hist[1]]
        self.last_bsym = symbol
        self.bcount = min(self.bcount + 1, 63)
        # Profile span: one symbol's pilots in the first windows of TRACK at
        # guards 1/32 and 1/16, the whole store otherwise
        self.prof_span = self.span
        self.span = int(self.state == TRACK and self.bcount < SHORT_WINDOWS and
                        not self.short_failed)
        if self.skip_pending:
            self.skip_pending, self.skip_armed, self.land_symbol = 0, 1, symbol
            self.carrier_skip = 1
        if self.hold:
            self.hold -= 1
        if self.state == FREQ and self.bcount >= FREQ_LIMIT:
            self.enter_search(True)
        elif self.state == PHASE:
            if not self.landed:
                self.landed, self.land_symbol = 1, symbol
            if self.bcount >= PHASE_LIMIT:
                self.enter_search(True)
        elif self.state == TRACK and self.bcount >= \
                (TRACK_LIMIT_LONG if self.det[1].flag and self.det[2].flag else TRACK_LIMIT):
            self.enter_search(True)

    def error(self, e, again=False):
        m, g = self.mode, self.guard
        state_at_arrival = self.state
        e = dict(e, span=self.prof_span)
        # Grid branch alternates while both branches are coherent, once per record
        if not again:
            self.grid_other = int(self.state in (TRACK, LOCKED) and e["coherent"] == 3
                                  and not self.grid_other)
        if self.state in (TRACK, LOCKED):
            self.branch_good = e["coherent"]
            others = [b for b in range(2) if (e["coherent"] >> b) & 1 and b != self.primary]
            if not (e["coherent"] >> self.primary) & 1 and others:
                self.switch_count += 1
                if self.switch_count >= SWITCH_RECORDS:
                    self.primary, self.switch_count = others[0], 0
            else:
                self.switch_count = 0
        if self.state == FREQ:
            if e["ioff_ok"]:
                self.nco_next = wrap(self.nco + (e["ioff"] << (18 - m)), 32)
                self.bcount = 0
                self.landed = 0
                if e["phase_ok"]:
                    self.sp_phase, self.sp_phase_ok = e["phase"], 1
                    self.state = TRACK
                    self.skip_pending = int(e["ioff"] != 0)
                    self.store_wait = int(e["ioff"] != 0)
                    self.track_init()
                    if e["terr_ok"]:
                        self.error(e, again=True)
                else:
                    self.state = PHASE
            return
        if self.state == PHASE:
            if self.landed and e["symbol"] != self.land_symbol and e["phase_ok"]:
                self.sp_phase, self.sp_phase_ok = e["phase"], 1
                self.state = TRACK
                self.bcount = 0
                self.track_init()
            return
        if self.state not in (TRACK, LOCKED):
            return
        skip = self.skip_armed and e["symbol"] == self.land_symbol
        self.skip_armed = 0
        if skip:
            return
        self.store_clean = self.clean(e)
        if self.store_clean and e["prof_ok"] and e["span"] and self.ambiguous(e):
            self.short_failed = 1
        # The whole store stays mixed until the fifth record, whatever the span
        if self.clean(dict(e, span=0)):
            self.store_wait = 0
        after_landing = self.carrier_skip and e["symbol"] == (self.land_symbol + 1) & 0xFFFF
        cerr_ok = e["cerr_ok"] and not after_landing
        self.carrier_skip = 0

        gains = self.gains()
        sym_ok = e["symbol"] == self.last_bsym
        timed = sym_ok and e["terr_ok"]
        if timed:
            predicted = self.timing(e, gains, after_landing)
        else:
            self.eabs_prev_valid = 0
        # The first carrier update after TRACK entry removes the whole offset
        # when the error is within the lock threshold, and the errors of the
        # next two symbols, which see a window taken before it landed, are
        # left out of the PI
        early = False
        if self.carrier_from is not None:
            early = ((e["symbol"] - self.carrier_from) & 0xFFFF) >= 0x8000
            if not early:
                self.carrier_from = None
        if sym_ok and cerr_ok and not early:
            f4 = mulr(e["cerr"], GUARD_RECIP[g], 11 + m)
            if self.carrier_first and abs(e["cerr"]) <= self.cfg.lock["cerr_thr"]:
                self.nco_next = wrap(self.nco + mulr(f4, 16384, 18), 32)
                self.carrier_from = (e["symbol"] + 3) & 0xFFFF
            else:
                pi = mulr(f4, gains["c_ki"], 18)
                pp = mulr(f4 - self.f4_prev, gains["c_kp"], 18)
                self.nco_next = wrap(self.nco + pi + pp, 32)
                self.f4_prev = f4
            self.carrier_first = 0

        # Lock detectors
        # In TRACK the timing detector judges the Smith-predicted error
        lk = self.cfg.lock
        c = abs(e["cerr"])
        if state_at_arrival == LOCKED:
            r_move = self.r_move if self.seen is None else self.seen["r_move"]
            t, t_valid = abs(e["terr"] - r_move), e["terr_ok"]
        else:
            t, t_valid = (abs(predicted), 1) if timed else (0, 0)
        if t_valid:
            self.det[0].update(t <= lk["terr_thr"], t > 2 * lk["terr_thr"],
                               lk["lock_count"], lk["loss_count"])
        if cerr_ok:
            self.det[1].update(c <= lk["cerr_thr"], c > 2 * lk["cerr_thr"],
                               lk["lock_count"], lk["loss_count"])
        thr = lk["energy_thr"]
        self.det[2].update(e["energy"] >= thr, e["energy"] < thr - (thr >> 3),
                           lk["lock_count"], lk["loss_count"])
        settled = (self.prof_seen and not self.guard_far) or gains["r_k"] == 0
        if self.state == TRACK and all(self.locks()) and settled:
            self.state = LOCKED
            self.ev_lock += 1
        elif self.state == LOCKED and not all(self.locks()):
            self.enter_search(True)

    def pending(self):
        """Corrections in flight and drift that the predicted error adds to terr."""
        m, g = self.mode, self.guard
        pend = self.a_hist[0] if self.delay() >= 2 else 0
        if self.delay() >= 3:
            pend += self.a_hist[1]
        mix = (self.rate << (2 + g)) + self.rate
        return pend + self.delay() * (self.ma + rshift_round(mix, 11 + g - m))

    def timing(self, e, gains, after_landing=False):
        m, g = self.mode, self.guard
        ng = guard_len(m, g)
        # r and rate in force while the symbol was measured, and the newest r,
        # which a late record finds already applied by the boundary it missed
        seen = self.seen or dict(r=self.r, rate=self.rate)
        base = self.r_next
        eabs = e["terr"] - seen["r"]

        # Jump of the open-loop error
        slope = None
        jump = 0
        if self.eabs_prev_valid and e["symbol"] == (self.prev_sym + 1) & 0xFFFF:
            slope = eabs - self.eabs_prev - self.c_hist[self.delay() - 1]
            jump = int(abs(slope - self.ma) > JUMP)

        # Guard centering
        rn = base
        prof_ok, first, last = self.profile(e)
        if prof_ok and not self.hold and not jump:
            target = -((first + last) << 11)
            goal = max(-(ng << 11), min(ng << 11, target))
            self.guard_far = int(abs(goal - base) > self.cfg.lock["terr_thr"])
            self.prof_seen = 1
            step_max = 1 << (17 + m)
            rn = base + max(-step_max, min(step_max, mulr(target - base, gains["r_k"], 14)))
            rn = max(-(ng << 11), min(ng << 11, rn))
        self.r_next = rn

        # Proportional term on the Smith-predicted error, set-point move fed forward
        pend = 0
        if self.delay() >= 2:
            pend += self.a_hist[0]
        if self.delay() >= 3:
            pend += self.a_hist[1]
        # Drift left to the steps over the delay: open-loop slope plus the rate's
        # own movement per symbol, (N + Ng) rate 2^-20, rounded half up
        mix = (seen["rate"] << (2 + g)) + seen["rate"]
        residual = self.ma + rshift_round(mix, 11 + g - m)
        pend += self.delay() * residual
        ep = sat(e["terr"] + pend, 24)
        u = mulr(-ep, UNITY if self.first else gains["t_kp"], 14) - (rn - seen["r"])
        self.first = 0
        u = max(-2048 * 4096, min(2047 * 4096, u))
        shift = (u + 2048) >> 12
        self.cmd_valid, self.shift, self.step = 1, shift, u - (shift << 12)
        self.timing_jump = jump
        if jump:
            self.hold = HOLD_WINDOWS

        # Open-loop slope and Farrow rate
        if slope is not None:
            o = slope
            if abs(o - self.ma) > OUTLIER:
                o = self.ma
            o = max(-SLOPE_MAX, min(SLOPE_MAX, o))
            self.sum += o - self.hist[self.wr]
            self.hist[self.wr] = o
            self.wr = (self.wr + 1) % MA_LEN
            self.cnt = min(self.cnt + 1, MA_LEN)
            self.ma = mulr(self.sum, COUNT_RECIP[self.cnt], 15)
        if self.cnt:
            target = sat(-mulr(self.ma << (9 - m), GUARD_RECIP[g], 15), 24)
            self.rate_next = sat(self.rate + mulr(target - self.rate, gains["t_kd"], 14), 24)
        self.eabs_prev = eabs
        # The window after the landing starts no slope
        self.eabs_prev_valid = int(not after_landing)
        self.prev_sym = e["symbol"]
        return ep


# -----------------------------------------------------------------------------
# Plant and scenario writer
# -----------------------------------------------------------------------------
ERR_KEYS = ("symbol", "terr", "terr_ok", "cerr", "cerr_ok", "energy", "ioff", "ioff_ok",
            "phase", "phase_ok", "prof_ok", "first", "last", "coherent")


def err_fields(**kw):
    e = dict(symbol=0, terr=0, terr_ok=0, cerr=0, cerr_ok=0, energy=0,
             ioff=0, ioff_ok=0, phase=0, phase_ok=0, prof_ok=0, first=0, last=0,
             coherent=3)
    e.update(kw)
    return e


class Bench:
    """Symbol-level plant around the reference, writing the event file."""

    def __init__(self, cfg, seed=1):
        self.cfg = cfg
        self.ref = LoopRef(cfg)
        self.lines = [cfg.line()]
        self.rng = random.Random(seed)
        self.symbol = 0
        self.mode = 0
        self.guard = 0
        self.x = 0             # window start from the half-guard point, 2^-32 sample
        self.drift = 0         # open-loop drift, 2^-32 sample per sample
        self.f_true = 0        # carrier offset, NCO LSB
        self.word_pair = (0, 0)
        self.terr_noise = 0.0  # samples RMS
        self.cerr_noise = 0.0  # ANG LSB RMS
        self.energy = 7000
        self.prof = (1, 0, 0)  # prof_ok, first, last
        self.trace = []        # (symbol, state, x in samples, shift, rate, nco, r)

    def expect(self):
        r = self.ref
        lk = r.locks()
        self.lines.append(
            "X %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d" %
            (r.state, r.nco, r.rate, r.r, r.cmd_valid, r.shift, r.step,
             r.sp_phase, r.sp_phase_ok, lk[0], lk[1], lk[2],
             r.reacquire, r.ev_lock, r.ev_unlock, r.timing_jump, r.branch_good,
             r.span, r.primary ^ r.grid_other))
        r.reacquire = r.ev_lock = r.ev_unlock = 0

    def config(self):
        self.lines.append(self.cfg.line())
        self.expect()

    def confirm(self, mode, guard, frac, x0_samples, peak=0):
        self.mode, self.guard = mode, guard
        self.x = round(x0_samples * 2 ** 32)
        self.symbol = 0
        self.lines.append("C %d %d %d %d" % (mode, guard, frac, peak))
        self.ref.confirmed(mode, guard, frac, peak)
        self.expect()

    def restart(self):
        self.lines.append("S")
        self.ref.restart()
        self.expect()

    def reset(self):
        self.lines.append("R")
        self.ref.reset()
        self.expect()

    def change(self, peak=0):
        self.lines.append("H %d" % peak)
        self.ref.change(peak)
        self.expect()

    def dropout(self, with_confirm=None):
        if with_confirm is None:
            self.lines.append("D")
        else:
            mode, guard, frac = with_confirm
            self.lines.append("D %d %d %d" % (mode, guard, frac))
            self.ref.primary, self.ref.switch_count, self.ref.grid_other = 0, 0, 0
        self.ref.dropout()
        self.expect()

    def dropout_restart(self):
        # The restart takes precedence: no ev_unlock, carrier cleared
        self.lines.append("Z")
        self.ref.restart()
        self.ref.dropout()
        self.expect()

    def pulse(self, lead, trail):
        self.lines.append("P %d %d" % (lead, trail))
        self.ref.pulse(lead, trail)

    def boundary_step(self, tag="B", disturb=0.0):
        """Boundary at the end of the current window and the plant behind it."""
        r = self.ref
        m, g = self.mode, self.guard
        big_n = 2048 << m
        ng = guard_len(m, g)
        shift = r.shift if r.cmd_valid else 0
        step = r.step if r.cmd_valid else 0
        shift = max(shift, -ng)
        rate_before, nco_before = r.rate, r.nco
        symbol = self.symbol
        self.lines.append("%s %d %d %d" % (tag, shift, step, symbol))
        r.boundary(shift, step, symbol)
        if tag == "B":
            self.expect()
        x_window = self.x
        # Next window start
        self.x += (shift * 4096 + step) * 2 ** 20
        self.x += big_n * (self.drift + rate_before) + ng * (self.drift + r.rate)
        self.x += round(disturb * 2 ** 32)
        # Carrier error between the centers of the previous and this window
        w_prev, w_this = self.word_pair
        self.word_pair = (nco_before, r.nco)
        phase = (big_n // 2) * (self.f_true - w_prev) + (ng + big_n // 2) * (self.f_true - w_this)
        cerr = wrap(round(phase / 2 ** 11 + self.rng.gauss(0, 1) * self.cerr_noise), 18)
        self.symbol = (self.symbol + 1) & 0xFFFF
        return x_window, cerr, symbol, shift

    def make_error(self, x_window, cerr, symbol, override):
        r = self.ref
        offset = override.pop("terr_offset", 0)
        terr = sat(rshift_round(x_window, 20) + r.r + offset +
                   round(self.rng.gauss(0, 1) * self.terr_noise * 4096), 24)
        e = err_fields(symbol=symbol, terr=terr, terr_ok=1, cerr=cerr,
                       cerr_ok=1, energy=self.energy, prof_ok=self.prof[0],
                       first=self.prof[1], last=self.prof[2])
        if r.state in (SEARCH, FREQ, PHASE):
            e.update(terr_ok=0, cerr_ok=0)
        e.update(override)
        return e

    def symbol_step(self, disturb=0.0, predicted=None, **override):
        """One window: its boundary, then its error, then the expected outputs.
        predicted sets terr so that the Smith-predicted error takes that value."""
        r = self.ref
        x_window, cerr, symbol, shift = self.boundary_step("B", disturb)
        if predicted is not None:
            override["terr"] = predicted - r.pending()
        e = self.make_error(x_window, cerr, symbol, override)
        self.error(e)
        self.trace.append((symbol, r.state, x_window / 2 ** 32, shift, r.rate, r.nco, r.r))
        return e

    def late_step(self):
        """The next boundary arrives while the error of this window is processed."""
        self.late_run([{}])

    def late_run(self, overrides, after=None):
        """A run of errors, each still processed when the boundary after it
        comes, then the error of the next window on time."""
        r = self.ref
        x_window, cerr, symbol, shift = self.boundary_step("B")
        for override in overrides:
            e = self.make_error(x_window, cerr, symbol, dict(override))
            before = (list(r.a_hist), list(r.c_hist), r.last_bsym, r.prof_span)
            seen = dict(r=r.r, rate=r.rate, r_move=r.r_move)
            x_next, cerr_next, symbol_next, shift_next = self.boundary_step("J")
            after_boundary = (r.a_hist, r.c_hist, r.last_bsym, r.prof_span)
            r.a_hist, r.c_hist, r.last_bsym, r.prof_span = before
            r.seen = seen
            self.lines.append("E " + " ".join(str(e[k]) for k in ERR_KEYS))
            r.error(e)
            r.seen = None
            r.a_hist, r.c_hist, r.last_bsym, r.prof_span = after_boundary
            r.cmd_valid = r.shift = r.step = r.timing_jump = 0
            self.expect()
            self.trace.append((symbol, r.state, x_window / 2 ** 32, shift, r.rate, r.nco, r.r))
            x_window, cerr, symbol, shift = x_next, cerr_next, symbol_next, shift_next
        e = self.make_error(x_window, cerr, symbol, dict(after or {}))
        self.error(e)
        self.trace.append((symbol, r.state, x_window / 2 ** 32, shift, r.rate, r.nco, r.r))

    def error(self, e):
        self.lines.append("E " + " ".join(str(e[k]) for k in ERR_KEYS))
        self.ref.error(e)
        self.expect()

    def acquire(self, mode, guard, frac, ioff, x0, phase=1):
        """SEARCH to TRACK: confirm, integer offset, pattern phase."""
        self.confirm(mode, guard, frac, x0)
        self.symbol_step(ioff=ioff, ioff_ok=1)
        self.symbol_step()
        self.symbol_step(phase=phase, phase_ok=1)

    def write(self, path):
        with open(path, "w") as f:
            f.write("\n".join(self.lines) + "\nQ\n")


def check(ok, text, failures):
    print(("  ok    " if ok else "  MISS  ") + text)
    if not ok:
        failures.append(text)


def ppm_word(ppm):
    return round(ppm * 1e-6 * 2 ** 32)


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scenario_states(b, fails):
    r = b.ref
    # Normal sequence in mode 3 guard 1/8
    b.f_true = (3 << 16) + 21000
    b.drift = ppm_word(20)
    b.acquire(2, 1, 21000, 3, 5.0, phase=2)
    check(r.state == TRACK and r.sp_phase == 2, "PHASE latches the pattern phase", fails)
    check(r.nco_next == (3 << 16) + 21000 or r.nco == (3 << 16) + 21000,
          "frac_word and ioff*2^(18-mode) loaded", fails)
    first_locked = None
    for k in range(12):
        b.symbol_step()
        if r.state == LOCKED and first_locked is None:
            first_locked = k + 1
    check(first_locked is not None and first_locked <= 4,
          "TRACK reaches LOCKED within 4 symbols (took %s)" % first_locked, fails)
    # Loss of the pattern: lock lost after loss_count symbols, back to SEARCH
    b.energy = 3000
    for _ in range(8):
        b.symbol_step()
    check(r.state == SEARCH, "pattern loss returns to SEARCH", fails)
    # Reacquire, then a pair change
    b.energy = 7000
    b.acquire(1, 3, -5000, -2, -3.0)
    check(r.state == TRACK, "second acquisition reaches TRACK", fails)
    b.symbol_step()
    b.change()
    kept = r.nco
    check(r.state == SEARCH and kept != 0 and r.rate == 0,
          "acq.change reacquires and keeps the carrier correction", fails)
    # FREQ time-out
    b.confirm(0, 0, 1234, 0.0)
    for _ in range(FREQ_LIMIT):
        b.symbol_step()
    check(r.state == SEARCH, "FREQ time-out after %d windows" % FREQ_LIMIT, fails)
    # PHASE time-out; a phase_ok before the integer correction landed is ignored
    b.confirm(0, 1, 100, 0.0)
    b.symbol_step(ioff=1, ioff_ok=1)
    b.symbol_step(phase=3, phase_ok=1)
    check(r.state == PHASE, "phase_ok of the window in flight at the landing is ignored", fails)
    for _ in range(PHASE_LIMIT - 1):
        b.symbol_step()
    check(r.state == SEARCH, "PHASE time-out", fails)
    # TRACK time-out
    b.energy = 3000
    b.acquire(0, 2, 0, 0, 0.0)
    for _ in range(TRACK_LIMIT):
        b.symbol_step()
    check(r.state == SEARCH, "TRACK time-out after %d windows" % TRACK_LIMIT, fails)
    # Carrier and pattern locked, no profile: the longer TRACK time-out
    b.energy = 7000
    b.prof = (0, 0, 0)
    b.acquire(0, 2, 0, 0, 0.0)
    states = []
    for _ in range(TRACK_LIMIT_LONG):
        b.symbol_step()
        states.append(r.state)
    check(states[-2] == TRACK and r.state == SEARCH,
          "no profile: TRACK time-out after %d windows" % TRACK_LIMIT_LONG, fails)
    b.prof = (1, 0, 0)
    # Guard centering stopped by firmware (r_k zero): no profile needed
    saved = b.cfg.acq["r_k"]
    b.cfg.acq["r_k"] = 0
    b.config()
    b.prof = (0, 0, 0)
    b.acquire(0, 2, 0, 0, 0.0)
    for _ in range(6):
        b.symbol_step()
    check(r.state == LOCKED, "r_k zero: LOCKED without a profile", fails)
    b.cfg.acq["r_k"] = saved
    b.config()
    b.change()
    b.prof = (1, 0, 0)
    # Soft restart and disable from LOCKED; the carrier correction kept through
    # the returns to SEARCH above is right for this signal
    b.energy = 7000
    b.f_true = r.nco
    b.acquire(2, 1, 0, 0, 1.0)
    for _ in range(4):
        b.symbol_step()
    check(r.state == LOCKED, "locked before restart", fails)
    b.restart()
    check(r.state == SEARCH and r.rate == 0 and r.nco == 0, "soft restart clears the loops", fails)
    b.acquire(2, 1, 0, 0, 1.0)
    for _ in range(4):
        b.symbol_step()
    b.cfg.enable = 0
    b.ref.disable()
    b.config()
    b.confirm(2, 1, 0, 0.0)
    check(r.state == SEARCH, "disabled: confirmation ignored", fails)
    b.cfg.enable = 1
    b.config()
    # Reset in mid-operation, then a full acquisition
    b.acquire(2, 1, 0, 0, 1.0)
    b.symbol_step()
    b.reset()
    b.f_true = (1 << 16) + 500
    b.acquire(2, 1, 500, 1, 2.0)
    for _ in range(4):
        b.symbol_step()
    check(r.state == LOCKED, "lock after reset", fails)
    unlocks = r.ev_unlock
    b.change()
    check(r.state == SEARCH, "acq.change in LOCKED reacquires", fails)
    check(unlocks == 0 and "X 0" in b.lines[-1] and b.lines[-1].endswith(" 1 0 1 0 3 0 0"),
          "acq.change in LOCKED pulses reacquire and ev_unlock", fails)


def scenario_dropout(b, fails):
    r = b.ref
    b.f_true = (1 << 16) + 700
    b.acquire(2, 1, 700, 1, 2.0)
    for _ in range(4):
        b.symbol_step()
    check(r.state == LOCKED, "locked before the last branch is lost", fails)
    kept = r.nco
    b.dropout()
    check(r.state == SEARCH and r.rate == 0 and r.r == 0 and r.nco == kept,
          "dropout in LOCKED clears the loops and keeps the carrier", fails)
    check(b.lines[-1].split()[13:16] == ["1", "0", "1"],
          "dropout in LOCKED pulses reacquire and ev_unlock", fails)
    # Returning branch acquired afresh, dropout again in TRACK
    b.acquire(2, 1, 0, 0, 1.0)
    check(r.state == TRACK, "reacquired to TRACK after the dropout", fails)
    b.symbol_step()
    b.dropout()
    check(r.state == SEARCH and b.lines[-1].split()[13:16] == ["1", "0", "0"],
          "dropout in TRACK returns to SEARCH without ev_unlock", fails)
    # In FREQ, in SEARCH, and together with a confirmation
    b.confirm(0, 2, 300, 0.0)
    check(r.state == FREQ, "confirmed to FREQ", fails)
    b.dropout()
    check(r.state == SEARCH, "dropout in FREQ returns to SEARCH", fails)
    b.dropout()
    check(r.state == SEARCH and b.lines[-1].split()[13:16] == ["0", "0", "0"],
          "dropout in SEARCH pulses nothing", fails)
    kept = r.nco
    b.dropout(with_confirm=(0, 2, 300))
    check(r.state == SEARCH and r.nco == kept,
          "a confirmation in the cycle of dropout is not taken", fails)
    # A full acquisition after the dropouts
    b.f_true = r.nco
    b.acquire(2, 1, 0, 0, 1.0)
    for _ in range(4):
        b.symbol_step()
    check(r.state == LOCKED, "locked again after the dropouts", fails)
    b.dropout_restart()
    check(r.state == SEARCH and r.nco == 0 and b.lines[-1].split()[13:16] == ["1", "0", "0"],
          "restart with dropout in LOCKED: no ev_unlock, carrier cleared", fails)


def settle_metrics(xs, size):
    """Symbols until |x| < 1 for good, and overshoot against the step size."""
    settle = None
    for k in range(len(xs)):
        if all(abs(v) < 1.0 for v in xs[k:]):
            settle = k
            break
    over = max(0.0, max(-v * (1 if size > 0 else -1) for v in xs)) / abs(size)
    return settle, over


def step_case(b, size, label, fails, symbols=24):
    b.symbol_step(disturb=size)
    xs = []
    for _ in range(symbols):
        b.symbol_step()
        xs.append(b.trace[-1][2])
    settle, over = settle_metrics(xs, size)
    print("  %s: x after the step %s" % (label, " ".join("%.2f" % v for v in xs[:12])))
    check(settle is not None and settle <= 10,
          "%s settles within 1 sample in %s symbols (target 10)" % (label, settle), fails)
    check(over < 0.25, "%s overshoot %.1f%% (target under 25%%)" % (label, 100 * over), fails)


def scenario_step(b, fails):
    b.drift = ppm_word(20)
    b.terr_noise = 0.02
    b.acquire(2, 1, 0, 0, 0.5)
    for _ in range(30):
        b.symbol_step()
    check(b.ref.state == LOCKED, "locked before the step", fails)
    step_case(b, 40.0, "mode 3 +40, tracking set", fails)
    step_case(b, -40.0, "mode 3 -40, tracking set", fails)
    b.cfg.gain_force = FORCE_ACQ
    b.config()
    step_case(b, 40.0, "mode 3 +40, acquisition set", fails)
    b.cfg.gain_force = AUTO
    b.config()
    xs = [t[2] for t in b.trace[-40:]]
    rms = math.sqrt(sum(v * v for v in xs[-16:]) / 16)
    check(rms < 1 / 16, "RMS timing error %.4f sample at 20 ppm (target 1/16)" % rms, fails)
    rate_err = b.ref.rate + b.drift
    check(abs(rate_err) < ppm_word(0.5), "rate within 0.5 ppm of the drift (%d LSB)" % rate_err,
          fails)


def scenario_clip(b, fails):
    for mode, size, kp in ((1, 153.6, None), (1, 153.6, 16384), (0, 76.8, 16384),
                           (1, -153.6, 16384)):
        b.ref.reset()
        b.reset()
        b.cfg.gain_force = AUTO if kp is None else FORCE_ACQ
        b.cfg.acq["t_kp"] = kp or DEFAULT_ACQ["t_kp"]
        b.config()
        b.acquire(mode, 3, 0, 0, 0.0)
        for _ in range(6):
            b.symbol_step()
        ng = guard_len(mode, 3)
        b.symbol_step(disturb=size)
        xs = []
        clipped = 0
        for _ in range(16):
            b.symbol_step()
            xs.append(b.trace[-1][2])
            clipped += b.trace[-1][3] == -ng
        settle, over = settle_metrics(xs, size)
        label = "mode %d guard 1/32 step %+.1f, t_kp %.2f" % (
            mode + 1, size, (kp or b.cfg.trk["t_kp"]) / 16384)
        print("  %s: x %s" % (label, " ".join("%.1f" % v for v in xs[:10])))
        if kp and size > 0:
            check(clipped == 1, "%s: shift clipped to -Ng at %d boundary" % (label, clipped), fails)
        check(over < 0.25, "%s: overshoot %.1f%% (target under 25%%)" % (label, 100 * over), fails)
        check(settle is not None and settle <= 10, "%s: settles in %s symbols" % (label, settle),
              fails)
    b.cfg.acq["t_kp"] = DEFAULT_ACQ["t_kp"]


def scenario_gain(b, fails):
    b.drift = ppm_word(-15)
    b.f_true = 1 << 14
    b.acquire(2, 2, (1 << 14) - 300, 0, 2.0)
    for _ in range(40):
        b.symbol_step()
    r = b.ref
    worst = 0
    for force in (FORCE_ACQ, FORCE_TRK, AUTO, FORCE_ACQ, AUTO):
        before = (r.nco, r.rate, r.r)
        b.cfg.gain_force = force
        b.config()
        b.symbol_step()
        after = (r.nco, r.rate, r.r)
        jump = max(abs(after[0] - before[0]), abs(after[1] - before[1]) >> 4,
                   abs(after[2] - before[2]))
        worst = max(worst, jump)
        for _ in range(6):
            b.symbol_step()
    check(worst <= 64, "actuator change at a gain switch %d LSB (no step)" % worst, fails)
    check(r.state == LOCKED, "lock kept through the switches", fails)


def scenario_lock(b, fails):
    r = b.ref
    b.acquire(0, 0, 0, 0, 0.0)
    lk = b.cfg.lock
    thr = lk["terr_thr"]
    # Timing error just inside, then between the thresholds, then outside
    seq_in = [thr, -thr, thr // 2]
    seq_band = [2 * thr] * 10
    seq_out = [2 * thr + 1] * lk["loss_count"]
    flags = []
    # TRACK judges the predicted error, LOCKED the measured one
    for v in seq_in + seq_band + seq_out:
        if r.state == TRACK:
            b.symbol_step(predicted=v)
        else:
            b.symbol_step(terr=v)
        flags.append(r.det[0].flag)
    lc = lk["lock_count"]
    check(flags[lc - 1] == 1 and flags[lc - 2] == 0, "timing lock after %d good symbols" % lc,
          fails)
    check(all(flags[len(seq_in):len(seq_in) + len(seq_band)]),
          "lock held between the thresholds", fails)
    check(flags[-1] == 0 and flags[-2] == 1, "lock lost after %d bad symbols" % lk["loss_count"],
          fails)
    check(r.state == SEARCH, "loss in LOCKED returns to SEARCH", fails)
    # Carrier and pattern detectors with invalid symbols in between
    b.acquire(0, 0, 0, 0, 0.0)
    cthr = lk["cerr_thr"]
    b.symbol_step(cerr=cthr + 1)
    b.symbol_step(cerr=cthr)
    b.symbol_step(cerr_ok=0, cerr=100000)
    b.symbol_step(cerr=-cthr)
    check(r.det[1].flag == 1, "carrier lock across an invalid symbol", fails)
    ethr = lk["energy_thr"]
    for v in [ethr - (ethr >> 3)] * 9 + [ethr - (ethr >> 3) - 1] * 7 + [ethr] + \
             [ethr - (ethr >> 3) - 1] * 8:
        b.symbol_step(energy=v, terr=0, cerr=0)
    check(r.state == SEARCH, "pattern loss after loss_count low symbols", fails)


def scenario_carrier(b, fails):
    for mode, offset in ((0, 0.3), (2, -0.25)):
        b.ref.reset()
        b.reset()
        spacing = 1 << (18 - mode)
        b.f_true = round(offset * spacing)
        b.acquire(mode, 1, 0, 0, 0.0)
        res = []
        for _ in range(30):
            b.symbol_step()
            res.append((b.f_true - b.ref.nco) / spacing)
        settle = next((k for k in range(len(res)) if all(abs(v) < 0.01 * abs(offset)
                                                        for v in res[k:])), None)
        over = max(0.0, max(-v / offset for v in res))
        label = "mode %d carrier %+.2f spacing" % (mode + 1, offset)
        print("  %s: residual %s" % (label, " ".join("%.3f" % v for v in res[:14])))
        check(settle is not None and settle <= 16, "%s: within 1%% in %s symbols" % (label, settle),
              fails)
        check(over < 0.25, "%s: overshoot %.1f%%" % (label, 100 * over), fails)
        check(abs(res[-1]) * spacing <= 4, "%s: final residual %d LSB" %
              (label, round(res[-1] * spacing)), fails)

    # An offset within cerr_thr is removed whole by the first update after
    # TRACK entry, and the two errors that follow leave the NCO alone
    for mode, offset in ((1, 0.01), (2, -0.008)):
        b.ref.reset()
        b.reset()
        spacing = 1 << (18 - mode)
        b.f_true = round(offset * spacing)
        b.acquire(mode, 1, 0, 0, 0.0)
        res = []
        for _ in range(12):
            b.symbol_step()
            res.append((b.f_true - b.ref.nco) / spacing)
        label = "mode %d carrier %+.3f spacing" % (mode + 1, offset)
        print("  %s: residual %s" % (label, " ".join("%.4f" % v for v in res)))
        first = next((k for k in range(len(res)) if res[k] != res[0]), None)
        check(first is not None and all(abs(v) * spacing <= 2 for v in res[first:]),
              "%s: within 2 LSB from the first move on" % label, fails)


def scenario_guard(b, fails):
    r = b.ref
    b.acquire(2, 1, 0, 0, 0.0)
    b.prof = (1, 0, 100)
    lock_at, r_at_lock = None, None
    # The window in flight at LOCKED follows the set-point r in force then
    for k in range(70):
        b.symbol_step()
        if r.state == LOCKED and lock_at is None:
            lock_at, r_at_lock = k + 1, r.r
    check(lock_at is not None and abs(r_at_lock + 50 * 4096) <= b.cfg.lock["terr_thr"],
          "LOCKED %s symbols after TRACK entry, r %.2f samples from the guard centre" %
          (lock_at, (r_at_lock + 50 * 4096) / 4096 if lock_at else float("nan")), fails)
    check(abs(r.r + 50 * 4096) < 4096, "echo at +100: r = %.2f samples (target -50)" %
          (r.r / 4096), fails)
    xs = b.trace[-1][2]
    check(abs(xs - 50) < 1, "window start %.2f samples after the half-guard point (target 50)" %
          xs, fails)
    b.prof = (1, 0, 0)
    for _ in range(80):
        b.symbol_step()
    check(abs(r.r) < 4096, "single path: r back to %.2f samples (target 0)" % (r.r / 4096), fails)
    check(r.state == LOCKED, "lock kept while r moves", fails)
    b.prof = (1, -60, 0)
    for _ in range(80):
        b.symbol_step()
    check(abs(r.r - 30 * 4096) < 4096, "pre-echo at -60: r = %.2f samples (target 30)" %
          (r.r / 4096), fails)
    # The held point can lie outside the paths, and centering takes the paths alone
    b.prof = (1, 20, 100)
    for _ in range(80):
        b.symbol_step()
    check(abs(r.r + 60 * 4096) < 4096, "paths at +20 and +100: r = %.2f samples (target -60)" %
          (r.r / 4096), fails)
    b.prof = (1, -100, -20)
    for _ in range(80):
        b.symbol_step()
    check(abs(r.r - 60 * 4096) < 4096, "paths at -100 and -20: r = %.2f samples (target 60)" %
          (r.r / 4096), fails)


def scenario_follow(b, fails):
    r = b.ref
    b.drift = ppm_word(20)
    b.terr_noise = 0.02
    b.acquire(2, 1, 0, 0, 0.5)
    for _ in range(30):
        b.symbol_step()
    b.prof = (1, 0, 88)
    # Set-point of a window: the r in effect while it is collected
    errors = []
    for _ in range(60):
        r_window = r.r
        b.symbol_step()
        errors.append(b.trace[-1][2] + r_window / 4096)
    rms = math.sqrt(sum(v * v for v in errors) / len(errors))
    print("  window minus its set-point while r walks: %s" %
          " ".join("%.2f" % v for v in errors[:12]))
    check(abs(r.r + 44 * 4096) < 4096, "r = %.2f samples (target -44)" % (r.r / 4096), fails)
    check(rms < 1 / 16, "RMS error against the moving set-point %.4f sample (target 1/16)" % rms,
          fails)
    check(r.state == LOCKED, "lock kept while r walks", fails)


def scenario_settle(b, fails):
    r = b.ref
    b.drift = ppm_word(5)
    b.acquire(1, 3, 0, 0, 0.0)
    b.symbol_step()
    # Guard centre 3 samples away: the detectors lock, guard centering holds it off
    b.prof = (1, 0, 6)
    b.symbol_step()
    check(all(r.locks()) and r.state == TRACK,
          "detectors locked, LOCKED held off 3 samples from the guard centre", fails)
    b.symbol_step()
    check(r.state == LOCKED, "LOCKED once r is %.2f samples from the guard centre" %
          ((r.r + 3 * 4096) / 4096), fails)
    # A profile while locked does not hold off or lose the lock
    b.prof = (1, 0, 40)
    for _ in range(4):
        b.symbol_step()
    check(r.state == LOCKED, "lock kept when the guard centre moves in LOCKED", fails)
    # The first profile after a clean TRACK entry
    b.ref.reset()
    b.reset()
    b.prof = (1, 0, 120)
    b.acquire(2, 1, 0, 0, 0.0)
    states = []
    for _ in range(12):
        b.symbol_step()
        states.append(STATE_NAMES[r.state][0])
    print("  states after TRACK entry with an echo at +120: %s" % "".join(states))
    check(r.state == LOCKED and abs(r.r + 60 * 4096) <= b.cfg.lock["terr_thr"],
          "LOCKED with r %.2f samples (target -60)" % (r.r / 4096), fails)


def scenario_delay(b, fails):
    b.drift = ppm_word(10)
    for delay in (3, 1, 0, 2):
        b.ref.reset()
        b.reset()
        b.cfg.delay = delay
        b.config()
        b.acquire(2, 1, 0, 0, 0.0)
        for _ in range(20):
            b.symbol_step()
        b.symbol_step(disturb=40.0)
        xs = []
        for _ in range(24):
            b.symbol_step()
            xs.append(b.trace[-1][2])
        settle, over = settle_metrics(xs, 40.0)
        label = "Smith delay %d against a plant delay of 2" % delay
        print("  %s: x %s" % (label, " ".join("%.2f" % v for v in xs[:12])))
        check(settle is not None and settle <= 20,
              "%s: settles in %s symbols, overshoot %.1f%%" % (label, settle, 100 * over), fails)


def scenario_late(b, fails):
    r = b.ref
    b.drift = ppm_word(20)
    b.f_true = 3000
    b.acquire(1, 0, 2000, 0, 3.0)
    for _ in range(12):
        b.symbol_step()
    b.symbol_step(disturb=10.0)
    b.symbol_step()
    for _ in range(4):
        b.late_step()
    for _ in range(16):
        b.symbol_step()
    x = b.trace[-1][2]
    check(abs(x) < 0.5, "loop recovers after late errors (window at %.2f samples)" % x, fails)
    check(r.state == LOCKED, "lock kept through late errors", fails)


def scenario_latemove(b, fails):
    r = b.ref
    # TRACK: guard centering walks r toward an echo at +100 samples
    b.prof = (1, 0, 100)
    b.acquire(1, 1, 0, 0, 2.0)
    for _ in range(4):
        b.symbol_step(prof_ok=0)
    r_a = r.r
    b.late_run([{}, dict(prof_ok=0)], after=dict(terr_ok=0))
    r_b = r.r_next
    b.symbol_step(prof_ok=0)
    print("  TRACK: r %.3f, late move to %.3f, r after the late run %.3f samples" %
          (r_a / 4096, r_b / 4096, r.r / 4096))
    check(r_b != r_a and r.r == r_b, "TRACK: late record keeps the move of the one before", fails)
    for _ in range(20):
        b.symbol_step()
    check(r.state == LOCKED, "LOCKED after the late run in TRACK", fails)
    # LOCKED: tracking r_k toward an echo at +160, runs of two and three late
    # records, a late record followed by one on time, and the chain ending with
    # a profile
    b.prof = (1, 0, 160)
    runs = [([{}, dict(prof_ok=0)], dict(terr_ok=0)),
            ([{}, {}, dict(prof_ok=0)], dict(prof_ok=0)),
            ([{}], dict(prof_ok=0)),
            ([dict(prof_ok=0), {}], dict(terr_ok=0))]
    for run, after in runs:
        b.symbol_step()
        held = r.r
        b.late_run(run, after=after)
        landed = r.r_next
        b.symbol_step(prof_ok=0)
        print("  LOCKED: late run of %d, r %.3f to %.3f samples" %
              (len(run), held / 4096, landed / 4096))
    for _ in range(60):
        b.symbol_step()
    check(abs(r.r + 80 * 4096) < 4096, "echo at +160: r = %.2f samples (target -80)" %
          (r.r / 4096), fails)
    check(r.state == LOCKED, "lock kept through late records while r moves", fails)
    x = b.trace[-1][2]
    check(abs(x - 80) < 0.5, "window start %.2f samples after the half-guard point (target 80)" %
          x, fails)


def scenario_limits(b, fails):
    r = b.ref
    b.acquire(0, 3, 0, 0, 0.0)
    ng = guard_len(0, 3)
    # Guard centering clipped at Ng/2
    b.prof = (1, 0, 200)
    for _ in range(40):
        b.symbol_step(terr=0)
    check(r.r == -(ng << 11), "r held at -Ng/2 (%.1f samples)" % (r.r / 4096), fails)
    b.prof = (1, -200, 0)
    for _ in range(60):
        # A window that follows its set-point reads the move of the boundary
        b.symbol_step(terr=r.r_next - r.r)
    check(r.r == (ng << 11), "r held at +Ng/2 (%.1f samples)" % (r.r / 4096), fails)
    b.prof = (0, 0, 0)
    for _ in range(4):
        b.symbol_step(terr=0)
    # An error for a symbol other than the last boundary's updates no loop
    before = (r.nco_next, r.rate_next, r.r_next)
    e = b.symbol_step(symbol=12345, terr=3000, cerr=2000)
    check(r.cmd_valid == 0 and (r.nco_next, r.rate_next, r.r_next) == before,
          "stale error (symbol %d) ignored by the loops" % e["symbol"], fails)
    # Slopes beyond one sample per symbol are replaced by the average
    b.ref.reset()
    b.reset()
    b.drift = ppm_word(600)
    b.acquire(0, 3, 0, 0, 0.0)
    for _ in range(6):
        b.symbol_step()
    check(r.state in (TRACK, LOCKED) and r.rate == 0,
          "drift of 1.27 samples per symbol rejected (rate %d, %s)" %
          (r.rate, STATE_NAMES[r.state]), fails)
    # Largest errors: the predicted error and the command saturate
    b.cfg.gain_force = FORCE_ACQ
    b.cfg.acq["t_kp"] = 65535
    b.config()
    b.symbol_step(terr=-(1 << 23))
    check(r.shift == 2047 and r.step == 0, "command saturated at +2047 samples", fails)
    b.symbol_step(terr=(1 << 23) - 1)
    check(r.shift == -2048 and r.step == 0, "command saturated at -2048 samples", fails)
    b.cfg.acq["t_kp"] = DEFAULT_ACQ["t_kp"]


def scenario_exits(b, fails):
    """Guard change and signal loss in FREQ, PHASE and TRACK."""
    r = b.ref
    b.energy = 7000

    # Guard change in each acquisition state
    b.confirm(1, 0, 0, 0.0)
    b.symbol_step()
    b.change()
    check(r.state == SEARCH, "guard change in FREQ returns to SEARCH", fails)
    b.confirm(1, 1, 0, 0.0)
    b.symbol_step(ioff=2, ioff_ok=1)
    b.symbol_step()
    b.change()
    check(r.state == SEARCH, "guard change in PHASE returns to SEARCH", fails)
    b.acquire(1, 2, 0, 0, 0.0)
    b.symbol_step()
    check(r.state == TRACK, "TRACK before the guard change", fails)
    b.change()
    check(r.state == SEARCH and r.rate == 0 and r.r == 0,
          "guard change in TRACK returns to SEARCH with the loops cleared", fails)
    # The new pair's fractional offset is measured against the kept correction
    kept = r.nco
    b.confirm(1, 0, 1000, 0.0)
    check(r.nco == wrap(kept + 1000, 32),
          "confirmation after a guard change adds frac_word to the kept correction", fails)
    b.change()

    # Unconfident results are retried on the next symbol
    b.confirm(0, 1, 0, 0.0)
    b.symbol_step(ioff=5, ioff_ok=0)
    check(r.state == FREQ, "FREQ waits while the offset is not confident", fails)
    b.symbol_step(ioff=1, ioff_ok=1)
    check(r.state == PHASE, "FREQ takes the next confident offset", fails)
    b.symbol_step()
    b.symbol_step(phase=2, phase_ok=0)
    check(r.state == PHASE, "PHASE waits while the phase is not confident", fails)
    b.symbol_step(phase=2, phase_ok=1)
    check(r.state == TRACK and r.sp_phase == 2, "PHASE takes the next confident phase", fails)
    b.change()

    # Signal loss: no confident result in FREQ and PHASE, no pilots in TRACK
    b.confirm(2, 1, 0, 0.0)
    for _ in range(FREQ_LIMIT):
        b.symbol_step(ioff_ok=0)
    check(r.state == SEARCH, "signal loss in FREQ: SEARCH after %d windows" % FREQ_LIMIT, fails)
    b.confirm(2, 1, 0, 0.0)
    b.symbol_step(ioff=-1, ioff_ok=1)
    for _ in range(PHASE_LIMIT):
        b.symbol_step(phase_ok=0)
    check(r.state == SEARCH, "signal loss in PHASE: SEARCH after %d windows" % PHASE_LIMIT,
          fails)
    b.acquire(2, 1, 0, 0, 0.0)
    b.energy = 0
    for _ in range(TRACK_LIMIT):
        b.symbol_step(terr_ok=0, cerr_ok=0)
    check(r.state == SEARCH, "signal loss in TRACK: SEARCH after %d windows" % TRACK_LIMIT,
          fails)
    b.energy = 7000


def scenario_timeline(b, fails):
    """Pattern phase from the integer-offset symbol and the full first correction."""
    r = b.ref
    # The last case gives the record after the landing a timing error 0.75
    # sample off, as a weak branch at full weight does in variant D
    for ioff, x0, want, terr_ok, wrong in ((3, 150.0, 7, 0, 0), (0, -150.0, 6, 0, 0),
                                           (0, 1.0, 6, 0, 0), (-2, 60.0, 7, 0, 0),
                                           (3, 150.0, 7, 1, 0), (0, -150.0, 6, 1, 0),
                                           (3, 150.0, 7, 0, 3072)):
        b.ref.reset()
        b.reset()
        b.prof = (0, 0, 0)
        spacing = 1 << (18 - 2)
        b.f_true = ioff * spacing + 700
        b.drift = ppm_word(-20)
        b.confirm(2, 1, 700, x0)
        states = []
        b.symbol_step(ioff=ioff, ioff_ok=1, phase=1, phase_ok=1, terr_ok=terr_ok)
        states.append(r.state)
        # Windows taken at the old NCO word give garbage carrier errors that
        # jcs_pilot still marks valid
        b.symbol_step(**(dict(cerr=-50000) if ioff != 0 else {}))
        states.append(r.state)
        locked_at = None
        r_seen = 0
        for k in range(2, 12):
            # The first profile comes with the record of window 5. After an
            # integer correction its store still holds the landing window, and
            # it shows an alias at N/12.
            b.prof = (0, 0, 0) if k < 5 else (1, -682, 0) if (ioff != 0 and k == 5) else (1, 0, 0)
            garbage = dict(cerr=60000, terr_offset=wrong) if (k == 2 and ioff != 0) else {}
            b.symbol_step(**garbage)
            states.append(r.state)
            r_seen = max(r_seen, abs(r.r))
            if r.state == LOCKED and locked_at is None:
                locked_at = k + 1
        b.prof = (1, 0, 0)
        if ioff != 0:
            check(r_seen == 0, "ioff %+d: r held while the landing window is in the store" % ioff,
                  fails)
        residual = (b.f_true - r.nco) / spacing
        check(abs(residual) < 0.01, "ioff %+d: carrier residual %.4f spacing after 12 windows" %
              (ioff, residual), fails)
        text = "".join(STATE_NAMES[v][0] for v in states)
        print("  ioff %+d, first window %+.0f samples, timing %s on the offset symbol: %s" %
              (ioff, x0, "taken" if terr_ok else "not taken", text))
        check(states[0] == TRACK and r.sp_phase == 1,
              "ioff %+d: phase from the offset symbol enters TRACK" % ioff, fails)
        check(locked_at is not None and locked_at <= want,
              "ioff %+d, %+.0f samples: LOCKED on the error of window %s (target %d)" %
              (ioff, x0, None if locked_at is None else locked_at - 1, want - 1), fails)
        check(abs(b.trace[-1][2]) < 0.25, "ioff %+d: window %.3f samples from the set-point" %
              (ioff, b.trace[-1][2]), fails)
        if wrong:
            late = max(abs(t[2]) for t in b.trace[-4:])
            check(late < 0.1, "ioff %+d, error after the landing 0.75 sample off: windows 8 to "
                  "11 within %.3f sample of the set-point" % (ioff, late), fails)


def scenario_short(b, fails):
    """One symbol's pilots at guards 1/32 and 1/16: the lock timeline of TRACK."""
    r = b.ref
    for guard, ioff, x0, want in ((3, 0, 40.0, 3), (3, 3, -30.0, 4), (2, -2, 100.0, 4),
                                  (2, 0, 0.5, 3)):
        b.ref.reset()
        b.reset()
        b.prof = (0, 0, 0)
        spacing = 1 << 18
        b.f_true = ioff * spacing + 900
        b.drift = ppm_word(10)
        b.terr_noise = 0.05
        b.confirm(0, guard, 900, x0)
        spans = []
        locked_at = None
        b.symbol_step(ioff=ioff, ioff_ok=1, phase=2, phase_ok=1)
        tracked = []
        for k in range(1, 14):
            # The record of window k brings the profile of window k - 1. After
            # an integer correction that of the landing window shows an alias
            # at the edge of the sweep, N/24.
            b.prof = (0, 0, 0) if k < 2 else (1, -85, 84) if (ioff != 0 and k == 2) \
                else (1, 0, 0)
            b.symbol_step(**(dict(cerr=-40000) if (ioff != 0 and k <= 2) else {}))
            spans.append(r.span)
            tracked.append(r.state == TRACK)
            if r.state == LOCKED and locked_at is None:
                locked_at = k
        text = "".join(str(v) for v in spans)
        print("  guard %d, ioff %+d: profile span after each window %s, LOCKED on record %s" %
              (guard, ioff, text, locked_at))
        # The span set at a boundary follows the state at that boundary
        expected = "".join("1" if (k < SHORT_WINDOWS - 1 and was) else "0"
                           for k, was in enumerate([True] + tracked[:-1]))
        check(text == expected,
              "guard %d, ioff %+d: one symbol's pilots over the first TRACK windows only" %
              (guard, ioff), fails)
        check(locked_at is not None and locked_at <= want,
              "guard %d, ioff %+d: LOCKED on the record of window %s (target %d)" %
              (guard, ioff, locked_at, want), fails)
        check(abs(r.r) < 4096, "guard %d, ioff %+d: r %.2f samples, alias ignored" %
              (guard, ioff, r.r / 4096), fails)
        check(abs(b.trace[-1][2]) < 0.25, "guard %d, ioff %+d: window %.3f samples from the "
              "set-point" % (guard, ioff, b.trace[-1][2]), fails)
    # A path beyond N/48 at guard 1/16 with one symbol needs the pulse side
    b.ref.reset()
    b.reset()
    b.prof = (0, 0, 0)
    b.confirm(0, 2, 0, 0.0)
    b.symbol_step(ioff=0, ioff_ok=1, phase=0, phase_ok=1)
    b.symbol_step()
    b.prof = (1, -60, 0)
    for _ in range(3):
        b.symbol_step()
    check(r.r == 0 and r.state == TRACK, "guard 1/16: ambiguous path without a side holds r",
          fails)
    # The whole store shows the path where it lies
    b.pulse(100, 200)
    for _ in range(8):
        b.prof = (1, -60, 0) if r.span else (1, 0, 111)
        b.symbol_step()
    target = -(171 - 60) * 2048
    check(abs(r.r - target) < 4096 and r.state == LOCKED,
          "guard 1/16: path at -60 taken at +%d after the pulse, r %.2f samples (target %.2f)" %
          (171 - 60, r.r / 4096, target / 4096), fails)


def scenario_jump(b, fails):
    """Channel step with an echo: r frozen while the store spans the step."""
    r = b.ref
    b.drift = ppm_word(20)
    b.terr_noise = 0.02
    b.acquire(2, 1, 0, 0, 0.5)
    b.prof = (1, 0, 80)
    for _ in range(60):
        b.symbol_step()
    check(r.state == LOCKED, "locked with the echo before the step", fails)
    b.symbol_step(disturb=40.0)
    xs, rs, jumps, holds = [], [], 0, []
    for k in range(16):
        # The profile of a store that mixes both channels shows a false path
        b.prof = (1, -120, 80) if k < 6 else (1, 0, 80)
        b.symbol_step()
        xs.append(b.trace[-1][2] + b.trace[-1][6] / 4096)
        rs.append(r.r)
        jumps += r.timing_jump
        holds.append(r.hold)
    settle, over = settle_metrics(xs, 40.0)
    print("  x after the step %s" % " ".join("%.2f" % v for v in xs[:12]))
    print("  hold %s" % " ".join(str(v) for v in holds[:12]))
    check(jumps == 1, "one command flagged as the answer to a jump (%d)" % jumps, fails)
    # r of the boundary after the step still comes from the error before it
    check(all(v == rs[0] for v in rs[:9]),
          "r frozen for the hold (r moved by %.3f samples)" %
          (max(abs(v - rs[0]) for v in rs[:9]) / 4096), fails)
    check(settle is not None and settle <= 10,
          "step of 40 samples settles within 1 sample in %s symbols (target 10)" % settle, fails)
    check(over < 0.25, "overshoot %.1f%% (target under 25%%)" % (100 * over), fails)
    check(r.state == LOCKED, "lock kept across the step", fails)


def scenario_quality(b, fails):
    """Branch quality follows the coherence flags while tracking."""
    r = b.ref
    b.acquire(0, 1, 0, 0, 0.0)
    b.symbol_step(coherent=1)
    check(r.branch_good == 1, "branch B not coherent: branch_good 01", fails)
    b.symbol_step(coherent=2)
    check(r.branch_good == 2, "branch A not coherent: branch_good 10", fails)
    b.symbol_step(coherent=0)
    check(r.branch_good == 0, "no branch coherent: branch_good 00", fails)
    b.change()
    check(r.branch_good == 3, "SEARCH restores branch_good 11", fails)
    b.confirm(0, 1, 0, 0.0)
    b.symbol_step(ioff_ok=0, coherent=1)
    check(r.branch_good == 3, "results outside TRACK and LOCKED leave branch_good", fails)
    # Primary branch: the correlation energy, then the pilots with hysteresis
    b.ref.reset()
    b.reset()
    b.confirm(0, 1, 0, 0.0, peak=1)
    check(r.primary == 1, "primary at the peak branch after the confirmation", fails)
    b.symbol_step(ioff=0, ioff_ok=1, phase=0, phase_ok=1, coherent=1)
    check(r.primary == 1, "records outside TRACK leave the primary", fails)
    b.symbol_step(coherent=1)
    check(r.primary == 1, "one incoherent record keeps the primary", fails)
    b.symbol_step(coherent=3)
    b.symbol_step(coherent=1)
    check(r.primary == 1, "an interrupted run keeps the primary", fails)
    b.symbol_step(coherent=1)
    check(r.primary == 0, "two incoherent records in a row move the primary", fails)
    b.symbol_step(coherent=0)
    b.symbol_step(coherent=0)
    check(r.primary == 0, "no coherent branch keeps the primary", fails)
    b.change(peak=1)
    check(r.primary == 1, "acq.change takes the peak branch", fails)
    b.change(peak=0)
    check(r.primary == 0, "a second acq.change takes the new peak branch", fails)


def scenario_ambiguous(b, fails):
    """Guard 1/4 in mode 3: echo 1600 samples after against 1131 before."""
    r = b.ref
    cases = (("echo +1600, pulse wider after", 968, 1442, -800.0),
             ("echo -1131, pulse wider before", 1363, 911, 565.5),
             ("echo -1131, pulse without a side", 1024, 1024, None))
    for label, lead, trail, want in cases:
        b.ref.reset()
        b.reset()
        b.prof = (0, 0, 0)
        b.acquire(2, 0, 0, 0, 0.0)
        b.pulse(lead, trail)
        b.prof = (1, -1131, 0)
        for _ in range(40):
            b.pulse(lead, trail)
            b.symbol_step()
        got = r.r / 4096
        if want is None:
            # No usable profile, so no lock and r held
            check(got == 0.0 and r.state != LOCKED,
                  "%s: r %.1f samples, %s" % (label, got, STATE_NAMES[r.state]), fails)
            continue
        check(abs(got - want) < 1.0, "%s: r %.1f samples (target %.1f)" % (label, got, want), fails)
        check(r.state == LOCKED, "%s: %s" % (label, STATE_NAMES[r.state]), fails)
    # Guard 1/8: the same report is not ambiguous and is taken as it is
    b.ref.reset()
    b.reset()
    b.acquire(2, 1, 0, 0, 0.0)
    b.prof = (1, -1131, 0)
    for _ in range(40):
        b.pulse(1024, 1024)
        b.symbol_step()
    check(abs(r.r / 4096 - 512.0) < 1.0,
          "guard 1/8: path at -1131 taken as reported, r %.1f samples (clipped at Ng/2 = 512)" %
          (r.r / 4096), fails)


def scenario_lag(b, fails):
    """Window error over the 40 symbols after lock at +-20 ppm in mode 3."""
    r = b.ref
    for ppm in (20, -20):
        for echo in (90, 0):
            b.ref.reset()
            b.reset()
            b.drift = ppm_word(ppm)
            b.terr_noise = 0.02
            b.confirm(2, 1, 0, 4.0)
            b.symbol_step(ioff=0, ioff_ok=1, phase=0, phase_ok=1)
            xs = []
            # Use case 1 has an echo at +90 samples, which the one-symbol
            # profile of record 2 cannot place at guard 1/8, so guard centering
            # first settles on the whole store with record 5. The plant keeps
            # a single path so that the window error is not mixed with the walk
            # of r, and only the time of the profiles differs.
            for k in range(1, 21):
                if r.state == LOCKED:
                    break
                if echo:
                    b.prof = (1, 0, 90) if k == 2 else (int(k >= 5), 0, 0)
                else:
                    b.prof = (int(k >= 2), 0, 0)
                b.symbol_step()
            check(r.state == LOCKED, "%+d ppm: locked" % ppm, fails)
            lock_record = k - 1
            for _ in range(40):
                b.symbol_step()
                xs.append(b.trace[-1][2])
            rms = math.sqrt(sum(v * v for v in xs) / len(xs))
            label = "%+d ppm, %s" % (ppm, "profiles of use case 1" if echo else
                                     "single path")
            print("  %s: LOCKED on record %d, error after lock %s" %
                  (label, lock_record, " ".join("%.3f" % v for v in xs[:12])))
            print("  %s: largest error after lock %.3f sample" %
                  (label, max(abs(v) for v in xs)))
            if echo:
                print("  %s: RMS error over the 40 symbols after lock %.4f sample" % (label, rms))
                check(rms < 1 / 16, "%s: RMS error over the 40 symbols after lock %.4f sample "
                      "(target 1/16)" % (label, rms), fails)
            else:
                print("  %s: RMS error over the 40 symbols after lock %.4f sample (not a target,"
                      " see the known issues)" % (label, rms))


def scenario_waitprof(b, fails):
    """LOCKED waits for the first profile at every guard, whatever the pulse shows."""
    r = b.ref
    cases = (("guard 1/4, pulse wider after", 0, 900, 1300),
             ("guard 1/4, symmetric pulse", 0, 1024, 1024),
             ("guard 1/32, pulse wider after", 3, 24, 40))
    for label, guard, lead, trail in cases:
        b.ref.reset()
        b.reset()
        b.prof = (0, 0, 0)
        b.acquire(2, guard, 0, 0, 0.0)
        b.pulse(lead, trail)
        states = []
        for k in range(16):
            # The first profile comes with the record of the seventh window
            b.prof = (1, 0, 60) if k >= 6 else (0, 0, 0)
            b.symbol_step()
            states.append(r.state)
        text = "".join(STATE_NAMES[v][0] for v in states)
        first = states.index(LOCKED) if LOCKED in states else None
        print("  %s: %s, r %.1f samples" % (label, text, r.r / 4096))
        check(first is not None and first >= 6,
              "%s: LOCKED only after the first profile (record %s)" % (label, first), fails)


def scenario_force(b, fails):
    """Tracking set forced before LOCKED on channels with a long echo."""
    r = b.ref
    b.cfg.gain_force = FORCE_TRK
    cases = (("mode 1 guard 1/4, echo +221", 0, 221, 448, 576),
             ("mode 3 guard 1/4, echo +1600", 2, 1600, 968, 1442))
    for label, mode, echo, lead, trail in cases:
        b.ref.reset()
        b.reset()
        b.config()
        b.prof = (0, 0, 0)
        b.acquire(mode, 0, 0, 0, 0.0)
        b.pulse(lead, trail)
        b.prof = (1, 0, echo)
        lock_window = None
        for _ in range(TRACK_LIMIT_LONG):
            b.pulse(lead, trail)
            e = b.symbol_step()
            if r.state == LOCKED:
                lock_window = e["symbol"]
                break
        target = -echo * 2048
        check(lock_window is not None and lock_window <= 20,
              "%s: LOCKED on the record of window %s (TRACK budget 20 from PHASE)" %
              (label, lock_window), fails)
        check(abs(r.r - target) <= b.cfg.lock["terr_thr"],
              "%s: r %.1f samples in %s (target %.1f)" %
              (label, r.r / 4096, STATE_NAMES[r.state], target / 4096), fails)
        if lock_window is None:
            continue
        # In LOCKED guard centering moves r by the tracking r_k
        b.prof = (1, 0, echo + 64)
        b.pulse(lead, trail)
        b.symbol_step()
        move = (r.r_next - r.r) / (-32 * 4096 - (r.r - target))
        check(abs(move - 1 / 16) < 0.002,
              "%s: first move in LOCKED %.4f of the distance (tracking r_k 1/16)" %
              (label, move), fails)
        check(r.state == LOCKED, "%s: lock kept" % label, fails)

    # Acquisition r_k of zero: guard centering stopped in TRACK, LOCKED does not
    # wait for it, and the tracking r_k moves r once locked
    b.ref.reset()
    b.reset()
    b.cfg.acq["r_k"] = 0
    b.config()
    b.prof = (1, 0, 100)
    b.acquire(2, 1, 0, 0, 0.0)
    track_r = []
    while r.state == TRACK and len(track_r) < TRACK_LIMIT:
        b.symbol_step()
        track_r.append(r.r_next)
    check(r.state == LOCKED and not any(track_r[:-1]),
          "acquisition r_k zero: r held in TRACK, LOCKED after %d records" % len(track_r), fails)
    for _ in range(80):
        b.symbol_step()
    check(abs(r.r + 50 * 4096) < 4096 and r.state == LOCKED,
          "acquisition r_k zero: r = %.2f samples in LOCKED (target -50)" % (r.r / 4096), fails)
    b.cfg.acq["r_k"] = DEFAULT_ACQ["r_k"]
    b.cfg.gain_force = AUTO
    b.config()


SCENARIOS = {
    "force": scenario_force,
    "waitprof": scenario_waitprof,
    "lag": scenario_lag,
    "ambiguous": scenario_ambiguous,
    "exits": scenario_exits,
    "timeline": scenario_timeline,
    "short": scenario_short,
    "jump": scenario_jump,
    "quality": scenario_quality,
    "limits": scenario_limits,
    "late": scenario_late,
    "latemove": scenario_latemove,
    "delay": scenario_delay,
    "states": scenario_states,
    "step": scenario_step,
    "clip": scenario_clip,
    "gain": scenario_gain,
    "lock": scenario_lock,
    "carrier": scenario_carrier,
    "guard": scenario_guard,
    "follow": scenario_follow,
    "settle": scenario_settle,
    "dropout": scenario_dropout,
}


def main():
    name, path = sys.argv[1], sys.argv[2]
    bench = Bench(Config(), seed=sum(map(ord, name)))
    fails = []
    print("scenario %s" % name)
    SCENARIOS[name](bench, fails)
    bench.write(path)
    print("%d events written to %s" % (len(bench.lines), path))
    if fails:
        print("reference misses %d target(s)" % len(fails))
        sys.exit(1)


if __name__ == "__main__":
    main()
