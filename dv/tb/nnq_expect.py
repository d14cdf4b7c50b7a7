# =============================================================================
# nnq_expect.py : independent expected values for the top-level tests
# =============================================================================

import dataclasses

import numpy as np

# -----------------------------------------------------------------------------
# Fixed numbers
# -----------------------------------------------------------------------------

NUM_TAPS = 15
HIST = NUM_TAPS - 1
SKEW_DELAY = 2
CENTER_TAP = 7
TAP_ONE = 256
ACC_FRAC = 10
LATENCY = 53
LAT_INGEST = 8
D_UPD = 16
LOAD_LEAD = 6
SNAP_LAG = 8

FILTERS = ("wxx", "wxy", "wyx", "wyy")
# output and input polarization of each filter
FILTER_OUT = (0, 0, 1, 1)
FILTER_IN = (0, 1, 0, 1)

QUAD_TO_BITS = np.array([0b00, 0b01, 0b11, 0b10], dtype=np.int64)


# -----------------------------------------------------------------------------
# Integer arithmetic
# -----------------------------------------------------------------------------

def rnd(x, n):
    if n == 0:
        return x
    return (x + (1 << (n - 1))) >> n


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

ID_VALUE = 0x4E4E5101

CMD_COMMIT = 1 << 0
CMD_SNAPSHOT = 1 << 1
CMD_TAP_LOAD = 1 << 2
CMD_RESTART = 1 << 3

CTRL_FMT = 1 << 0
CTRL_FREEZE = 1 << 1
CTRL_CR_BYPASS = 1 << 2
CTRL_LEAK_EN = 1 << 3
CTRL_DC_EN = 1 << 4
CTRL_AGC_EN = 1 << 5
CTRL_FREQ_EN = 1 << 6

ADDR = {
    "ID":           0x000,
    "BUILD":        0x004,
    "CMD":          0x008,
    "STATUS":       0x00C,
    "IRQ_STATUS":   0x010,
    "IRQ_ENABLE":   0x014,
    "IRQ_RAW":      0x018,
    "CTRL":         0x040,
    "INGEST":       0x044,
    "AGC_TARGET":   0x048,
    "LOS_CTRL":     0x04C,
    "SKEW_XI":      0x050,
    "SKEW_XQ":      0x054,
    "SKEW_YI":      0x058,
    "SKEW_YQ":      0x05C,
    "STEP":         0x060,
    "R2_QPSK":      0x064,
    "R2_16QAM":     0x068,
    "RDE_R1":       0x06C,
    "RDE_R2":       0x070,
    "RDE_R3":       0x074,
    "RDE_TH12":     0x078,
    "RDE_TH23":     0x07C,
    "GRAD_POS0":    0x080,
    "GRAD_POS1":    0x084,
    "CR":           0x088,
    "SUP_CTRL":     0x0A0,
    "LOCK_TH":      0x0A4,
    "UNLOCK_TH":    0x0A8,
    "SUP_TH":       0x0AC,
    "NORM_MAX":     0x0B0,
    "NORM_MIN":     0x0B4,
    "PWR_MIN":      0x0B8,
    "DISP_LIM":     0x0BC,
    "CNT_LOCK":     0x0C0,
    "CNT_UNLOCK":   0x0C4,
    "CNT_REBUILD":  0x0C8,
    "CNT_RECENTER": 0x0CC,
    "CNT_RST_DIV":  0x0D0,
    "CNT_RST_TMO":  0x0D4,
    "CNT_RST_SW":   0x0D8,
    "DEC_LIM":      0x0DC,
    "SUP_ERR":      0x0E0,
    "SNR_CTRL":     0x100,
    "SNR_X":        0x104,
    "SNR_Y":        0x108,
    "TED_CTRL":     0x110,
    "TED_WORD":     0x114,
    "TED_INTEG":    0x118,
    "PRBS_CTRL":    0x120,
    "PRBS_STATUS":  0x124,
    "PRBS_ERR_X":   0x128,
    "PRBS_ERR_Y":   0x12C,
    "SNAP_TAP":     0x400,
    "SNAP_PHASE":   0x500,
    "LOAD_TAP":     0x800,
    "LOAD_PHASE":   0x900,
}

