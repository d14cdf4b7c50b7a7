# =============================================================================
# cdc_math.py : bit-exact arithmetic of the CD compensator
# =============================================================================
"""Bit-exact functions of the compensator datapath and its floating-point twin.

Complex integers are int64 arrays whose last axis holds (re, im). Every
function takes any number of leading axes, so many blocks run at once.
"""

import math

import numpy as np

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------

SAMPLE_W = 8
SPEC_W = 16
COEF_W = 12
GAIN_W = 11
BETA_W = 20
PHASE_W = 24
TABLE_W = 10
TWIDDLE_FRAC = 14
COEF_FRAC = 10
IN_SHIFT = 7
OUT_SHIFT = 7
MON_SUM_SHIFT = 10
MON_SUM_W = 20
MON_ACC_W = 48
MON_SELS = 16

GAIN_ONE = 1 << COEF_FRAC
TABLE_SIZE = 1 << TABLE_W
QUARTER = TABLE_SIZE // 4

# Line model of the dispersion sign convention
WAVELENGTH_M = 1550e-9
LIGHT_SPEED = 299_792_458.0
SAMPLE_RATE = 50e9


def sizes(n_fft):
    """(M, S, L) of a build with FFT size n_fft."""
    if n_fft < 8 or n_fft & (n_fft - 1):
        raise ValueError(f"FFT size {n_fft} is not a power of two")
    return n_fft // 4, 3 * n_fft // 8, n_fft.bit_length() - 2


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------

def rnd(x, n):
    return (np.asarray(x, dtype=np.int64) + (1 << (n - 1))) >> n


