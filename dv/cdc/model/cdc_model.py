# =============================================================================
# cdc_model.py : cycle-level model of the CD compensator
# =============================================================================

import collections
import dataclasses

import numpy as np

import cdc_math

# =============================================================================
# Constants
# =============================================================================

BLOCK_ID        = 0x4E4ECD01
ENGINE_DELAY    = 8
MON_RESULT_LAG  = 12
SAT_LAG         = 1
GAIN_RESET      = 1024
MON_T_RESET     = 11
MON_SELS        = 16

BETA_W          = 20
GAIN_W          = 11
COEF_W          = 12
STAMP_W         = 8
MON_COUNT_W     = 16
MON_ACC_W       = 48
SAT_W           = 32

SOURCE_RESET    = 0
SOURCE_ENGINE   = 1
SOURCE_SOFTWARE = 2

IRQ_ENGINE      = 1 << 0
IRQ_SWAP        = 1 << 1
IRQ_MONITOR     = 1 << 2
IRQ_SAT         = 1 << 3

CMD_COMMIT      = 1 << 0
CMD_SWAP        = 1 << 1

ADDR = {
    "ID":         0x000,
    "BUILD":      0x004,
    "CMD":        0x008,
    "STATUS":     0x00C,
    "BETA":       0x010,
    "GAIN":       0x014,
    "STG_ADDR":   0x020,
    "STG_DATA":   0x024,
    "ACT_ADDR":   0x028,
    "ACT_DATA":   0x02C,
    "MON_CTRL":   0x030,
    "MON_STATUS": 0x034,
    "MON_X_LO":   0x038,
    "MON_X_HI":   0x03C,
    "MON_Y_LO":   0x040,
    "MON_Y_HI":   0x044,
    "SAT_X":      0x048,
    "SAT_Y":      0x04C,
    "IRQ_STATUS": 0x050,
    "IRQ_ENABLE": 0x054,
    "MON_SEL0":   0x080,
}
MON_SEL_LAST = ADDR["MON_SEL0"] + 4 * (MON_SELS - 1)

NAMES = {addr: name for name, addr in ADDR.items()}
for _sel in range(1, MON_SELS):
    NAMES[ADDR["MON_SEL0"] + 4 * _sel] = f"MON_SEL{_sel}"


def mon_sel_addr(index):
    return ADDR["MON_SEL0"] + 4 * index


# =============================================================================
# Integer helpers
# =============================================================================

def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def strobe_mask(strb):
    return sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)


def merge_strobe(old, data, strb):
    mask = strobe_mask(strb)
    return (old & ~mask & 0xFFFFFFFF) | (data & mask)


def coef_word(re, im):
    return (int(re) & 0xFFF) | ((int(im) & 0xFFF) << 16)


def coef_fields(word):
    return sext(word, COEF_W), sext(word >> 16, COEF_W)


# =============================================================================
# Build
# =============================================================================

@dataclasses.dataclass(frozen=True)
class CdcBuild:
    N: int

    @property
    def M(self):
        return self.N // 4

    @property
    def S(self):
        return 3 * self.N // 8

    @property
    def L(self):
        return self.N.bit_length() - 2

    @property
    def log2n(self):
        return self.N.bit_length() - 1

    @property
    def pair_bits(self):
        return self.log2n - 2

    @property
    def latency(self):
        return 4 * self.L + 8

    @property
    def multiply_lag(self):
        """From the B beat's cycle to the block's multiply cycle."""
        return 2 * self.L + 2

    @property
    def build_word(self):
        return self.log2n | (self.S << 8)


BUILD_SIZES = {"NNQ_CDC_CFG_DEFAULT": 256, "NNQ_CDC_CFG_REDUCED": 32}


# =============================================================================
# Cycle inputs and outputs
# =============================================================================

@dataclasses.dataclass
class ApbPins:
    sel: int = 0
    enable: int = 0
    write: int = 0
    addr: int = 0
    wdata: int = 0
    strb: int = 0


IDLE_PINS = ApbPins()


