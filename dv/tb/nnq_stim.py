# =============================================================================
# nnq_stim.py : ADC beat and gap stimulus for the top-level tests
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Valid patterns
# -----------------------------------------------------------------------------

def gap_pattern(rng, beats, gap_prob=0.1, long_prob=0.01, long_max=200):
    """Valid flags holding exactly `beats` valid entries.

    Gaps are single cycles with gap_prob and long runs of up to long_max
    cycles with long_prob, so both short and long input gaps occur.
    """
    flags = []
    while beats:
        draw = rng.random()
        if draw < long_prob:
            flags.extend([False] * int(rng.integers(2, long_max + 1)))
        elif draw < long_prob + gap_prob:
            flags.append(False)
        else:
            flags.append(True)
            beats -= 1
    return flags


def interleave(beats, flags):
    """ADC driver entries: a beat for every valid flag and None for a gap."""
    out = []
    it = iter(beats)
    for flag in flags:
        out.append(next(it) if flag else None)
    return out


# -----------------------------------------------------------------------------
# Sample streams
# -----------------------------------------------------------------------------

def random_beats(rng, count, S, amp=127):
    """Uniform samples; amp may be a list, one amplitude drawn per beat."""
    amps = np.atleast_1d(amp)
    out = []
    for _ in range(count):
        a = int(rng.choice(amps))
        out.append(rng.integers(-a, a + 1, size=(4, S)).astype(np.int64))
    return out


def qpsk_beats(rng, count, P, amp=32.0, noise=2.0, angle=0.3, freq=0.0):
    """A two-sample-per-symbol DP-QPSK stream with a fixed polarization
    rotation, a frequency offset in turns per symbol and additive noise,
    cut into beats of P symbols and quantized to 8 bits.
    """
    symbols = count * P + 2
    s = (rng.choice([-1.0, 1.0], size=(2, symbols)) + 1j * rng.choice([-1.0, 1.0], size=(2, symbols)))
    up = np.zeros((2, 2 * symbols), dtype=complex)
    up[:, 0::2] = s
    up[:, 1::2] = 0.5 * (s + np.roll(s, -1, axis=1))
    c, d = np.cos(angle), np.sin(angle)
    mix = np.array([[c, -d], [d, c]])
    rx = mix @ up
    n = np.arange(rx.shape[1])
    rx = rx * np.exp(2j * np.pi * freq * n / 2.0)
    rx = amp * rx + noise * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
    S = 2 * P
    q = np.clip(np.round(np.stack((rx[0].real, rx[0].imag, rx[1].real, rx[1].imag))), -128, 127)
    q = q.astype(np.int64)
    return [q[:, i * S:(i + 1) * S] for i in range(count)]


def lanes_from_complex(x, y, S):
    """Quantized lanes of complex streams x and y, cut into beats of S samples."""
    q = np.stack((x.real, x.imag, y.real, y.imag))
    q = np.clip(np.round(q), -128, 127).astype(np.int64)
    count = q.shape[1] // S
    return [q[:, i * S:(i + 1) * S] for i in range(count)]
