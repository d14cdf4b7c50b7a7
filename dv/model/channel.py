# =============================================================================
# channel.py : seeded dual-polarization test channel to ADC lanes
# =============================================================================
"""Test channel from transmitted bits to the four 8-bit ADC lanes.

The polarization-mode dispersion follows the waveplate model of "FPGA
emulation of polarization-mode dispersion in optical fibers" (sections 2.3.2
and 4.1.3, the fractional delay filter based waveplate model): every section
delays its two axes by +dgd/2 and -dgd/2 samples with Lagrange
fractional-delay filters and then applies a real rotation matrix.

Chromatic dispersion multiplies the spectrum of each polarization by
exp(+j pi lambda^2 D f^2 / c) at lambda = 1550 nm, the sign convention of the
CD compensator, so that the compensator's BETA for D removes it.

Output sample m of every lane is taken so that, without timing offset, skew
or clock offset, the peak of transmitted symbol k falls on sample 2k + 1.
"""

import dataclasses
import math

import numpy as np
from scipy import special

import bits

# Symbols of padding that keep lane delays inside the generated record
SKEW_MARGIN = 32

WAVELENGTH_M = 1550e-9
LIGHT_SPEED = 299_792_458.0


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------

@dataclasses.dataclass
class ChannelConfig:
    symbols: int = 100_000
    fmt: str = bits.QPSK
    seed: int = 1
    payload: str = "prbs15"

    # Format changes as (first symbol, format), fmt before the first
    format_switches: tuple = ()

    # Pulse shaping, at two samples per symbol
    rolloff: float = 0.1
    rrc_span: int = 32
    rx_filter: bool = True

    # Waveplate PMD, dgd in samples per section, angles in radians
    sections: int = 0
    dgd: float = 0.0
    angles: tuple = None
    lagrange_taps: int = 5

    # Rotation step of the center section, at a symbol
    step_symbol: int = None
    step_deg: float = 0.0

    # Fixed rotation after the fiber (45 gives equal-power coupling)
    coupling_deg: float = None

    # Accumulated chromatic dispersion
    dispersion_ps_nm: float = 0.0

    # Noise and local oscillator
    snr_db: float = None
    baud: float = 25e9
    freq_offset_hz: float = 0.0
    linewidth_hz: float = 0.0
    carrier_phase_rad: float = 0.0

    # Receiver lanes, delays in samples
    skew: tuple = (0.0, 0.0, 0.0, 0.0)
    timing_offset: float = 0.0
    clock_ppm: float = 0.0

    # ADC
    rms_lsb: float = 32.0
    dc_lsb: tuple = (0.0, 0.0, 0.0, 0.0)


@dataclasses.dataclass
class ChannelOutput:
    lanes: np.ndarray        # (4, 2 * symbols) int8, order xi xq yi yq
    tx_symbols: np.ndarray   # (2, symbols) complex, unit mean energy
    tx_values: np.ndarray    # (2, symbols) per-symbol bit values
    tx_quads: np.ndarray     # (2, symbols) absolute quadrants
    tx_bits: np.ndarray      # (2, symbols * bits per symbol) payload bits
    angles: np.ndarray       # section rotation angles, radians
    scale: float             # LSB per unit of symbol amplitude
    clipped: float           # fraction of lane samples at the ADC limits
    config: ChannelConfig


# -----------------------------------------------------------------------------
# Filters
# -----------------------------------------------------------------------------