@dataclasses.dataclass
class CycleOut:
    valid: int = 0
    lanes: np.ndarray = None
    irq: int = 0
    pready: int = 1
    done: bool = False
    write: int = 0
    addr: int = 0
    rdata: int = 0
    slverr: int = 0


@dataclasses.dataclass
class Block:
    index: int
    beat_cycle: int
    multiply: int
    points: tuple
    stamp: int = None


@dataclasses.dataclass
class Window:
    stamp: int
    size: int
    sels: tuple
    first: int
    blocks: int = 0
    acc_x: int = 0
    acc_y: int = 0


# =============================================================================
# Model
# =============================================================================

class CdcModel:
    """Steps once per clock from the first cycle out of reset.

    Cycle 0 is the first cycle in which the block accepts beats and
    transfers. step() takes the inputs presented in a cycle and returns the
    outputs that the block must present in it. The register updates of the
    cycle take effect for the next step.
    """

    def __init__(self, n_fft):
        self.build = CdcBuild(n_fft)
        self.reset_coefs = np.asarray(cdc_math.reset_coefficients(n_fft), dtype=np.int64)
        self.cover = collections.Counter()
        self.reset()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def reset(self):
        b = self.build
        self.cycle = 0

        # framer and pipeline
        self.have_a = False
        self.a_beat = None
        self.a_cycle = None
        self.last_beat = None
        self.overlap = np.zeros((4, b.M), dtype=np.int64)
        self.block_count = 0
        self.multiply_saturated = False
        self.blocks = collections.deque()
        self.out_beats = {}
        self.sat_adds = {}
        self.mon_results = {}

        # engine and bank
        self.commit_cycle = None
        self.run_coefs = None
        self.staging = self.reset_coefs.copy()
        self.active = self.reset_coefs.copy()
        self.pending = False
        self.pending_source = SOURCE_RESET
        self.pending_since = None
        self.source = SOURCE_RESET
        self.swap_count = 0
        self.last_swap = None
        self.last_done = None

        # registers
        self.beta = 0
        self.gain = GAIN_RESET
        self.stg_addr = 0
        self.act_addr = 0
        self.mon_en = 0
        self.mon_t = MON_T_RESET
        self.mon_sel = [(0, 0)] * MON_SELS
        self.mon_count = 0
        self.mon_stamp = 0
        self.mon_x = 0
        self.mon_y = 0
        self.sat_x = 0
        self.sat_y = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.irq_q = 0

        # monitor
        self.window = None
        self.last_multiply = None
        self.pending_place = None

        # APB slave
        self.read_waited = False
        self.read_capture = None

    # -------------------------------------------------------------------------
    # Status as seen during the current cycle
    # -------------------------------------------------------------------------

    @property
    def busy(self):
        x = self.commit_cycle
        return x is not None and x + 1 <= self.cycle <= x + self.build.N + ENGINE_DELAY - 1

    def engine_state(self):
        """Engine state in the current cycle, for cover and test placement."""
        x = self.commit_cycle
        c = self.cycle
        n = self.build.N
        if self.pending:
            return "pending"
        if x is None or c > x + n + ENGINE_DELAY - 1 or c <= x:
            return "idle"
        if c < x + ENGINE_DELAY:
            return "before_write"
        if c == x + n + ENGINE_DELAY - 1:
            return "last_write"
        return "writing"

    def status_word(self):
        return (int(self.busy) | (int(self.pending) << 1) | (self.source << 2)
                | (self.swap_count << 8))

    def multiply_cycles(self):
        """Multiply cycles of the blocks already framed and not yet multiplied."""
        return [blk.multiply for blk in self.blocks]

    def even_half_now(self):
        return bool(self.blocks) and self.blocks[0].multiply == self.cycle

    # -------------------------------------------------------------------------
    # Register reads
    # -------------------------------------------------------------------------

    def mapped(self, addr):
        if addr & 3:
            return False
        return addr in NAMES or ADDR["MON_SEL0"] <= addr <= MON_SEL_LAST

    def read_value(self, addr):
        """(data, slverr) of a read whose data are taken in this cycle."""
        if not self.mapped(addr):
            return 0, 1
        b = self.build
        name = NAMES[addr]
        if name.startswith("MON_SEL"):
            enable, pair = self.mon_sel[int(name[7:])]
            return pair | (enable << 8), 0
        if name == "ACT_DATA":
            re, im = self.active[self.act_addr]
            return coef_word(re, im), 0
        value = {
            "ID":         BLOCK_ID,
            "BUILD":      b.build_word,
            "CMD":        0,
            "STATUS":     self.status_word(),
            "BETA":       self.beta,
            "GAIN":       self.gain,
            "STG_ADDR":   self.stg_addr,
            "STG_DATA":   0,
            "ACT_ADDR":   self.act_addr,
            "MON_CTRL":   self.mon_en | (self.mon_t << 8),
            "MON_STATUS": self.mon_count | (self.mon_stamp << 16),
            "MON_X_LO":   self.mon_x & 0xFFFFFFFF,
            "MON_X_HI":   self.mon_x >> 32,
            "MON_Y_LO":   self.mon_y & 0xFFFFFFFF,
            "MON_Y_HI":   self.mon_y >> 32,
            "SAT_X":      self.sat_x,
            "SAT_Y":      self.sat_y,
            "IRQ_STATUS": self.irq_status,
            "IRQ_ENABLE": self.irq_enable,
        }[name]
        return value, 0

    # -------------------------------------------------------------------------
    # Register writes: decisions in the cycle, effects collected for its end
    # -------------------------------------------------------------------------

    def write_request(self, addr, data, strb, req):
        """Decide a write completing in this cycle; returns slverr."""
        if not self.mapped(addr):
            self.note("refused_unmapped" if addr & 3 == 0 else "refused_misaligned")
            return 1
        b = self.build
        name = NAMES[addr]
        if name == "CMD":
            if not strb & 1:
                self.note("cmd_no_byte0")
                return 0
            bits = data & (CMD_COMMIT | CMD_SWAP)
            if bits == CMD_COMMIT | CMD_SWAP:
                self.note("refused_cmd_both")
                return 1
            if bits & CMD_COMMIT:
                req["commit"] = True
                self.note(f"commit_{self.engine_state()}")
                if self.swap_now():
                    self.note("commit_in_swap_cycle")
            if bits & CMD_SWAP:
                if self.busy or self.pending:
                    self.note_refusal("swap")
                    return 1
                req["swap_request"] = True
            return 0
        if name == "STG_DATA":
            if self.busy or self.pending:
                self.note_refusal("stage")
                return 1
            old = coef_word(*self.staging[self.stg_addr])
            req["stage"] = (self.stg_addr, coef_fields(merge_strobe(old, data, strb)))
            return 0
        if name == "SAT_X":
            req["sat_clear"][0] = True
            return 0
        if name == "SAT_Y":
            req["sat_clear"][1] = True
            return 0
        if name == "IRQ_STATUS":
            req["irq_clear"] = data & strobe_mask(strb) & 0xF
            return 0
        if name.startswith("MON_SEL"):
            index = int(name[7:])
            enable, pair = self.mon_sel[index]
            word = merge_strobe(pair | (enable << 8), data, strb)
            req["regs"].append(("mon_sel", index, (word >> 8 & 1, word & ((1 << b.pair_bits) - 1))))
            req["mon_restart"] = True
            if not strb:
                self.note("mon_restart_without_strobes")
            return 0
        if name == "MON_CTRL":
            word = merge_strobe(self.mon_en | (self.mon_t << 8), data, strb)
            req["regs"].append(("mon_en", None, word & 1))
            req["regs"].append(("mon_t", None, word >> 8 & 0xF))
            req["mon_restart"] = True
            return 0
        fields = {
            "BETA":       ("beta", (1 << BETA_W) - 1),
            "GAIN":       ("gain", (1 << GAIN_W) - 1),
            "STG_ADDR":   ("stg_addr", b.N - 1),
            "ACT_ADDR":   ("act_addr", b.N - 1),
            "IRQ_ENABLE": ("irq_enable", 0xF),
        }
        if name in fields:
            attr, mask = fields[name]
            req["regs"].append((attr, None, merge_strobe(getattr(self, attr), data, strb) & mask))
        return 0

    def note_reset(self):
        """Cover of the state that a reset interrupts."""
        if self.busy:
            self.note("reset_busy")
        if self.pending:
            self.note("reset_pending")
        if self.have_a:
            self.note("reset_held_a")
        if self.blocks or self.out_beats:
            self.note("reset_blocks_in_flight")

    def note_refusal(self, what):
        why = "busy" if self.busy else "pending"
        self.note(f"refused_{what}_{why}")
        if why == "pending" and not self.blocks_in_flight():
            self.note(f"refused_{what}_pending_gap")

    def blocks_in_flight(self):
        return bool(self.blocks) or self.have_a

    def swap_now(self):
        return self.pending and self.even_half_now()

    def note(self, what):
        self.cover[what] += 1

    # -------------------------------------------------------------------------
    # APB slave
    # -------------------------------------------------------------------------

    def apb(self, pins, out, req):
        if not (pins.sel and pins.enable):
            self.read_waited = False
            return
        if pins.write:
            if self.cycle == 0:
                self.note("write_first_cycle")
            out.done = True
            out.write = 1
            out.addr = pins.addr
            out.slverr = self.write_request(pins.addr, pins.wdata, pins.strb, req)
            return
        if not self.read_waited:
            # data are taken in the first access cycle
            out.pready = 0
            self.read_waited = True
            self.read_capture = (pins.addr, *self.read_value(pins.addr))
            if pins.addr == ADDR["ACT_DATA"] and self.swap_now():
                self.note("act_read_at_swap")
            if pins.addr == ADDR["STATUS"] and self.pending and not self.blocks_in_flight():
                self.note("pending_in_gap")
            if self.cycle == 0:
                self.note("read_first_cycle")
            return
        addr, data, slverr = self.read_capture
        self.read_waited = False
        out.done = True
        out.addr = addr
        out.rdata = data
        out.slverr = slverr
        if addr == ADDR["ACT_DATA"]:
            req["act_step"] = True

    # -------------------------------------------------------------------------
    # Datapath of one block, at its multiply cycle
    # -------------------------------------------------------------------------

    def run_block(self, blk, settings):
        b = self.build
        beats = np.zeros((2, 4, b.S), dtype=np.int64)
        sat_counts = np.zeros((2, 2), dtype=np.int64)
        energies = [0, 0]
        for pol in range(2):
            even, odd = cdc_math.forward(blk.points[pol])
            even_y = cdc_math.multiply(even, self.active, False)
            odd_y = cdc_math.multiply(odd, self.active, True)
            if not self.multiply_saturated:
                self.check_multiply_saturation(((even, even_y, False), (odd, odd_y, True)))
            y = cdc_math.inverse(even_y, odd_y)
            beat0, beat1, total = cdc_math.output(y)
            y = np.asarray(y, dtype=np.int64)
            beats[0, 2 * pol] = beat0[:, 0]
            beats[0, 2 * pol + 1] = beat0[:, 1]
            beats[1, 2 * pol] = beat1[:, 0]
            beats[1, 2 * pol + 1] = beat1[:, 1]
            for beat in range(2):
                part = y[b.M + beat * b.S: b.M + (beat + 1) * b.S]
                rounded = (part + 64) >> 7
                sat_counts[beat, pol] = int(np.count_nonzero((rounded < -128) | (rounded > 127)))
            if int(sat_counts[:, pol].sum()) != int(total):
                raise AssertionError(f"block {blk.index}: saturation count {total} of the math "
                                     f"against {int(sat_counts[:, pol].sum())}")
            if settings is not None:
                energies[pol] = int(cdc_math.monitor_energy(even_y, odd_y, settings))
        return beats, sat_counts, energies

    def check_multiply_saturation(self, halves):
        for half, product, odd in halves:
            lanes = self.active[cdc_math.lane_bins(self.build.N, odd)]
            exact = cdc_math.rnd(cdc_math.cmul(np.asarray(half, dtype=np.int64), lanes), 10)
            if not np.array_equal(exact, product):
                self.multiply_saturated = True
                self.note("multiply_saturation")
                return

    # -------------------------------------------------------------------------
    # One clock
    # -------------------------------------------------------------------------

    def step(self, lanes=None, pins=IDLE_PINS):
        """Inputs of this cycle (lanes None for an invalid beat) to its outputs."""
        b = self.build
        c = self.cycle
        out = CycleOut()

        # outputs of the cycle
        beat = self.out_beats.pop(c, None)
        if beat is not None:
            out.valid = 1
            out.lanes = beat
        out.irq = self.irq_q

        # transfers
        req = {"commit": False, "swap_request": False, "stage": None, "sat_clear": [False, False],
               "irq_clear": 0, "regs": [], "mon_restart": False, "act_step": False}
        self.apb(pins, out, req)

        # register and flag values of the cycle, for the end-of-cycle updates
        busy = self.busy
        irq_next = int(bool(self.irq_status & self.irq_enable))
        events = 0

        # multiply of the block whose even half is here: swap, stamp, datapath
        swap = False
        if self.blocks and self.blocks[0].multiply == c:
            blk = self.blocks.popleft()
            if self.pending:
                swap = True
                self.note_swap_place(c)
                self.active = self.staging.copy()
                self.swap_count = (self.swap_count + 1) & 0xFF
                self.source = self.pending_source
                self.last_swap = c
                events |= IRQ_SWAP
                self.note("swap_engine" if self.pending_source == SOURCE_ENGINE else "swap_software")
            blk.stamp = self.swap_count
            self.last_multiply = c
            self.multiply_block(blk, req)
        elif self.pending and self.pending_since is not None and c >= self.pending_since:
            self.pending_cycles_kind(c)

        # engine
        done = False
        x = self.commit_cycle
        if busy:
            k = c - (x + ENGINE_DELAY)
            if 0 <= k < b.N:
                self.staging[k] = self.run_coefs[k]
            if k == b.N - 1:
                done = True
                events |= IRQ_ENGINE
                self.last_done = c
                self.note("engine_done")

        # software staging write
        if req["stage"] is not None:
            addr, word = req["stage"]
            self.staging[addr] = word
            self.stg_addr = (self.stg_addr + 1) % b.N
            self.note("stage_write")

        # pending flag
        # A commit in the cycle of the run's last write leaves no swap pending.
        if req["commit"]:
            if self.pending:
                self.note("swap_cancelled")
            self.pending = False
        elif swap:
            self.pending = False
        elif done or req["swap_request"]:
            self.pending = True
            self.pending_source = SOURCE_ENGINE if done else SOURCE_SOFTWARE
            self.pending_since = c + 1
            self.note("pending_engine" if done else "pending_software")

        # commit starts the engine with the values of this cycle
        if req["commit"]:
            self.commit_cycle = c
            self.run_coefs = np.asarray(
                cdc_math.coefficients(sext(self.beta, BETA_W), self.gain, b.N), dtype=np.int64)
        elif x is not None and c >= x + b.N + ENGINE_DELAY - 1:
            self.commit_cycle = None

        # saturation counters
        # A clear loses the addition of its cycle but not the SAT interrupt.
        add = self.sat_adds.pop(c, None)
        if add is not None and (add[0] or add[1]):
            events |= IRQ_SAT
        for pol, attr in enumerate(("sat_x", "sat_y")):
            if req["sat_clear"][pol]:
                if add is not None and add[pol]:
                    self.note(f"sat_clear_meets_add_{'xy'[pol]}")
                setattr(self, attr, 0)
            elif add is not None:
                setattr(self, attr, min(getattr(self, attr) + int(add[pol]), (1 << SAT_W) - 1))

        # monitor results
        result = self.mon_results.pop(c, None)
        if result is not None:
            self.mon_x, self.mon_y, self.mon_stamp = result
            self.mon_count = (self.mon_count + 1) & 0xFFFF
            events |= IRQ_MONITOR
            self.note("monitor_result")

        # register writes
        for attr, index, value in req["regs"]:
            if attr == "mon_sel":
                self.mon_sel[index] = value
            else:
                setattr(self, attr, value)
        if req["mon_restart"]:
            if self.window is not None and self.window.blocks:
                self.note("window_ended_by_settings")
            self.window = None
        if req["act_step"]:
            self.act_addr = (self.act_addr + 1) % b.N

        # interrupts, an event winning over a clear
        if req["irq_clear"] & events:
            self.note("irq_clear_meets_event")
        self.irq_status = (self.irq_status & ~req["irq_clear"]) | events
        self.irq_q = irq_next

        # framer
        if lanes is not None:
            self.frame(np.asarray(lanes, dtype=np.int64), c)

        self.cycle += 1
        return out

    # -------------------------------------------------------------------------
    # Framer
    # -------------------------------------------------------------------------

    def frame(self, lanes, c):
        b = self.build
        if self.last_beat is not None and c - self.last_beat > b.multiply_lag + 1:
            self.note("long_gap")
        self.last_beat = c
        if not self.have_a:
            self.a_beat = lanes
            self.have_a = True
            self.a_cycle = c
            return
        if c - self.a_cycle > 1:
            self.note("gap_between_halves")
        stream = np.concatenate((self.overlap, self.a_beat, lanes), axis=1)
        self.overlap = lanes[:, b.S - b.M:].copy()
        self.have_a = False
        points = tuple(np.stack((stream[2 * pol], stream[2 * pol + 1]), axis=-1)
                       for pol in range(2))
        self.blocks.append(Block(self.block_count, c, c + b.multiply_lag, points))
        self.block_count += 1

    # -------------------------------------------------------------------------
    # Multiply cycle of a block: datapath, output schedule and monitor
    # -------------------------------------------------------------------------

    def multiply_block(self, blk, req):
        b = self.build
        m = blk.multiply
        self.note({256: "build_default", 32: "build_reduced"}.get(b.N, f"build_n{b.N}"))
        window = self.window if self.mon_en else None
        settings = None
        if self.mon_en:
            if window is not None and window.stamp != blk.stamp:
                if window.blocks:
                    self.note("window_ended_by_swap")
                window = None
            if window is None:
                window = Window(blk.stamp, 1 << self.mon_t, tuple(self.mon_sel), m)
            settings = window.sels
        beats, sat_counts, energies = self.run_block(blk, settings)

        first = blk.beat_cycle + b.latency
        for beat in range(2):
            self.out_beats[first + beat] = beats[beat]
            self.sat_adds[first + beat + SAT_LAG] = (int(sat_counts[beat, 0]), int(sat_counts[beat, 1]))
            for pol in range(2):
                if sat_counts[beat, pol]:
                    self.note(f"sat_{'xy'[pol]}")

        if window is not None:
            top = (1 << MON_ACC_W) - 1
            window.acc_x = min(window.acc_x + energies[0], top)
            window.acc_y = min(window.acc_y + energies[1], top)
            window.blocks += 1
            if window.blocks == window.size:
                self.mon_results[m + MON_RESULT_LAG] = (window.acc_x, window.acc_y, window.stamp)
                window = None
        self.window = window

    # -------------------------------------------------------------------------
    # Cover of swap places
    # -------------------------------------------------------------------------

    def note_swap_place(self, c):
        since = self.pending_since
        if since == c:
            self.note("swap_place_even")
        elif self.pending_place is not None:
            self.note(f"swap_place_{self.pending_place}")
        if since is not None and c - since > 4:
            self.note("swap_in_gap")
        self.pending_place = None

    def pending_cycles_kind(self, c):
        if c != self.pending_since:
            return
        if self.last_multiply is not None and self.last_multiply + 1 == c:
            self.pending_place = "odd"
        else:
            self.pending_place = "idle"
