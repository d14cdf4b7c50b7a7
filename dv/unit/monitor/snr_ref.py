# =============================================================================
# snr_ref.py : windowed SNR estimate, from the specification
# =============================================================================

import math

POLS = 2
SNR_W = 16
DB_PER_OCTAVE = 197283
FRAC_BITS = 8
WIN_MIN_LOG2 = 6
QPSK = 0
QAM16 = 1


def log_table():
    size = 1 << FRAC_BITS
    return [int(math.floor(65536 * 10 * math.log10(1 + (f + 0.5) / size) + 0.5))
            for f in range(size)]


TABLE = log_table()


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def lg(value):
    """10 log10 of a positive integer in units of 2^-16 dB."""
    lead = value.bit_length() - 1
    frac = ((value << FRAC_BITS) >> lead) - (1 << FRAC_BITS)
    return DB_PER_OCTAVE * lead + TABLE[frac]


def to_db(dec, err):
    if dec == 0:
        return -(1 << (SNR_W - 1))
    if err == 0:
        return (1 << (SNR_W - 1)) - 1
    return sat((lg(dec) - lg(err) + 128) >> 8, SNR_W)


def beat_sums(symbols, scale):
    """symbols[n] = (re, im) of one polarization; returns A, Q, D, E."""
    a = q = d = e = 0
    for re_part, im_part in symbols:
        for v in (re_part, im_part):
            m = abs(v)
            a += m
            q += v * v
            level = 3 * scale if m >= scale else scale
            d += level * level
            e += (2 * m - level) ** 2
    return a, q, d, e


def window_ratio(fmt, p, log2, sums):
    """D and E of one polarization's window sums (A, Q, D, E)."""
    a, q, d, e = sums
    if fmt == QAM16:
        return d, e
    return a * a, 2 * (1 << log2) * p * q - a * a


class SnrModel:
    """Window accumulation, one valid beat at a time."""

    def __init__(self, p, en_16qam=True):
        self.p = p
        self.en_16qam = en_16qam
        self.reset()

    def reset(self):
        self.count = 0
        self.log2 = WIN_MIN_LOG2
        self.sums = [[0, 0, 0, 0] for _ in range(POLS)]

    def beat(self, symbols, fmt, scale, snr_log2):
        """Returns None, or the (snr_x, snr_y, exact dB values) of a window
        that this beat closes."""
        if self.count == 0:
            self.log2 = max(WIN_MIN_LOG2, snr_log2)
            self.sums = [[0, 0, 0, 0] for _ in range(POLS)]
        for pol in range(POLS):
            beat = beat_sums(symbols[pol], scale)
            if not self.en_16qam:
                beat = (beat[0], beat[1], 0, 0)
            self.sums[pol] = [s + b for s, b in zip(self.sums[pol], beat)]
        self.count += 1
        if self.count < (1 << self.log2):
            return None
        self.count = 0
        values = []
        exact = []
        for pol in range(POLS):
            dec, err = window_ratio(fmt if self.en_16qam else QPSK, self.p, self.log2,
                                    self.sums[pol])
            values.append(to_db(dec, err))
            exact.append(10 * math.log10(dec / err) if dec and err else None)
        return values, exact
