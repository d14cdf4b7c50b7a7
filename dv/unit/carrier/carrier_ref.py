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
FREQ_LOOKBACK = 8
LATENCY = 36

ANGLE_STEPS = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)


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


class CarrierRef:
    """Beat-level model of section 6.5 with the cycle timing of the
    frequency loop. Cycle c is the cycle in which a beat is at the unit's
    input (c = t + 14)."""

    def __init__(self, syms, subblock):
        assert syms % subblock == 0
        self.p = syms
        self.b = subblock

    def beat_frequency_terms(self, valid, yr, yi):
        """F_b of every cycle, with y[-1] from the previous valid beat."""
        n_cycles = len(valid)
        fb = np.zeros((n_cycles, 2), dtype=np.int64)
        last_r = np.zeros(2, dtype=np.int64)
        last_i = np.zeros(2, dtype=np.int64)
        for c in range(n_cycles):
            if not valid[c]:
                continue
            pr = np.concatenate([last_r[:, None], yr[c][:, :-1]], axis=1)
            pi = np.concatenate([last_i[:, None], yi[c][:, :-1]], axis=1)
            zr = yr[c] * pr + yi[c] * pi
            zi = yi[c] * pr - yr[c] * pi
            z1r = sat(rnd(zr, 6), Y_W)
            z1i = sat(rnd(zi, 6), Y_W)
            sr, si = square(z1r, z1i)
            z2r = sat(rnd(sr, 7), Y_W)
            z2i = sat(rnd(si, 7), Y_W)
            z4r, z4i = square(z2r, z2i)
            fb[c] = (int(z4r.sum()), int(z4i.sum()))
            last_r = yr[c][:, -1].copy()
            last_i = yi[c][:, -1].copy()
        return fb

    def accumulator_history(self, valid, fb, freq_en, freq_shift):
        """F in force in each cycle. A beat at the input in cycle c has its
        update made in cycle c + UPDATE_OFFSET - INPUT_OFFSET."""
        n_cycles = len(valid)
        lag = UPDATE_OFFSET - INPUT_OFFSET
        history = np.zeros((n_cycles, 2), dtype=np.int64)
        fr, fi = 0, 0
        for c in range(n_cycles):
            history[c] = (fr, fi)
            beat = c - lag
            if not freq_en[c]:
                fr, fi = 0, 0
            elif beat >= 0 and valid[beat]:
                shift = int(freq_shift[c])
                fr = fr + ((16 * int(fb[beat][0]) - fr) >> shift)
                fi = fi + ((16 * int(fb[beat][1]) - fi) >> shift)
                limit = 1 << (ACC_W - 1)
                assert -limit <= fr < limit and -limit <= fi < limit, "accumulator overflow"
        return history

    def run(self, valid, yr, yi, freq_en, freq_shift, bypass):
        """Soft outputs (re, im) of every cycle, shape (cycles, 2, P). Only
        valid beats are defined. Arrays of the configuration are indexed by
        the cycle in which the beat is at the unit's input."""
        valid = np.asarray(valid, dtype=bool)
        yr = np.asarray(yr, dtype=np.int64)
        yi = np.asarray(yi, dtype=np.int64)
        n_cycles = len(valid)
        p, b = self.p, self.b
        n_sub = p // b

        fb = self.beat_frequency_terms(valid, yr, yi)
        history = self.accumulator_history(valid, fb, freq_en, freq_shift)
        delay = INPUT_OFFSET + FREQ_LOOKBACK

        soft_r = np.zeros((n_cycles, 2, p), dtype=np.int64)
        soft_i = np.zeros((n_cycles, 2, p), dtype=np.int64)
        phi0 = 0
        psi_prev = np.zeros(2, dtype=np.int64)
        th_prev = np.zeros(2, dtype=np.int64)
        n_idx = np.arange(p, dtype=np.int64)

        for c in range(n_cycles):
            if not valid[c]:
                continue

            # Frequency
            f = history[c - delay] if c >= delay else (0, 0)
            dphi = int(ang(f[0], f[1])) >> 2 if freq_en[c] else 0

            # NCO and derotation
            phi = wrap(phi0 + n_idx * dphi, PHASE_W)
            phi0 = int(wrap(phi0 + p * dphi, PHASE_W))
            y1r, y1i = rot(yr[c], yi[c], phi[None, :])

            # Viterbi-Viterbi per sub-block
            sr, si = square(y1r, y1i)
            v1r = sat(rnd(sr, 6), Y_W)
            v1i = sat(rnd(si, 6), Y_W)
            v2r, v2i = square(v1r, v1i)
            vr = -v2r.reshape(2, n_sub, b).sum(axis=2)
            vi = -v2i.reshape(2, n_sub, b).sum(axis=2)
            th = ang(vr, vi) >> 2

            # Unwrap
            psi = np.zeros((2, n_sub), dtype=np.int64)
            for pol in range(2):
                prev_psi, prev_th = psi_prev[pol], th_prev[pol]
                for s in range(n_sub):
                    prev_psi = wrap(prev_psi + wrapq(th[pol, s] - prev_th), PHASE_W)
                    prev_th = th[pol, s]
                    psi[pol, s] = prev_psi
                psi_prev[pol], th_prev[pol] = prev_psi, prev_th

            # Phase rotation and output
            if bypass[c]:
                out_r, out_i = yr[c], yi[c]
            else:
                psi_sym = np.repeat(psi, b, axis=1)
                out_r, out_i = rot(y1r, y1i, psi_sym)
            soft_r[c] = sat(out_r, SOFT_W)
            soft_i[c] = sat(out_i, SOFT_W)

        return soft_r, soft_i
