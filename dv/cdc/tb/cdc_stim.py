# =============================================================================
# cdc_stim.py : input beats and valid patterns for the compensator tests
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Valid patterns
# -----------------------------------------------------------------------------

def continuous(beats):
    return [True] * beats


def one_clock_gaps(beats):
    """A one-cycle gap after every valid beat."""
    flags = []
    for _ in range(beats):
        flags.extend((True, False))
    return flags


def gaps_between_halves(rng, beats, longest=6):
    """Gaps only between the A and the B beat of a block."""
    flags = []
    for index in range(beats):
        flags.append(True)
        if index % 2 == 0:
            flags.extend([False] * int(rng.integers(1, longest + 1)))
    return flags


def random_gaps(rng, beats, gap_prob=0.15, long_prob=0.02, long_max=300):
    """Single-cycle gaps with gap_prob and long runs of up to long_max cycles."""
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


def long_gaps(rng, beats, every=6, shortest=40, longest=400):
    flags = []
    for index in range(beats):
        flags.append(True)
        if index % every == every - 1:
            flags.extend([False] * int(rng.integers(shortest, longest + 1)))
    return flags


def interleave(beats, flags):
    """Driver entries: a beat for every valid flag and None for a gap."""
    out = []
    source = iter(beats)
    for flag in flags:
        out.append(next(source) if flag else None)
    return out


def gap(cycles):
    return [None] * cycles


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


def beats_from_complex(x, y, S):
    """Quantized lanes of complex streams x and y, cut into beats of S samples."""
    lanes = np.stack((x.real, x.imag, y.real, y.imag))
    lanes = np.clip(np.round(lanes), -128, 127).astype(np.int64)
    count = lanes.shape[1] // S
    return [lanes[:, i * S:(i + 1) * S] for i in range(count)]


def qpsk_stream(rng, samples, amp=40.0, rolloff=0.1, span=32):
    """Noiseless two-sample-per-symbol DP-QPSK with root raised cosine pulses,
    as complex streams (x, y) of the given length."""
    symbols = samples // 2 + 2 * span
    data = (rng.choice([-1.0, 1.0], size=(2, symbols))
            + 1j * rng.choice([-1.0, 1.0], size=(2, symbols))) / np.sqrt(2.0)
    up = np.zeros((2, 2 * symbols), dtype=complex)
    up[:, 0::2] = data
    taps = rrc_taps(rolloff, span)
    shaped = np.stack([np.convolve(up[pol], taps)[len(taps) // 2:][:2 * symbols]
                       for pol in range(2)])
    shaped = shaped[:, span:span + samples]
    scale = amp / np.sqrt(np.mean(np.abs(shaped) ** 2))
    return shaped[0] * scale, shaped[1] * scale


def rrc_taps(rolloff, span, sps=2):
    t = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.zeros_like(t)
    for index, time in enumerate(t):
        if abs(time) < 1e-12:
            taps[index] = 1.0 + rolloff * (4.0 / np.pi - 1.0)
        elif abs(abs(4.0 * rolloff * time) - 1.0) < 1e-9:
            taps[index] = (rolloff / np.sqrt(2.0)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            num = (np.sin(np.pi * time * (1 - rolloff))
                   + 4 * rolloff * time * np.cos(np.pi * time * (1 + rolloff)))
            taps[index] = num / (np.pi * time * (1 - (4 * rolloff * time) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def quadratic_phase(signal, d_ps_nm, fs=50e9, wavelength=1550e-9):
    """The line's dispersion as a quadratic spectral phase on a whole record."""
    light = 299_792_458.0
    count = len(signal)
    f = np.fft.fftfreq(count, 1.0 / fs)
    phase = -np.pi * wavelength ** 2 * (d_ps_nm * 1e-3) * f ** 2 / light
    return np.fft.ifft(np.fft.fft(signal) * np.exp(1j * phase))
