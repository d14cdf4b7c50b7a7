# =============================================================================
# nnq_model.py : bit-exact cycle model of Nnewi-EQ
# =============================================================================

import math

import numpy as np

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
RING            = 64
TAPS_HISTORY    = 4096

# Stage offsets from the arrival cycle
OFS_DC_READ     = 1
OFS_GAIN_READ   = 2
OFS_DC_UPDATE   = 4
OFS_GAIN_UPDATE = 7
OFS_BUTTERFLY   = 7
OFS_ERROR       = 14
OFS_TAP_UPDATE  = 23
OFS_FREQ_SOURCE = 8

CORDIC_ANGLES   = np.array([8192, 4836, 2555, 1297, 651, 326, 163, 81,
                            41, 20, 10, 5, 3, 1], dtype=np.int64)
CORDIC_LIST     = CORDIC_ANGLES.tolist()
LAGRANGE_RECIP  = (10923, -43691, 65536, -43691, 10923)

ROT_COS = np.array([round(1023 * math.cos(2 * math.pi * i / 1024)) for i in range(1024)],
                   dtype=np.int64)
ROT_SIN = np.array([round(1023 * math.sin(2 * math.pi * i / 1024)) for i in range(1024)],
                   dtype=np.int64)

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
REG_SNAP_TAP    = 0x400
REG_SNAP_PHASE  = 0x500
REG_LOAD_TAP    = 0x800
REG_LOAD_PHASE  = 0x900

CMD_COMMIT      = 1 << 0
CMD_SNAPSHOT    = 1 << 1
CMD_TAP_LOAD    = 1 << 2

# Shadowed registers and their defined bits
SHADOW_MASKS = {
    REG_CTRL:       0x0000007F,
    REG_INGEST:     0x0FFF1F1F,
    REG_AGC_TARGET: 0x0000FFFF,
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
    REG_CR:         0x0000000F,
}

SKEW_REGS = (REG_SKEW_XI, REG_SKEW_XQ, REG_SKEW_YI, REG_SKEW_YQ)


