# =============================================================================
# acq_ref.py : floating-point reference of the acquisition algorithm
# =============================================================================
import numpy as np

NUM_PAIRS = 12
MAX_COUNT = 15
CORR_SHIFT = 4     # samples reduced to 12 bits
MIN_TERM_SHIFT = 6  # energy below 64 per term reads as no signal
PROD_SHIFT = 4     # products and powers reduced before the running sums
ANG_TURN = 1 << 18
MAX_PLACE = 8      # peak positions averaged for the window placement
DUAL_BITS = 9      # variant D: both branches rounded to 9 bits
DUAL_MIN_TERM_SHIFT = 2  # variant D: energy below 4 per term reads as no signal


def pair_params(pair):
    mode, guard = pair >> 2, pair & 3
    n = 2048 << mode
    ng = n >> (2 + guard)
    return mode, guard, n, ng


def metrics(i, q):
    """Normalized metric and correlation angle of every pair at every sample."""
    a = (np.asarray(i) >> CORR_SHIFT) + 1j * (np.asarray(q) >> CORR_SHIFT)
    ai = a.real.astype(np.int64)
    aq = a.imag.astype(np.int64)
    total = len(ai)
    rho = np.zeros((NUM_PAIRS, total))
    theta = np.zeros((NUM_PAIRS, total))
    power = (ai * ai + aq * aq)
    for pair in range(NUM_PAIRS):
        _, _, n, ng = pair_params(pair)
        pr = np.zeros(total, dtype=np.int64)
        pi = np.zeros(total, dtype=np.int64)
        pe = np.zeros(total, dtype=np.int64)
        # product x[t] * conj(x[t-n]) and the two powers, scaled down
        pr[n:] = (ai[n:] * ai[:-n] + aq[n:] * aq[:-n]) >> PROD_SHIFT
        pi[n:] = (aq[n:] * ai[:-n] - ai[n:] * aq[:-n]) >> PROD_SHIFT
        pe[n:] = (power[n:] + power[:-n]) >> PROD_SHIFT
        pe[:n] = power[:n] >> PROD_SHIFT
        gr = np.cumsum(pr)
        gi = np.cumsum(pi)
        ge = np.cumsum(pe)
        gr[ng:] = gr[ng:] - gr[:-ng]
        gi[ng:] = gi[ng:] - gi[:-ng]
        ge[ng:] = ge[ng:] - ge[:-ng]
        with np.errstate(divide="ignore", invalid="ignore"):
            r = np.where(ge >= (ng << MIN_TERM_SHIFT), 2.0 * np.hypot(gr, gi) / ge, 0.0)
        r = np.minimum(r, 65535.0 / 65536.0)
        r[: n + ng] = 0.0
        rho[pair] = np.floor(r * 65536.0) / 65536.0
        theta[pair] = np.angle(gr + 1j * gi) / (2 * np.pi)
    return rho, theta


def reduce_dual(x):
    """Variant D sample width: round half up to DUAL_BITS and saturate
    symmetrically."""
    shift = 16 - DUAL_BITS
    limit = (1 << (DUAL_BITS - 1)) - 1
    return np.clip((np.asarray(x, dtype=np.int64) + (1 << (shift - 1))) >> shift, -limit, limit)


def metrics_dual(branches):
    """Variant D metric of the summed correlation of every branch, with the
    stronger branch of every pair at every sample. branches: list of (i, q,
    on), on a boolean array where the branch is correlated."""
    lanes = []
    for i, q, on in branches:
        lanes.append((np.where(on, reduce_dual(i), 0), np.where(on, reduce_dual(q), 0)))
    total = len(lanes[0][0])
    rho = np.zeros((NUM_PAIRS, total))
    theta = np.zeros((NUM_PAIRS, total))
    stronger = np.zeros((NUM_PAIRS, total), dtype=np.int64)
    for pair in range(NUM_PAIRS):
        _, _, n, ng = pair_params(pair)
        gammas = []
        energy = np.zeros(total)
        for ai, aq in lanes:
            a = ai + 1j * aq
            p = np.zeros(total, dtype=complex)
            p[n:] = a[n:] * np.conj(a[:-n])
            e = np.abs(a) ** 2
            e[n:] = e[n:] + np.abs(a[:-n]) ** 2
            g = np.cumsum(p)
            g[ng:] = g[ng:] - g[:-ng]
            c = np.cumsum(e)
            c[ng:] = c[ng:] - c[:-ng]
            gammas.append(g)
            energy = energy + c
        gamma = sum(gammas)
        with np.errstate(divide="ignore", invalid="ignore"):
            r = np.where(energy >= (ng << DUAL_MIN_TERM_SHIFT), 2.0 * np.abs(gamma) / energy, 0.0)
        r = np.minimum(r, 65535.0 / 65536.0)
        r[: n + ng] = 0.0
        rho[pair] = np.floor(r * 65536.0) / 65536.0
        theta[pair] = np.angle(gamma) / (2 * np.pi)
        if len(gammas) > 1:
            stronger[pair] = np.abs(gammas[1]) > np.abs(gammas[0])
    return rho, theta, stronger


def wrap_turn(x):
    return (x + 0.5) % 1.0 - 0.5


