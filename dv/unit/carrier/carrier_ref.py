# =============================================================================
# carrier_ref.py : reference model of carrier recovery
# =============================================================================
import math

import numpy as np

PHASE_W = 16
Y_W = 10
SOFT_W = 8
ACC_W = 32
TABLE_SIZE = 1024
TABLE_AMPLITUDE = 1023

# Cycles after arrival at the ADC ports, and the unit's own input offset
INPUT_OFFSET = 14
UPDATE_OFFSET = 23
FREQ_SHIFT_OFFSET = 22
FREQ_LOOKBACK = 8
LATENCY = 36

# Cycles after arrival in which a beat reads and writes y[-1], phi0, and
# psi_prev with th_prev. A restart clears them at the end of its cycle.
LAST_OFFSET = 15
PHASE_BASE_OFFSET = 16
SEARCH_OFFSET = 28
UNWRAP_OFFSET = 42
CHAIN_OFFSET = 20

SLIP_NONE = 0
SLIP_SKIP = 1
SLIP_REPEAT = 2
FMT_QPSK = 0
FMT_16QAM = 1
TEST_PHASES = 16
SEARCH_SPAN = 16

ANGLE_STEPS = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)

# Iterations of the search refinement
REFINE_ITERATIONS = range(3, 9)


def _check_angle_steps():
    computed = tuple(round(65536 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(14))
    if computed != ANGLE_STEPS:
        raise ValueError(f"angle steps {computed} differ from the specification")


_check_angle_steps()


def wrap(x, w):
    half = 1 << (w - 1)
    return ((np.asarray(x, dtype=np.int64) + half) & ((1 << w) - 1)) - half


def sat(x, w):
    half = 1 << (w - 1)
    return np.clip(np.asarray(x, dtype=np.int64), -half, half - 1)


def rnd(x, n):
    x = np.asarray(x, dtype=np.int64)
    return x if n == 0 else (x + (1 << (n - 1))) >> n


def ang(zr, zi):
    """Angle in turns of 2^16, by the specification's CORDIC recipe, with
    ang(0) = 0."""
    zr = np.asarray(zr, dtype=np.int64)
    zi = np.asarray(zi, dtype=np.int64)
    neg = zr < 0
    x = np.where(neg, -zr, zr)
    v = np.where(neg, -zi, zi)
    a = np.where(neg, 32768, 0).astype(np.int64)
    for i, step in enumerate(ANGLE_STEPS):
        up = v >= 0
        x, v, a = (
            np.where(up, x + (v >> i), x - (v >> i)),
            np.where(up, v - (x >> i), v + (x >> i)),
            np.where(up, a + step, a - step),
        )
    return np.where((zr == 0) & (zi == 0), 0, wrap(a, PHASE_W))


def ang_scalar(zr, zi):
    """ang() of one value with Python integers, for the per-beat loop."""
    zr, zi = int(zr), int(zi)
    if zr == 0 and zi == 0:
        return 0
    if zr < 0:
        x, v, a = -zr, -zi, 32768
    else:
        x, v, a = zr, zi, 0
    for i, step in enumerate(ANGLE_STEPS):
        if v >= 0:
            x, v, a = x + (v >> i), v - (x >> i), a + step
        else:
            x, v, a = x - (v >> i), v + (x >> i), a - step
    return ((a + 32768) & 0xFFFF) - 32768


def _table():
    idx = np.arange(TABLE_SIZE)
    c = TABLE_AMPLITUDE * np.cos(2 * np.pi * idx / TABLE_SIZE)
    s = TABLE_AMPLITUDE * np.sin(2 * np.pi * idx / TABLE_SIZE)
    # Half away from zero. No entry sits on a tie, so any rounding agrees.
    cos_t = (np.sign(c) * np.floor(np.abs(c) + 0.5)).astype(np.int64)
    sin_t = (np.sign(s) * np.floor(np.abs(s) + 0.5)).astype(np.int64)
    return cos_t, sin_t


COS_TABLE, SIN_TABLE = _table()


def rot(yr, yi, phi):
    """Rotate y by -phi with the 1024-entry table."""
    i = ((np.asarray(phi, dtype=np.int64) + 32) >> 6) % TABLE_SIZE
    c = COS_TABLE[i]
    s = SIN_TABLE[i]
    re = sat(rnd(yr * c + yi * s, 10), Y_W)
    im = sat(rnd(yi * c - yr * s, 10), Y_W)
    return re, im


def square(ar, ai):
    return ar * ar - ai * ai, 2 * ar * ai


def wrapq(x):
    return ((np.asarray(x, dtype=np.int64) + 8192) % 16384) - 8192


def nearest_point(x, scale):
    """Nearest of -3QS, -QS, QS, 3QS to x, a tie taking the larger point."""
    x = np.asarray(x, dtype=np.int64)
    return np.where(
        x >= 2 * scale,
        3 * scale,
        np.where(x >= 0, scale, np.where(x >= -2 * scale, -scale, -3 * scale)),
    )


def dist(v, scale):
    twice = 2 * np.asarray(v, dtype=np.int64)
    return (twice - nearest_point(twice, scale)) ** 2


def level(v, scale):
    """Level -3, -1, 1 or 3 of the point nearest to 2v, by the same compares
    as nearest_point, so that it also holds for a scale of 0."""
    x = 2 * np.asarray(v, dtype=np.int64)
    return np.where(x >= 2 * scale, 3, np.where(x >= 0, 1, np.where(x >= -2 * scale, -1, -3)))


def search_costs(y1r, y1i, subblock, scale):
    """16QAM cost D and decision correlation C (real and imaginary part) of
    every test phase and sub-block of one beat, shape
    (3, test phases, pols, sub-blocks)."""
    pols, syms = y1r.shape
    shape = (pols, syms // subblock, subblock)
    out = np.zeros((3, TEST_PHASES, pols, syms // subblock), dtype=np.int64)
    for i in range(TEST_PHASES):
        ur, ui = rot(y1r, y1i, (i - 8) * 1024)
        lr, li = level(ur, scale), level(ui, scale)
        out[0, i] = (dist(ur, scale) + dist(ui, scale)).reshape(shape).sum(axis=2)
        out[1, i] = (ur * lr + ui * li).reshape(shape).sum(axis=2)
        out[2, i] = (ui * lr - ur * li).reshape(shape).sum(axis=2)
    return out


def refine(x, v, a):
    """Iterations 3 to 8 of the angle recipe from angle a, without the fold.
    v = 0 leaves every value as it is."""
    x, v, a = int(x), int(v), int(a)
    for i in REFINE_ITERATIONS:
        if v > 0:
            x, v, a = x + (v >> i), v - (x >> i), a + ANGLE_STEPS[i]
        elif v < 0:
            x, v, a = x - (v >> i), v + (x >> i), a - ANGLE_STEPS[i]
    return a


def phase_search(history, costs):
    """16QAM sub-block phases of one beat, shape (pols, sub-blocks), from the
    window sums of each sub-block and the ones before it. history holds the
    sums of the earlier sub-blocks of the window, oldest first."""
    pols, n_sub = costs.shape[2], costs.shape[3]
    earlier = history.shape[3]
    full = np.concatenate([history, costs], axis=3)
    theta = np.zeros((pols, n_sub), dtype=np.int64)
    for pol in range(pols):
        for s in range(n_sub):
            window = full[:, :, pol, s : s + earlier + 1].sum(axis=2)
            # argmin returns the first of equal minima, the lowest test phase
            best = int(np.argmin(window[0]))
            a = refine(window[1, best], window[2, best], (best - 8) * 1024)
            theta[pol, s] = int(wrapq(a))
    return theta


def vv_phase(y1r, y1i, subblock):
    """QPSK sub-block phases of one beat, shape (pols, sub-blocks)."""
    pols, syms = y1r.shape
    sr, si = square(y1r, y1i)
    v1r = sat(rnd(sr, 6), Y_W)
    v1i = sat(rnd(si, 6), Y_W)
    v2r, v2i = square(v1r, v1i)
    vr = -v2r.reshape(pols, syms // subblock, subblock).sum(axis=2)
    vi = -v2i.reshape(pols, syms // subblock, subblock).sum(axis=2)
    return ang(vr, vi) >> 2


def on_ring(yr, yi, th12, th23):
    """Inner ring below TH12, outer ring at TH23 and above."""
    m = yr * yr + yi * yi
    return (m < int(th12)) | (m >= int(th23))


def sub_block_sums(yr, yi, phi, keep, length):
    """S_s of the 16QAM frequency term, per polarization and sub-block: the
    kept fourth powers turned by -4 phi[n], summed, rounded and saturated."""
    sr, si = square(yr, yi)
    a1r = sat(rnd(sr, 6), Y_W)
    a1i = sat(rnd(si, 6), Y_W)
    a2r, a2i = square(a1r, a1i)
    i = ((4 * np.asarray(phi, dtype=np.int64) + 32) >> 6) % TABLE_SIZE
    c = COS_TABLE[i]
    s = SIN_TABLE[i]
    wr = np.where(keep, a2r * c + a2i * s, 0)
    wi = np.where(keep, a2i * c - a2r * s, 0)
    pols, syms = yr.shape
    shape = (pols, syms // length, length)
    return (sat(rnd(wr.reshape(shape).sum(axis=2), 15), 16),
            sat(rnd(wi.reshape(shape).sum(axis=2), 15), 16))


def steer_phasor(dphi):
    """Phasor of +4 dphi at 64 times the table: the entry of the nearest table
    step, turned on by the rest of the angle to first order."""
    angle = (4 * int(dphi)) % 65536
    index = ((angle + 32) >> 6) % TABLE_SIZE
    rest = (angle - 64 * index + 32768) % 65536 - 32768
    c, s = int(COS_TABLE[index]), int(SIN_TABLE[index])
    step_c = int(rnd(c * rest * 201, 15))
    step_s = int(rnd(s * rest * 201, 15))
    return 64 * c - step_s, 64 * s + step_c


def sub_block_term(sr, si, last_r, last_i, dphi, length, width):
    """Q_b from the sums of both polarizations and the last sums before them,
    and whether some lag product has a negative real part."""
    total_r = total_i = 0
    backward = False
    c, s = steer_phasor(dphi)
    for pol in range(sr.shape[0]):
        pr, pi = int(last_r[pol]), int(last_i[pol])
        for k in range(sr.shape[1]):
            cr, ci = int(sr[pol, k]), int(si[pol, k])
            tr = cr * pr + ci * pi
            ti = (ci * pr - cr * pi) >> (length.bit_length() - 1)
            backward = backward or tr < 0
            total_r += tr * c - ti * s
            total_i += ti * c + tr * s
            pr, pi = cr, ci
    return int(sat(rnd(total_r, 22), width)), int(sat(rnd(total_i, 22), width)), backward


def cycle_order(valid, restart, offset):
    """Yields ('beat', c) and ('restart', k) in the order the hardware sees
    them, for a state that beat c reads and writes in cycle c + offset and
    that a restart in cycle k clears after that cycle's update."""
    n_cycles = len(valid)
    for k in range(n_cycles + offset):
        c = k - offset
        if 0 <= c < n_cycles and valid[c]:
            yield "beat", c
        if k < n_cycles and restart[k]:
            yield "restart", k


class CarrierRef:
    """Beat-level model of section 6.5 with the cycle timing of the
    frequency loop. Cycle c is the cycle in which a beat is at the unit's
    input (c = t + 14)."""

    def __init__(self, syms, subblock, en_16qam=True):
        assert syms % subblock == 0
        self.p = syms
        self.b = subblock
        self.en_16qam = en_16qam
        # 16 where the FREQ_SHIFT reset is 8, 2^FREQ_SHIFT * P nearest 12,288 symbols
        log_gain = int(math.floor(math.log2(48 * 256 / syms) + 0.5)) - 4
        self.gain = 2**log_gain
        self.width = 30 - log_gain
        # largest power of two dividing P, at most 16
        self.length = min(16, syms & -syms)

    def beat_frequency_terms(self, valid, yr, yi, restart, fmt, th12, th23):
        """F_b of every cycle, with y[-1] from the previous valid beat. A
        16QAM beat keeps the pairs whose two symbols both lie on the inner or
        the outer ring, by the thresholds of its own input cycle, and rounds
        the conjugate product one bit lower."""
        n_cycles = len(valid)
        fb = np.zeros((n_cycles, 2), dtype=np.int64)
        last_r = np.zeros(2, dtype=np.int64)
        last_i = np.zeros(2, dtype=np.int64)
        for event, c in cycle_order(valid, restart, LAST_OFFSET - INPUT_OFFSET):
            if event == "restart":
                last_r = np.zeros(2, dtype=np.int64)
                last_i = np.zeros(2, dtype=np.int64)
                continue
            pr = np.concatenate([last_r[:, None], yr[c][:, :-1]], axis=1)
            pi = np.concatenate([last_i[:, None], yi[c][:, :-1]], axis=1)
            qam = self.en_16qam and fmt[c] == FMT_16QAM
            shift = 7 if qam else 6
            zr = yr[c] * pr + yi[c] * pi
            zi = yi[c] * pr - yr[c] * pi
            z1r = sat(rnd(zr, shift), Y_W)
            z1i = sat(rnd(zi, shift), Y_W)
            sr, si = square(z1r, z1i)
            z2r = sat(rnd(sr, 7), Y_W)
            z2i = sat(rnd(si, 7), Y_W)
            z4r, z4i = square(z2r, z2i)
            if qam:
                keep = (on_ring(yr[c], yi[c], th12[c], th23[c])
                        & on_ring(pr, pi, th12[c], th23[c]))
                z4r = np.where(keep, z4r, 0)
                z4i = np.where(keep, z4i, 0)
            fb[c] = (int(z4r.sum()), int(z4i.sum()))
            last_r = yr[c][:, -1].copy()
            last_i = yi[c][:, -1].copy()
        return fb

    def frequency_loop(self, stim, fb, valid, updates, yr, yi, restart):
        """F in force in each cycle, and the NCO-corrected symbols, with the
        loop closed through the sub-block term. Each state is read and
        written by a beat in its own cycle, and a restart clears it after
        that cycle's access."""
        n_cycles = len(valid)
        p = self.p
        lag = UPDATE_OFFSET - INPUT_OFFSET
        shift_lag = UPDATE_OFFSET - FREQ_SHIFT_OFFSET
        nco_lag = PHASE_BASE_OFFSET - INPUT_OFFSET
        chain_lag = CHAIN_OFFSET - INPUT_OFFSET
        delay = INPUT_OFFSET + FREQ_LOOKBACK
        n_idx = np.arange(p, dtype=np.int64)

        history = np.zeros((n_cycles, 2), dtype=np.int64)
        y1r = np.zeros((n_cycles, 2, p), dtype=np.int64)
        y1i = np.zeros((n_cycles, 2, p), dtype=np.int64)
        dphi = np.zeros(n_cycles, dtype=np.int64)
        sums = {}
        fine = np.zeros((n_cycles, 2), dtype=np.int64)
        backward = np.zeros(n_cycles, dtype=bool)
        fr, fi, count = 0, 0, 0
        phi0 = 0
        last_r = np.zeros(2, dtype=np.int64)
        last_i = np.zeros(2, dtype=np.int64)
        limit = 1 << (ACC_W - 1)

        for k in range(n_cycles + lag):
            if k < n_cycles:
                history[k] = (fr, fi)

            # NCO
            c = k - nco_lag
            if 0 <= c < n_cycles and valid[c]:
                f = history[c - delay] if c >= delay else (0, 0)
                dphi[c] = ang_scalar(f[0], f[1]) >> 2 if stim.freq_en[c] else 0
                m = {SLIP_SKIP: 1, SLIP_REPEAT: -1}.get(int(stim.slip[c]), 0)
                phi = wrap(phi0 + (n_idx + m) * dphi[c], PHASE_W)
                phi0 = int(wrap(phi0 + (p + m) * dphi[c], PHASE_W))
                y1r[c], y1i[c] = rot(yr[c], yi[c], phi[None, :])
                qam = self.en_16qam and stim.fmt[c] == FMT_16QAM
                keep = on_ring(yr[c], yi[c], stim.th12[c], stim.th23[c]) & qam
                sums[c] = sub_block_sums(yr[c], yi[c], phi[None, :], keep, self.length)

            # S_last
            c = k - chain_lag
            if 0 <= c < n_cycles and valid[c]:
                sr, si = sums.pop(c)
                if stim.first[c]:
                    last_r[:] = 0
                    last_i[:] = 0
                *fine[c], backward[c] = sub_block_term(sr, si, last_r, last_i, dphi[c], self.length,
                                                       self.width)
                last_r, last_i = sr[:, -1].copy(), si[:, -1].copy()

            # update of F, with the sub-block term once F has settled in TRACK,
            # by the supervisor state of the cycle before
            c = k - lag
            track = 0 < k <= n_cycles and bool(stim.track[k - 1])
            if k < n_cycles and (restart[k] or not stim.freq_en[k]):
                fr, fi, count = 0, 0, 0
            elif 0 <= c and k < n_cycles and updates[c]:
                shift = int(stim.freq_shift[k - shift_lag])
                term = fb[c]
                qam = self.en_16qam and stim.fmt[c] == FMT_16QAM
                if qam and track and count >= (1 << shift) and not backward[c]:
                    term = fine[c]
                fr = fr + ((int(term[0]) * self.gain - fr) >> shift)
                fi = fi + ((int(term[1]) * self.gain - fi) >> shift)
                count = min(count + 1, 65535)
                assert -limit <= fr < limit and -limit <= fi < limit, "accumulator overflow"
            if not track:
                count = 0

            if k < n_cycles and restart[k]:
                phi0 = 0
                last_r[:] = 0
                last_i[:] = 0

        self.fine = fine
        return history, y1r, y1i

    def run(self, stim):
        """Soft outputs (re, im) of every cycle, shape (cycles, 2, P). Only
        valid beats are defined. Every array of the stimulus is indexed by
        the cycle in which the beat is at the unit's input."""
        valid = np.asarray(stim.valid, dtype=bool)
        yr = np.asarray(stim.yr, dtype=np.int64)
        yi = np.asarray(stim.yi, dtype=np.int64)
        restart = np.asarray(stim.restart, dtype=bool)
        n_cycles = len(valid)
        p, b = self.p, self.b
        n_sub = p // b

        fb = self.beat_frequency_terms(valid, yr, yi, restart, stim.fmt, stim.th12, stim.th23)
        updates = valid & ~np.asarray(stim.hold, dtype=bool)
        history, y1r, y1i = self.frequency_loop(stim, fb, valid, updates, yr, yi, restart)
        self.history = history

        theta = np.zeros((n_cycles, 2, n_sub), dtype=np.int64)
        for c in np.flatnonzero(valid):
            theta[c] = vv_phase(y1r[c], y1i[c], b)

        # 16QAM search over the window, with the history of earlier beats.
        # Every valid beat writes the history, in either format, and the
        # first beat after a gap reads it as zero.
        if self.en_16qam:
            earlier = SEARCH_SPAN // b - 1
            kept = np.zeros((3, TEST_PHASES, 2, earlier), dtype=np.int64)
            for event, c in cycle_order(valid, restart, SEARCH_OFFSET - INPUT_OFFSET):
                if event == "restart":
                    kept[:] = 0
                    continue
                if stim.first[c]:
                    kept[:] = 0
                costs = search_costs(y1r[c], y1i[c], b, int(stim.qam_scale[c]))
                if stim.fmt[c] == FMT_16QAM:
                    theta[c] = phase_search(kept, costs)
                if earlier:
                    kept = np.concatenate([kept, costs], axis=3)[..., -earlier:]

        # Unwrap
        psi = np.zeros((n_cycles, 2, n_sub), dtype=np.int64)
        psi_prev = np.zeros(2, dtype=np.int64)
        th_prev = np.zeros(2, dtype=np.int64)
        for event, c in cycle_order(valid, restart, UNWRAP_OFFSET - INPUT_OFFSET):
            if event == "restart":
                psi_prev[:] = 0
                th_prev[:] = 0
                continue
            for pol in range(2):
                prev_psi, prev_th = psi_prev[pol], th_prev[pol]
                for s in range(n_sub):
                    prev_psi = wrap(prev_psi + wrapq(theta[c, pol, s] - prev_th), PHASE_W)
                    prev_th = theta[c, pol, s]
                    psi[c, pol, s] = prev_psi
                psi_prev[pol], th_prev[pol] = prev_psi, prev_th

        # Phase rotation and output
        soft_r = np.zeros((n_cycles, 2, p), dtype=np.int64)
        soft_i = np.zeros((n_cycles, 2, p), dtype=np.int64)
        for c in np.flatnonzero(valid):
            if stim.bypass[c]:
                out_r, out_i = yr[c], yi[c]
            else:
                out_r, out_i = rot(y1r[c], y1i[c], np.repeat(psi[c], b, axis=1))
            soft_r[c] = sat(out_r, SOFT_W)
            soft_i[c] = sat(out_i, SOFT_W)

        self.theta = theta
        self.psi = psi
        return soft_r, soft_i