SKEW_REGS = ("SKEW_XI", "SKEW_XQ", "SKEW_YI", "SKEW_YQ")


@dataclasses.dataclass
class Reg:
    name: str
    addr: int
    kind: str
    reset: int
    mask: int


def build_word(P, G, B, en_16qam, en_prbs):
    return P | (G << 8) | (B << 12) | (int(en_16qam) << 16) | (int(en_prbs) << 17) | (NUM_TAPS << 20)


def grad_pos_reset(P, G):
    pos = [j * (P // G) if j < G else 0 for j in range(8)]
    word0 = sum(pos[j] << (8 * j) for j in range(4))
    word1 = sum(pos[4 + j] << (8 * j) for j in range(4))
    return word0, word1


def freq_shift_reset(P):
    """Whole exponent nearest, on a log scale, to 2^8 * 48 / P."""
    return int(np.floor(np.log2(48 * 256 / P) + 0.5))


def reg_table(P, G, B, en_16qam=True, en_prbs=True):
    """Scalar registers with reset value and readable field mask."""
    gp0, gp1 = grad_pos_reset(P, G)
    r2_mask = (1 << 20) - 1
    table = [
        Reg("ID",           0x000, "RO",  ID_VALUE, 0),
        Reg("BUILD",        0x004, "RO",  build_word(P, G, B, en_16qam, en_prbs), 0),
        Reg("CMD",          0x008, "WO",  0, 0),
        Reg("STATUS",       0x00C, "RO",  0, 0),
        Reg("IRQ_STATUS",   0x010, "W1C", 0, 0),
        Reg("IRQ_ENABLE",   0x014, "RW",  0, 0x1FF),
        Reg("IRQ_RAW",      0x018, "RO",  0, 0),
        Reg("CTRL",         0x040, "RW",  0x70, 0x7F),
        Reg("INGEST",       0x044, "RW",  (256 << 16) | (9 << 8) | 12, 0x0FFF1F1F),
        Reg("AGC_TARGET",   0x048, "RW",  1024, 0xFFFF),
        Reg("LOS_CTRL",     0x04C, "RW",  (16 << 16) | 1, 0xFFFFFFFF),
        Reg("SKEW_XI",      0x050, "RW",  0, 0x1FFF),
        Reg("SKEW_XQ",      0x054, "RW",  0, 0x1FFF),
        Reg("SKEW_YI",      0x058, "RW",  0, 0x1FFF),
        Reg("SKEW_YQ",      0x05C, "RW",  0, 0x1FFF),
        Reg("STEP",         0x060, "RW",  (16 << 16) | (11 << 8) | 6, 0x1F1F1F),
        Reg("R2_QPSK",      0x064, "RW",  8192, r2_mask),
        Reg("R2_16QAM",     0x068, "RW",  10813, r2_mask),
        Reg("RDE_R1",       0x06C, "RW",  1638, r2_mask),
        Reg("RDE_R2",       0x070, "RW",  8192, r2_mask),
        Reg("RDE_R3",       0x074, "RW",  14746, r2_mask),
        Reg("RDE_TH12",     0x078, "RW",  4915, r2_mask),
        Reg("RDE_TH23",     0x07C, "RW",  11469, r2_mask),
        Reg("GRAD_POS0",    0x080, "RW",  gp0, 0x3F3F3F3F),
        Reg("GRAD_POS1",    0x084, "RW",  gp1, 0x3F3F3F3F),
        Reg("CR",           0x088, "RW",  (57 << 8) | freq_shift_reset(P), 0xFF0F),
        Reg("SUP_CTRL",     0x0A0, "RW",  (64 << 16) | (3 << 8) | 0x17, 0xFFFF0F1F),
        Reg("LOCK_TH",      0x0A4, "RW",  1200000, 0xFFFFFFFF),
        Reg("UNLOCK_TH",    0x0A8, "RW",  2000000, 0xFFFFFFFF),
        Reg("SUP_TH",       0x0AC, "RW",  (12 << 16) | (16 << 8) | 128, 0xFFFFFF),
        Reg("NORM_MAX",     0x0B0, "RW",  524288, 0x0FFFFFFF),
        Reg("NORM_MIN",     0x0B4, "RW",  32768, 0x0FFFFFFF),
        Reg("PWR_MIN",      0x0B8, "RW",  16384, 0xFFFFFFFF),
        Reg("DISP_LIM",     0x0BC, "RW",  (100 << 24) | (94 << 16) | (84 << 8) | 77, 0xFFFFFFFF),
        Reg("CNT_LOCK",     0x0C0, "RC",  0, 0xFFFF),
        Reg("CNT_UNLOCK",   0x0C4, "RC",  0, 0xFFFF),
        Reg("CNT_REBUILD",  0x0C8, "RC",  0, 0xFFFF),
        Reg("CNT_RECENTER", 0x0CC, "RC",  0, 0xFFFF),
        Reg("CNT_RST_DIV",  0x0D0, "RC",  0, 0xFFFF),
        Reg("CNT_RST_TMO",  0x0D4, "RC",  0, 0xFFFF),
        Reg("CNT_RST_SW",   0x0D8, "RC",  0, 0xFFFF),
        Reg("DEC_LIM",      0x0DC, "RW",  (40 << 8) | 32, 0xFFFF),
        Reg("SUP_ERR",      0x0E0, "RO",  0, 0),
        Reg("SNR_CTRL",     0x100, "RW",  10, 0xF),
        Reg("SNR_X",        0x104, "RO",  0, 0),
        Reg("SNR_Y",        0x108, "RO",  0, 0),
        Reg("TED_CTRL",     0x110, "RW",  (7 << 16) | (0 << 8), 0x1F1F01),
        Reg("TED_WORD",     0x114, "RO",  0, 0),
        Reg("TED_INTEG",    0x118, "RO",  0, 0),
        Reg("PRBS_CTRL",    0x120, "RW",  3 if en_prbs else 0, 0x13 if en_prbs else 0),
        Reg("PRBS_STATUS",  0x124, "RO",  0, 0),
        Reg("PRBS_ERR_X",   0x128, "RC",  0, 0xFFFFFFFF if en_prbs else 0),
        Reg("PRBS_ERR_Y",   0x12C, "RC",  0, 0xFFFFFFFF if en_prbs else 0),
        Reg("LOAD_PHASE",   0x900, "RW",  0, 0x1),
    ]
    return table


def tap_addr(base, filt, k):
    return base + 64 * filt + 4 * k


def tap_word(re, im):
    """LOAD_TAP write data for one complex tap."""
    return ((int(im) & 0x3FF) << 16) | (int(re) & 0x3FF)


def tap_read_word(re, im):
    """SNAP_TAP or LOAD_TAP read data for one complex tap."""
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def unmapped_addresses():
    return [0x01C, 0x020, 0x03C, 0x094, 0x08C, 0x090, 0x09C, 0x0E8, 0x0E4,
            0x0FC, 0x10C, 0x11C, 0x130, 0x3FC,
            0x43C, 0x47C, 0x4BC, 0x4FC, 0x504, 0x5FC, 0x7FC, 0x83C, 0x87C,
            0x8BC, 0x8FC, 0x904, 0xA00, 0xC40, 0xFFC]


def merge_strobe(old, new, strb):
    out = old
    for byte in range(4):
        if strb >> byte & 1:
            out = (out & ~(0xFF << 8 * byte)) | (new & (0xFF << 8 * byte))
    return out & 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Tap sets
# -----------------------------------------------------------------------------

def center_spike():
    """Reset accumulators, shape (4 filters, 15 taps, re/im)."""
    acc = np.zeros((4, NUM_TAPS, 2), dtype=np.int64)
    acc[0, CENTER_TAP, 0] = TAP_ONE << ACC_FRAC
    acc[3, CENTER_TAP, 0] = TAP_ONE << ACC_FRAC
    return acc


def taps_of(acc):
    return acc >> ACC_FRAC


def random_taps(rng, scale):
    """Random 10-bit taps with a center spike plus spread of the given size."""
    taps = rng.integers(-scale, scale + 1, size=(4, NUM_TAPS, 2))
    taps[0, CENTER_TAP, 0] += 200
    taps[3, CENTER_TAP, 0] += 200
    return np.clip(taps, -512, 511).astype(np.int64)


# -----------------------------------------------------------------------------
# Decision
# -----------------------------------------------------------------------------

def quadrants(soft):
    """soft (..., 2) re/im to quadrant 0 to 3."""
    re = soft[..., 0]
    im = soft[..., 1]
    return np.where(im >= 0, np.where(re >= 0, 0, 1), np.where(re >= 0, 3, 2))


def diff_decode(soft_pol, quad_prev):
    """Hard bits of one polarization (P symbols) and its last quadrant."""
    quad = quadrants(soft_pol)
    prev = np.concatenate(([quad_prev], quad[:-1]))
    return QUAD_TO_BITS[(quad - prev) % 4], int(quad[-1])


# -----------------------------------------------------------------------------
# Butterfly, error and tap update with ingest reduced to a 2-sample delay
# -----------------------------------------------------------------------------

class ButterflyRef:
    """Expected soft outputs and taps for DC_EN = AGC_EN = 0, AGC gain 1.0,
    skew 0, CR_BYPASS = 1 and QPSK, computed from the ADC samples alone.

    With adapt set, the CMA update of section 6.4 runs with its loop delay,
    otherwise the taps change only by software loads.
    """

    def __init__(self, P, G, log=None):
        self.P = P
        self.S = 2 * P
        self.G = G
        self.log = log
        self.adapt = False
        self.r2 = 8192
        self.step = 8
        self.leak_shift = None
        self.pos = [j * (P // G) for j in range(G)]
        self.reset()

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------

    def reset(self):
        self.raw_tail = np.zeros((4, HIST + SKEW_DELAY), dtype=np.int64)
        self.acc = center_spike()
        self.phase = 0
        self.quad_prev = [0, 0]
        self.events = []
        self.history = [(-(1 << 60), self.acc.copy(), self.phase)]
        self.discard_before = -(1 << 60)
        self.beats = 0

    def configure(self, adapt=False, r2=8192, step=8, pos=None, leak_shift=None):
        self.adapt = adapt
        self.r2 = r2
        self.step = step
        self.leak_shift = leak_shift
        if pos is not None:
            self.pos = [min(p, self.P - 1) for p in pos[:self.G]]

    def load(self, cycle, taps, phase):
        """TAP_LOAD completed in cycle: loaded set in force from cycle - 6."""
        self.events.append((cycle - LOAD_LEAD, 0, ("load", np.asarray(taps, dtype=np.int64) << ACC_FRAC, phase)))
        self.events.sort(key=lambda e: (e[0], e[1]))

    def _apply_until(self, cycle):
        while self.events and self.events[0][0] <= cycle:
            land, _, event = self.events.pop(0)
            if event[0] == "load":
                self.acc = event[1].copy()
                self.phase = event[2]
                self.discard_before = land
                self.events = [e for e in self.events if e[2][0] != "upd" or e[2][2] >= land]
            elif event[2] >= self.discard_before:
                self.acc = self._accumulate(self.acc, event)
            self.history.append((land, self.acc.copy(), self.phase))
        if len(self.history) > 4096:
            self.history = self.history[-2048:]

    @staticmethod
    def _accumulate(acc, event):
        leak_shift = event[3]
        if leak_shift is not None:
            acc = acc - (acc >> leak_shift)
        return sat(acc + event[1], 20)

    def taps_at(self, cycle):
        """Taps and d of W(cycle), from the events known so far."""
        for land, acc, phase in reversed(self.history):
            if land <= cycle:
                base = (acc, phase)
                break
        else:
            raise ValueError(f"tap history does not reach cycle {cycle}")
        acc, phase = base[0].copy(), base[1]
        discard_before = self.discard_before
        for land, _, event in self.events:
            if land > cycle:
                break
            if event[0] == "load":
                acc, phase = event[1].copy(), event[2]
                discard_before = land
            elif event[2] >= discard_before:
                acc = self._accumulate(acc, event)
        return taps_of(acc), phase

    # -------------------------------------------------------------------------
    # One valid beat
    # -------------------------------------------------------------------------

    def beat(self, cycle, lanes):
        """Process the valid beat of cycle; returns (soft, bits).

        soft is (2 pol, P, 2 re/im) and bits (2 pol, P). Every load that
        reaches this beat must already be known.
        """
        self._apply_until(cycle)
        lanes = np.asarray(lanes, dtype=np.int64)
        stream = np.concatenate((self.raw_tail, lanes), axis=1)
        self.raw_tail = stream[:, -(HIST + SKEW_DELAY):]
        window = stream[:, :HIST + self.S]

        # complex window per input polarization, index 0 is sample -14
        cre = window[0::2]
        cim = window[1::2]

        taps = taps_of(self.acc)
        d = self.phase
        n = np.arange(self.P)[:, None]
        k = np.arange(NUM_TAPS)[None, :]
        idx = HIST + 2 * n + d - k

        v = np.zeros((2, self.P, 2), dtype=np.int64)
        for f in range(4):
            a, b = FILTER_OUT[f], FILTER_IN[f]
            xr = cre[b][idx]
            xi = cim[b][idx]
            wr = taps[f, :, 0][None, :]
            wi = taps[f, :, 1][None, :]
            v[a, :, 0] += (wr * xr - wi * xi).sum(axis=1)
            v[a, :, 1] += (wr * xi + wi * xr).sum(axis=1)
        y = sat(rnd(v, 7), 10)
        soft = sat(y, 8)

        bits = np.zeros((2, self.P), dtype=np.int64)
        for pol in range(2):
            bits[pol], self.quad_prev[pol] = diff_decode(soft[pol], self.quad_prev[pol])

        if self.adapt and cycle >= self.discard_before:
            delta = self._update(y, cre, cim, d)
            self.events.append((cycle + D_UPD, 1, ("upd", delta, cycle, self.leak_shift)))
            self.events.sort(key=lambda e: (e[0], e[1]))
        self.beats += 1
        return soft, bits

    def _update(self, y, cre, cim, d):
        pos = np.array(self.pos)
        ys = y[:, pos, :]
        m = ys[..., 0] ** 2 + ys[..., 1] ** 2
        scale = self.r2 - m
        err = sat(rnd(ys * scale[..., None], 10), 12)

        k = np.arange(NUM_TAPS)[None, :]
        idx = HIST + 2 * pos[:, None] + d - k
        delta = np.zeros((4, NUM_TAPS, 2), dtype=np.int64)
        for f in range(4):
            a, b = FILTER_OUT[f], FILTER_IN[f]
            er = err[a, :, 0][:, None]
            ei = err[a, :, 1][:, None]
            xr = cre[b][idx]
            xi = cim[b][idx]
            g_re = (er * xr + ei * xi).sum(axis=0)
            g_im = (ei * xr - er * xi).sum(axis=0)
            delta[f, :, 0] = rnd(g_re, self.step)
            delta[f, :, 1] = rnd(g_im, self.step)
        return delta
