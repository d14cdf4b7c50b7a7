# =============================================================================
# nnq_float.py : floating-point twin of the equalizer and carrier recovery
# =============================================================================
"""Floating-point twin of the main path.

The twin keeps the scalings, loop delays and gradient positions of the block
and drops every rounding and saturation, so it gives the error bounds of the
bit-exact model and the reference for the SNR estimate. Every beat is taken
as valid and every configuration value is taken as active from the first
beat. The supervisor is not modelled: its state is ACQUIRE, or TRACK from
the beat given by track_from.
"""

import dataclasses

import numpy as np

import bits

# -----------------------------------------------------------------------------
# Block constants
# -----------------------------------------------------------------------------

NUM_TAPS = 15
CENTER_TAP = 7
HISTORY = NUM_TAPS - 1
TAP_ONE = 256.0
ACC_ONE = TAP_ONE * 1024.0
Y_SHIFT = 7
E_SHIFT = 10
TURN = 65536.0

# Beats between a beat and the first beat that sees its update
DC_DELAY = 4
AGC_DELAY = 6
TAP_DELAY = 16
FREQ_DELAY = 32

# The angle function returns 0 for a zero input, so an empty accumulator turns nothing
ANGLE_OF_ZERO = 0

# Rotation table amplitude, 1023 against a divisor of 1024
ROT_GAIN = 1023.0 / 1024.0

# 16QAM phase search: test phases over a quarter turn and the window in symbols
SEARCH_PHASES = (np.arange(16) - 8) * 1024.0
SEARCH_SPAN = 16

# Register offsets
REG = {
    "CMD": 0x008, "CTRL": 0x040, "INGEST": 0x044, "AGC_TARGET": 0x048,
    "SKEW_XI": 0x050, "SKEW_XQ": 0x054, "SKEW_YI": 0x058, "SKEW_YQ": 0x05C,
    "STEP": 0x060, "R2_QPSK": 0x064, "R2_16QAM": 0x068, "RDE_R1": 0x06C,
    "RDE_R2": 0x070, "RDE_R3": 0x074, "RDE_TH12": 0x078, "RDE_TH23": 0x07C,
    "GRAD_POS0": 0x080, "GRAD_POS1": 0x084, "CR": 0x088,
}


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------