class Tracker:
    def __init__(self, pair):
        self.pair = pair
        self.mode, self.guard, self.n, self.ng = pair_params(pair)
        self.period = self.n + self.ng
        self.half = self.period // 2
        self.tol = self.ng >> 2
        self.cand_rho = 0.0
        self.cand_t = 0
        self.cand_theta = 0.0
        self.cand_branch = 0
        self.cand_start = 0
        self.cand_end = 0
        self.cand_open = False
        self.in_run = False
        self.run_start = 0
        self.last_peak = 0.0
        self.count = 0
        self.proj = 0
        self.sum_p = 0
        self.theta0 = 0.0
        self.sum_theta = 0.0


class Reference:
    """Runs the trackers, the threshold and the confirmation over a sample
    sequence. Returns the events in sample order."""

    def __init__(self, threshold=128, confirm=3, average=1):
        self.factor = threshold / 256.0
        self.confirm = confirm
        self.average = min(average, 3)

    def run(self, rho, theta, stop_after_confirm=False, reacquire_on_change=True, pulses=False,
            nco=None, stronger=None):
        """nco: NCO correction word in force at every sample. Its phase is
        added back to the angle of every candidate and taken off the averaged
        angle at the emission. stronger: the stronger branch of every pair at
        every sample, reported as the branch of the confirmed peak."""
        trackers = [Tracker(p) for p in range(NUM_PAIRS)]
        events = []
        avg_count = 1 << self.average
        need = max(self.confirm, avg_count, 2)
        searching = True
        current = None
        reported = None
        total = rho.shape[1]
        for t in range(total):
            snapshot_peak = [tr.last_peak for tr in trackers]
            snapshot_count = [tr.count for tr in trackers]
            g = max(snapshot_peak)
            for tr in trackers:
                r = rho[tr.pair, t]
                th = theta[tr.pair, t]
                if nco is not None:
                    th = wrap_turn(th + nco[t] * (1 << tr.mode) / ANG_TURN)
                thr_run = np.floor(self.factor * tr.last_peak * 65536) / 65536
                above = r >= thr_run
                if above and not tr.in_run:
                    tr.run_start = t
                tr.in_run = above
                if r > tr.cand_rho:
                    tr.cand_rho = r
                    tr.cand_t = t
                    tr.cand_theta = th
                    tr.cand_branch = 0 if stronger is None else int(stronger[tr.pair, t])
                    tr.cand_start = tr.run_start if above else t
                    tr.cand_end = t
                    tr.cand_open = above
                elif tr.cand_open:
                    if above:
                        tr.cand_end = t
                    else:
                        tr.cand_open = False
                if t - tr.cand_t != tr.half:
                    continue
                # emission
                # pulse run, clipped to Ng either side of the candidate
                if tr.last_peak > 0:
                    start = max(tr.cand_start, tr.cand_t - tr.ng)
                    end = min(tr.cand_end, tr.cand_t + tr.ng)
                    center = start + ((end - start) >> 1)
                else:
                    start = end = center = tr.cand_t
                peak = tr.cand_rho
                thr_valid = np.floor(self.factor * g * 65536) / 65536
                valid = peak > 0 and peak >= thr_valid
                tr.last_peak = peak
                if valid:
                    expected = tr.proj + tr.period
                    if tr.count > 0 and abs(center - expected) <= tr.tol:
                        index = tr.count
                        tr.proj = expected
                        if index < MAX_PLACE:
                            tr.sum_p += tr.cand_t - expected
                        if index < avg_count:
                            tr.sum_theta += wrap_turn(tr.cand_theta - tr.theta0)
                        tr.count = min(tr.count + 1, MAX_COUNT)
                    else:
                        tr.count = 1
                        tr.proj = center
                        tr.theta0 = tr.cand_theta
                        tr.sum_p = tr.cand_t - center
                        tr.sum_theta = 0.0
                else:
                    tr.count = 0
                if pulses and valid and not searching and tr.pair == current:
                    events.append(dict(kind="pulse", t=t, pair=tr.pair, lead=tr.cand_t - start,
                                       trail=end - tr.cand_t))
                tr.cand_rho = 0.0
                tr.cand_t = t
                tr.cand_start = t
                tr.cand_end = t
                tr.cand_open = False
                if tr.count < need:
                    continue
                better = any(snapshot_count[q] >= 2 and snapshot_peak[q] > peak
                             for q in range(NUM_PAIRS) if q != tr.pair)
                if better:
                    continue
                count = min(tr.count, MAX_PLACE)
                recip = int(round(65536 / count))
                center_avg = tr.proj + ((tr.sum_p * recip) >> 16)
                theta_avg = wrap_turn(tr.theta0 + tr.sum_theta / avg_count)
                if nco is not None:
                    theta_avg = wrap_turn(theta_avg - nco[t] * (1 << tr.mode) / ANG_TURN)
                event = dict(t=t, pair=tr.pair, mode=tr.mode, guard=tr.guard,
                             center=center_avg, theta=theta_avg, metric=peak,
                             branch=tr.cand_branch,
                             start=center_avg + 1 + tr.ng // 2 + tr.period,
                             frac_word=int(np.floor(theta_avg * ANG_TURN)) >> tr.mode)
                if searching:
                    event["kind"] = "confirmed"
                    events.append(event)
                    searching = False
                    current = tr.pair
                    reported = None
                    if stop_after_confirm:
                        return events
                elif tr.pair != current and tr.pair != reported:
                    event["kind"] = "change"
                    events.append(event)
                    reported = tr.pair
                    if reacquire_on_change:
                        searching = True
        return events
