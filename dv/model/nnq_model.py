# =============================================================================
# nnq_model.py : bit-exact cycle model of Nnewi-EQ
# =============================================================================

import math

import numpy as np

import nnq_model_monitor as mon
import nnq_model_sup as sup

# =============================================================================
# Constants
# =============================================================================

LATENCY         = 53
NUM_TAPS        = 15
NUM_FILTERS     = 4
NUM_LANES       = 4
GRAD_MAX        = 8
HIST_BF         = NUM_TAPS - 1
HIST_ING        = 31 + 4
ACC_FRAC        = 10
ACC_CENTER      = 256 << ACC_FRAC
CENTER_TAP      = 7
SKEW_DELAY      = 128
BLOCK_ID        = 0x4E4E5101
IRQ_MASK        = 0x1FF
EVT_LOS         = 8
RING            = 64
TAPS_HISTORY    = 4096

# Stage offsets from the arrival cycle
OFS_DC_READ     = 1
OFS_LOS_FLOOR   = 2
OFS_LOS_COUNT   = 4
OFS_GAIN_READ   = 2
OFS_DC_SHIFT    = 3
OFS_DC_UPDATE   = 4
OFS_GAIN_TARGET = 5
OFS_GAIN_SHIFT  = 6
OFS_GAIN_UPDATE = 7
OFS_BUTTERFLY   = 7
OFS_ERROR       = 14
OFS_Y_LAST      = 15
OFS_NCO         = 16
OFS_SEARCH      = 28
OFS_UNWRAP      = 42
OFS_TED_CFG     = 13
OFS_TED_INTEG   = 14
OFS_TED_OUT     = 17
OFS_SNR_SUMS    = 51
OFS_SNR_WINDOW  = 56
OFS_SNR_UPDATE  = 96
OFS_PRBS_UPDATE = 56
OFS_TAP_CFG     = 22
OFS_TAP_UPDATE  = 23
OFS_FREQ_SHIFT  = 22
OFS_FREQ_SOURCE = 8
OFS_FREQ_CHAIN  = 20
OFS_SLICER      = 50
OFS_SUP_COUNT   = 20
OFS_SUP_DECIDE  = 64
OFS_DEC_LIM     = 61
OFS_ACTION_W    = 7

CORDIC_ANGLES   = np.array([8192, 4836, 2555, 1297, 651, 326, 163, 81,
                            41, 20, 10, 5, 3, 1], dtype=np.int64)
CORDIC_LIST     = CORDIC_ANGLES.tolist()
LAGRANGE_RECIP  = (10923, -43691, 65536, -43691, 10923)

# Search refinement iterations, a correction of up to 2,559 units in steps
# down to 41
REFINE_FIRST    = 3
REFINE_LAST     = 8

ROT_COS = np.array([round(1023 * math.cos(2 * math.pi * i / 1024)) for i in range(1024)],
                   dtype=np.int64)
ROT_SIN = np.array([round(1023 * math.sin(2 * math.pi * i / 1024)) for i in range(1024)],
                   dtype=np.int64)

# Test phases of the 16QAM search, a sixteenth of a quarter turn apart
SEARCH_PHASES   = (np.arange(16, dtype=np.int64) - 8) * 1024

# Symbols in the window of one 16QAM phase estimate
SEARCH_SPAN     = 16

# Rounding of the frequency term's conjugate product, by format
FREQ_DIFF_SHIFT_QPSK  = 6
FREQ_DIFF_SHIFT_16QAM = 7

# FREQ_SHIFT reset keeps 2^FREQ_SHIFT * P near this many symbols in every build
FREQ_SPAN_SYMBOLS = 48 << 8

# 16QAM frequency term from sub-block fourth powers of the NCO-corrected symbols
FREQ_SUB_MAX    = 16
FREQ_SQ_SHIFT   = 6
FREQ_SUM_SHIFT  = 15
FREQ_SUM_W      = 16
FREQ_FINE_SHIFT = 22
# Phasor of 4 dphi: table entry times 64, turned on by the remainder of the
# index at 2 pi / 65536 per unit, 201 / 2^15 of a unit of 64
FREQ_STEER_SCALE = 6
FREQ_STEER_STEP  = 201
FREQ_STEER_SHIFT = 15
FREQ_TARGET_W   = 30
FREQ_COUNT_MAX  = (1 << 16) - 1

# NCO symbol offset of a beat by its slip (none, skip, repeat)
SLIP_STEP       = (0, 1, -1)

# Differential quadrant to hard bits 1 and 0
BITS_OF_QUADRANT = np.array([0b00, 0b01, 0b11, 0b10], dtype=np.int64)

# =============================================================================
# Register map
# =============================================================================

REG_ID          = 0x000
REG_BUILD       = 0x004
REG_CMD         = 0x008
REG_STATUS      = 0x00C
REG_IRQ_STATUS  = 0x010
REG_IRQ_ENABLE  = 0x014
REG_IRQ_RAW     = 0x018
REG_CTRL        = 0x040
REG_INGEST      = 0x044
REG_AGC_TARGET  = 0x048
REG_LOS_CTRL    = 0x04C
REG_SKEW_XI     = 0x050
REG_SKEW_XQ     = 0x054
REG_SKEW_YI     = 0x058
REG_SKEW_YQ     = 0x05C
REG_STEP        = 0x060
REG_R2_QPSK     = 0x064
REG_R2_16QAM    = 0x068
REG_RDE_R1      = 0x06C
REG_RDE_R2      = 0x070
REG_RDE_R3      = 0x074
REG_RDE_TH12    = 0x078
REG_RDE_TH23    = 0x07C
REG_GRAD_POS0   = 0x080
REG_GRAD_POS1   = 0x084
REG_CR          = 0x088
REG_SUP_CTRL    = 0x0A0
REG_LOCK_TH     = 0x0A4
REG_UNLOCK_TH   = 0x0A8
REG_SUP_TH      = 0x0AC
REG_NORM_MAX    = 0x0B0
REG_NORM_MIN    = 0x0B4
REG_PWR_MIN     = 0x0B8
REG_DISP_LIM    = 0x0BC
REG_CNT_LOCK    = 0x0C0
REG_CNT_UNLOCK  = 0x0C4
REG_CNT_REBUILD = 0x0C8
REG_CNT_RECENTER = 0x0CC
REG_CNT_RST_DIV = 0x0D0
REG_CNT_RST_TMO = 0x0D4
REG_CNT_RST_SW  = 0x0D8
REG_DEC_LIM     = 0x0DC
REG_SUP_ERR     = 0x0E0
REG_SNR_CTRL    = 0x100
REG_SNR_X       = 0x104
REG_SNR_Y       = 0x108
REG_TED_CTRL    = 0x110
REG_TED_WORD    = 0x114
REG_TED_INTEG   = 0x118
REG_PRBS_CTRL   = 0x120
REG_PRBS_STATUS = 0x124
REG_PRBS_ERR_X  = 0x128
REG_PRBS_ERR_Y  = 0x12C
REG_SNAP_TAP    = 0x400
REG_SNAP_PHASE  = 0x500
REG_LOAD_TAP    = 0x800
REG_LOAD_PHASE  = 0x900

CMD_COMMIT      = 1 << 0
CMD_SNAPSHOT    = 1 << 1
CMD_TAP_LOAD    = 1 << 2
CMD_RESTART     = 1 << 3
CMD_MASK        = 0xF

# Event counters in event order, lock gained first
COUNTER_REGS = (REG_CNT_LOCK, REG_CNT_UNLOCK, REG_CNT_REBUILD, REG_CNT_RECENTER,
                REG_CNT_RST_DIV, REG_CNT_RST_TMO, REG_CNT_RST_SW)

# Shadowed registers and their defined bits
SHADOW_MASKS = {
    REG_CTRL:       0x0000007F,
    REG_INGEST:     0x0FFF1F1F,
    REG_AGC_TARGET: 0x0000FFFF,
    REG_LOS_CTRL:   0xFFFFFFFF,
    REG_SKEW_XI:    0x00001FFF,
    REG_SKEW_XQ:    0x00001FFF,
    REG_SKEW_YI:    0x00001FFF,
    REG_SKEW_YQ:    0x00001FFF,
    REG_STEP:       0x001F1F1F,
    REG_R2_QPSK:    0x000FFFFF,
    REG_R2_16QAM:   0x000FFFFF,
    REG_RDE_R1:     0x000FFFFF,
    REG_RDE_R2:     0x000FFFFF,
    REG_RDE_R3:     0x000FFFFF,
    REG_RDE_TH12:   0x000FFFFF,
    REG_RDE_TH23:   0x000FFFFF,
    REG_GRAD_POS0:  0x3F3F3F3F,
    REG_GRAD_POS1:  0x3F3F3F3F,
    REG_CR:         0x0000FF0F,
    REG_SUP_CTRL:   0xFFFF0F1F,
    REG_LOCK_TH:    0xFFFFFFFF,
    REG_UNLOCK_TH:  0xFFFFFFFF,
    REG_SUP_TH:     0x00FFFFFF,
    REG_NORM_MAX:   0x0FFFFFFF,
    REG_NORM_MIN:   0x0FFFFFFF,
    REG_PWR_MIN:    0xFFFFFFFF,
    REG_DISP_LIM:   0xFFFFFFFF,
    REG_DEC_LIM:    0x0000FFFF,
    REG_SNR_CTRL:   0x0000000F,
    REG_TED_CTRL:   0x001F1F01,
    REG_PRBS_CTRL:  0x00000013,
}