def shadow_reset_values(P, G):
    pos = [j * (P // G) if j < G else 0 for j in range(GRAD_MAX)]
    pos0 = pos[0] | (pos[1] << 8) | (pos[2] << 16) | (pos[3] << 24)
    pos1 = pos[4] | (pos[5] << 8) | (pos[6] << 16) | (pos[7] << 24)
    return {
        REG_CTRL:       0x70,
        REG_INGEST:     (256 << 16) | (12 << 8) | 10,
        REG_AGC_TARGET: 1024,
        REG_SKEW_XI:    0,
        REG_SKEW_XQ:    0,
        REG_SKEW_YI:    0,
        REG_SKEW_YQ:    0,
        REG_STEP:       (16 << 16) | (11 << 8) | 8,
        REG_R2_QPSK:    8192,
        REG_R2_16QAM:   10813,
        REG_RDE_R1:     1638,
        REG_RDE_R2:     8192,
        REG_RDE_R3:     14746,
        REG_RDE_TH12:   4915,
        REG_RDE_TH23:   11469,
        REG_GRAD_POS0:  pos0,
        REG_GRAD_POS1:  pos1,
        REG_CR:         4,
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
                 "dc_shift", "agc_shift", "agc_gain", "agc_target", "skew",
                 "step_acq", "step_trk", "leak_shift", "r2_qpsk", "r2_16qam",
                 "rde_r1", "rde_r2", "rde_r3", "rde_th12", "rde_th23",
                 "grad_pos", "freq_shift")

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

# =============================================================================
# Beat record
# =============================================================================


class Beat:
    __slots__ = ("t", "valid", "raw", "sum", "fmt", "pos", "skew_int", "skew_coef",
                 "freq_source", "a_dc", "bsamp", "power", "c", "window", "taps", "d",
                 "y", "e", "errpow", "freq_term", "soft", "bits", "dphi", "theta", "psi")

    def __init__(self, t, valid):
        self.t = t
        self.valid = valid
        self.taps = None
        self.soft = None
        self.bits = None

# =============================================================================
# Model
# =============================================================================


class NnqModel:

    def __init__(self, P=48, G=8, B=8, en_16qam=True, en_prbs=True):
        if P % B or P > 63 or G > GRAD_MAX or G > P:
            raise ValueError("unsupported build")
        self.P = P
        self.S = 2 * P
        self.G = G
        self.B = B
        self.en_16qam = bool(en_16qam)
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
        self._pending = False
        self._status_setup = 0
        self._commit_ops = []
        self._irq_raw = 0
        self._irq_enable = 0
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
        self._theta_prev = np.zeros(2, dtype=np.int64)
        self._psi_prev = np.zeros(2, dtype=np.int64)
        self._quad_last = np.zeros(2, dtype=np.int64)

        self._beats = {}
        self._taps_log = {}

    # -------------------------------------------------------------------------
    # State access for tests
    # -------------------------------------------------------------------------

    @property
    def in_reset(self):
        return self._reset_hold > 0

    @property
    def dc_state(self):
        """D of the four lanes in force in the current cycle."""
        return self._dc.copy()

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
                    REG_IRQ_ENABLE, REG_IRQ_RAW, REG_SNAP_PHASE, REG_LOAD_PHASE):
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
        if reg == REG_STATUS:
            # read data is taken in the setup phase, one cycle before this access
            return int(self._status_setup), False
        if reg == REG_IRQ_STATUS:
            return self._irq_raw & self._irq_enable, False
        if reg == REG_IRQ_ENABLE:
            return self._irq_enable, False
        if reg == REG_IRQ_RAW:
            return self._irq_raw, False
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

        # shadowed configuration
        if reg in SHADOW_MASKS:
            value = ((self._shadow[reg] & ~mask) | (data & mask)) & SHADOW_MASKS[reg]
            if reg == REG_CTRL and (value & 1) and not self.en_16qam:
                return True
            self._shadow[reg] = value
            return False

        # commands act inside the step of this cycle
        if reg == REG_CMD:
            if data & mask & 7:
                self._commit_ops.append((data & mask & 7, dict(self._shadow)))
            return False

        if reg == REG_IRQ_STATUS:
            self._irq_raw &= ~(data & mask) & 0xFF
            return False
        if reg == REG_IRQ_ENABLE:
            self._irq_enable = ((self._irq_enable & ~mask) | (data & mask)) & 0xFF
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
        self._status_setup = int(self._pending)
        ops = self._commit_ops
        self._commit_ops = []

        if self._reset_hold:
            self._reset_hold -= 1
            self.cycle += 1
            return self._idle_output(False)

        cfg = self._cfg
        beats = self._beats
        self._freq_hist[t % RING] = self._freq

        # ingest reads
        beat = beats.get(t - OFS_DC_READ)
        if beat is not None and beat.valid:
            self._dc_remove(beat)
        beat = beats.get(t - OFS_GAIN_READ)
        if beat is not None and beat.valid:
            self._gain_and_skew(beat)

        # snapshot of the bank as it stands in this cycle, W(t - 8), before
        # this cycle's tap write (APB spacing keeps a load out of cycle t - 1)
        for bits, _ in ops:
            if bits & CMD_SNAPSHOT:
                self._snap_taps = self._acc >> ACC_FRAC
                self._snap_d = self._d

        # tap write of this cycle, then the butterfly read of W(t - 7)
        tap_beat = beats.get(t - OFS_TAP_UPDATE)
        if tap_beat is not None and tap_beat.valid:
            self._tap_update(tap_beat, cfg)
        bf_beat = beats.get(t - OFS_BUTTERFLY)
        if bf_beat is not None:
            taps = self._acc >> ACC_FRAC
            bf_beat.taps = taps
            bf_beat.d = self._d
            self._taps_log[t - OFS_BUTTERFLY] = (taps, self._d)
            if bf_beat.valid:
                self._butterfly(bf_beat, taps, self._d)

        # tap load
        for bits, _ in ops:
            if bits & CMD_TAP_LOAD:
                self._acc = self._load_taps << ACC_FRAC
                self._d = self._load_d
                self._discard_before = t - 6

        # error, carrier recovery and decision
        beat = beats.get(t - OFS_ERROR)
        if beat is not None and beat.valid:
            self._error(beat, cfg)
            self._carrier(beat, cfg)

        # loop state writes
        self._update_dc(beats.get(t - OFS_DC_UPDATE), cfg)
        self._update_gain(beats.get(t - OFS_GAIN_UPDATE), cfg)
        self._update_freq(tap_beat, cfg)

        # arrival
        activate = self._arrive(t, valid, xi, xq, yi, yq)

        # commits land after the arrival so that a beat never activates a commit of its own cycle
        for bits, shadow in ops:
            if bits & CMD_COMMIT:
                self._staging = shadow
                self._pending = True
        if activate is not None:
            self._cfg = Config(activate)

        # output
        out = beats.pop(t - LATENCY, None)
        # keep W(t) long enough for a snapshot read back over APB
        if not self.log_enabled and t % RING == 0:
            for old in [key for key in self._taps_log if key < t - TAPS_HISTORY]:
                del self._taps_log[old]
        self.cycle += 1
        if out is None or not out.valid:
            return self._idle_output(self._irq())
        return {"valid": True, "soft": out.soft, "bits": out.bits, "ted": 0,
                "ted_valid": False, "irq": self._irq()}

    def _irq(self):
        return bool(self._irq_raw & self._irq_enable)

    def _idle_output(self, irq):
        return {"valid": False,
                "soft": np.zeros((2, self.P, 2), dtype=np.int64),
                "bits": np.zeros((2, self.P), dtype=np.int64),
                "ted": 0, "ted_valid": False, "irq": irq}

    # -------------------------------------------------------------------------
    # Arrival and tag
    # -------------------------------------------------------------------------

    def _arrive(self, t, valid, xi, xq, yi, yq):
        beat = Beat(t, bool(valid))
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

    def _update_dc(self, beat, cfg):
        if not cfg.dc_en:
            self._dc = np.zeros(NUM_LANES, dtype=np.int64)
        elif beat is not None and beat.valid:
            self._dc = sat(self._dc + ((beat.sum * 256 - self.S * self._dc) >> cfg.dc_shift), 16)

    def _update_gain(self, beat, cfg):
        if not cfg.agc_en:
            self._gain = np.full(NUM_LANES, cfg.agc_gain * 256, dtype=np.int64)
        elif beat is not None and beat.valid:
            delta = (cfg.agc_target * self.S - beat.power) >> cfg.agc_shift
            self._gain = usat(self._gain + delta, 20)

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

    def _error(self, beat, cfg):
        ysel = beat.y[:, beat.pos, :]
        yr = ysel[:, :, 0]
        yi = ysel[:, :, 1]
        m = yr * yr + yi * yi

        # ACQUIRE is the only supervisor state of this release
        radius = cfg.r2_qpsk if beat.fmt == 0 else cfg.r2_16qam
        e = np.empty_like(ysel)
        e[:, :, 0] = sat(rnd(yr * (radius - m), 10), 12)
        e[:, :, 1] = sat(rnd(yi * (radius - m), 10), 12)
        beat.e = e

        # error power, radius-directed for 16QAM
        if beat.fmt == 0:
            ep = e
        else:
            r = np.where(m < cfg.rde_th12, cfg.rde_r1,
                         np.where(m < cfg.rde_th23, cfg.rde_r2, cfg.rde_r3))
            ep = np.empty_like(ysel)
            ep[:, :, 0] = sat(rnd(yr * (r - m), 10), 12)
            ep[:, :, 1] = sat(rnd(yi * (r - m), 10), 12)
        beat.errpow = int((ep * ep).sum())

    def _tap_update(self, beat, cfg):
        if cfg.freeze:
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

        step = cfg.step_acq
        delta = rnd(g, step)
        leak = (self._acc >> cfg.leak_shift) if cfg.leak_en else 0
        self._acc = sat(self._acc - leak + delta, 20)

    # -------------------------------------------------------------------------
    # Carrier recovery and decision
    # -------------------------------------------------------------------------

    def _carrier(self, beat, cfg):
        P, B = self.P, self.B
        y = beat.y
        yr = y[:, :, 0]
        yi = y[:, :, 1]

        # fourth-power frequency term
        pr = np.concatenate((self._y_last[:, 0:1], yr[:, :-1]), axis=1)
        pi = np.concatenate((self._y_last[:, 1:2], yi[:, :-1]), axis=1)
        self._y_last = y[:, -1, :].copy()
        z1r = sat(rnd(yr * pr + yi * pi, 6), 10)
        z1i = sat(rnd(yi * pr - yr * pi, 6), 10)
        s_r, s_i = cmul(z1r, z1i, z1r, z1i)
        z2r = sat(rnd(s_r, 7), 10)
        z2i = sat(rnd(s_i, 7), 10)
        z4r, z4i = cmul(z2r, z2i, z2r, z2i)
        beat.freq_term = np.array([z4r.sum(), z4i.sum()], dtype=np.int64)

        # NCO
        if cfg.freq_en:
            dphi = _angle_scalar(int(beat.freq_source[0]), int(beat.freq_source[1])) >> 2
        else:
            dphi = 0
        beat.dphi = dphi
        phi = wrap(self._phi0 + np.arange(P, dtype=np.int64) * dphi, 16)
        self._phi0 = int(wrap(self._phi0 + P * dphi, 16))
        y1r, y1i = rotate(yr, yi, phi[None, :])

        # Viterbi-Viterbi phase per sub-block
        v1r = sat(rnd(y1r * y1r - y1i * y1i, 6), 10)
        v1i = sat(rnd(2 * y1r * y1i, 6), 10)
        v2r, v2i = cmul(v1r, v1i, v1r, v1i)
        vr = -v2r.reshape(2, P // B, B).sum(axis=2)
        vi = -v2i.reshape(2, P // B, B).sum(axis=2)
        theta = angle(vr, vi) >> 2

        # unwrap against the last sub-block of the previous valid beat
        prev = np.concatenate((self._theta_prev[:, None], theta[:, :-1]), axis=1)
        steps = wrap_quarter(theta - prev)
        psi = wrap(self._psi_prev[:, None] + np.cumsum(steps, axis=1), 16)
        self._theta_prev = theta[:, -1].copy()
        self._psi_prev = psi[:, -1].copy()
        beat.theta = theta
        beat.psi = psi

        # second rotation
        if cfg.cr_bypass:
            y2r, y2i = yr, yi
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
        beat.bits = BITS_OF_QUADRANT[(quad - prev_quad) & 3]

        # narrow copies keep long runs small
        if self.log_enabled:
            self.log[beat.t] = {
                "y": beat.y.astype(np.int16), "e": beat.e.astype(np.int16),
                "c": beat.c.astype(np.int16), "bsamp": beat.bsamp.astype(np.int16),
                "taps": beat.taps.astype(np.int16), "d": beat.d, "pos": beat.pos,
                "fmt": beat.fmt, "errpow": beat.errpow, "freq_term": beat.freq_term,
                "dphi": dphi, "theta": theta, "psi": psi,
                "soft": soft.astype(np.int16), "bits": beat.bits.astype(np.int8),
            }

    def _update_freq(self, beat, cfg):
        if not cfg.freq_en:
            self._freq = np.zeros(2, dtype=np.int64)
        elif beat is not None and beat.valid:
            self._freq = wrap(self._freq + ((16 * beat.freq_term - self._freq) >> cfg.freq_shift), 32)
