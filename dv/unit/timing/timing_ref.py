# =============================================================================
# timing_ref.py : Gardner detector, loop filter and a test signal source
# =============================================================================

import math

import numpy as np

LANES = 4
TED_W = 16
INTEG_W = 32
FRAC_W = 16


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sum_shift(p):
    """ceil(log2(4 P))."""
    return math.ceil(math.log2(4 * p))


class TimingModel:
    """Detector and PI filter, one valid beat at a time."""

    def __init__(self, p):
        self.p = p
        self.reset()

    def reset(self):
        self.history = [[0, 0] for _ in range(LANES)]
        self.integ = 0
        self.word = 0

    def detect(self, lanes):
        """lanes[l][i] for i = 0 .. 2P-1; returns u_b and updates the history."""
        total = 0
        for lane in range(LANES):
            ext = self.history[lane] + list(lanes[lane])
            # ext[j + 2] is sample j of the beat
            for n in range(self.p):
                total += (ext[2 * n + 2] - ext[2 * n]) * ext[2 * n + 1]
            self.history[lane] = [lanes[lane][-2], lanes[lane][-1]]
        return sat(rnd(total, sum_shift(self.p)), TED_W)

    def filter(self, u, ted_en, kp_shift, ki_shift):
        scaled = u << FRAC_W
        i_step = scaled >> ki_shift
        prop = scaled >> kp_shift
        if ted_en:
            self.integ = sat(self.integ + i_step, INTEG_W)
            self.word = sat((self.integ + prop + (1 << (FRAC_W - 1))) >> FRAC_W, TED_W)
        else:
            self.word = 0
        return self.word

    def beat(self, lanes, ted_en, kp_shift, ki_shift):
        return self.filter(self.detect(lanes), ted_en, kp_shift, ki_shift)


class RaisedCosineSource:
    """Four lanes of random binary symbols through raised-cosine pulses,
    sampled at two samples per symbol with a programmable delay."""

    SPAN = 8

    def __init__(self, rng, symbols, amplitude=40.0, beta=0.5):
        self.symbols = rng.choice([-1.0, 1.0], size=(LANES, symbols))
        self.amplitude = amplitude
        self.beta = beta

    def pulse(self, t):
        t = np.asarray(t, dtype=float)
        out = np.sinc(t)
        denominator = 1.0 - (2.0 * self.beta * t) ** 2
        near = np.abs(denominator) < 1e-9
        safe = np.where(near, 1.0, denominator)
        out = out * np.where(near, 1.0, np.cos(math.pi * self.beta * t) / safe)
        return np.where(near, (math.pi / 4.0) * np.sinc(1.0 / (2.0 * self.beta)), out)

    def samples(self, first, count, delay):
        """Samples first .. first + count - 1, each taken delay samples late."""
        times = (np.arange(first, first + count) + delay) / 2.0
        base = np.floor(times).astype(int)
        out = np.zeros((LANES, count))
        for offset in range(-self.SPAN, self.SPAN + 1):
            k = base + offset
            weight = self.pulse(times - k)
            valid = (k >= 0) & (k < self.symbols.shape[1])
            kk = np.clip(k, 0, self.symbols.shape[1] - 1)
            out += np.where(valid, self.symbols[:, kk] * weight, 0.0)
        quantized = np.clip(np.round(out * self.amplitude), -128, 127).astype(int)
        return [list(map(int, row)) for row in quantized]