# Read-only monitor registers, read from the image of the setup cycle
MONITOR_REGS = (REG_SNR_X, REG_SNR_Y, REG_TED_WORD, REG_TED_INTEG, REG_PRBS_STATUS)
PRBS_ERR_REGS = (REG_PRBS_ERR_X, REG_PRBS_ERR_Y)
PRBS_REGS = (REG_PRBS_CTRL, REG_PRBS_STATUS) + PRBS_ERR_REGS

SKEW_REGS = (REG_SKEW_XI, REG_SKEW_XQ, REG_SKEW_YI, REG_SKEW_YQ)


def freq_shift_reset(P):
    """Nearest on a log scale: the largest s with 4^s P^2 <= 2 FREQ_SPAN_SYMBOLS^2."""
    shift = 0
    while shift < 15 and (4 ** (shift + 1)) * P * P <= 2 * FREQ_SPAN_SYMBOLS ** 2:
        shift += 1
    return shift


def freq_sub(P):
    """Symbols per sub-block of the 16QAM frequency term, the largest power
    of two that divides P, at most FREQ_SUB_MAX."""
    return min(FREQ_SUB_MAX, P & -P)


def freq_gain(P):
    """Gain of the frequency term, 16 where the FREQ_SHIFT reset is 8."""
    return freq_shift_reset(P) - 4


