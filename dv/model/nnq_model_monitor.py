# =============================================================================
# nnq_model_monitor.py : timing detector, SNR and PRBS arithmetic
# =============================================================================

import math

import numpy as np

# =============================================================================
# Constants
# =============================================================================

TED_WIDTH       = 16
INTEG_WIDTH     = 32
SNR_LOG2_MIN    = 6
SNR_MIN         = -32768
SNR_MAX         = 32767
LG_STEP         = 197283
LG_FRACTION     = 8
PRBS_HISTORY    = 31
PRBS_ERR_MAX    = 0xFFFFFFFF
SYNC_RUN        = 8
SYNC_LOSS       = 4

HUNT            = 0
SYNC            = 1

# Taps A and B of each PRBS_POLY value
PRBS_TAPS       = ((6, 7), (14, 15), (18, 23), (28, 31))

# Bit order within a symbol, first bit sent first
QPSK_BIT_ORDER  = np.array([1, 0], dtype=np.int64)
QAM_BIT_ORDER   = np.array([3, 2, 1, 0], dtype=np.int64)


def _round_half_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


# T[f], 10 log10 of the center of each mantissa interval in 2^-16 dB
LOG_TABLE = tuple(_round_half_away(65536 * 10 * math.log10(1 + (f + 0.5) / 256))
                  for f in range(256))

# =============================================================================
# Integer helpers
# =============================================================================


def _sat(x, width):
    low = -(1 << (width - 1))
    return max(low, min(-low - 1, x))


def _rnd(x, n):
    return x if n == 0 else (x + (1 << (n - 1))) >> n

# =============================================================================
# Gardner detector and loop filter
# =============================================================================


def ted_sum_shift(P):
    """K_SUM = ceil(log2(4 P))."""
    return (4 * P - 1).bit_length()


def gardner_sum(c, history):
    """g_b of one beat; c is (lanes, S), history (lanes, 2) holds c[-2], c[-1]."""
    ext = np.concatenate((history, c), axis=1)
    on_time = ext[:, 2::2]
    early = ext[:, 0:-2:2]
    middle = ext[:, 1:-1:2]
    return int(((on_time - early) * middle).sum())


def ted_detector(c, history, P):
    """u_b = sat_16(rnd(g_b, K_SUM)) and the new history."""
    g = gardner_sum(c, history)
    return _sat(_rnd(g, ted_sum_shift(P)), TED_WIDTH), c[:, -2:].copy()


def ted_loop(u, integ, ted_en, kp_shift, ki_shift):
    """One loop filter step; returns (w_b, new integrator)."""
    if not ted_en:
        return 0, integ
    scaled = u << 16
    integ = _sat(integ + (scaled >> ki_shift), INTEG_WIDTH)
    word = _sat((integ + (scaled >> kp_shift) + (1 << 15)) >> 16, TED_WIDTH)
    return word, integ

# =============================================================================
# SNR estimate
# =============================================================================


def lg(x):
    """10 log10 x in 2^-16 dB from the leading one and the table, x > 0."""
    lead = x.bit_length() - 1
    if lead >= LG_FRACTION:
        mantissa = x >> (lead - LG_FRACTION)
    else:
        mantissa = x << (LG_FRACTION - lead)
    return LG_STEP * lead + LOG_TABLE[mantissa - 256]


def snr_code(d, e):
    """sat_16(rnd(lg(D) - lg(E), 8)) in 1/256 dB, with the D = 0 and E = 0 values."""
    if d <= 0:
        return SNR_MIN
    if e <= 0:
        return SNR_MAX
    return _sat(_rnd(lg(d) - lg(e), 8), 16)


def snr_beat_sums(soft, qs):
    """(A_b, Q_b, D_b, E_b) of each polarization; soft is (2, P, 2)."""
    v = np.abs(soft.reshape(2, -1))
    level = qs + 2 * qs * (v >= qs)
    miss = 2 * v - level
    terms = np.stack((v, v * v, level * level, miss * miss), axis=1)
    return terms.sum(axis=2)


def snr_window_power(sums, components, qam):
    """(D, E) of a window from its summed (A, Q, D, E) and 2 N P."""
    sa, sq, sd, se = (int(s) for s in sums)
    if qam:
        return sd, se
    return sa * sa, components * sq - sa * sa


def snr_register(code, valid):
    return (code & 0xFFFF) | (int(valid) << 16)

# =============================================================================
# PRBS checker
# =============================================================================


def prbs_stream(bits, qam):
    """Bit stream of one beat, (2, P) hard bits to (2, M)."""
    order = QAM_BIT_ORDER if qam else QPSK_BIT_ORDER
    return ((bits[:, :, None] >> order) & 1).reshape(bits.shape[0], -1)


def prbs_flags(stream, history, poly, inv):
    """Flags of each new bit and the new history; history is (2, 31)."""
    a, b = PRBS_TAPS[poly]
    ext = np.concatenate((history, stream), axis=1)
    base = PRBS_HISTORY
    count = stream.shape[1]
    flags = (ext[:, base:] ^ ext[:, base - a:base - a + count]
             ^ ext[:, base - b:base - b + count] ^ inv)
    return flags, ext[:, -PRBS_HISTORY:].copy()


def prbs_sync_step(state, run, loss, flags, bits):
    """One valid beat of the sync machine; returns (state, run, loss)."""
    if state == HUNT:
        run = run + 1 if flags == 0 else 0
        if run >= SYNC_RUN:
            return SYNC, 0, 0
        return HUNT, run, 0
    loss = loss + 1 if 4 * flags > bits else 0
    if loss >= SYNC_LOSS:
        return HUNT, 0, 0
    return SYNC, 0, loss