@dataclasses.dataclass
class FloatConfig:
    P: int = 48
    G: int = 8
    B: int = 8
    fmt: str = bits.QPSK

    freeze: bool = False
    cr_bypass: bool = False
    leak_en: bool = False
    dc_en: bool = True
    agc_en: bool = True
    freq_en: bool = True

    dc_shift: int = 12
    agc_shift: int = 9
    agc_gain: int = 256
    agc_target: int = 1024
    skew: tuple = (0, 0, 0, 0)

    step_acq: int = 6
    step_trk: int = 11
    leak_shift: int = 16

    r2_qpsk: int = 8192
    r2_16qam: int = 10813
    rde_r1: int = 1638
    rde_r2: int = 8192
    rde_r3: int = 14746
    rde_th12: int = 4915
    rde_th23: int = 11469

    grad_pos: tuple = None
    freq_shift: int = None
    qam_scale: int = 57

    track_from: int = None
    taps: np.ndarray = None
    phase: int = 0

    def __post_init__(self):
        # the reset value of the build, 2^FREQ_SHIFT * P nearest 12,288 symbols
        if self.freq_shift is None:
            self.freq_shift = int(np.floor(np.log2(48 * 256 / self.P) + 0.5))

    def positions(self):
        if self.grad_pos is not None:
            pos = list(self.grad_pos)[:self.G]
        else:
            pos = [j * (self.P // self.G) for j in range(self.G)]
        return np.minimum(np.asarray(pos, dtype=np.int64), self.P - 1)


def register_writes(cfg):
    """APB writes that program cfg into the block, ending with a commit."""
    ctrl = ((cfg.fmt == bits.QAM16) << 0 | cfg.freeze << 1 | cfg.cr_bypass << 2
            | cfg.leak_en << 3 | cfg.dc_en << 4 | cfg.agc_en << 5 | cfg.freq_en << 6)
    pos = list(cfg.grad_pos) if cfg.grad_pos is not None else \
        [j * (cfg.P // cfg.G) for j in range(cfg.G)]
    pos = (pos + [0] * 8)[:8]
    writes = [
        (REG["CTRL"], int(ctrl)),
        (REG["INGEST"], (cfg.agc_gain << 16) | (cfg.agc_shift << 8) | cfg.dc_shift),
        (REG["AGC_TARGET"], cfg.agc_target),
        (REG["STEP"], (cfg.leak_shift << 16) | (cfg.step_trk << 8) | cfg.step_acq),
        (REG["R2_QPSK"], cfg.r2_qpsk),
        (REG["R2_16QAM"], cfg.r2_16qam),
        (REG["RDE_R1"], cfg.rde_r1),
        (REG["RDE_R2"], cfg.rde_r2),
        (REG["RDE_R3"], cfg.rde_r3),
        (REG["RDE_TH12"], cfg.rde_th12),
        (REG["RDE_TH23"], cfg.rde_th23),
        (REG["GRAD_POS0"], pos[0] | pos[1] << 8 | pos[2] << 16 | pos[3] << 24),
        (REG["GRAD_POS1"], pos[4] | pos[5] << 8 | pos[6] << 16 | pos[7] << 24),
        (REG["CR"], (cfg.qam_scale << 8) | cfg.freq_shift),
    ]
    for lane, name in enumerate(("SKEW_XI", "SKEW_XQ", "SKEW_YI", "SKEW_YQ")):
        writes.append((REG[name], cfg.skew[lane]))
    writes.append((REG["CMD"], 1))
    return writes


@dataclasses.dataclass
class FloatResult:
    y: np.ndarray          # (2, beats, P) equalized symbols
    y1: np.ndarray         # (2, beats, P) after frequency removal
    soft: np.ndarray       # (2, beats, P) carrier-recovered symbols
    bits: np.ndarray       # (2, beats, P) hard bit values
    taps: np.ndarray       # (beats, 4, 15) tap set used by each beat, 256 is 1.0
    phase: np.ndarray      # (beats,) sample phase d of each beat
    dc: np.ndarray         # (4, beats) DC estimate subtracted, LSB
    gain: np.ndarray       # (4, beats) gain applied, 1.0 is unity
    dphi: np.ndarray       # (beats,) frequency applied, 2^16 per turn per symbol
    psi: np.ndarray        # (2, beats, P / B) unwrapped sub-block phases
    err_power: np.ndarray  # (beats,) error power of the lock metric


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------

def angle(z):
    """Angle in 2^16 per turn, in (-32768, 32768], with the block's value for 0."""
    z = np.asarray(z, dtype=complex)
    a = np.angle(z) * (TURN / (2.0 * np.pi))
    return np.where(z == 0, ANGLE_OF_ZERO, a)


def rot(z, phi):
    """Rotate z by -phi, phi in 2^16 per turn, with the table gain."""
    return z * np.exp(-2j * np.pi * np.asarray(phi) / TURN) * ROT_GAIN


def wrapq(x):
    return np.mod(x + 8192.0, 16384.0) - 8192.0


def lagrange_skew(value):
    """Integer delay and float coefficients (1.0 is 1024) of a SKEW register."""
    whole = (value >> 8) & 0x1F
    delay = 2.0 + (value & 0xFF) / 256.0
    h = np.ones(5)
    for k in range(5):
        for i in range(5):
            if i != k:
                h[k] *= (delay - i) / (k - i)
    return whole, h * 1024.0


# -----------------------------------------------------------------------------
# Ingest
# -----------------------------------------------------------------------------

def ingest(lanes, cfg):
    """DC removal, gain and skew of the four lanes, (4, beats, S) in."""
    lanes = np.asarray(lanes, dtype=float)
    _, beats, S = lanes.shape
    out = np.zeros_like(lanes)
    dc_used = np.zeros((4, beats))
    gain_used = np.zeros((4, beats))

    dc_after = np.zeros((4, beats))
    gain_after = np.zeros((4, beats))
    dc_state = np.zeros(4)
    gain_state = np.full(4, 256.0 * 256.0)
    gain_fixed = cfg.agc_gain * 256.0

    for b in range(beats):
        dc = dc_after[:, b - DC_DELAY] if b >= DC_DELAY else np.zeros(4)
        if not cfg.dc_en:
            dc = np.zeros(4)
        if cfg.agc_en:
            acc = gain_after[:, b - AGC_DELAY] if b >= AGC_DELAY else np.full(4, 256.0 * 256.0)
        else:
            acc = np.full(4, gain_fixed)

        a_dc = lanes[:, b, :] - dc[:, None] / 256.0
        bsamp = a_dc * (acc[:, None] / 256.0) / 256.0
        out[:, b, :] = bsamp
        dc_used[:, b] = dc / 256.0
        gain_used[:, b] = acc / 65536.0

        if cfg.dc_en:
            total = lanes[:, b, :].sum(axis=1)
            dc_state = dc_state + (total * 256.0 - S * dc_state) / 2.0 ** cfg.dc_shift
        else:
            dc_state = np.zeros(4)
        dc_after[:, b] = dc_state

        if cfg.agc_en:
            power = np.sum(bsamp ** 2, axis=1)
            gain_state = gain_state + (cfg.agc_target * S - power) / 2.0 ** cfg.agc_shift
        else:
            gain_state = np.full(4, gain_fixed)
        gain_after[:, b] = gain_state

    # Skew, an integer delay and a 5-tap Lagrange section per lane
    stream = out.reshape(4, -1)
    skewed = np.zeros_like(stream)
    for lane in range(4):
        whole, h = lagrange_skew(cfg.skew[lane])
        padded = np.concatenate((np.zeros(whole + 4), stream[lane]))
        acc = np.zeros(stream.shape[1])
        for k in range(5):
            acc += h[k] * padded[4 - k:4 - k + stream.shape[1]]
        skewed[lane] = acc / 1024.0
    return skewed.reshape(4, beats, S), dc_used, gain_used


# -----------------------------------------------------------------------------
# Butterfly and adaptation
# -----------------------------------------------------------------------------

def radius(m, cfg, track):
    if cfg.fmt == bits.QPSK:
        return np.full(m.shape, float(cfg.r2_qpsk))
    if not track:
        return np.full(m.shape, float(cfg.r2_16qam))
    return rde_radius(m, cfg)


def rde_radius(m, cfg):
    return np.where(m < cfg.rde_th12, float(cfg.rde_r1),
                    np.where(m < cfg.rde_th23, float(cfg.rde_r2), float(cfg.rde_r3)))


def equalize(c, cfg):
    """Butterfly, error and tap update over all beats, c is (2, beats, S) complex."""
    _, beats, S = c.shape
    P = cfg.P
    pos = cfg.positions()
    d = cfg.phase

    stream = np.concatenate((np.zeros((2, HISTORY), dtype=complex), c.reshape(2, -1)), axis=1)
    k = np.arange(NUM_TAPS)
    rows = 2 * np.arange(P)[:, None] + d - k[None, :] + HISTORY
    grad_rows = 2 * pos[:, None] + d - k[None, :] + HISTORY

    if cfg.taps is not None:
        acc = np.asarray(cfg.taps, dtype=complex).reshape(4, NUM_TAPS) * 1024.0
    else:
        acc = np.zeros((4, NUM_TAPS), dtype=complex)
        acc[0, CENTER_TAP] = ACC_ONE
        acc[3, CENTER_TAP] = ACC_ONE
    initial = acc.copy()
    acc_after = np.zeros((beats, 4, NUM_TAPS), dtype=complex)

    y = np.zeros((2, beats, P), dtype=complex)
    taps = np.zeros((beats, 4, NUM_TAPS), dtype=complex)
    err_power = np.zeros(beats)

    for b in range(beats):
        w = (acc_after[b - TAP_DELAY] if b >= TAP_DELAY else initial) / 1024.0
        taps[b] = w
        base = b * S
        win_x = stream[0, base + rows]
        win_y = stream[1, base + rows]
        yx = (win_x @ w[0] + win_y @ w[1]) / 2.0 ** Y_SHIFT
        yy = (win_x @ w[2] + win_y @ w[3]) / 2.0 ** Y_SHIFT
        y[0, b] = yx
        y[1, b] = yy

        track = cfg.track_from is not None and b >= cfg.track_from
        out = np.stack((yx[pos], yy[pos]))
        m = np.abs(out) ** 2
        e = out * (radius(m, cfg, track) - m) / 2.0 ** E_SHIFT
        if cfg.fmt == bits.QPSK:
            e_metric = e
        else:
            e_metric = out * (rde_radius(m, cfg) - m) / 2.0 ** E_SHIFT
        err_power[b] = np.sum(np.abs(e_metric) ** 2)

        if not cfg.freeze:
            gx = np.conj(stream[0, base + grad_rows])
            gy = np.conj(stream[1, base + grad_rows])
            grad = np.stack((e[0] @ gx, e[0] @ gy, e[1] @ gx, e[1] @ gy))
            step = cfg.step_trk if track else cfg.step_acq
            leak = acc / 2.0 ** cfg.leak_shift if cfg.leak_en else 0.0
            acc = acc - leak + grad / 2.0 ** step
        acc_after[b] = acc

    return y, taps, err_power


# -----------------------------------------------------------------------------
# Carrier recovery and decision
# -----------------------------------------------------------------------------

def nearest_level(x, qs):
    """Nearest of -3QS, -QS, QS, 3QS, the larger one on a tie."""
    return np.where(x >= 2 * qs, 3 * qs, np.where(x >= 0, qs, np.where(x >= -2 * qs, -qs, -3 * qs)))


def freq_gain(P):
    """Gain of the frequency term, 16 at P = 48, so F keeps its headroom at any P."""
    return int(np.floor(np.log2(48 * 256 / P) + 0.5)) - 4


def ring_pair(y, prev, cfg):
    """Pairs of inner or outer ring symbols, which the 16QAM frequency term keeps."""
    def ring(v):
        m = np.abs(v) ** 2
        return (m < cfg.rde_th12) | (m >= cfg.rde_th23)
    return ring(y) & ring(prev)


def freq_sub(P):
    """Symbols per sub-block of the 16QAM frequency term, the largest power
    of two that divides P, at most 16."""
    return min(16, P & -P)


def fine_term(y, y1, last, dphi, cfg):
    """16QAM sub-block term: fourth powers of the NCO-corrected ring symbols
    summed per sub-block, lag products with their imaginary part over L,
    turned by +4 dphi. Returns the term, whether a lag product points
    backward, and the last sub-block sums. The twin has no supervisor and
    takes the equalizer as locked throughout."""
    P = y.shape[1]
    L = freq_sub(P)
    m = np.abs(y) ** 2
    keep = (m < cfg.rde_th12) | (m >= cfg.rde_th23)
    b = np.where(keep, (y1 / ROT_GAIN) ** 4 / 2.0 ** 12 * 1024.0 * ROT_GAIN, 0)
    sums = b.reshape(2, P // L, L).sum(axis=2) / 2.0 ** 15
    prev = np.concatenate((last[:, None], sums[:, :-1]), axis=1)
    t = sums * np.conj(prev)
    r = t.real + 1j * t.imag / L
    q = np.sum(r) * np.exp(2j * np.pi * 4 * dphi / TURN) * 1024.0 * ROT_GAIN / 2.0 ** 16
    return q, bool((t.real < 0).any()), sums[:, -1].copy()


def search_costs(y1, B, qs):
    """16QAM cost of each test phase per sub-block, (phases, 2, P / B), and
    the correlation of each rotated symbol with its nearest point."""
    u = rot(y1[None], SEARCH_PHASES[:, None, None])
    nr = nearest_level(2.0 * u.real, qs)
    ni = nearest_level(2.0 * u.imag, qs)
    dr = 2.0 * u.real - nr
    di = 2.0 * u.imag - ni
    cost = dr * dr + di * di
    corr = u * (nr - 1j * ni)
    shape = (len(SEARCH_PHASES), 2, -1, B)
    return cost.reshape(shape).sum(axis=3), corr.reshape(shape).sum(axis=3)


def recover(y, cfg):
    """Frequency and phase removal of the equalized symbols, (2, beats, P)."""
    _, beats, P = y.shape
    B = cfg.B
    blocks = P // B
    n = np.arange(P)
    qam = cfg.fmt == bits.QAM16
    history = np.zeros((len(SEARCH_PHASES), 2, SEARCH_SPAN // B - 1))
    corr_history = np.zeros((len(SEARCH_PHASES), 2, SEARCH_SPAN // B - 1), dtype=complex)

    y1 = np.zeros_like(y)
    y2 = np.zeros_like(y)
    dphi = np.zeros(beats)
    psi = np.zeros((2, beats, blocks))

    freq = 0j
    freq_after = np.zeros(beats, dtype=complex)
    last = np.zeros(2, dtype=complex)
    sum_last = np.zeros(2, dtype=complex)
    count = 0
    phi0 = 0.0
    psi_prev = np.zeros(2)
    th_prev = np.zeros(2)

    for b in range(beats):
        if cfg.freq_en:
            f_used = freq_after[b - FREQ_DELAY] if b >= FREQ_DELAY else 0j
            dphi[b] = angle(f_used) / 4.0
        phi = phi0 + n * dphi[b]
        phi0 = np.mod(phi0 + P * dphi[b], TURN)

        # Frequency estimate
        prev = np.concatenate((last[:, None], y[:, b, :-1]), axis=1)
        z = y[:, b, :] * np.conj(prev)
        if qam:
            z = z / 2.0 * ring_pair(y[:, b, :], prev, cfg)
        z2 = (z / 2.0 ** 6) ** 2 / 2.0 ** 7
        total = np.sum(z2 ** 2)
        last = y[:, b, -1].copy()

        # 16QAM takes the sub-block term once F has settled on the ring pairs
        y1[:, b] = rot(y[:, b], phi)
        if qam:
            fine, backward, sum_last = fine_term(y[:, b], y1[:, b], sum_last, dphi[b], cfg)
            if count >= 2 ** cfg.freq_shift and not backward:
                total = fine
        if cfg.freq_en:
            freq = freq + (2.0 ** freq_gain(P) * total - freq) / 2.0 ** cfg.freq_shift
            count += 1
        else:
            freq = 0j
            count = 0
        freq_after[b] = freq

        # Phase estimate per sub-block, the 16QAM one over a window of sub-blocks
        if qam:
            cost, corr = search_costs(y1[:, b], B, cfg.qam_scale)
            full = np.concatenate((history, cost), axis=2)
            full_corr = np.concatenate((corr_history, corr), axis=2)
            span = history.shape[2] + 1
            window = sum(full[:, :, k:k + blocks] for k in range(span))
            window_corr = sum(full_corr[:, :, k:k + blocks] for k in range(span))

            # test phase of the smallest cost, refined by the angle of its correlation
            best = np.argmin(window, axis=0)
            chosen = np.take_along_axis(window_corr, best[None], axis=0)[0]
            th = SEARCH_PHASES[best] + angle(chosen)
            history = full[:, :, full.shape[2] - history.shape[2]:]
            corr_history = full_corr[:, :, full_corr.shape[2] - corr_history.shape[2]:]
        else:
            v1 = y1[:, b] ** 2 / 2.0 ** 6
            v = -np.sum((v1 ** 2).reshape(2, blocks, B), axis=2)
            th = angle(v) / 4.0
        diffs = wrapq(np.diff(np.concatenate((th_prev[:, None], th), axis=1), axis=1))
        psi[:, b] = psi_prev[:, None] + np.cumsum(diffs, axis=1)
        psi_prev = np.mod(psi[:, b, -1], TURN)
        th_prev = th[:, -1].copy()

        if cfg.cr_bypass:
            y2[:, b] = y[:, b]
        else:
            y2[:, b] = rot(y1[:, b], np.repeat(psi[:, b], B, axis=1))

    return y1, y2, dphi, psi


def decide(soft, cfg):
    """Hard bits of both polarizations, differential across beats."""
    threshold = float(cfg.qam_scale)
    out = np.zeros(soft.shape, dtype=np.int64)
    for pol in range(2):
        values, _ = bits.decide(soft[pol].reshape(-1), cfg.fmt, 0, threshold)
        out[pol] = values.reshape(soft.shape[1:])
    return out


# -----------------------------------------------------------------------------
# Top level
# -----------------------------------------------------------------------------

def run(lanes, cfg):
    """Run the twin on lanes (4, beats, 2P) or (4, samples), order xi xq yi yq."""
    lanes = np.asarray(lanes, dtype=float)
    S = 2 * cfg.P
    if lanes.ndim == 2:
        beats = lanes.shape[1] // S
        lanes = lanes[:, :beats * S].reshape(4, beats, S)
    if lanes.shape[2] != S:
        raise ValueError(f"beats of {lanes.shape[2]} samples, expected {S}")

    c, dc, gain = ingest(lanes, cfg)
    cx = c[0] + 1j * c[1]
    cy = c[2] + 1j * c[3]
    y, taps, err_power = equalize(np.stack((cx, cy)), cfg)
    y1, soft, dphi, psi = recover(y, cfg)
    hard = decide(soft, cfg)
    phase = np.full(y.shape[1], cfg.phase)
    return FloatResult(y, y1, soft, hard, taps, phase, dc, gain, dphi, psi, err_power)


# -----------------------------------------------------------------------------
# SNR estimate
# -----------------------------------------------------------------------------

def evm_snr_db(soft, fmt=bits.QPSK):
    """Decision-directed SNR of soft symbols, in dB."""
    soft = np.asarray(soft).reshape(-1)
    if fmt == bits.QPSK:
        amp = np.mean(np.abs(np.concatenate((soft.real, soft.imag))))
        ideal = amp * (np.sign(soft.real) + 1j * np.sign(soft.imag))
    else:
        unit = np.sqrt(np.mean(np.abs(soft) ** 2) / 10.0)
        grid = lambda v: np.clip(2.0 * np.floor(v / (2.0 * unit)) + 1.0, -3.0, 3.0) * unit
        ideal = grid(soft.real) + 1j * grid(soft.imag)
    noise = np.mean(np.abs(soft - ideal) ** 2)
    return float(10.0 * np.log10(np.mean(np.abs(ideal) ** 2) / noise))


def window_snr_db(soft, fmt=bits.QPSK, qam_scale=57):
    """SNR estimate of one polarization over a window, in dB.

    This is the block's estimator in floating point: decision power over
    error-vector power, with the QPSK scale taken as the mean absolute
    component of the window and the 16QAM levels at QAM_SCALE / 2 and
    3 QAM_SCALE / 2.
    """
    soft = np.asarray(soft)
    if soft.ndim and soft.shape[-1] == 2 and not np.iscomplexobj(soft):
        soft = soft[..., 0] + 1j * soft[..., 1]
    v = np.abs(np.concatenate((soft.real.ravel(), soft.imag.ravel()))).astype(float)
    if fmt == bits.QPSK:
        scale = np.mean(v)
        decision = scale * scale
        error = np.mean(v * v) - decision
    else:
        level = np.where(v >= qam_scale, 3.0 * qam_scale, float(qam_scale))
        decision = np.mean(level * level)
        error = np.mean((2.0 * v - level) ** 2)
    if decision <= 0:
        return -np.inf
    if error <= 0:
        return np.inf
    return float(10.0 * np.log10(decision / error))