def shadow_reset_values(P, G):
    pos = [j * (P // G) if j < G else 0 for j in range(GRAD_MAX)]
    pos0 = pos[0] | (pos[1] << 8) | (pos[2] << 16) | (pos[3] << 24)
    pos1 = pos[4] | (pos[5] << 8) | (pos[6] << 16) | (pos[7] << 24)
    return {
        REG_CTRL:       0x70,
        REG_INGEST:     (256 << 16) | (9 << 8) | 12,
        REG_AGC_TARGET: 1024,
        REG_LOS_CTRL:   (16 << 16) | 1,
        REG_SKEW_XI:    0,
        REG_SKEW_XQ:    0,
        REG_SKEW_YI:    0,
        REG_SKEW_YQ:    0,
        REG_STEP:       (16 << 16) | (11 << 8) | 6,
        REG_R2_QPSK:    8192,
        REG_R2_16QAM:   10813,
        REG_RDE_R1:     1638,
        REG_RDE_R2:     8192,
        REG_RDE_R3:     14746,
        REG_RDE_TH12:   4915,
        REG_RDE_TH23:   11469,
        REG_GRAD_POS0:  pos0,
        REG_GRAD_POS1:  pos1,
        REG_CR:         (57 << 8) | freq_shift_reset(P),
        REG_SUP_CTRL:   (64 << 16) | (3 << 8) | 0x17,
        REG_LOCK_TH:    1200000,
        REG_UNLOCK_TH:  2000000,
        REG_SUP_TH:     (12 << 16) | (16 << 8) | 128,
        REG_NORM_MAX:   524288,
        REG_NORM_MIN:   32768,
        REG_PWR_MIN:    16384,
        REG_DISP_LIM:   (100 << 24) | (94 << 16) | (84 << 8) | 77,
        REG_DEC_LIM:    (40 << 8) | 32,
        REG_SNR_CTRL:   10,
        REG_TED_CTRL:   (7 << 16) | (0 << 8),
        REG_PRBS_CTRL:  3,
    }


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask

# =============================================================================
# Integer helpers
# =============================================================================


def rnd(x, n):
    if n == 0:
        return x
    return (x + (1 << (n - 1))) >> n


def sat(x, width):
    return np.minimum(np.maximum(x, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def usat(x, width):
    return np.minimum(np.maximum(x, 0), (1 << width) - 1)


def wrap(x, width):
    half = 1 << (width - 1)
    return ((x + half) & ((1 << width) - 1)) - half


def sext(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


def wrap_quarter(x):
    return ((x + 8192) & 16383) - 8192


def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


def _angle_scalar(zr, zi):
    if zr == 0 and zi == 0:
        return 0
    if zr < 0:
        x, v, a = -zr, -zi, 32768
    else:
        x, v, a = zr, zi, 0
    for i, step in enumerate(CORDIC_LIST):
        if v >= 0:
            x, v, a = x + (v >> i), v - (x >> i), a + step
        else:
            x, v, a = x - (v >> i), v + (x >> i), a - step
    return ((a + 32768) & 0xFFFF) - 32768


def angle(zr, zi):
    """CORDIC angle in turns (2^16 per turn), elementwise."""
    zr = np.asarray(zr, dtype=np.int64)
    zi = np.asarray(zi, dtype=np.int64)

    # Python integers beat numpy below a few dozen elements
    if zr.size <= 64:
        out = [_angle_scalar(r, i) for r, i in zip(zr.ravel().tolist(), zi.ravel().tolist())]
        return np.array(out, dtype=np.int64).reshape(zr.shape)

    neg = zr < 0
    x = np.abs(zr)
    v = np.where(neg, -zi, zi)
    a = np.where(neg, 32768, 0).astype(np.int64)
    for i, step in enumerate(CORDIC_LIST):
        sign = (v >> 63) | 1
        xs = x >> i
        x = x + sign * (v >> i)
        v = v - sign * xs
        a = a + sign * step
    return np.where((zr == 0) & (zi == 0), 0, wrap(a, 16))


def rotate(yr, yi, phi):
    """Rotate by -phi with the 1024-entry table."""
    index = ((phi + 32) >> 6) & 1023
    c = ROT_COS[index]
    s = ROT_SIN[index]
    re = sat(rnd(yr * c + yi * s, 10), 10)
    im = sat(rnd(yi * c - yr * s, 10), 10)
    return re, im


def outer_or_inner(yr, yi, th12, th23):
    m = yr * yr + yi * yi
    return (m < th12) | (m >= th23)


def ring_pair(yr, yi, pr, pi, th12, th23):
    return outer_or_inner(yr, yi, th12, th23) & outer_or_inner(pr, pi, th12, th23)


def freq_subblock_sums(yr, yi, phi, keep, L):
    """S_s of the 16QAM frequency term, (2, P / L) per component. The fourth
    power of each kept symbol is turned by -4 phi[n], so it is that of the
    NCO-corrected symbol."""
    a1r = sat(rnd(yr * yr - yi * yi, FREQ_SQ_SHIFT), 10)
    a1i = sat(rnd(2 * yr * yi, FREQ_SQ_SHIFT), 10)
    a2r, a2i = cmul(a1r, a1i, a1r, a1i)
    index = ((4 * phi + 32) >> 6) & 1023
    c = ROT_COS[index]
    s = ROT_SIN[index]
    br = np.where(keep, a2r * c + a2i * s, 0)
    bi = np.where(keep, a2i * c - a2r * s, 0)
    pols, P = yr.shape
    sr = sat(rnd(br.reshape(pols, P // L, L).sum(axis=2), FREQ_SUM_SHIFT), FREQ_SUM_W)
    si = sat(rnd(bi.reshape(pols, P // L, L).sum(axis=2), FREQ_SUM_SHIFT), FREQ_SUM_W)
    return sr, si


def steer_phasor(dphi):
    """Phasor of +4 dphi, about 65472 long, from the rotation table and a
    first-order step over the remainder of the index."""
    angle = (4 * dphi) & 0xFFFF
    index = ((angle + 32) >> 6) & 1023
    rest = ((angle - (index << 6) + 32) & 63) - 32
    c = int(ROT_COS[index])
    s = int(ROT_SIN[index])
    step_c = rnd(c * rest * FREQ_STEER_STEP, FREQ_STEER_SHIFT)
    step_s = rnd(s * rest * FREQ_STEER_STEP, FREQ_STEER_SHIFT)
    return (c << FREQ_STEER_SCALE) - step_s, (s << FREQ_STEER_SCALE) + step_c


def freq_fine_term(sr, si, last_r, last_i, dphi, L, width):
    """Q_b from the sub-block sums of both polarizations and S_last: lag
    products, their imaginary part scaled by 1 / L, turned by +4 dphi. Also
    returns whether some lag product has a negative real part."""
    pr = np.concatenate((last_r[:, None], sr[:, :-1]), axis=1)
    pi = np.concatenate((last_i[:, None], si[:, :-1]), axis=1)
    tr = sr * pr + si * pi
    ti = si * pr - sr * pi
    backward = bool((tr < 0).any())
    ti = ti >> (L.bit_length() - 1)
    c, s = steer_phasor(dphi)
    qr = int((tr * c - ti * s).sum())
    qi = int((ti * c + tr * s).sum())
    term = np.array([sat(rnd(qr, FREQ_FINE_SHIFT), width), sat(rnd(qi, FREQ_FINE_SHIFT), width)],
                    dtype=np.int64)
    return term, backward


def viterbi_phase(y1r, y1i, B):
    """QPSK sub-block phases from the negated fourth power."""
    pols, P = y1r.shape
    v1r = sat(rnd(y1r * y1r - y1i * y1i, 6), 10)
    v1i = sat(rnd(2 * y1r * y1i, 6), 10)
    v2r, v2i = cmul(v1r, v1i, v1r, v1i)
    vr = -v2r.reshape(pols, P // B, B).sum(axis=2)
    vi = -v2i.reshape(pols, P // B, B).sum(axis=2)
    return angle(vr, vi) >> 2


def nearest_level(x, qs):
    """Nearest of -3QS, -QS, QS, 3QS, the larger one on a tie."""
    return qs * level_index(x, qs)


def level_index(x, qs):
    """Level -3, -1, 1 or 3 of nearest_level."""
    return np.where(x >= 2 * qs, 3, np.where(x >= 0, 1, np.where(x >= -2 * qs, -1, -3)))


def search_costs(y1r, y1i, B, qs):
    """Cost and decision correlation of each test phase per sub-block.

    Returns (3, phases, pols, sub-blocks): the cost D and the real and
    imaginary parts of C, the sum of u times the conjugate of its level.
    """
    pols, P = y1r.shape
    ur, ui = rotate(y1r[None], y1i[None], SEARCH_PHASES[:, None, None])
    lr = level_index(2 * ur, qs)
    li = level_index(2 * ui, qs)
    dr = 2 * ur - qs * lr
    di = 2 * ui - qs * li
    shape = (len(SEARCH_PHASES), pols, P // B, B)
    cost = (dr * dr + di * di).reshape(shape).sum(axis=3)
    corr_r = (ur * lr + ui * li).reshape(shape).sum(axis=3)
    corr_i = (ui * lr - ur * li).reshape(shape).sum(axis=3)
    return np.stack((cost, corr_r, corr_i))


def search_window(history, costs):
    """16QAM sub-block phases from window sums over the history and the beat.

    history holds the sums of the K - 1 sub-blocks before the beat, oldest
    first, so each sub-block's window is itself and the K - 1 before it. The
    test phase of the smallest cost is refined by the angle of the window's
    correlation at that phase.
    """
    span = history.shape[-1] + 1
    full = np.concatenate((history, costs), axis=-1)
    count = costs.shape[-1]
    window = sum(full[..., k:k + count] for k in range(span))
    best = np.argmin(window[0], axis=0)
    corr_r = np.take_along_axis(window[1], best[None], axis=0)[0]
    corr_i = np.take_along_axis(window[2], best[None], axis=0)[0]
    return wrap_quarter(refine(corr_r, corr_i, SEARCH_PHASES[best]))


def refine(xr, xi, start):
    """CORDIC iterations REFINE_FIRST to REFINE_LAST on (xr, xi) from angle
    start, with no half-plane fold. An iteration with v = 0 changes nothing."""
    x = np.asarray(xr, dtype=np.int64)
    v = np.asarray(xi, dtype=np.int64)
    a = np.asarray(start, dtype=np.int64)
    for i in range(REFINE_FIRST, REFINE_LAST + 1):
        sign = np.sign(v)
        xs = x >> i
        x = x + sign * (v >> i)
        v = v - sign * xs
        a = a + sign * CORDIC_LIST[i]
    return a


def quarter_turn(sr, si, quad):
    """Symbols turned into quadrant 0 by their own quadrant."""
    a = np.select([quad == 0, quad == 1, quad == 2], [sr, si, -sr], -si)
    b = np.select([quad == 0, quad == 1, quad == 2], [si, -sr, -si], sr)
    return a, b


def lagrange_coefficients(u):
    """Five fractional-delay coefficients (1024 is 1.0) for fraction u of 256."""
    t = [512 + u - 256 * i for i in range(5)]
    coef = []
    for k in range(5):
        ta, tb, tc, td = [t[i] for i in range(5) if i != k]
        q = ta * tb
        q = (q + 128) >> 8
        q = (q * tc + 128) >> 8
        q = (q * td + 128) >> 8
        h = (q * LAGRANGE_RECIP[k] + 32768) >> 16
        coef.append(max(-2048, min(2047, h)))
    return coef


def skew_set(values):
    """Integer delays and coefficients of the four lanes from SKEW values."""
    integer = np.array([(v >> 8) & 0x1F for v in values], dtype=np.int64)
    coef = np.array([lagrange_coefficients(v & 0xFF) for v in values], dtype=np.int64)
    return integer, coef

# =============================================================================
# Active configuration
# =============================================================================


class Config:
    __slots__ = ("fmt", "freeze", "cr_bypass", "leak_en", "dc_en", "agc_en", "freq_en",
                 "dc_shift", "agc_shift", "agc_gain", "agc_target", "los_floor", "los_count", "skew",
                 "step_acq", "step_trk", "leak_shift", "r2_qpsk", "r2_16qam",
                 "rde_r1", "rde_r2", "rde_r3", "rde_th12", "rde_th23",
                 "grad_pos", "freq_shift", "qam_scale", "win_log2", "auto_en",
                 "lock_count", "acq_timeout", "lock_th", "unlock_th", "t_corr", "t_det",
                 "t_walk", "norm_max", "norm_min", "pwr_min", "disp_good", "disp_keep",
                 "dec_good", "dec_keep", "snr_log2", "ted_en",
                 "kp_shift", "ki_shift", "prbs_poly", "prbs_inv")

    def __init__(self, regs):
        ctrl = regs[REG_CTRL]
        self.fmt = ctrl & 1
        self.freeze = (ctrl >> 1) & 1
        self.cr_bypass = (ctrl >> 2) & 1
        self.leak_en = (ctrl >> 3) & 1
        self.dc_en = (ctrl >> 4) & 1
        self.agc_en = (ctrl >> 5) & 1
        self.freq_en = (ctrl >> 6) & 1

        ingest = regs[REG_INGEST]
        self.dc_shift = ingest & 0x1F
        self.agc_shift = (ingest >> 8) & 0x1F
        self.agc_gain = (ingest >> 16) & 0xFFF
        self.agc_target = regs[REG_AGC_TARGET] & 0xFFFF
        self.los_floor = regs[REG_LOS_CTRL] & 0xFFFF
        self.los_count = max(1, regs[REG_LOS_CTRL] >> 16)
        self.skew = tuple(regs[r] & 0x1FFF for r in SKEW_REGS)

        step = regs[REG_STEP]
        self.step_acq = step & 0x1F
        self.step_trk = (step >> 8) & 0x1F
        self.leak_shift = (step >> 16) & 0x1F

        self.r2_qpsk = regs[REG_R2_QPSK]
        self.r2_16qam = regs[REG_R2_16QAM]
        self.rde_r1 = regs[REG_RDE_R1]
        self.rde_r2 = regs[REG_RDE_R2]
        self.rde_r3 = regs[REG_RDE_R3]
        self.rde_th12 = regs[REG_RDE_TH12]
        self.rde_th23 = regs[REG_RDE_TH23]

        words = (regs[REG_GRAD_POS0], regs[REG_GRAD_POS1])
        self.grad_pos = tuple((words[j // 4] >> (8 * (j % 4))) & 0x3F for j in range(GRAD_MAX))
        self.freq_shift = regs[REG_CR] & 0xF
        self.qam_scale = (regs[REG_CR] >> 8) & 0xFF

        sup_ctrl = regs[REG_SUP_CTRL]
        self.win_log2 = max(sup.WIN_LOG2_MIN, sup_ctrl & 0xF)
        self.auto_en = (sup_ctrl >> 4) & 1
        self.lock_count = max(1, (sup_ctrl >> 8) & 0xF)
        self.acq_timeout = (sup_ctrl >> 16) & 0xFFFF
        self.lock_th = regs[REG_LOCK_TH]
        self.unlock_th = regs[REG_UNLOCK_TH]
        self.t_corr = regs[REG_SUP_TH] & 0xFF
        self.t_det = (regs[REG_SUP_TH] >> 8) & 0xFF
        self.t_walk = (regs[REG_SUP_TH] >> 16) & 0xFF
        self.norm_max = regs[REG_NORM_MAX]
        self.norm_min = regs[REG_NORM_MIN]
        self.pwr_min = regs[REG_PWR_MIN]

        # dispersion limits by the window's format, QPSK first
        limits = regs[REG_DISP_LIM]
        self.disp_good = (limits & 0xFF, (limits >> 16) & 0xFF)
        self.disp_keep = ((limits >> 8) & 0xFF, (limits >> 24) & 0xFF)
        self.dec_good = regs[REG_DEC_LIM] & 0xFF
        self.dec_keep = (regs[REG_DEC_LIM] >> 8) & 0xFF

        self.snr_log2 = max(mon.SNR_LOG2_MIN, regs[REG_SNR_CTRL] & 0xF)
        ted_ctrl = regs[REG_TED_CTRL]
        self.ted_en = ted_ctrl & 1
        self.kp_shift = (ted_ctrl >> 8) & 0x1F
        self.ki_shift = (ted_ctrl >> 16) & 0x1F
        self.prbs_poly = regs[REG_PRBS_CTRL] & 3
        self.prbs_inv = (regs[REG_PRBS_CTRL] >> 4) & 1

# =============================================================================
# Beat record
# =============================================================================


class Beat:
    __slots__ = ("t", "valid", "first", "raw", "sum", "fmt", "pos", "skew_int", "skew_coef",
                 "freq_source", "a_dc", "bsamp", "power", "c", "window", "taps", "d",
                 "y", "e", "errpow", "freq_term", "soft", "bits", "dphi", "theta", "psi",
                 "dc_shift", "agc_shift", "agc_target", "slip", "quad", "tap_cfg",
                 "freq_shift", "cr_cfg", "y1", "cost", "ted_u", "ted_cfg", "ted_word",
                 "freq_sums", "freq_fine", "freq_back",
                 "low", "hold", "los", "los_floor", "dec_sums")

    def __init__(self, t, valid):
        self.t = t
        self.valid = valid
        self.taps = None
        self.soft = None
        self.bits = None
        self.slip = sup.SLIP_NONE
        self.low = None
        self.hold = False
        self.los = False

# =============================================================================
# Model
# =============================================================================


class NnqModel:

    def __init__(self, P=48, G=8, B=8, en_16qam=True, en_prbs=True):
        if P % B or P > 63 or G > GRAD_MAX or G > P or SEARCH_SPAN % B:
            raise ValueError("unsupported build")
        self.P = P
        self.S = 2 * P
        self.G = G
        self.B = B
        self.en_16qam = bool(en_16qam)
        self.freq_gain = freq_gain(P)
        self.freq_sub = freq_sub(P)
        self.en_prbs = bool(en_prbs)
        self.log_enabled = True

        # Butterfly and gradient windows, indexed [d] -> (rows, 15)
        n = np.arange(P)[:, None]
        k = np.arange(NUM_TAPS)[None, :]
        self._bf_index = [HIST_BF + 2 * n + d - k for d in (0, 1)]
        self._tap_index = k[0]

        # Skew window without the integer delay, (S, 5)
        m = np.arange(self.S)[:, None]
        kk = np.arange(5)[None, :]
        self._skew_base = HIST_ING + m - kk
        self._lane_index = np.arange(NUM_LANES)[:, None, None]

        self.reset()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def reset(self, hold=0):
        """Return to the reset state, as rst_n asserted.

        The next step() is cycle 0, the first cycle out of reset, unless hold is
        given, in which case that many steps still see the internal reset
        asserted. The logs restart with the cycle count.
        """
        P, G = self.P, self.G
        self._reset_hold = hold
        self.cycle = 0
        self.log = {}

        # registers
        self._shadow = shadow_reset_values(P, G)
        self._staging = dict(self._shadow)
        self._cfg = Config(self._shadow)
        self._cfg_last = self._cfg
        self._pending = False
        self._commit_ops = []
        self._irq_raw = 0
        self._irq_enable = 0
        self._los = False
        self._los_run = 0
        self._los_drop = False
        self._load_taps = np.zeros((NUM_FILTERS, NUM_TAPS, 2), dtype=np.int64)
        self._load_d = 0
        self._snap_taps = np.zeros((NUM_FILTERS, NUM_TAPS, 2), dtype=np.int64)
        self._snap_d = 0

        # ingest
        self._dc = np.zeros(NUM_LANES, dtype=np.int64)
        self._gain = np.full(NUM_LANES, 256 * 256, dtype=np.int64)
        self._bs_hist = np.zeros((NUM_LANES, HIST_ING), dtype=np.int64)
        self._c_hist = np.zeros((NUM_LANES, HIST_BF), dtype=np.int64)
        self._skew_int, self._skew_coef = skew_set((0, 0, 0, 0))
        self._skew_pending = None

        # taps
        self._acc = np.zeros((NUM_FILTERS, NUM_TAPS, 2), dtype=np.int64)
        self._acc[0, CENTER_TAP, 0] = ACC_CENTER
        self._acc[3, CENTER_TAP, 0] = ACC_CENTER
        self._d = 0
        self._discard_before = None

        # carrier recovery and decision
        self._freq = np.zeros(2, dtype=np.int64)
        self._freq_hist = np.zeros((RING, 2), dtype=np.int64)
        self._phi0 = 0
        self._y_last = np.zeros((2, 2), dtype=np.int64)
        self._sum_last = np.zeros((2, 2), dtype=np.int64)
        self._freq_count = 0
        self._theta_prev = np.zeros(2, dtype=np.int64)
        self._psi_prev = np.zeros(2, dtype=np.int64)
        self._search_hist = self._search_history_reset()
        self._quad_last = np.zeros(2, dtype=np.int64)

        # timing detector
        self._ted_hist = np.zeros((NUM_LANES, 2), dtype=np.int64)
        self._ted_integ = 0
        self._ted_out = (0, False)
        self._ted_next = (0, False)

        # SNR estimate
        self._snr_due = {}
        self._snr_window = None
        self._snr_updates = {}
        self._snr_regs = [0, 0]

        # PRBS checker
        self._prbs_due = {}
        self._prbs_hist = np.zeros((2, mon.PRBS_HISTORY), dtype=np.int64)
        self._prbs_sync = [[mon.HUNT, 0, 0], [mon.HUNT, 0, 0]]
        self._prbs_err = [0, 0]
        self.snr_windows = []

        self._beats = {}
        self._prev_valid = False
        self._taps_log = {}

        # supervisor, and its state of the cycle before for the frequency term
        self._state = sup.ACQUIRE
        self._state_before = sup.ACQUIRE
        self._lock = 0
        self._good_count = 0
        self._acq_count = 0
        self._action = None
        self._events_now = 0
        self._counters = [0] * sup.NUM_COUNTERS
        self._sup_err = 0
        self._window_from = 0
        self._window_clear()
        self._decisions_due = {}
        self._slip_pending = None
        self._sw_request = None
        self.state_trace = bytearray()
        self.dphi_trace = []
        self.decisions = []
        self.actions = []

        # register images: in force now, and in the setup cycle of a read
        self._image_now = self._capture()
        self._image_setup = self._image_now
        self._irq_out = False

    # -------------------------------------------------------------------------
    # State access for tests
    # -------------------------------------------------------------------------

    @property
    def sup_state(self):
        """Supervisor state in force in the current cycle."""
        return self._state

    @property
    def lock(self):
        """STATUS.LOCK in force in the current cycle."""
        return self._lock

    def state_at(self, t):
        """(state, lock) in force in cycle t, for a cycle already stepped."""
        value = self.state_trace[t]
        return value & 7, value >> 3

    def counters(self):
        """Event counters in force in the current cycle, CNT_LOCK first."""
        return list(self._counters)

    @property
    def in_reset(self):
        return self._reset_hold > 0

    @property
    def dc_state(self):
        """D of the four lanes in force in the current cycle."""
        return self._dc.copy()

    @property
    def los_state(self):
        """Loss of signal after the writes of earlier cycles."""
        return self._los

    def ingest_output(self, t):
        """Butterfly input c of the valid beat that arrived in cycle t, while it is in flight."""
        beat = self._beats.get(t)
        return None if beat is None or not beat.valid else beat.c

    @property
    def gain_state(self):
        """A of the four lanes in force in the current cycle."""
        return self._gain.copy()

    @property
    def freq_state(self):
        """F (re, im) in force in the current cycle."""
        return self._freq.copy()

    @property
    def config(self):
        """Active configuration of the current cycle."""
        return self._cfg

    def accumulators(self):
        """Tap accumulators [filter][tap][re, im] after the writes of earlier cycles."""
        return self._acc.copy()

    def taps(self, t):
        """W(t) as (taps [4][15][2], d), known once cycle t + 7 has been stepped."""
        if t not in self._taps_log:
            raise KeyError(f"W({t}) is not known at cycle {self.cycle}")
        return self._taps_log[t]

    def skew_in_use(self):
        """Integer delays and coefficients used by a beat arriving now."""
        if self._skew_pending is not None and self.cycle >= self._skew_pending[0]:
            return self._skew_pending[1].copy(), self._skew_pending[2].copy()
        return self._skew_int.copy(), self._skew_coef.copy()

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    def _check_ready(self):
        if self._reset_hold:
            raise RuntimeError("APB access while the block is in reset")

    @staticmethod
    def _map(addr):
        if addr & 3:
            return None
        if addr in (REG_ID, REG_BUILD, REG_CMD, REG_STATUS, REG_IRQ_STATUS,
                    REG_IRQ_ENABLE, REG_IRQ_RAW, REG_SNAP_PHASE, REG_LOAD_PHASE,
                    REG_SUP_ERR) or addr in COUNTER_REGS:
            return addr
        if addr in MONITOR_REGS or addr in PRBS_ERR_REGS:
            return addr
        if addr in SHADOW_MASKS:
            return addr
        for base in (REG_SNAP_TAP, REG_LOAD_TAP):
            if base <= addr < base + 0x100 and ((addr >> 2) & 15) != 15:
                return base
        return None

    def _tap_word(self, taps, addr, base):
        f = (addr - base) >> 6
        k = ((addr - base) >> 2) & 15
        return (int(taps[f, k, 0]) & 0xFFFF) | ((int(taps[f, k, 1]) & 0xFFFF) << 16)

    def apb_read(self, addr):
        self._check_ready()
        addr &= 0xFFF
        reg = self._map(addr)
        if reg is None:
            return 0, True
        if reg == REG_ID:
            return BLOCK_ID, False
        if reg == REG_BUILD:
            value = (self.P | (self.G << 8) | (self.B << 12) | (int(self.en_16qam) << 16)
                     | (int(self.en_prbs) << 17) | (NUM_TAPS << 20))
            return value, False
        # read data is taken in the setup phase, one cycle before this access
        image = self._image_setup
        if reg == REG_STATUS:
            return image["status"], False
        if reg == REG_IRQ_STATUS:
            return image["irq_raw"] & self._irq_enable, False
        if reg == REG_IRQ_ENABLE:
            return self._irq_enable, False
        if reg == REG_IRQ_RAW:
            return image["irq_raw"], False
        if reg in COUNTER_REGS:
            return image["counters"][COUNTER_REGS.index(reg)], False
        if reg == REG_SUP_ERR:
            return image["sup_err"], False
        if reg in PRBS_REGS and not self.en_prbs:
            return 0, False
        if reg in MONITOR_REGS or reg in PRBS_ERR_REGS:
            return image[reg], False
        if reg in SHADOW_MASKS:
            return self._shadow[reg], False
        if reg == REG_SNAP_TAP:
            return self._tap_word(self._snap_taps, addr, REG_SNAP_TAP), False
        if reg == REG_SNAP_PHASE:
            return self._snap_d, False
        if reg == REG_LOAD_TAP:
            return self._tap_word(self._load_taps, addr, REG_LOAD_TAP), False
        if reg == REG_LOAD_PHASE:
            return self._load_d, False
        return 0, False

    def apb_write(self, addr, data, strb=0xF):
        self._check_ready()
        addr &= 0xFFF
        data &= 0xFFFFFFFF
        reg = self._map(addr)
        if reg is None:
            return True
        mask = strobe_mask(strb)

        if reg in PRBS_REGS and not self.en_prbs:
            return False

        # shadowed configuration
        if reg in SHADOW_MASKS:
            value = ((self._shadow[reg] & ~mask) | (data & mask)) & SHADOW_MASKS[reg]
            if reg == REG_CTRL and (value & 1) and not self.en_16qam:
                return True
            self._shadow[reg] = value
            return False

        # commands act inside the step of this cycle
        if reg == REG_CMD:
            if data & mask & CMD_MASK:
                self._commit_ops.append((data & mask & CMD_MASK, dict(self._shadow)))
            return False

        # a clear meets an increment of the same clock inside step()
        if reg in COUNTER_REGS:
            index = COUNTER_REGS.index(reg)
            self._counters[index] &= ~mask & 0xFFFF
            return False
        if reg in PRBS_ERR_REGS:
            index = PRBS_ERR_REGS.index(reg)
            self._prbs_err[index] &= ~mask & 0xFFFFFFFF
            return False

        if reg == REG_IRQ_STATUS:
            self._irq_raw &= ~(data & mask) & IRQ_MASK
            return False
        if reg == REG_IRQ_ENABLE:
            self._irq_enable = ((self._irq_enable & ~mask) | (data & mask)) & IRQ_MASK
            return False
        if reg == REG_LOAD_TAP:
            f = (addr - REG_LOAD_TAP) >> 6
            k = ((addr - REG_LOAD_TAP) >> 2) & 15
            word = (self._tap_word(self._load_taps, addr, REG_LOAD_TAP) & ~mask) | (data & mask)
            self._load_taps[f, k, 0] = sext(word, 10)
            self._load_taps[f, k, 1] = sext(word >> 16, 10)
            return False
        if reg == REG_LOAD_PHASE:
            self._load_d = ((self._load_d & ~mask) | (data & mask)) & 1
            return False

        # read-only registers ignore writes
        return False

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------

    def step(self, valid, xi=None, xq=None, yi=None, yq=None):
        t = self.cycle
        self._image_setup = self._image_now
        irq = self._irq_out
        ops = self._commit_ops
        self._commit_ops = []

        if self._reset_hold:
            self._reset_hold -= 1
            self.state_trace.append(self._state | (self._lock << 3))
            self.cycle += 1
            return self._idle_output(False)

        cfg = self._cfg
        beats = self._beats
        state = self._state
        self.state_trace.append(state | (self._lock << 3))
        self._freq_hist[t % RING] = self._freq

        # ingest reads
        beat = beats.get(t - OFS_DC_READ)
        if beat is not None and beat.valid:
            self._dc_remove(beat)
        beat = beats.get(t - OFS_GAIN_READ)
        if beat is not None and beat.valid:
            self._gain_and_skew(beat)

        # snapshot of the bank as it stands in this cycle, W(t - 8), before
        # this cycle's tap write
        for bits, _ in ops:
            if bits & CMD_SNAPSHOT:
                self._snap_taps = self._acc >> ACC_FRAC
                self._snap_d = self._d

        # an action of this cycle aborts the window before beat t - 20 is counted
        action = self._action
        self._action = None
        if action is not None:
            self._abort(t)
        self._count_beat(beats.get(t - OFS_SUP_COUNT), cfg, t)

        # tap write of this cycle, then the butterfly read of W(t - 7)
        tap_beat = beats.get(t - OFS_TAP_UPDATE)
        if action is not None:
            self._make_action(action, t)
        elif tap_beat is not None and tap_beat.valid:
            self._tap_update(tap_beat, tap_beat.tap_cfg, state)
        bf_beat = beats.get(t - OFS_BUTTERFLY)
        if bf_beat is not None:
            taps = self._acc >> ACC_FRAC
            bf_beat.taps = taps
            bf_beat.d = self._d
            self._taps_log[t - OFS_BUTTERFLY] = (taps, self._d)
            if bf_beat.valid:
                if self._slip_pending is not None:
                    bf_beat.slip = self._slip_pending
                    self._slip_pending = None
                self._butterfly(bf_beat, taps, self._d)

        # error and the carrier stages, each in the cycle of its own state
        beat = beats.get(t - OFS_ERROR)
        if beat is not None and beat.valid:
            self._error(beat, cfg, self._directed(state))
            self._carrier_setup(beat, cfg)
        beat = beats.get(t - OFS_Y_LAST)
        if beat is not None and beat.valid:
            self._carrier_freq_term(beat)
        beat = beats.get(t - OFS_NCO)
        if beat is not None and beat.valid:
            self._carrier_nco(beat)
        beat = beats.get(t - OFS_FREQ_CHAIN)
        if beat is not None and beat.valid and self.en_16qam:
            self._carrier_freq_chain(beat)
        beat = beats.get(t - OFS_SEARCH)
        if beat is not None and beat.valid and self.en_16qam:
            self._carrier_search(beat)
        beat = beats.get(t - OFS_UNWRAP)
        if beat is not None and beat.valid:
            self._carrier_unwrap(beat)

        # decision and SNR beat sums
        beat = beats.get(t - OFS_SLICER)
        if beat is not None and beat.valid:
            self._inner_bits(beat, cfg)
        beat = beats.get(t - OFS_SNR_SUMS)
        if beat is not None and beat.valid:
            sums = mon.snr_beat_sums(beat.soft, cfg.qam_scale)
            self._snr_due[beat.t + OFS_SNR_WINDOW] = (beat.t, beat.fmt, sums)
            beat.dec_sums = [int(sums[0, 2]), int(sums[0, 3]), int(sums[1, 2]), int(sums[1, 3])]

        # timing loop filter
        beat = beats.get(t - OFS_TED_CFG)
        if beat is not None and beat.valid:
            beat.ted_cfg = (cfg.ted_en, cfg.kp_shift, cfg.ki_shift)
        beat = beats.get(t - OFS_TED_INTEG)
        if beat is not None and beat.valid:
            beat.ted_word, self._ted_integ = mon.ted_loop(beat.ted_u, self._ted_integ, *beat.ted_cfg)

        # loop shifts and AGC target, read ahead of the loop writes
        beat = beats.get(t - OFS_DC_SHIFT)
        if beat is not None:
            beat.dc_shift = cfg.dc_shift
        beat = beats.get(t - OFS_GAIN_TARGET)
        if beat is not None:
            beat.agc_target = cfg.agc_target
        beat = beats.get(t - OFS_GAIN_SHIFT)
        if beat is not None:
            beat.agc_shift = cfg.agc_shift
        beat = beats.get(t - OFS_TAP_CFG)
        if beat is not None:
            beat.tap_cfg = cfg
        beat = beats.get(t - OFS_FREQ_SHIFT)
        if beat is not None:
            beat.freq_shift = cfg.freq_shift

        beat = beats.get(t - OFS_LOS_FLOOR)
        if beat is not None:
            beat.los_floor = cfg.los_floor

        # loop state writes, with the loss of signal in force in this cycle
        self._update_dc(beats.get(t - OFS_DC_UPDATE), cfg)
        self._update_gain(beats.get(t - OFS_GAIN_UPDATE), cfg)
        los_now = self._los
        self._detect_loss(beats.get(t - OFS_LOS_COUNT), cfg)
        self._update_freq(tap_beat, cfg, self._state_before)
        self._state_before = state
        if action is not None and action[0] == "restart":
            self._clear_carrier()
        self._snr_window_step(t, cfg)
        prbs_event = self._prbs_update(t)

        # events of this cycle, after any clear written in it
        self._count_events(self._events_now)
        self._events_now = 0

        # decision error limits and bypass of the window decided three cycles on
        due = self._decisions_due.get(t + OFS_SUP_DECIDE - OFS_DEC_LIM)
        if due is not None:
            due["dec_lim"] = (cfg.dec_good, cfg.dec_keep, cfg.cr_bypass)

        # decision of this cycle and software requests, for the next cycle
        decision = self._decide(t, cfg, self._cfg_last)
        for bits, _ in ops:
            if bits & CMD_TAP_LOAD:
                self._sw_request = ("load", self._load_taps << ACC_FRAC, self._load_d)
            if bits & CMD_RESTART:
                self._sw_request = ("restart", sup.EVT_RESTART_SW)
        self._resolve(decision)
        if prbs_event:
            self._events_now |= 1 << sup.EVT_PRBS_ERR
        if self._los and not los_now:
            self._events_now |= 1 << EVT_LOS

        # arrival
        activate = self._arrive(t, valid, xi, xq, yi, yq)

        # commits land after the arrival so that a beat never activates a commit of its own cycle
        for bits, shadow in ops:
            if bits & CMD_COMMIT:
                self._staging = shadow
                self._pending = True
        self._cfg_last = cfg
        if activate is not None:
            self._cfg = Config(activate)

        # output of this cycle, PRBS check of the beat that leaves
        out = beats.pop(t - LATENCY, None)
        if out is not None and out.valid and self.en_prbs:
            self._prbs_check(out, cfg)
        ted_word, ted_valid = self._ted_out
        beat = beats.get(t + 1 - OFS_TED_OUT)
        if beat is not None and beat.valid:
            self._ted_out = (beat.ted_word, True)
        else:
            self._ted_out = (ted_word, False)

        # registers as they stand for the next cycle
        self._snr_regs = self._snr_updates.pop(t, self._snr_regs)
        self._image_now = self._capture()
        self._irq_out = bool(self._irq_raw & self._irq_enable)

        # keep W(t) long enough for a snapshot read back over APB
        if not self.log_enabled and t % RING == 0:
            for old in [key for key in self._taps_log if key < t - TAPS_HISTORY]:
                del self._taps_log[old]
        self.cycle += 1
        if out is None or not out.valid:
            return self._idle_output(irq, ted_word, ted_valid)
        return {"valid": True, "soft": out.soft, "bits": out.bits, "ted": ted_word,
                "ted_valid": ted_valid, "irq": irq}

    def _capture(self):
        status = int(self._pending) | (self._lock << 1) | (int(self._los) << 2) | (self._state << 4)
        sync = self._prbs_sync
        return {"status": status, "irq_raw": self._irq_raw,
                "counters": tuple(self._counters), "sup_err": self._sup_err,
                REG_SNR_X: self._snr_regs[0], REG_SNR_Y: self._snr_regs[1],
                REG_TED_WORD: self._ted_out[0] & 0xFFFF,
                REG_TED_INTEG: self._ted_integ & 0xFFFFFFFF,
                REG_PRBS_STATUS: sync[0][0] | (sync[1][0] << 1),
                REG_PRBS_ERR_X: self._prbs_err[0], REG_PRBS_ERR_Y: self._prbs_err[1]}

    def _idle_output(self, irq, ted=0, ted_valid=False):
        return {"valid": False,
                "soft": np.zeros((2, self.P, 2), dtype=np.int64),
                "bits": np.zeros((2, self.P), dtype=np.int64),
                "ted": ted, "ted_valid": ted_valid, "irq": irq}

    # -------------------------------------------------------------------------
    # Supervisor windows
    # -------------------------------------------------------------------------

    def _window_clear(self):
        self._window = {"count": 0, "first": None, "win_log2": None, "E": 0, "PX": 0, "PY": 0,
                        "QX": 0, "QY": 0, "qam": False, "qpsk": False, "beats": [],
                        "C": [[0, 0] for _ in sup.LAGS]}

    def _los_abort(self, t):
        """A beat with loss of signal clears the window and any decision not yet made."""
        self._window_clear()
        for cycle in sorted(self._decisions_due):
            record = self._decisions_due.pop(cycle)
            record.pop("beats", None)
            record.update(cycle=cycle, aborted_in=t, action=None, made=False)
            self.decisions.append(record)
        self._los_drop = True

    def _abort(self, t):
        self._window_from = t - OFS_ACTION_W
        self._window_clear()
        for cycle in sorted(self._decisions_due):
            record = self._decisions_due.pop(cycle)
            record.pop("beats", None)
            record.update(cycle=cycle, aborted_in=t, action=None, made=False)
            self.decisions.append(record)

    def _count_beat(self, beat, cfg, t):
        if beat is None or not beat.valid:
            return
        if beat.los:
            self._los_abort(t)
            return
        if beat.t < self._window_from:
            return
        window = self._window
        window["count"] += 1
        if window["first"] is None:
            window["first"] = beat.t
            window["win_log2"] = cfg.win_log2
        window["E"] += beat.errpow
        px, py, qx, qy, corr = sup.beat_sums(beat.y, beat.pos, self.P)
        window["PX"] += px
        window["PY"] += py
        window["QX"] += qx
        window["QY"] += qy
        window["qam"] = window["qam"] or bool(beat.fmt)
        window["qpsk"] = window["qpsk"] or not beat.fmt
        window["beats"].append(beat)
        for total, (re, im) in zip(window["C"], corr):
            total[0] += re
            total[1] += im

        # close with the 2^W-th beat, W taken with the first beat, against
        # the bank in force now, W(t - 8)
        win_log2 = window["win_log2"]
        if window["count"] < (1 << win_log2):
            return
        taps = self._acc >> ACC_FRAC
        record = {
            "window_end": t, "first_beat": window["first"], "last_beat": beat.t,
            "beats": window["count"], "win_log2": win_log2,
            "E": window["E"] >> win_log2, "PX": window["PX"], "PY": window["PY"],
            "QX": window["QX"], "QY": window["QY"], "qam": window["qam"],
            "qam_all": self.en_16qam and not window["qpsk"], "beats": window["beats"],
            "C": [tuple(c) for c in window["C"]], "taps": taps, "d": self._d,
        }
        record.update(sup.tap_metrics(taps))
        self._decisions_due[beat.t + OFS_SUP_DECIDE] = record
        self._window_clear()

    # -------------------------------------------------------------------------
    # Supervisor decisions and actions
    # -------------------------------------------------------------------------

    def _decide(self, t, cfg, cfg_last):
        """Decision of cycle t; the threshold compares were registered in t - 1 with cfg_last."""
        record = self._decisions_due.pop(t, None)
        if record is None:
            return None
        state = self._state

        # decision and error powers of the window's beats, which reached the
        # supervisor by t_bN + 56
        sums = [0, 0, 0, 0]
        for beat in record.pop("beats"):
            sums = [a + b for a, b in zip(sums, beat.dec_sums)]
        record.update(DX=sums[0], EX=sums[1], DY=sums[2], EY=sums[3])
        cond = sup.conditions(record, record, cfg, record["win_log2"], self.G, cfg_last)

        # recovery actions come first
        request = None
        if cfg.auto_en:
            if cond["diverged"]:
                request = ("restart", sup.EVT_RESTART_DIV)
            elif cond["singular"]:
                request = ("rebuild", sup.rebuild_point(record["SX0"], record["SX1"]))
            elif cond["walked"]:
                request = ("recenter", record["S1"] > 0)

        # lock decisions, where a walked window still counts in ACQUIRE
        enter = lost = False
        good_before = self._good_count
        counted = request is None or request[0] == "recenter"
        if state == sup.ACQUIRE and counted:
            if cond["good"]:
                self._good_count += 1
                enter = self._good_count >= cfg.lock_count
            else:
                self._good_count = 0
        elif state == sup.TRACK and request is None and cond["bad"]:
            lost = True

        # acquisition timeout, counted from a window lost for want of power too
        if (state == sup.ACQUIRE and not enter) or (lost and cond["quiet"]):
            self._acq_count = min(self._acq_count + 1, sup.COUNT_MAX)
            if (cfg.auto_en and request is None and cfg_last.acq_timeout
                    and self._acq_count >= cfg_last.acq_timeout):
                request = ("restart", sup.EVT_RESTART_TMO)
        if enter:
            self._good_count = 0
            self._acq_count = 0

        self._sup_err = min(record["E"], sup.SUP_ERR_MAX)
        record.update(cycle=t, state=state, conditions=cond, action=request,
                      r=request[1] if request and request[0] == "rebuild" else None,
                      enter=enter, lost=lost, good_before=good_before,
                      good_count=self._good_count,
                      acq_count=self._acq_count)
        self.decisions.append(record)
        return record

    def _resolve(self, decision):
        """Action, state and lock of the next cycle, with the events they raise."""
        state, lock = self._state, self._lock
        software = self._sw_request
        self._sw_request = None
        request = decision["action"] if decision is not None else None

        # restart, then software load, then rebuild, then re-center
        if software is not None and software[0] == "restart":
            action = software
        elif request is not None and request[0] == "restart":
            action = request
        elif software is not None:
            action = software
        else:
            action = request
        if decision is not None:
            decision["made"] = action is request and request is not None

        events = 0
        if action is None:
            if decision is not None and decision["enter"]:
                state, lock = sup.TRACK, 1
            elif decision is not None and decision["lost"]:
                state, lock = sup.ACQUIRE, 0
            elif state in (sup.REBUILD, sup.RECENTER, sup.RESTART):
                state = sup.TRACK if lock else sup.ACQUIRE
        elif action[0] == "restart":
            state, lock = sup.RESTART, 0
            self._good_count = 0
            self._acq_count = 0
            events |= 1 << action[1]
        elif action[0] == "load":
            state, lock = sup.ACQUIRE, 0
            self._good_count = 0
        elif action[0] == "rebuild":
            state, lock = sup.REBUILD, 0
            self._good_count = 0
            events |= 1 << sup.EVT_REBUILD
        else:
            state = sup.RECENTER
            if decision is not None and decision["enter"]:
                lock = 1
            events |= 1 << sup.EVT_RECENTER

        if lock and not self._lock:
            events |= 1 << sup.EVT_LOCK_GAINED
        # a loss of signal leaves lock whatever else happens in this cycle
        if self._los_drop:
            self._los_drop = False
            self._good_count = 0
            lock = 0
            if state == sup.TRACK:
                state = sup.ACQUIRE

        if self._lock and not lock:
            events |= 1 << sup.EVT_LOCK_LOST
        self._state, self._lock = state, lock
        self._action = action
        self._events_now = events

    def _make_action(self, action, t):
        kind = action[0]
        entry = {"cycle": t, "kind": kind}
        if kind == "restart":
            self._acc = sup.center_spike(ACC_CENTER)
            self._d = 0
            entry["event"] = action[1]
        elif kind == "load":
            self._acc = action[1].copy()
            self._d = action[2]
        elif kind == "rebuild":
            self._acc = sup.rebuild(self._acc, action[1])
            entry["r"] = action[1]
        else:
            self._acc, self._d, slip = sup.recenter(self._acc, self._d, action[1])
            if slip != sup.SLIP_NONE:
                self._slip_pending = slip
            entry.update(down=action[1], slip=slip)
        entry["d"] = self._d
        self._discard_before = t - OFS_ACTION_W
        self.actions.append(entry)

    def _count_events(self, events):
        if not events:
            return
        self._irq_raw |= events
        for bit in range(sup.NUM_COUNTERS):
            if (events >> bit) & 1:
                self._counters[bit] = min(self._counters[bit] + 1, sup.COUNT_MAX)

    # -------------------------------------------------------------------------
    # Arrival and tag
    # -------------------------------------------------------------------------

    def _arrive(self, t, valid, xi, xq, yi, yq):
        beat = Beat(t, bool(valid))
        beat.first = beat.valid and not self._prev_valid
        self._prev_valid = beat.valid
        self._beats[t] = beat

        if self._skew_pending is not None and t >= self._skew_pending[0]:
            _, self._skew_int, self._skew_coef = self._skew_pending
            self._skew_pending = None

        if not beat.valid:
            return None

        raw = np.array([xi, xq, yi, yq], dtype=np.int64).reshape(NUM_LANES, self.S)
        raw = wrap(raw, 8)
        beat.raw = raw
        beat.sum = raw.sum(axis=1)
        beat.skew_int = self._skew_int
        beat.skew_coef = self._skew_coef
        beat.freq_source = self._freq_hist[(t - OFS_FREQ_SOURCE) % RING].copy()

        activate = None
        tag_cfg = self._cfg
        if self._pending:
            activate = self._staging
            tag_cfg = Config(activate)
            self._pending = False
            integer, coef = skew_set(tag_cfg.skew)
            self._skew_pending = (t + SKEW_DELAY, integer, coef)

        beat.fmt = tag_cfg.fmt
        beat.pos = np.minimum(np.array(tag_cfg.grad_pos[:self.G], dtype=np.int64), self.P - 1)
        return activate

    # -------------------------------------------------------------------------
    # Ingest
    # -------------------------------------------------------------------------

    def _dc_remove(self, beat):
        beat.a_dc = beat.raw - ((self._dc + 128) >> 8)[:, None]

    def _gain_and_skew(self, beat):
        g = self._gain >> 8
        bsamp = sat((beat.a_dc * g[:, None] + 128) >> 8, 8)
        beat.bsamp = bsamp
        beat.power = (bsamp * bsamp).sum(axis=1)

        # fractional delay over the sample history
        ext = np.concatenate((self._bs_hist, bsamp), axis=1)
        index = self._skew_base[None, :, :] - beat.skew_int[:, None, None]
        taps = ext[self._lane_index, index]
        acc = (taps * beat.skew_coef[:, None, :]).sum(axis=2)
        c = sat((acc + 512) >> 10, 8)
        self._bs_hist = ext[:, -HIST_ING:]

        window = np.concatenate((self._c_hist, c), axis=1)
        self._c_hist = window[:, -HIST_BF:]
        beat.c = c
        beat.window = window
        beat.ted_u, self._ted_hist = mon.ted_detector(c, self._ted_hist, self.P)

    def _lane_low(self, beat):
        """Lanes whose beat variance lies below LOS_FLOOR, from the raw samples."""
        if beat.low is None:
            spread = self.S * (beat.raw * beat.raw).sum(axis=1) - beat.sum * beat.sum
            beat.low = spread < beat.los_floor * self.S * self.S
        return beat.low

    def _update_dc(self, beat, cfg):
        if not cfg.dc_en:
            self._dc = np.zeros(NUM_LANES, dtype=np.int64)
        elif beat is not None and beat.valid and not self._los:
            step = sat(self._dc + ((beat.sum * 256 - self.S * self._dc) >> beat.dc_shift), 16)
            self._dc = np.where(self._lane_low(beat), self._dc, step)

    def _update_gain(self, beat, cfg):
        if not cfg.agc_en:
            self._gain = np.full(NUM_LANES, cfg.agc_gain * 256, dtype=np.int64)
        elif beat is not None and beat.valid and not self._los:
            delta = (beat.agc_target * self.S - beat.power) >> beat.agc_shift
            self._gain = np.where(self._lane_low(beat), self._gain, usat(self._gain + delta, 20))

    def _detect_loss(self, beat, cfg):
        """Run count and loss-of-signal state, and the beat's hold and loss tag."""
        if beat is None or not beat.valid:
            return
        low = bool(self._lane_low(beat).any())
        if low != self._los:
            self._los_run += 1
            if self._los_run >= cfg.los_count:
                self._los = not self._los
                self._los_run = 0
        else:
            self._los_run = 0
        beat.los = self._los
        beat.hold = low or self._los

    # -------------------------------------------------------------------------
    # Butterfly
    # -------------------------------------------------------------------------

    def _butterfly(self, beat, taps, d):
        index = self._bf_index[d]
        w = beat.window
        in_re = np.stack((w[0][index], w[2][index]))
        in_im = np.stack((w[1][index], w[3][index]))
        w_re = taps[:, :, 0].reshape(2, 2, NUM_TAPS)
        w_im = taps[:, :, 1].reshape(2, 2, NUM_TAPS)
        v_re = (np.einsum("bnk,abk->an", in_re, w_re)
                - np.einsum("bnk,abk->an", in_im, w_im))
        v_im = (np.einsum("bnk,abk->an", in_re, w_im)
                + np.einsum("bnk,abk->an", in_im, w_re))
        y = np.empty((2, self.P, 2), dtype=np.int64)
        y[:, :, 0] = sat(rnd(v_re, 7), 10)
        y[:, :, 1] = sat(rnd(v_im, 7), 10)
        beat.y = y

    # -------------------------------------------------------------------------
    # Error and tap update
    # -------------------------------------------------------------------------

    def _directed(self, state):
        """16QAM error of this cycle is the radius-directed one: in TRACK, and
        in ACQUIRE from the first good window on."""
        return state == sup.TRACK or (state == sup.ACQUIRE and self._good_count > 0)

    def _error(self, beat, cfg, directed):
        ysel = beat.y[:, beat.pos, :]
        yr = ysel[:, :, 0]
        yi = ysel[:, :, 1]
        m = yr * yr + yi * yi

        # CMA error, and the radius-directed one for 16QAM
        radius = cfg.r2_qpsk if beat.fmt == 0 else cfg.r2_16qam
        e = np.empty_like(ysel)
        e[:, :, 0] = sat(rnd(yr * (radius - m), 10), 12)
        e[:, :, 1] = sat(rnd(yi * (radius - m), 10), 12)
        if beat.fmt == 0:
            ep = e
        else:
            r = np.where(m < cfg.rde_th12, cfg.rde_r1,
                         np.where(m < cfg.rde_th23, cfg.rde_r2, cfg.rde_r3))
            ep = np.empty_like(ysel)
            ep[:, :, 0] = sat(rnd(yr * (r - m), 10), 12)
            ep[:, :, 1] = sat(rnd(yi * (r - m), 10), 12)
            if directed:
                e = ep
        beat.e = e
        beat.errpow = int((ep * ep).sum())

    def _tap_update(self, beat, cfg, state):
        if cfg.freeze or beat.hold:
            return
        if self._discard_before is not None and beat.t < self._discard_before:
            return

        # gradient e_a conj(c_b) over the selected symbols
        index = HIST_BF + 2 * beat.pos[:, None] + beat.d - self._tap_index[None, :]
        w = beat.window
        c_re = np.stack((w[0][index], w[2][index]))
        c_im = np.stack((w[1][index], w[3][index]))
        e_re = beat.e[:, :, 0]
        e_im = beat.e[:, :, 1]
        g_re = (np.einsum("ag,bgk->abk", e_re, c_re)
                + np.einsum("ag,bgk->abk", e_im, c_im))
        g_im = (np.einsum("ag,bgk->abk", e_im, c_re)
                - np.einsum("ag,bgk->abk", e_re, c_im))
        g = np.stack((g_re.reshape(NUM_FILTERS, NUM_TAPS),
                      g_im.reshape(NUM_FILTERS, NUM_TAPS)), axis=2)

        step = cfg.step_trk if state == sup.TRACK else cfg.step_acq
        delta = rnd(g, step)
        leak = (self._acc >> cfg.leak_shift) if cfg.leak_en else 0
        self._acc = sat(self._acc - leak + delta, 20)

    # -------------------------------------------------------------------------
    # Carrier recovery and decision
    # -------------------------------------------------------------------------

    def _carrier_setup(self, beat, cfg):
        beat.cr_cfg = cfg
        if cfg.freq_en:
            beat.dphi = _angle_scalar(int(beat.freq_source[0]), int(beat.freq_source[1])) >> 2
        else:
            beat.dphi = 0
        self.dphi_trace.append((beat.t, beat.dphi))

        # narrow copies keep long runs small, and later stages fill in their fields
        if self.log_enabled:
            self.log[beat.t] = {
                "y": beat.y.astype(np.int16), "e": beat.e.astype(np.int16),
                "c": beat.c.astype(np.int16), "bsamp": beat.bsamp.astype(np.int16),
                "taps": beat.taps.astype(np.int16), "d": beat.d, "pos": beat.pos,
                "fmt": beat.fmt, "errpow": beat.errpow, "dphi": beat.dphi, "slip": beat.slip,
                "ted_u": beat.ted_u,
            }

    def _carrier_freq_term(self, beat):
        y = beat.y
        yr = y[:, :, 0]
        yi = y[:, :, 1]

        # fourth-power frequency term against y[-1]
        pr = np.concatenate((self._y_last[:, 0:1], yr[:, :-1]), axis=1)
        pi = np.concatenate((self._y_last[:, 1:2], yi[:, :-1]), axis=1)
        self._y_last = y[:, -1, :].copy()
        qam = beat.fmt == 1 and self.en_16qam
        shift = FREQ_DIFF_SHIFT_16QAM if qam else FREQ_DIFF_SHIFT_QPSK
        z1r = sat(rnd(yr * pr + yi * pi, shift), 10)
        z1i = sat(rnd(yi * pr - yr * pi, shift), 10)
        s_r, s_i = cmul(z1r, z1i, z1r, z1i)
        z2r = sat(rnd(s_r, 7), 10)
        z2i = sat(rnd(s_i, 7), 10)
        z4r, z4i = cmul(z2r, z2i, z2r, z2i)

        # 16QAM keeps the pairs of inner and outer ring symbols
        if qam:
            cfg = beat.cr_cfg
            keep = ring_pair(yr, yi, pr, pi, cfg.rde_th12, cfg.rde_th23)
            z4r = np.where(keep, z4r, 0)
            z4i = np.where(keep, z4i, 0)
        beat.freq_term = np.array([z4r.sum(), z4i.sum()], dtype=np.int64)
        entry = self.log.get(beat.t) if self.log_enabled else None
        if entry is not None:
            entry["freq_term"] = beat.freq_term

    def _carrier_nco(self, beat):
        P, B = self.P, self.B
        cfg = beat.cr_cfg
        dphi = beat.dphi

        # NCO from phi0
        m = SLIP_STEP[beat.slip]
        phi0 = self._phi0
        phi = wrap(phi0 + np.arange(m, P + m, dtype=np.int64) * dphi, 16)
        self._phi0 = int(wrap(phi0 + (P + m) * dphi, 16))
        y1r, y1i = rotate(beat.y[:, :, 0], beat.y[:, :, 1], phi[None, :])
        beat.y1 = (y1r, y1i, phi0)

        # 16QAM frequency sub-block sums on the ring symbols
        if self.en_16qam:
            yr = beat.y[:, :, 0]
            yi = beat.y[:, :, 1]
            if beat.fmt == 1:
                keep = outer_or_inner(yr, yi, cfg.rde_th12, cfg.rde_th23)
            else:
                keep = np.zeros(yr.shape, dtype=bool)
            beat.freq_sums = freq_subblock_sums(yr, yi, phi[None, :], keep, self.freq_sub)

        # phase per sub-block (a QPSK beat still leaves its last search costs)
        if beat.fmt == 0:
            beat.theta = viterbi_phase(y1r, y1i, B)
            if self.en_16qam:
                keep = min(self._search_hist.shape[-1], P // B) * B
                beat.cost = search_costs(y1r[:, P - keep:], y1i[:, P - keep:], B, cfg.qam_scale)
        else:
            beat.cost = search_costs(y1r, y1i, B, cfg.qam_scale)
        entry = self.log.get(beat.t) if self.log_enabled else None
        if entry is not None:
            entry["phi0"] = phi0
            if beat.fmt == 0:
                entry["theta"] = beat.theta

    def _carrier_freq_chain(self, beat):
        sr, si = beat.freq_sums
        beat.freq_sums = None
        if beat.first:
            last = np.zeros((2, 2), dtype=np.int64)
        else:
            last = self._sum_last
        width = FREQ_TARGET_W - self.freq_gain
        beat.freq_fine, beat.freq_back = freq_fine_term(sr, si, last[:, 0], last[:, 1], beat.dphi,
                                                        self.freq_sub, width)
        self._sum_last = np.stack((sr[:, -1], si[:, -1]), axis=1)
        entry = self.log.get(beat.t) if self.log_enabled else None
        if entry is not None:
            entry["freq_fine"] = beat.freq_fine
            entry["freq_back"] = beat.freq_back

    def _carrier_search(self, beat):
        # the first beat after a gap or reset windows over its own sub-blocks only
        hist = self._search_hist
        if beat.first:
            hist = np.zeros_like(hist)
        if beat.fmt == 1:
            beat.theta = search_window(hist, beat.cost)
            entry = self.log.get(beat.t) if self.log_enabled else None
            if entry is not None:
                entry["theta"] = beat.theta
        keep = hist.shape[-1]
        if keep:
            self._search_hist = np.concatenate((hist, beat.cost), axis=-1)[..., -keep:]
        beat.cost = None

    def _search_history_reset(self):
        return np.zeros((3, len(SEARCH_PHASES), 2, SEARCH_SPAN // self.B - 1), dtype=np.int64)

    def _carrier_unwrap(self, beat):
        P, B = self.P, self.B
        cfg = beat.cr_cfg
        theta = beat.theta
        y1r, y1i, _ = beat.y1

        # unwrap against the last sub-block of the previous valid beat
        prev = np.concatenate((self._theta_prev[:, None], theta[:, :-1]), axis=1)
        steps = wrap_quarter(theta - prev)
        psi = wrap(self._psi_prev[:, None] + np.cumsum(steps, axis=1), 16)
        self._theta_prev = theta[:, -1].copy()
        self._psi_prev = psi[:, -1].copy()
        beat.psi = psi

        # second rotation
        if cfg.cr_bypass:
            y2r, y2i = beat.y[:, :, 0], beat.y[:, :, 1]
        else:
            y2r, y2i = rotate(y1r, y1i, np.repeat(psi, B, axis=1))
        soft = np.empty((2, P, 2), dtype=np.int64)
        soft[:, :, 0] = sat(y2r, 8)
        soft[:, :, 1] = sat(y2i, 8)
        beat.soft = soft

        # differential quadrant decoding
        neg_r = soft[:, :, 0] < 0
        neg_i = soft[:, :, 1] < 0
        quad = np.where(neg_i, np.where(neg_r, 2, 3), np.where(neg_r, 1, 0))
        prev_quad = np.concatenate((self._quad_last[:, None], quad[:, :-1]), axis=1)
        self._quad_last = quad[:, -1].copy()
        beat.quad = quad
        beat.bits = BITS_OF_QUADRANT[(quad - prev_quad) & 3]

        entry = self.log.get(beat.t) if self.log_enabled else None
        if entry is not None:
            entry.update(psi=psi, soft=soft.astype(np.int16), bits=beat.bits.astype(np.int8),
                         ted_word=beat.ted_word)

    def _inner_bits(self, beat, cfg):
        if beat.fmt == 0:
            return
        a, b = quarter_turn(beat.soft[:, :, 0], beat.soft[:, :, 1], beat.quad)
        qs = cfg.qam_scale
        beat.bits = beat.bits | ((a >= qs).astype(np.int64) << 3) | ((b >= qs).astype(np.int64) << 2)
        entry = self.log.get(beat.t) if self.log_enabled else None
        if entry is not None:
            entry["bits"] = beat.bits.astype(np.int8)

    def _clear_carrier(self):
        self._freq = np.zeros(2, dtype=np.int64)
        self._phi0 = 0
        self._psi_prev = np.zeros(2, dtype=np.int64)
        self._theta_prev = np.zeros(2, dtype=np.int64)
        self._search_hist = self._search_history_reset()
        self._y_last = np.zeros((2, 2), dtype=np.int64)
        self._sum_last = np.zeros((2, 2), dtype=np.int64)
        self._freq_count = 0

    def _update_freq(self, beat, cfg, state_before):
        track = state_before == sup.TRACK
        if not cfg.freq_en:
            self._freq = np.zeros(2, dtype=np.int64)
            self._freq_count = 0
            return
        if beat is not None and beat.valid and not beat.hold:
            # 16QAM takes the sub-block term once F has settled under lock,
            # and the ring pairs again for a beat that points backward
            term = beat.freq_term
            settled = track and self._freq_count >= (1 << beat.freq_shift)
            if beat.fmt == 1 and self.en_16qam and settled and not beat.freq_back:
                term = beat.freq_fine
            target = term << self.freq_gain
            self._freq = wrap(self._freq + ((target - self._freq) >> beat.freq_shift), 32)
            self._freq_count = min(self._freq_count + 1, FREQ_COUNT_MAX)
        if not track:
            self._freq_count = 0

    # -------------------------------------------------------------------------
    # SNR estimate and PRBS checker
    # -------------------------------------------------------------------------

    def _snr_window_step(self, t, cfg):
        due = self._snr_due.pop(t, None)
        if due is None:
            return
        first, fmt, sums = due
        window = self._snr_window
        if window is None:
            window = {"first": first, "win_log2": cfg.snr_log2, "count": 0,
                      "sums": np.zeros((2, 4), dtype=np.int64)}
            self._snr_window = window
        window["sums"] += sums
        window["count"] += 1
        if window["count"] < (1 << window["win_log2"]):
            return

        # window closes with beat bN, in its format
        qam = bool(fmt) and self.en_16qam
        components = 2 * window["count"] * self.P
        record = {"first_beat": window["first"], "last_beat": first,
                  "win_log2": window["win_log2"], "qam": qam, "sums": window["sums"].copy(),
                  "update": first + OFS_SNR_UPDATE, "D": [], "E": [], "snr": []}
        words = []
        for pol in range(2):
            d, e = mon.snr_window_power(window["sums"][pol], components, qam)
            code = mon.snr_code(d, e)
            record["D"].append(d)
            record["E"].append(e)
            record["snr"].append(code)
            words.append(mon.snr_register(code, True))
        self._snr_updates[first + OFS_SNR_UPDATE - 1] = words
        self.snr_windows.append(record)
        self._snr_window = None

    def _prbs_check(self, beat, cfg):
        qam = bool(beat.fmt)
        stream = mon.prbs_stream(beat.bits, qam)
        flags, self._prbs_hist = mon.prbs_flags(stream, self._prbs_hist, cfg.prbs_poly,
                                                cfg.prbs_inv)
        self._prbs_due[beat.t + OFS_PRBS_UPDATE] = (flags.sum(axis=1).tolist(), stream.shape[1])

    def _prbs_update(self, t):
        due = self._prbs_due.pop(t, None)
        if due is None:
            return False
        counts, bits = due
        added = False
        for pol in range(2):
            sync = self._prbs_sync[pol]
            if sync[0] == mon.SYNC and counts[pol]:
                self._prbs_err[pol] = min(self._prbs_err[pol] + counts[pol], mon.PRBS_ERR_MAX)
                added = True
            self._prbs_sync[pol] = list(mon.prbs_sync_step(sync[0], sync[1], sync[2],
                                                           counts[pol], bits))
        return added

    # -------------------------------------------------------------------------
    # Monitor state for tests
    # -------------------------------------------------------------------------

    @property
    def ted_integrator(self):
        """TED integrator I after the writes of earlier cycles."""
        return self._ted_integ

    def prbs_state(self):
        """Per polarization (sync, run count, loss count) and the error counters."""
        return [tuple(s) for s in self._prbs_sync], list(self._prbs_err)