def rrc_taps(rolloff, span, sps=2):
    """Root raised cosine, 2 * span * sps / 2 + 1 taps, unit energy."""
    t = np.arange(-span * sps // 2, span * sps // 2 + 1) / sps
    h = np.zeros(t.size)
    beta = rolloff
    for i, ti in enumerate(t):
        if abs(ti) < 1e-12:
            h[i] = 1.0 + beta * (4.0 / np.pi - 1.0)
        elif beta > 0 and abs(abs(4.0 * beta * ti) - 1.0) < 1e-9:
            h[i] = (beta / np.sqrt(2.0)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                            + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            num = np.sin(np.pi * ti * (1 - beta)) + 4 * beta * ti * np.cos(np.pi * ti * (1 + beta))
            den = np.pi * ti * (1 - (4 * beta * ti) ** 2)
            h[i] = num / den
    return h / np.sqrt(np.sum(h ** 2))


def lagrange_taps(delay, taps):
    """Lagrange fractional-delay FIR, h[n] = prod over k != n of (D - k) / (n - k)."""
    h = np.ones(taps)
    for n in range(taps):
        for k in range(taps):
            if k != n:
                h[n] *= (delay - k) / (n - k)
    return h


def interpolate(x, times, half=24, beta=8.0):
    """Kaiser-windowed sinc interpolation of x at fractional sample times.

    x may stack several signals on its leading axes, which then share the
    weights of one set of times.
    """
    times = np.asarray(times, dtype=float)
    size = x.shape[-1]
    out = np.zeros(x.shape[:-1] + (times.size,), dtype=x.dtype)
    offsets = np.arange(-half + 1, half + 1)
    chunk = 4096
    for start in range(0, times.size, chunk):
        t = times[start:start + chunk]
        base = np.floor(t).astype(np.int64)
        frac = t - base
        dist = frac[:, None] - offsets[None, :]
        weight = np.sinc(dist) * special.i0(beta * np.sqrt(np.clip(1.0 - (dist / half) ** 2, 0.0, None))) / special.i0(beta)
        index = base[:, None] + offsets[None, :]
        if index.min() >= 0 and index.max() < size:
            samples = x[..., index]
        else:
            valid = (index >= 0) & (index < size)
            samples = np.where(valid, x[..., np.clip(index, 0, size - 1)], 0)
        out[..., start:start + chunk] = np.einsum("ij,...ij->...i", weight, samples)
    return out


def dispersion_spread(d_ps_nm, sample_rate):
    """Samples of delay between the band edges of a dispersed signal."""
    return abs(d_ps_nm) * 1e-3 * WAVELENGTH_M ** 2 * sample_rate ** 2 / LIGHT_SPEED


def disperse(x, d_ps_nm, sample_rate):
    """Quadratic spectral phase of the line, applied to the whole record at once."""
    f = np.fft.fftfreq(x.size, 1.0 / sample_rate)
    turn = np.pi * WAVELENGTH_M ** 2 * (d_ps_nm * 1e-3) * f ** 2 / LIGHT_SPEED
    return np.fft.ifft(np.fft.fft(x) * np.exp(1j * turn))


# -----------------------------------------------------------------------------
# Waveplate model
# -----------------------------------------------------------------------------

def rotate(x, y, angle):
    """Real rotation [[c, s], [-s, c]] applied to the field (x, y)."""
    c = np.cos(angle)
    s = np.sin(angle)
    return c * x + s * y, -s * x + c * y


def waveplate(x, y, angles, dgd, taps=5, step_angle=None, step_sample=None):
    """Concatenated sections, each a differential delay then a rotation.

    Every section adds a common delay of (taps - 1) / 2 samples, which the
    caller removes. The center section rotates by an extra step_angle from
    sample step_sample of its own input on.
    """
    base = (taps - 1) / 2.0
    h_fast = lagrange_taps(base - dgd / 2.0, taps)
    h_slow = lagrange_taps(base + dgd / 2.0, taps)
    center = len(angles) // 2
    for index, angle in enumerate(angles):
        x = np.convolve(x, h_slow)[:x.size]
        y = np.convolve(y, h_fast)[:y.size]
        if index == center and step_angle:
            theta = np.full(x.size, angle)
            theta[step_sample + int(base) * (index + 1):] += step_angle
            x, y = rotate(x, y, theta)
        else:
            x, y = rotate(x, y, angle)
    return x, y


# -----------------------------------------------------------------------------
# Generator
# -----------------------------------------------------------------------------

def format_runs(cfg, pad, total):
    """(first, stop, format) spans of the padded record; the leading padding takes cfg.fmt."""
    edges = [(0, cfg.fmt)] + [(pad + symbol, fmt) for symbol, fmt in sorted(cfg.format_switches)]
    stops = [first for first, _ in edges[1:]] + [total]
    return [(first, stop, fmt) for (first, fmt), stop in zip(edges, stops) if stop > first]


def generate(cfg):
    """Run the channel and return the ADC lanes with the transmitted data."""
    seeds = np.random.SeedSequence(cfg.seed).spawn(4)
    rng_bits, rng_angle, rng_noise, rng_phase = (np.random.default_rng(s) for s in seeds)

    if max(abs(v) for v in (*cfg.skew, cfg.timing_offset)) > 2 * SKEW_MARGIN:
        raise ValueError(f"skew and timing offset are limited to {2 * SKEW_MARGIN} samples")
    pad = (cfg.rrc_span + 16 + math.ceil(cfg.symbols * abs(cfg.clock_ppm) * 1e-6)
           + SKEW_MARGIN + cfg.sections * cfg.lagrange_taps)
    sample_rate = 2.0 * cfg.baud
    if cfg.dispersion_ps_nm:
        # The spectral phase wraps around the record, so both ends get a
        # spread of margin that the kept symbols never reach
        pad += math.ceil(dispersion_spread(cfg.dispersion_ps_nm, sample_rate))
    total = cfg.symbols + 2 * pad
    keep = slice(pad, pad + cfg.symbols)

    # Format runs and their payload bit offsets
    runs = format_runs(cfg, pad, total)
    widths = np.zeros(total, dtype=np.int64)
    for first, stop, fmt in runs:
        widths[first:stop] = bits.BITS_PER_SYMBOL[fmt]
    offsets = np.concatenate(([0], np.cumsum(widths)))

    # Transmit symbols, differential quadrant coding per polarization
    tx_symbols = np.zeros((2, total), dtype=complex)
    tx_values = np.zeros((2, total), dtype=np.int64)
    tx_quads = np.zeros((2, total), dtype=np.int64)
    tx_bits = np.zeros((2, offsets[pad + cfg.symbols] - offsets[pad]), dtype=np.uint8)
    for pol in range(2):
        stream = bits.payload_bits(int(offsets[-1]), rng_bits, cfg.payload)
        quad = 0
        for first, stop, fmt in runs:
            values = bits.pack_symbols(stream[offsets[first]:offsets[stop]], fmt)
            tx_symbols[pol, first:stop], tx_quads[pol, first:stop] = bits.encode(values, fmt, quad)
            tx_values[pol, first:stop] = values
            quad = int(tx_quads[pol, stop - 1])
        tx_bits[pol] = stream[offsets[pad]:offsets[pad + cfg.symbols]]

    # Pulse shaping
    h = rrc_taps(cfg.rolloff, cfg.rrc_span)
    delay = cfg.rrc_span
    up = np.zeros((2, 2 * total), dtype=complex)
    up[:, 0::2] = tx_symbols
    x = np.convolve(up[0], h)[:2 * total]
    y = np.convolve(up[1], h)[:2 * total]

    # Fiber
    if cfg.angles is not None:
        angles = np.asarray(cfg.angles, dtype=float)
    else:
        angles = rng_angle.uniform(-np.pi, np.pi, cfg.sections)
    if angles.size:
        step_sample = None
        if cfg.step_symbol is not None:
            step_sample = 2 * (cfg.step_symbol + pad) + delay
        x, y = waveplate(x, y, angles, cfg.dgd, cfg.lagrange_taps,
                         np.deg2rad(cfg.step_deg), step_sample)
        delay += angles.size * (cfg.lagrange_taps - 1) // 2
    elif cfg.step_symbol is not None:
        raise ValueError("a rotation step needs at least one section")
    if cfg.coupling_deg is not None:
        x, y = rotate(x, y, np.deg2rad(cfg.coupling_deg))
    if cfg.dispersion_ps_nm:
        x = disperse(x, cfg.dispersion_ps_nm, sample_rate)
        y = disperse(y, cfg.dispersion_ps_nm, sample_rate)

    # Noise, per symbol energy 1
    if cfg.snr_db is not None:
        sigma = np.sqrt(10.0 ** (-cfg.snr_db / 10.0) / 2.0)
        noise = rng_noise.normal(0.0, sigma, (4, x.size))
        x = x + noise[0] + 1j * noise[1]
        y = y + noise[2] + 1j * noise[3]

    # Local oscillator
    sample_time = 1.0 / sample_rate
    phase = (2.0 * np.pi * cfg.freq_offset_hz * sample_time * np.arange(x.size)
             + cfg.carrier_phase_rad)
    if cfg.linewidth_hz > 0:
        steps = rng_phase.normal(0.0, np.sqrt(2.0 * np.pi * cfg.linewidth_hz * sample_time), x.size)
        phase = phase + np.cumsum(steps)
    if np.any(phase):
        x = x * np.exp(1j * phase)
        y = y * np.exp(1j * phase)

    # Receiver filter
    if cfg.rx_filter:
        x = np.convolve(x, h)[:x.size]
        y = np.convolve(y, h)[:y.size]
        delay += cfg.rrc_span

    # Lane sampling with skew, timing offset and clock offset
    analog = (x.real, x.imag, y.real, y.imag)
    count = 2 * cfg.symbols
    ratio = 1.0 / (1.0 + cfg.clock_ppm * 1e-6)
    start = 2 * pad + delay - 1
    lanes = np.zeros((4, count))
    for skew in sorted(set(cfg.skew)):
        group = [lane for lane in range(4) if cfg.skew[lane] == skew]
        times = start + np.arange(count) * ratio + cfg.timing_offset - skew
        whole = np.round(times)
        if np.all(np.abs(times - whole) < 1e-12):
            for lane in group:
                lanes[lane] = analog[lane][whole.astype(np.int64)]
        else:
            lanes[group] = interpolate(np.stack([analog[lane] for lane in group]), times)

    # ADC
    scale = cfg.rms_lsb / np.sqrt(np.mean(lanes ** 2))
    levels = np.round(lanes * scale + np.asarray(cfg.dc_lsb, dtype=float)[:, None])
    clipped = float(np.mean((levels < -128) | (levels > 127)))
    lanes = np.clip(levels, -128, 127).astype(np.int8)

    return ChannelOutput(lanes, tx_symbols[:, keep], tx_values[:, keep], tx_quads[:, keep],
                         tx_bits, angles, float(scale), clipped, cfg)


def to_beats(lanes, P):
    """Cut lanes into beats of 2P samples, (4, beats, 2P), dropping a partial beat."""
    lanes = np.asarray(lanes)
    beats = lanes.shape[1] // (2 * P)
    return lanes[:, :beats * 2 * P].reshape(lanes.shape[0], beats, 2 * P)