def sat(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def usat(x, width):
    return np.clip(x, 0, (1 << width) - 1)


def cmul(a, b):
    """Exact complex product of (re, im) arrays."""
    re = a[..., 0] * b[..., 0] - a[..., 1] * b[..., 1]
    im = a[..., 0] * b[..., 1] + a[..., 1] * b[..., 0]
    return np.stack((re, im), axis=-1)


def cmul_conj(a, b):
    """Exact a conj(b)."""
    re = a[..., 0] * b[..., 0] + a[..., 1] * b[..., 1]
    im = a[..., 1] * b[..., 0] - a[..., 0] * b[..., 1]
    return np.stack((re, im), axis=-1)


def reverse_bits(i, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (i & 1)
        i >>= 1
    return out


def lane_bins(n_fft, odd):
    """Bin k of every lane of a half, 2 rev(i) + odd."""
    _, _, stages = sizes(n_fft)
    return np.array([2 * reverse_bits(i, stages) + int(odd) for i in range(n_fft // 2)])


def signed_bins(n_fft):
    k = np.arange(n_fft)
    return np.where(k < n_fft // 2, k, k - n_fft)


def check_width(x, width, what):
    if np.any(x < -(1 << (width - 1))) or np.any(x >= 1 << (width - 1)):
        raise OverflowError(f"{what} leaves {width} bits")


# -----------------------------------------------------------------------------
# Sine table and twiddles
# -----------------------------------------------------------------------------

QSIN = np.array([math.floor(16384.0 * math.sin(2.0 * math.pi * i / TABLE_SIZE) + 0.5)
                 for i in range(QUARTER + 1)], dtype=np.int64)


def sin_q(p):
    p = np.asarray(p, dtype=np.int64) % TABLE_SIZE
    return np.where(p <= QUARTER, QSIN[np.minimum(p, QUARTER)],
           np.where(p <= 2 * QUARTER, QSIN[np.clip(2 * QUARTER - p, 0, QUARTER)],
           np.where(p <= 3 * QUARTER, -QSIN[np.clip(p - 2 * QUARTER, 0, QUARTER)],
                    -QSIN[np.clip(TABLE_SIZE - p, 0, QUARTER)])))


def cos_q(p):
    return sin_q((np.asarray(p, dtype=np.int64) + QUARTER) % TABLE_SIZE)


def twiddle(n_fft, p):
    """T(p) = cos_q(p 1024 / N) - j sin_q(p 1024 / N) as (re, im)."""
    phase = np.asarray(p, dtype=np.int64) * (TABLE_SIZE // n_fft)
    return cos_q(phase), -sin_q(phase)


def twiddles(n_fft, p):
    re, im = twiddle(n_fft, p)
    return np.stack((re, im), axis=-1)


# -----------------------------------------------------------------------------
# Coefficients
# -----------------------------------------------------------------------------

def coefficients(beta, gain, n_fft):
    """H[k] of bins 0 to N-1 for the dispersion word beta and the gain G."""
    if not -(1 << (BETA_W - 1)) <= beta < 1 << (BETA_W - 1):
        raise ValueError(f"beta {beta} leaves {BETA_W} bits")
    if not 0 <= gain < 1 << GAIN_W:
        raise ValueError(f"gain {gain} leaves {GAIN_W} bits")
    k_s = signed_bins(n_fft)
    phi = (int(beta) * k_s * k_s - k_s * (1 << (PHASE_W - 3))) % (1 << PHASE_W)
    p = ((phi + (1 << (PHASE_W - TABLE_W - 1))) >> (PHASE_W - TABLE_W)) % TABLE_SIZE
    coefs = np.stack((rnd(gain * cos_q(p), TWIDDLE_FRAC), rnd(gain * sin_q(p), TWIDDLE_FRAC)), axis=-1)
    check_width(coefs, COEF_W, "coefficient")
    return coefs


def reset_coefficients(n_fft):
    return coefficients(0, GAIN_ONE, n_fft)


# -----------------------------------------------------------------------------
# Forward transform
# -----------------------------------------------------------------------------

def dif_stage(z, span, n_fft):
    shape = z.shape
    groups = z.reshape(shape[:-2] + (shape[-2] // (2 * span), 2, span, 2))
    a = groups[..., 0, :, :]
    b = groups[..., 1, :, :]
    w = twiddles(n_fft, np.arange(span) * (n_fft // (2 * span)))
    top = rnd(a + b, 1)
    bottom = rnd(cmul(a - b, w), TWIDDLE_FRAC + 1)
    return np.stack((top, bottom), axis=-3).reshape(shape)


def forward(points):
    """Split stage and both N/2-point transforms of one block.

    points holds the N complex 8-bit samples of one polarization. Returns the
    even and the odd half in lane order (element i holds bin 2 rev(i) + odd).
    """
    z = np.asarray(points, dtype=np.int64) << IN_SHIFT
    n_fft = z.shape[-2]
    span = n_fft // 2
    while span >= 1:
        z = dif_stage(z, span, n_fft)
        check_width(z, SPEC_W, "forward transform")
        span //= 2
    return z[..., :n_fft // 2, :], z[..., n_fft // 2:, :]


# -----------------------------------------------------------------------------
# Spectral multiply
# -----------------------------------------------------------------------------

def multiply(half, coefs, odd):
    """Y = sat_16(rnd(X H[k], 10)) for every lane of one half."""
    half = np.asarray(half, dtype=np.int64)
    n_fft = 2 * half.shape[-2]
    lane_coefs = np.asarray(coefs, dtype=np.int64)[lane_bins(n_fft, odd)]
    return sat(rnd(cmul(half, lane_coefs), COEF_FRAC), SPEC_W)


# -----------------------------------------------------------------------------
# Inverse transform and combine
# -----------------------------------------------------------------------------

def dit_stage(z, span, n_fft):
    shape = z.shape
    groups = z.reshape(shape[:-2] + (shape[-2] // (2 * span), 2, span, 2))
    a = groups[..., 0, :, :]
    b = groups[..., 1, :, :]
    w = twiddles(n_fft, np.arange(span) * (n_fft // (2 * span)))
    t = rnd(cmul_conj(b, w), TWIDDLE_FRAC)
    return np.stack((sat(a + t, SPEC_W), sat(a - t, SPEC_W)), axis=-3).reshape(shape)


def inverse(even, odd):
    """Both N/2-point inverse transforms and the combine, y[0] to y[N-1]."""
    z = np.concatenate((np.asarray(even, dtype=np.int64), np.asarray(odd, dtype=np.int64)), axis=-2)
    n_fft = z.shape[-2]
    span = 1
    while span <= n_fft // 2:
        z = dit_stage(z, span, n_fft)
        span *= 2
    return z


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------

def output_values(y):
    """sat_8(rnd(y, 7)) and the number of values that saturation changed."""
    rounded = rnd(y, OUT_SHIFT)
    out = sat(rounded, SAMPLE_W)
    return out, int(np.count_nonzero(out != rounded))


def output(y):
    """The two output beats of one block of one polarization, and its saturation count."""
    y = np.asarray(y, dtype=np.int64)
    n_fft = y.shape[-2]
    overlap, samples, _ = sizes(n_fft)
    out, count = output_values(y[..., overlap:, :])
    return out[..., :samples, :], out[..., samples:, :], count


# -----------------------------------------------------------------------------
# Dispersion monitor
# -----------------------------------------------------------------------------

def monitor_sum(even_y, odd_y, sels):
    """C of one block and polarization: the sum of the enabled pair products."""
    even_y = np.asarray(even_y, dtype=np.int64)
    odd_y = np.asarray(odd_y, dtype=np.int64)
    pairs = even_y.shape[-2] // 2
    total = np.zeros(even_y.shape[:-2] + (2,), dtype=np.int64)
    for select, (enable, pair) in enumerate(sels):
        if not enable:
            continue
        half = even_y if select < MON_SELS // 2 else odd_y
        q = int(pair) % pairs
        total = total + cmul_conj(half[..., 2 * q, :], half[..., 2 * q + 1, :])
    return total


def monitor_energy(even_y, odd_y, sels):
    """E = |sat_20(C >>> 10)|^2 of one block and polarization."""
    if len(sels) != MON_SELS:
        raise ValueError(f"the monitor has {MON_SELS} selects")
    c = sat(monitor_sum(even_y, odd_y, sels) >> MON_SUM_SHIFT, MON_SUM_W)
    energy = c[..., 0] * c[..., 0] + c[..., 1] * c[..., 1]
    return int(energy) if energy.ndim == 0 else energy


def monitor_accumulate(acc, energy):
    return int(usat(int(acc) + int(energy), MON_ACC_W))


def monitor_window(energies):
    """A after adding the energies of a window's blocks in turn."""
    acc = 0
    for energy in np.asarray(energies).ravel():
        acc = monitor_accumulate(acc, energy)
    return acc


def search_selects(n_fft, rolloff=0.1):
    """Selects of the pairs whose low bin k is within rolloff N / 4 of N/4.

    Bin k and bin k + N/2 are both inside the signal band only there.
    """
    _, _, stages = sizes(n_fft)
    reach = rolloff * n_fft / 4
    sels = [(0, 0)] * MON_SELS
    for odd in (0, 1):
        lows = [k for k in range(odd, n_fft // 2, 2) if abs(k - n_fft // 4) <= reach]
        if len(lows) > MON_SELS // 2:
            raise ValueError("more tone pairs than selects")
        for slot, k in enumerate(lows):
            sels[odd * MON_SELS // 2 + slot] = (1, reverse_bits(k >> 1, stages) >> 1)
    return sels


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------

def frame(stream, n_fft):
    """Blocks of N points from a continuous sample stream, overlap zero at the start.

    stream has shape (..., samples, 2) or is complex. Only complete blocks are
    returned, shape (..., blocks, N, 2).
    """
    stream = as_pairs(stream)
    overlap, samples, _ = sizes(n_fft)
    step = 2 * samples
    blocks = stream.shape[-2] // step
    padded = np.concatenate((np.zeros(stream.shape[:-2] + (overlap, 2), dtype=np.int64),
                             stream[..., :blocks * step, :]), axis=-2)
    index = np.arange(blocks)[:, None] * step + np.arange(n_fft)[None, :]
    return padded[..., index, :]


def as_pairs(stream):
    stream = np.asarray(stream)
    if np.iscomplexobj(stream):
        return np.stack((np.real(stream), np.imag(stream)), axis=-1).astype(np.int64)
    return stream.astype(np.int64)


def compensate_blocks(blocks, coefs):
    """Forward, multiply and inverse of framed blocks: (even_y, odd_y, y)."""
    even, odd = forward(blocks)
    even_y = multiply(even, coefs, 0)
    odd_y = multiply(odd, coefs, 1)
    return even_y, odd_y, inverse(even_y, odd_y)


def overlap_save(stream, beta, gain, n_fft, chunk=512):
    """Bit-exact output stream of one polarization without gaps.

    Returns the output samples as (samples, 2) int64, aligned with
    float_overlap_save, and the saturation count.
    """
    blocks = frame(stream, n_fft)
    coefs = coefficients(beta, gain, n_fft)
    overlap, _, _ = sizes(n_fft)
    pieces = []
    count = 0
    for start in range(0, blocks.shape[-3], chunk):
        _, _, y = compensate_blocks(blocks[..., start:start + chunk, :, :], coefs)
        out, saturated = output_values(y[..., overlap:, :])
        pieces.append(out)
        count += saturated
    out = np.concatenate(pieces, axis=-3) if pieces else np.zeros((0, 0, 2), dtype=np.int64)
    return out.reshape(out.shape[:-3] + (-1, 2)), count


def to_complex(pairs):
    pairs = np.asarray(pairs)
    return pairs[..., 0] + 1j * pairs[..., 1]


# -----------------------------------------------------------------------------
# Floating-point twin
# -----------------------------------------------------------------------------

def float_coefficients(beta, gain, n_fft):
    k_s = signed_bins(n_fft).astype(float)
    turns = beta * 2.0 ** -PHASE_W * k_s ** 2 - k_s / 8.0
    return gain / GAIN_ONE * np.exp(2j * np.pi * turns)


def float_overlap_save(stream, beta, gain, n_fft):
    """Overlap-save with exact coefficients and no rounding, one polarization.

    stream is complex (or (samples, 2)) in input sample units. The output is
    in the same units and starts with the first output sample of block 0.
    """
    stream = np.asarray(stream)
    if not np.iscomplexobj(stream) and stream.ndim >= 2 and stream.shape[-1] == 2:
        stream = to_complex(stream)
    stream = stream.astype(complex)
    overlap, samples, _ = sizes(n_fft)
    step = 2 * samples
    blocks = stream.shape[-1] // step
    padded = np.concatenate((np.zeros(stream.shape[:-1] + (overlap,), dtype=complex),
                             stream[..., :blocks * step]), axis=-1)
    index = np.arange(blocks)[:, None] * step + np.arange(n_fft)[None, :]
    spectra = np.fft.fft(padded[..., index], axis=-1)
    y = np.fft.ifft(spectra * float_coefficients(beta, gain, n_fft), axis=-1)
    return y[..., overlap:].reshape(stream.shape[:-1] + (-1,))


# -----------------------------------------------------------------------------
# Dispersion
# -----------------------------------------------------------------------------

def beta_per_ps_nm(n_fft, fs=SAMPLE_RATE):
    """Size of the beta of 1 ps/nm in units of 2^-24 turn per bin squared."""
    d = 1e-3
    return WAVELENGTH_M ** 2 * d * fs ** 2 / (2.0 * LIGHT_SPEED * n_fft ** 2) * 2.0 ** PHASE_W


def beta_from_ps_nm(d_ps_nm, n_fft, fs=SAMPLE_RATE):
    """BETA word that compensates d_ps_nm of accumulated dispersion. The line
    turns bin k_s by +beta k_s^2, so the word has the opposite sign."""
    beta = math.floor(-d_ps_nm * beta_per_ps_nm(n_fft, fs) + 0.5)
    if not -(1 << (BETA_W - 1)) <= beta < 1 << (BETA_W - 1):
        raise ValueError(f"{d_ps_nm} ps/nm leaves the BETA range at N = {n_fft}")
    return beta
