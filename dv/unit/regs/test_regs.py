# =============================================================================
# test_regs.py : register file unit tests against a cycle model
# =============================================================================

import math
import os
import random
import re
import shutil
import subprocess
import tempfile
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "include" / "nnq_regs.h"

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

NUM_FILTERS = 4
NUM_TAPS = 15
TAP_W = 10
BLOCK_ID = 0x4E4E5101

# name: (offset, access, implemented bits, reset value or None)
REGS = {
    "ID":         (0x000, "RO",  0xFFFFFFFF, None),
    "BUILD":      (0x004, "RO",  0x00F3FFFF, None),
    "CMD":        (0x008, "WO",  0x0000000F, None),
    "STATUS":     (0x00C, "RO",  0x00000077, None),
    "IRQ_STATUS": (0x010, "W1C", 0x000001FF, None),
    "IRQ_ENABLE": (0x014, "RW",  0x000001FF, 0),
    "IRQ_RAW":    (0x018, "RO",  0x000001FF, None),
    "CTRL":       (0x040, "RW",  0x0000007F, 0x70),
    "INGEST":     (0x044, "RW",  0x0FFF1F1F, (256 << 16) | (9 << 8) | 12),
    "AGC_TARGET": (0x048, "RW",  0x0000FFFF, 1024),
    "LOS_CTRL":   (0x04C, "RW",  0xFFFFFFFF, (16 << 16) | 1),
    "SKEW_XI":    (0x050, "RW",  0x00001FFF, 0),
    "SKEW_XQ":    (0x054, "RW",  0x00001FFF, 0),
    "SKEW_YI":    (0x058, "RW",  0x00001FFF, 0),
    "SKEW_YQ":    (0x05C, "RW",  0x00001FFF, 0),
    "STEP":       (0x060, "RW",  0x001F1F1F, (16 << 16) | (11 << 8) | 6),
    "R2_QPSK":    (0x064, "RW",  0x000FFFFF, 8192),
    "R2_16QAM":   (0x068, "RW",  0x000FFFFF, 10813),
    "RDE_R1":     (0x06C, "RW",  0x000FFFFF, 1638),
    "RDE_R2":     (0x070, "RW",  0x000FFFFF, 8192),
    "RDE_R3":     (0x074, "RW",  0x000FFFFF, 14746),
    "RDE_TH12":   (0x078, "RW",  0x000FFFFF, 4915),
    "RDE_TH23":   (0x07C, "RW",  0x000FFFFF, 11469),
    "GRAD_POS0":  (0x080, "RW",  0x3F3F3F3F, None),
    "GRAD_POS1":  (0x084, "RW",  0x3F3F3F3F, None),
    "CR":         (0x088, "RW",  0x0000FF0F, None),
    "SUP_CTRL":   (0x0A0, "RW",  0xFFFF0F1F, (64 << 16) | (3 << 8) | 0x17),
    "LOCK_TH":    (0x0A4, "RW",  0xFFFFFFFF, 1200000),
    "UNLOCK_TH":  (0x0A8, "RW",  0xFFFFFFFF, 2000000),
    "SUP_TH":     (0x0AC, "RW",  0x00FFFFFF, (12 << 16) | (16 << 8) | 128),
    "NORM_MAX":   (0x0B0, "RW",  0x0FFFFFFF, 524288),
    "NORM_MIN":   (0x0B4, "RW",  0x0FFFFFFF, 32768),
    "PWR_MIN":    (0x0B8, "RW",  0xFFFFFFFF, 16384),
    "DISP_LIM":   (0x0BC, "RW",  0xFFFFFFFF, (100 << 24) | (94 << 16) | (84 << 8) | 77),
    "CNT_LOCK":     (0x0C0, "RC", 0x0000FFFF, None),
    "CNT_UNLOCK":   (0x0C4, "RC", 0x0000FFFF, None),
    "CNT_REBUILD":  (0x0C8, "RC", 0x0000FFFF, None),
    "CNT_RECENTER": (0x0CC, "RC", 0x0000FFFF, None),
    "CNT_RST_DIV":  (0x0D0, "RC", 0x0000FFFF, None),
    "CNT_RST_TMO":  (0x0D4, "RC", 0x0000FFFF, None),
    "CNT_RST_SW":   (0x0D8, "RC", 0x0000FFFF, None),
    "DEC_LIM":    (0x0DC, "RW",  0x0000FFFF, (40 << 8) | 32),
    "SUP_ERR":    (0x0E0, "RO",  0xFFFFFFFF, None),
    "SNR_CTRL":    (0x100, "RW", 0x0000000F, 10),
    "SNR_X":       (0x104, "RO", 0x0001FFFF, None),
    "SNR_Y":       (0x108, "RO", 0x0001FFFF, None),
    "TED_CTRL":    (0x110, "RW", 0x001F1F01, (7 << 16) | (0 << 8)),
    "TED_WORD":    (0x114, "RO", 0x0000FFFF, None),
    "TED_INTEG":   (0x118, "RO", 0xFFFFFFFF, None),
    "PRBS_CTRL":   (0x120, "RW", 0x00000013, 3),
    "PRBS_STATUS": (0x124, "RO", 0x00000003, None),
    "PRBS_ERR_X":  (0x128, "RC", 0xFFFFFFFF, None),
    "PRBS_ERR_Y":  (0x12C, "RC", 0xFFFFFFFF, None),
    "SNAP_PHASE": (0x500, "RO",  0x00000001, None),
    "LOAD_PHASE": (0x900, "RW",  0x00000001, 0),
}

SHADOWED = [name for name in REGS if 0x040 <= REGS[name][0] <= 0x0BC] + [
    "DEC_LIM", "SNR_CTRL", "TED_CTRL", "PRBS_CTRL"]

# Registers that a build without the PRBS checker leaves empty
PRBS_REGS = ["PRBS_CTRL", "PRBS_STATUS", "PRBS_ERR_X", "PRBS_ERR_Y"]
PRBS_ERR = ["PRBS_ERR_X", "PRBS_ERR_Y"]
PRBS_MAX = 0xFFFFFFFF

# Counter of event bit i
COUNTERS = ["CNT_LOCK", "CNT_UNLOCK", "CNT_REBUILD", "CNT_RECENTER",
            "CNT_RST_DIV", "CNT_RST_TMO", "CNT_RST_SW"]
COUNT_MAX = 0xFFFF

# Interrupt events, loss of signal last
NUM_EVENTS = 9
EVENTS_MASK = (1 << NUM_EVENTS) - 1
BY_OFFSET = {spec[0]: name for name, spec in REGS.items()}
SNAP_TAP_BASE = 0x400
LOAD_TAP_BASE = 0x800

# Active configuration port: (register, lsb, width)
CFG_FIELDS = {
    "cfg_fmt":        ("CTRL", 0, 1),
    "cfg_freeze":     ("CTRL", 1, 1),
    "cfg_cr_bypass":  ("CTRL", 2, 1),
    "cfg_leak_en":    ("CTRL", 3, 1),
    "cfg_dc_en":      ("CTRL", 4, 1),
    "cfg_agc_en":     ("CTRL", 5, 1),
    "cfg_freq_en":    ("CTRL", 6, 1),
    "cfg_dc_shift":   ("INGEST", 0, 5),
    "cfg_agc_shift":  ("INGEST", 8, 5),
    "cfg_agc_gain":   ("INGEST", 16, 12),
    "cfg_agc_target": ("AGC_TARGET", 0, 16),
    "cfg_los_floor":  ("LOS_CTRL", 0, 16),
    "cfg_los_count":  ("LOS_CTRL", 16, 16),
    "cfg_skew_xi":    ("SKEW_XI", 0, 13),
    "cfg_skew_xq":    ("SKEW_XQ", 0, 13),
    "cfg_skew_yi":    ("SKEW_YI", 0, 13),
    "cfg_skew_yq":    ("SKEW_YQ", 0, 13),
    "cfg_step_acq":   ("STEP", 0, 5),
    "cfg_step_trk":   ("STEP", 8, 5),
    "cfg_leak_shift": ("STEP", 16, 5),
    "cfg_r2_qpsk":    ("R2_QPSK", 0, 20),
    "cfg_r2_16qam":   ("R2_16QAM", 0, 20),
    "cfg_rde_r1":     ("RDE_R1", 0, 20),
    "cfg_rde_r2":     ("RDE_R2", 0, 20),
    "cfg_rde_r3":     ("RDE_R3", 0, 20),
    "cfg_rde_th12":   ("RDE_TH12", 0, 20),
    "cfg_rde_th23":   ("RDE_TH23", 0, 20),
    "cfg_freq_shift": ("CR", 0, 4),
    "cfg_qam_scale":  ("CR", 8, 8),
    "cfg_win_log2":   ("SUP_CTRL", 0, 4),
    "cfg_auto_en":    ("SUP_CTRL", 4, 1),
    "cfg_lock_count": ("SUP_CTRL", 8, 4),
    "cfg_acq_timeout": ("SUP_CTRL", 16, 16),
    "cfg_lock_th":    ("LOCK_TH", 0, 32),
    "cfg_unlock_th":  ("UNLOCK_TH", 0, 32),
    "cfg_t_corr":     ("SUP_TH", 0, 8),
    "cfg_t_det":      ("SUP_TH", 8, 8),
    "cfg_t_walk":     ("SUP_TH", 16, 8),
    "cfg_norm_max":   ("NORM_MAX", 0, 28),
    "cfg_norm_min":   ("NORM_MIN", 0, 28),
    "cfg_pwr_min":    ("PWR_MIN", 0, 32),
    "cfg_disp_good_qpsk":  ("DISP_LIM", 0, 8),
    "cfg_disp_keep_qpsk":  ("DISP_LIM", 8, 8),
    "cfg_disp_good_16qam": ("DISP_LIM", 16, 8),
    "cfg_disp_keep_16qam": ("DISP_LIM", 24, 8),
    "cfg_dec_good":   ("DEC_LIM", 0, 8),
    "cfg_dec_keep":   ("DEC_LIM", 8, 8),
    "cfg_snr_log2":   ("SNR_CTRL", 0, 4),
    "cfg_ted_en":     ("TED_CTRL", 0, 1),
    "cfg_kp_shift":   ("TED_CTRL", 8, 5),
    "cfg_ki_shift":   ("TED_CTRL", 16, 5),
    "cfg_prbs_poly":  ("PRBS_CTRL", 0, 2),
    "cfg_prbs_inv":   ("PRBS_CTRL", 4, 1),
}

POS_W = 6
GRAD_MAX = 8


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def byte_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


def tap_offset(base, f, k):
    return base + 64 * f + 4 * k


def tap_word(re_part, im_part):
    return ((sext(im_part, TAP_W) & 0xFFFF) << 16) | (sext(re_part, TAP_W) & 0xFFFF)


def freq_shift_reset(p):
    """Nearest whole exponent, on a log scale, to 2^8 * 48 / p."""
    return int(math.floor(math.log2(48 * 256 / p) + 0.5))


class Build:
    def __init__(self, p, g, b, en_16qam, en_prbs):
        self.p, self.g, self.b = p, g, b
        self.en_16qam, self.en_prbs = en_16qam, en_prbs

    def build_word(self):
        return (self.p | self.g << 8 | self.b << 12 | self.en_16qam << 16
                | self.en_prbs << 17 | NUM_TAPS << 20)

    def grad_pos_reset(self, word):
        value = 0
        for slot in range(4):
            j = 4 * word + slot
            if j < self.g:
                value |= (j * (self.p // self.g)) << (8 * slot)
        return value

    def impl(self, name):
        if name in PRBS_REGS and not self.en_prbs:
            return 0
        return REGS[name][2]

    def reset_value(self, name):
        if name == "CR":
            return (57 << 8) | freq_shift_reset(self.p)
        if name == "GRAD_POS0":
            return self.grad_pos_reset(0)
        if name == "GRAD_POS1":
            return self.grad_pos_reset(1)
        return REGS[name][3] & self.impl(name)


# -----------------------------------------------------------------------------
# Cycle model
# -----------------------------------------------------------------------------

class RegModel:
    """Register behaviour as the interface specification states it.

    A read returns the register as it was in the cycle before the one in which
    it completes. Transfers are accepted from the cycle after the reset release,
    and a read waits in its first access cycle once transfers are accepted.
    """

    def __init__(self, build):
        self.build = build
        self.read_hold = 0
        self.reset()

    def reset(self):
        self.words = {n: self.build.reset_value(n) for n in REGS if REGS[n][1] == "RW"}
        self.staging = {n: self.words[n] for n in SHADOWED}
        self.active = dict(self.staging)
        self.pending = 0
        self.activated = 0
        self.load_req = 0
        self.counts = [0] * len(COUNTERS)
        self.snap = [(0, 0)] * (NUM_FILTERS * NUM_TAPS)
        self.snap_phase = 0
        self.load = [(0, 0)] * (NUM_FILTERS * NUM_TAPS)
        self.raw = 0
        self.ready = 0
        self.read_wait = 0

    # Decode: (kind, key, error)
    def decode(self, addr, write, data, strb):
        if addr & 3:
            return None, None, 1
        if addr in BY_OFFSET:
            name = BY_OFFSET[addr]
            if (name == "CTRL" and write and not self.build.en_16qam
                    and strb & 1 and data & 1):
                return "reg", name, 1
            return "reg", name, 0
        for kind, base in (("snap", SNAP_TAP_BASE), ("load", LOAD_TAP_BASE)):
            if base <= addr < base + 256 and (addr & 0x3F) >> 2 < NUM_TAPS:
                f, k = (addr - base) >> 6, (addr & 0x3F) >> 2
                return kind, f * NUM_TAPS + k, 0
        return None, None, 1

    def read(self, addr, inp):
        kind, key, err = self.decode(addr, 0, 0, 0)
        if err:
            return 0
        if kind == "snap":
            return tap_word(*self.snap[key])
        if kind == "load":
            return tap_word(*self.load[key])
        if key == "ID":
            return BLOCK_ID
        if key == "BUILD":
            return self.build.build_word()
        if key == "CMD":
            return 0
        if key == "STATUS":
            return self.pending | inp["lock"] << 1 | inp["los"] << 2 | inp["sup_state"] << 4
        if key == "IRQ_STATUS":
            return self.raw & self.words["IRQ_ENABLE"]
        if key == "IRQ_RAW":
            return self.raw
        if key == "SNAP_PHASE":
            return self.snap_phase
        if key == "SUP_ERR":
            return inp["sup_err"]
        if key in ("SNR_X", "SNR_Y"):
            return inp["snr_x" if key == "SNR_X" else "snr_y"] | inp["snr_valid"] << 16
        if key == "TED_WORD":
            return inp["ted_word"]
        if key == "TED_INTEG":
            return inp["ted_integ"]
        if key == "PRBS_STATUS":
            return inp["prbs_sync"] & self.build.impl(key)
        if key in PRBS_ERR:
            return inp["prbs_count"][PRBS_ERR.index(key)] & self.build.impl(key)
        if key in COUNTERS:
            return self.counts[COUNTERS.index(key)]
        return self.words[key]

    def outputs(self, inp):
        if not inp["rst_n"]:
            self.reset()
        out = {
            "pready": int(bool(self.ready and not self.read_wait)),
            "irq": int(self.raw & self.words["IRQ_ENABLE"] != 0),
            "cfg_activated": self.activated,
            "load_req": self.load_req,
            "load_phase": self.words["LOAD_PHASE"],
            "load_re": sum(re_part << (TAP_W * i) for i, (re_part, _) in enumerate(self.load)),
            "load_im": sum(im_part << (TAP_W * i) for i, (_, im_part) in enumerate(self.load)),
        }
        for port, (name, lsb, width) in CFG_FIELDS.items():
            out[port] = field(self.active[name], lsb, width)
        pos = 0
        for j in range(GRAD_MAX):
            word = self.active["GRAD_POS0" if j < 4 else "GRAD_POS1"]
            pos |= field(word, 8 * (j % 4), POS_W) << (POS_W * j)
        out["cfg_grad_pos"] = pos
        # pslverr and prdata count only in the completing cycle, and in reset
        complete = inp["psel"] and inp["penable"] and out["pready"]
        _, _, err = self.decode(inp["paddr"], inp["pwrite"], inp["pwdata"], inp["pstrb"])
        if not inp["rst_n"]:
            out["pslverr"] = 0
        elif complete:
            out["pslverr"] = err
        out["prbs_clear"] = 0
        if (complete and inp["pwrite"] and not err and BY_OFFSET.get(inp["paddr"]) in PRBS_ERR
                and inp["pstrb"] == 0xF and self.build.en_prbs):
            out["prbs_clear"] = 1 << PRBS_ERR.index(BY_OFFSET[inp["paddr"]])
        # Tap load and restart go to the supervisor in the cycle the write completes
        out["load_cmd"] = out["restart_cmd"] = 0
        if complete and inp["pwrite"] and not err and BY_OFFSET.get(inp["paddr"]) == "CMD":
            bits = inp["pwdata"] & byte_mask(inp["pstrb"])
            out["load_cmd"] = bits >> 2 & 1
            out["restart_cmd"] = bits >> 3 & 1
        if complete and not inp["pwrite"]:
            out["prdata"] = self.read_hold
        return out

    def clock(self, inp):
        if inp["psel"]:
            self.read_hold = self.read(inp["paddr"], inp)
        if not inp["rst_n"]:
            self.reset()
            return
        complete = (inp["psel"] and inp["penable"] and self.ready and not self.read_wait)
        self.read_wait = int(bool(inp["psel"] and not inp["pwrite"]
                                  and (not inp["penable"] or not self.ready)))
        self.ready = 1

        clear = commit = snap = load = 0
        count_clear = [0] * len(COUNTERS)
        if complete and inp["pwrite"]:
            addr, data, strb = inp["paddr"], inp["pwdata"], inp["pstrb"]
            kind, key, err = self.decode(addr, 1, data, strb)
            mask = byte_mask(strb)
            if not err and kind == "load":
                re_old, im_old = self.load[key]
                re_new = ((re_old & ~mask) | (data & mask)) & 0x3FF
                im_new = (((im_old << 16) & ~mask) | (data & mask)) >> 16 & 0x3FF
                self.load[key] = (re_new, im_new)
            elif not err and kind == "reg":
                access = REGS[key][1]
                if access == "RW":
                    impl = self.build.impl(key)
                    self.words[key] = (self.words[key] & ~(mask & impl)) | (data & mask & impl)
                elif key == "IRQ_STATUS":
                    clear = data & mask & EVENTS_MASK
                elif key == "CMD":
                    bits = data & mask
                    commit, snap, load = bits & 1, bits >> 1 & 1, bits >> 2 & 1
                elif key in COUNTERS:
                    count_clear[COUNTERS.index(key)] = mask & COUNT_MAX

        activate = self.pending and inp["adc_valid"]
        if activate:
            self.active = dict(self.staging)
        if commit:
            self.staging = {n: self.words[n] for n in SHADOWED}
        self.pending = int(bool(commit or (self.pending and not inp["adc_valid"])))
        self.activated = int(bool(activate))
        if snap:
            self.snap = list(inp["bank"])
            self.snap_phase = inp["bank_phase"]
        self.load_req = load
        self.raw = (self.raw & ~clear) | inp["events"]

        # The clear takes the strobed bytes, and an increment in the same clock
        # counts on from what is left
        for i in range(len(COUNTERS)):
            kept = self.counts[i] & ~count_clear[i]
            self.counts[i] = min(kept + (inp["events"] >> i & 1), COUNT_MAX)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

IDLE = {"psel": 0, "penable": 0, "pwrite": 0, "paddr": 0, "pwdata": 0, "pstrb": 0}

OUTPUTS = ["pready", "pslverr", "prdata", "irq", "cfg_activated", "load_req", "load_cmd", "restart_cmd",
           "load_phase", "load_re", "load_im", "cfg_grad_pos", "prbs_clear"] + list(CFG_FIELDS)

MONITOR_PORTS = ["snr_x", "snr_y", "snr_valid", "ted_word", "ted_integ", "prbs_sync"]


def pack_taps(taps, part):
    return sum(t[part] << (TAP_W * i) for i, t in enumerate(taps))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = Build(
            int(dut.SYMS_PER_CLK.value), int(dut.GRAD_SYMS.value), int(dut.SUBBLOCK.value),
            int(dut.EN_16QAM.value), int(dut.EN_PRBS.value))
        self.model = RegModel(self.build)
        self.cycle = 0
        self.history = []
        self.valid_fn = lambda cycle: 1
        self.event_at = {}
        self.random_events = 0.0
        self.lock = 0
        self.los = 0
        self.sup_state = 0
        self.bank = [(0, 0)] * (NUM_FILTERS * NUM_TAPS)
        self.bank_phase = 0
        self.random_bank = True
        self.sup_err = 0
        self.random_sup_err = False
        self.monitors = dict.fromkeys(MONITOR_PORTS, 0)
        self.random_monitors = False
        # Error counters as the checker keeps them, and the flags it adds each cycle
        self.prbs_counts = [0, 0]
        self.prbs_add = lambda cycle: (0, 0)

    def randomize_monitors(self):
        rng = self.rng
        self.monitors = {
            "snr_x": rng.getrandbits(16), "snr_y": rng.getrandbits(16),
            "snr_valid": rng.getrandbits(1), "ted_word": rng.getrandbits(16),
            "ted_integ": rng.getrandbits(32), "prbs_sync": rng.getrandbits(2),
        }

    def monitor_inputs(self):
        return dict(self.monitors, prbs_count=list(self.prbs_counts))

    def drive_monitors(self):
        dut = self.dut
        for name in MONITOR_PORTS:
            getattr(dut, name).value = self.monitors[name]
        dut.prbs_count_x.value = self.prbs_counts[0]
        dut.prbs_count_y.value = self.prbs_counts[1]

    def advance_counts(self, clear, cycle, rst_n):
        """One clock of the checker's counters: a clear keeps only the addition of its clock."""
        if not rst_n:
            self.prbs_counts = [0, 0]
            return
        add = self.prbs_add(cycle)
        for pol in range(2):
            if clear >> pol & 1:
                self.prbs_counts[pol] = add[pol]
            else:
                self.prbs_counts[pol] = min(self.prbs_counts[pol] + add[pol], PRBS_MAX)

    async def start(self):
        dut = self.dut
        for name, value in IDLE.items():
            getattr(dut, name).value = value
        dut.pprot.value = 0
        dut.rst_n.value = 0
        dut.adc_valid.value = 0
        dut.events.value = 0
        dut.sup_err.value = 0
        dut.lock.value = 0
        dut.los.value = 0
        dut.sup_state.value = 0
        dut.bank_re.value = 0
        dut.bank_im.value = 0
        dut.bank_phase.value = 0
        self.drive_monitors()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await self.tick(rst_n=0)

    async def drive_reset(self, rst_n):
        # Reset is asserted a little after the edge, to keep the simulator's
        # asynchronous reset out of the time step of the clock edge
        if not rst_n and int(self.dut.rst_n.value):
            await Timer(2, unit="ns")
        self.dut.rst_n.value = rst_n

    async def tick(self, apb=None, rst_n=1):
        """Drive one clock cycle, check every output mid-cycle against the model."""
        dut = self.dut
        apb = dict(IDLE, **(apb or {}))
        await RisingEdge(dut.clk)
        await self.drive_reset(rst_n)
        if self.random_bank:
            self.bank = [(self.rng.getrandbits(TAP_W), self.rng.getrandbits(TAP_W))
                         for _ in range(NUM_FILTERS * NUM_TAPS)]
            self.bank_phase = self.rng.getrandbits(1)
        events = self.event_at.pop(self.cycle, 0)
        if self.random_events and self.rng.random() < self.random_events:
            events |= 1 << self.rng.randrange(NUM_EVENTS)
        if self.random_sup_err:
            self.sup_err = self.rng.getrandbits(32)
        if self.random_monitors:
            self.randomize_monitors()
        inp = dict(apb, rst_n=rst_n, adc_valid=int(self.valid_fn(self.cycle)) & rst_n,
                   events=events, lock=self.lock, los=self.los, sup_state=self.sup_state,
                   sup_err=self.sup_err, bank=self.bank, bank_phase=self.bank_phase,
                   **self.monitor_inputs())
        for name in IDLE:
            getattr(dut, name).value = apb[name]
        dut.pprot.value = self.rng.getrandbits(3)
        dut.adc_valid.value = inp["adc_valid"]
        dut.events.value = events
        dut.sup_err.value = self.sup_err
        dut.lock.value = self.lock
        dut.los.value = self.los
        dut.sup_state.value = self.sup_state
        dut.bank_re.value = pack_taps(self.bank, 0)
        dut.bank_im.value = pack_taps(self.bank, 1)
        dut.bank_phase.value = self.bank_phase
        self.drive_monitors()

        await FallingEdge(dut.clk)
        expected = self.model.outputs(inp)
        sample = {"cycle": self.cycle, "inp": inp}
        for name in OUTPUTS:
            sample[name] = int(getattr(dut, name).value)
        for name, value in expected.items():
            assert sample[name] == value, (
                f"cycle {self.cycle}: {name} is {sample[name]:#x}, expected {value:#x}")
        self.model.clock(inp)
        self.advance_counts(sample["prbs_clear"], self.cycle, rst_n)
        self.history.append(sample)
        self.cycle += 1
        return sample

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def hold_events(self, events, cycles):
        """Hold events high for many idle cycles, with the outputs checked only at the end.

        The model steps through every cycle, and one idle cycle with no events
        follows the run.
        """
        dut = self.dut
        assert not self.model.pending
        await RisingEdge(dut.clk)
        for name, value in IDLE.items():
            getattr(dut, name).value = value
        dut.events.value = events
        await ClockCycles(dut.clk, cycles)
        dut.events.value = 0
        for held in range(cycles + 1):
            inp = dict(IDLE, rst_n=1, adc_valid=int(dut.adc_valid.value),
                       events=events if held < cycles else 0, lock=self.lock, los=self.los,
                       sup_state=self.sup_state, sup_err=self.sup_err, bank=self.bank,
                       bank_phase=self.bank_phase, **self.monitor_inputs())
            self.model.clock(inp)
            self.history.append({"cycle": self.cycle, "inp": inp})
            self.cycle += 1

    async def transfer(self, write, addr, data=0, strb=0xF):
        """One transfer with the block out of reset: a write completes in its
        first access cycle, a read in its second."""
        setup = {"psel": 1, "penable": 0, "pwrite": write, "paddr": addr,
                 "pwdata": data if write else self.rng.getrandbits(32),
                 "pstrb": strb if write else 0}
        setup_cycle = self.cycle
        await self.tick(setup)
        access = await self.complete(dict(setup, penable=1))
        waits = access["cycle"] - setup_cycle - 1
        assert waits == (0 if write else 1), (
            f"cycle {access['cycle']}: {'write' if write else 'read'} of {addr:#x} "
            f"had {waits} wait states")
        return access

    async def complete(self, access, limit=4):
        """Hold the access phase until pready, and return the completing cycle."""
        for _ in range(limit):
            sample = await self.tick(access)
            if sample["pready"]:
                return sample
        raise AssertionError(f"cycle {self.cycle}: no pready in {limit} access cycles")

    async def write(self, addr, data, strb=0xF):
        access = await self.transfer(1, addr, data, strb)
        return access["pslverr"]

    async def read(self, addr):
        access = await self.transfer(0, addr)
        return access["prdata"], access["pslverr"]

    def next_access_cycle(self):
        return self.cycle + 1


def offset(name):
    return REGS[name][0]


async def make_bench(dut, seed):
    bench = Bench(dut, seed)
    b = bench.build
    dut._log.info(f"build P={b.p} G={b.g} B={b.b} EN_16QAM={b.en_16qam} EN_PRBS={b.en_prbs}")
    await bench.start()
    await bench.tick()
    return bench


def first_valid_after(bench, cycle):
    t = cycle + 1
    while not bench.valid_fn(t):
        t += 1
    return t


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_values(dut):
    bench = await make_bench(dut, 1)
    build = bench.build
    for name, (addr, access, _, _) in REGS.items():
        data, err = await bench.read(addr)
        assert err == 0, f"{name} read gave an error"
        if name == "ID":
            assert data == BLOCK_ID
        elif name == "BUILD":
            assert data == build.build_word(), f"BUILD {data:#x}"
        elif access == "RW":
            assert data == build.reset_value(name), f"{name} resets to {data:#x}"
        elif name == "STATUS":
            assert data == 0
        else:
            assert data == 0, f"{name} resets to {data:#x}"
    for f in range(NUM_FILTERS):
        for k in range(NUM_TAPS):
            for base in (SNAP_TAP_BASE, LOAD_TAP_BASE):
                data, err = await bench.read(tap_offset(base, f, k))
                assert (data, err) == (0, 0)

    # Spot values typed from the reset table
    assert build.reset_value("INGEST") == 0x0100090C
    assert build.reset_value("STEP") == 0x00100B06
    assert build.reset_value("CR") == (0x0000390C if build.p == 4 else 0x00003908)
    expected_pos = [j * (build.p // build.g) if j < build.g else 0 for j in range(GRAD_MAX)]
    sample = bench.history[-1]
    for j in range(GRAD_MAX):
        assert field(sample["cfg_grad_pos"], POS_W * j, POS_W) == expected_pos[j]
    assert sample["cfg_dc_en"] == 1 and sample["cfg_agc_en"] == 1 and sample["cfg_freq_en"] == 1
    assert sample["cfg_fmt"] == 0 and sample["cfg_agc_gain"] == 256
    supervisor = {
        "cfg_qam_scale": 57, "cfg_freq_shift": freq_shift_reset(build.p), "cfg_win_log2": 7,
        "cfg_auto_en": 1,
        "cfg_lock_count": 3, "cfg_acq_timeout": 64, "cfg_lock_th": 1200000,
        "cfg_unlock_th": 2000000, "cfg_t_corr": 128, "cfg_t_det": 16, "cfg_t_walk": 12,
        "cfg_norm_max": 524288, "cfg_norm_min": 32768, "cfg_pwr_min": 16384,
        "cfg_dec_good": field(REGS["DEC_LIM"][3], 0, 8),
        "cfg_dec_keep": field(REGS["DEC_LIM"][3], 8, 8),
    }
    for port, value in supervisor.items():
        assert sample[port] == value, f"{port} resets to {sample[port]}"
    assert sample["restart_cmd"] == 0 and sample["load_cmd"] == 0

    # Monitor and timing loop fields, PRBS31 only where the checker is built
    assert build.reset_value("TED_CTRL") == 0x00070000
    monitors = {"cfg_snr_log2": 10, "cfg_ted_en": 0, "cfg_kp_shift": 0, "cfg_ki_shift": 7,
                "cfg_prbs_poly": 3 if build.en_prbs else 0, "cfg_prbs_inv": 0}
    for port, value in monitors.items():
        assert sample[port] == value, f"{port} resets to {sample[port]}"
    assert sample["prbs_clear"] == 0


@cocotb.test()
async def test_read_write_strobes(dut):
    bench = await make_bench(dut, 2)
    rng = bench.rng
    rw_regs = [n for n in REGS if REGS[n][1] == "RW"]
    for _ in range(6):
        for name in rw_regs:
            addr = REGS[name][0]
            impl = bench.build.impl(name)
            before, _ = await bench.read(addr)
            data = rng.getrandbits(32)
            if name == "CTRL" and not bench.build.en_16qam:
                data &= ~1
            strb = rng.getrandbits(4)
            assert await bench.write(addr, data, strb) == 0
            after, err = await bench.read(addr)
            mask = byte_mask(strb) & impl
            assert err == 0
            assert after == (before & ~mask) | (data & mask), f"{name}: {after:#x}"
            assert after & ~impl == 0


@cocotb.test()
async def test_read_only_and_unmapped(dut):
    bench = await make_bench(dut, 3)
    rng = bench.rng
    bench.lock = 1
    bench.los = 1
    bench.sup_state = 3
    bench.sup_err = 0x89ABCDEF
    data, err = await bench.read(offset("SUP_ERR"))
    assert (data, err) == (0x89ABCDEF, 0)
    for name in ("ID", "BUILD", "STATUS", "IRQ_RAW", "SNAP_PHASE", "SUP_ERR", "SNR_X",
                 "SNR_Y", "TED_WORD", "TED_INTEG", "PRBS_STATUS"):
        before, _ = await bench.read(offset(name))
        assert await bench.write(offset(name), rng.getrandbits(32)) == 0
        after, err = await bench.read(offset(name))
        assert err == 0 and after == before, name
    status, _ = await bench.read(offset("STATUS"))
    assert status == (1 << 1) | (1 << 2) | (3 << 4)

    for f in range(NUM_FILTERS):
        assert await bench.write(tap_offset(SNAP_TAP_BASE, f, 3), 0x1FF) == 0
        data, _ = await bench.read(tap_offset(SNAP_TAP_BASE, f, 3))
        assert data == 0
    data, err = await bench.read(offset("CMD"))
    assert (data, err) == (0, 0)

    unmapped = [0x01C, 0x020, 0x03C, 0x094, 0x08C, 0x090, 0x09C, 0x0E8, 0x0DE, 0x0E4,
                0x0FC, 0x10C, 0x11C, 0x130, 0x13C, 0x140, 0x101, 0x12E, 0x3FC, 0x504, 0x5FC, 0x7FC, 0x904, 0xA00, 0xFFC, 0x041,
                0x042, 0x043, 0x0A2, 0x0C1, 0x0E3, 0x402, 0x801]
    for f in range(NUM_FILTERS):
        unmapped += [tap_offset(SNAP_TAP_BASE, f, 15), tap_offset(LOAD_TAP_BASE, f, 15)]
    unmapped += [rng.randrange(0x18C, 0x400) & ~3 for _ in range(8)]
    for addr in unmapped:
        data, err = await bench.read(addr)
        assert (data, err) == (0, 1), f"read {addr:#x}"
        assert await bench.write(addr, rng.getrandbits(32)) == 1, f"write {addr:#x}"

    # Nothing changed: every read-write register still holds its reset value
    for name in REGS:
        if REGS[name][1] == "RW":
            data, _ = await bench.read(offset(name))
            assert data == bench.build.reset_value(name), name


@cocotb.test()
async def test_fmt_write(dut):
    bench = await make_bench(dut, 4)
    err = await bench.write(offset("CTRL"), 0x71)
    data, _ = await bench.read(offset("CTRL"))
    if bench.build.en_16qam:
        assert err == 0 and data == 0x71
    else:
        assert err == 1 and data == 0x70
        # A write that leaves FMT at 0 is accepted
        assert await bench.write(offset("CTRL"), 0x72) == 0
        data, _ = await bench.read(offset("CTRL"))
        assert data == 0x72
        # With byte 0 masked the write does not set FMT
        assert await bench.write(offset("CTRL"), 0xFFFFFF01, strb=0xE) == 0
        assert await bench.write(offset("CMD"), 1) == 0
        await bench.idle(3)
        assert bench.history[-1]["cfg_fmt"] == 0


def active_word(sample, name):
    value = 0
    for port, (reg, lsb, width) in CFG_FIELDS.items():
        if reg == name:
            value |= sample[port] << lsb
    return value


@cocotb.test()
async def test_commit_activation(dut):
    bench = await make_bench(dut, 5)

    # Valid every cycle: activation in the cycle after the commit
    assert await bench.write(offset("AGC_TARGET"), 0x1234) == 0
    assert await bench.write(offset("CMD"), 1) == 0
    c = bench.cycle - 1
    await bench.idle(4)
    t_a = c + 1
    hist = bench.history
    assert [hist[t]["cfg_activated"] for t in range(c, c + 4)] == [0, 0, 1, 0]
    assert hist[t_a]["cfg_agc_target"] == 1024 and hist[t_a + 1]["cfg_agc_target"] == 0x1234

    # Long gap: the commit waits, and later shadow writes stay out
    gap_start, gap_end = bench.cycle + 2, bench.cycle + 1000
    bench.valid_fn = lambda t: not gap_start <= t < gap_end
    assert await bench.write(offset("STEP"), 0x000A0505) == 0
    assert await bench.write(offset("CMD"), 1) == 0
    c = bench.cycle - 1
    assert await bench.write(offset("STEP"), 0x00010101) == 0
    status, _ = await bench.read(offset("STATUS"))
    assert status & 1
    while bench.cycle < gap_end - 3:
        await bench.tick()
    assert all(h["cfg_activated"] == 0 for h in hist[c:])
    assert hist[-1]["cfg_step_acq"] == 6
    status, _ = await bench.read(offset("STATUS"))
    assert status & 1
    await bench.idle(4)
    t_a = first_valid_after(bench, c)
    assert t_a == gap_end
    assert hist[t_a]["cfg_activated"] == 0 and hist[t_a + 1]["cfg_activated"] == 1
    assert active_word(hist[t_a], "STEP") == 0x00100B06
    assert active_word(hist[t_a + 1], "STEP") == 0x000A0505
    status, _ = await bench.read(offset("STATUS"))
    assert status & 1 == 0
    assert await bench.write(offset("CMD"), 1) == 0
    await bench.idle(3)
    assert active_word(hist[-1], "STEP") == 0x00010101

    # Two commits in a gap: the last one wins, with one activation
    gap_start, gap_end = bench.cycle + 1, bench.cycle + 60
    bench.valid_fn = lambda t: not gap_start <= t < gap_end
    assert await bench.write(offset("CR"), 7) == 0
    assert await bench.write(offset("CMD"), 1) == 0
    assert await bench.write(offset("CR"), 9) == 0
    assert await bench.write(offset("CMD"), 1) == 0
    while bench.cycle < gap_end + 4:
        await bench.tick()
    pulses = [h["cycle"] for h in hist[gap_start:] if h["cfg_activated"]]
    assert pulses == [gap_end + 1]
    shift = freq_shift_reset(bench.build.p)
    assert hist[gap_end]["cfg_freq_shift"] == shift and hist[gap_end + 1]["cfg_freq_shift"] == 9

    # A commit in a cycle with a valid beat while an earlier one is pending
    gap_start, gap_end = bench.cycle + 1, bench.cycle + 12
    bench.valid_fn = lambda t: not gap_start <= t < gap_end
    assert await bench.write(offset("SKEW_XI"), 0x0155) == 0
    assert await bench.write(offset("CMD"), 1) == 0
    assert await bench.write(offset("SKEW_XI"), 0x0AAA) == 0
    while bench.cycle < gap_end - 1:
        await bench.tick()
    await bench.write(offset("CMD"), 1)
    c = bench.cycle - 1
    assert c == gap_end
    await bench.idle(4)
    assert hist[c + 1]["cfg_skew_xi"] == 0x0155 and hist[c + 1]["cfg_activated"] == 1
    assert hist[c + 2]["cfg_skew_xi"] == 0x0AAA and hist[c + 2]["cfg_activated"] == 1

    # Sparse valid beats with random commits, checked by the model
    bench.valid_fn = lambda t: (t * 7919) % 13 < 3
    for _ in range(40):
        name = bench.rng.choice(SHADOWED)
        data = bench.rng.getrandbits(32) & ~(0 if bench.build.en_16qam else 1)
        await bench.write(offset(name), data)
        if bench.rng.random() < 0.4:
            await bench.write(offset("CMD"), 1)
        await bench.idle(bench.rng.randrange(4))


@cocotb.test()
async def test_snapshot_and_load(dut):
    bench = await make_bench(dut, 6)
    rng = bench.rng
    hist = bench.history

    assert await bench.write(offset("CMD"), 2) == 0
    c = bench.cycle - 1
    await bench.idle(2)
    # the snapshot takes the bank of the command's own cycle
    snapped = hist[c]["inp"]["bank"]
    snapped_phase = hist[c]["inp"]["bank_phase"]
    for f in range(NUM_FILTERS):
        for k in range(NUM_TAPS):
            data, _ = await bench.read(tap_offset(SNAP_TAP_BASE, f, k))
            assert data == tap_word(*snapped[f * NUM_TAPS + k]), f"snap {f} {k}"
    data, _ = await bench.read(offset("SNAP_PHASE"))
    assert data == snapped_phase

    # Load buffer through random strobes
    buffer = [(0, 0)] * (NUM_FILTERS * NUM_TAPS)
    for _ in range(3):
        for f in range(NUM_FILTERS):
            for k in range(NUM_TAPS):
                data, strb = rng.getrandbits(32), rng.choice([0xF, 0xF, rng.getrandbits(4)])
                assert await bench.write(tap_offset(LOAD_TAP_BASE, f, k), data, strb) == 0
                mask = byte_mask(strb)
                re_old, im_old = buffer[f * NUM_TAPS + k]
                word = ((im_old << 16 | re_old) & ~mask) | (data & mask)
                buffer[f * NUM_TAPS + k] = (word & 0x3FF, word >> 16 & 0x3FF)
    assert await bench.write(offset("LOAD_PHASE"), 1) == 0
    for f in range(NUM_FILTERS):
        for k in range(NUM_TAPS):
            data, _ = await bench.read(tap_offset(LOAD_TAP_BASE, f, k))
            assert data == tap_word(*buffer[f * NUM_TAPS + k])

    assert await bench.write(offset("CMD"), 4) == 0
    c = bench.cycle - 1
    await bench.idle(2)
    assert [hist[t]["load_cmd"] for t in range(c, c + 3)] == [1, 0, 0]
    assert [hist[t]["load_req"] for t in range(c, c + 3)] == [0, 1, 0]
    assert hist[c + 1]["load_re"] == pack_taps(buffer, 0)
    assert hist[c + 1]["load_im"] == pack_taps(buffer, 1)
    assert hist[c + 1]["load_phase"] == 1

    # Commit, snapshot and load in one write all act
    assert await bench.write(offset("CTRL"), 0x72) == 0
    assert await bench.write(offset("CMD"), 7) == 0
    c = bench.cycle - 1
    await bench.idle(3)
    assert hist[c + 1]["load_req"] == 1
    assert hist[c + 2]["cfg_activated"] == 1 and hist[c + 2]["cfg_cr_bypass"] == 0
    assert hist[c + 2]["cfg_freeze"] == 1
    data, _ = await bench.read(tap_offset(SNAP_TAP_BASE, 3, 14))
    assert data == tap_word(*hist[c]["inp"]["bank"][3 * NUM_TAPS + 14])

    # Masked command byte does nothing
    assert await bench.write(offset("CMD"), 7, strb=0xE) == 0
    await bench.idle(3)
    assert all(h["load_req"] == 0 for h in hist[-5:])


@cocotb.test()
async def test_interrupts(dut):
    bench = await make_bench(dut, 7)
    hist = bench.history

    # Raw bits are sticky whatever the enables
    bench.event_at[bench.cycle] = 0x21
    await bench.idle(2)
    assert hist[-1]["irq"] == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    status, _ = await bench.read(offset("IRQ_STATUS"))
    assert (raw, status) == (0x21, 0)
    assert await bench.write(offset("IRQ_ENABLE"), 0x01) == 0
    assert hist[-1]["irq"] == 0
    await bench.tick()
    assert hist[-1]["irq"] == 1
    status, _ = await bench.read(offset("IRQ_STATUS"))
    assert status == 0x01

    # Clearing a masked bit clears it in IRQ_RAW as well
    assert await bench.write(offset("IRQ_STATUS"), 0x20) == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    assert raw == 0x01

    # An event in the clock of its clear keeps the bit
    assert await bench.write(offset("IRQ_ENABLE"), 0xFF) == 0
    bench.event_at[bench.next_access_cycle()] = 0x01
    assert await bench.write(offset("IRQ_STATUS"), 0x01) == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    assert raw == 0x01

    # An event one cycle before the clear is cleared
    bench.event_at[bench.next_access_cycle() - 1] = 0x80
    assert await bench.write(offset("IRQ_STATUS"), 0x81) == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    assert raw == 0x00
    await bench.tick()
    assert hist[-1]["irq"] == 0

    # Strobes mask the clear
    bench.event_at[bench.cycle] = 0x0C
    await bench.tick()
    assert await bench.write(offset("IRQ_STATUS"), 0xFF, strb=0xE) == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    assert raw == 0x0C

    # The loss-of-signal bit sits in the second byte, for the enable and the clear
    assert await bench.write(offset("IRQ_STATUS"), 0x0C) == 0
    bench.event_at[bench.cycle] = 0x100
    await bench.tick()
    assert await bench.write(offset("IRQ_ENABLE"), 0x100, strb=0x1) == 0
    assert hist[-1]["irq"] == 0
    assert await bench.write(offset("IRQ_ENABLE"), 0x100, strb=0x2) == 0
    await bench.tick()
    assert hist[-1]["irq"] == 1
    status, _ = await bench.read(offset("IRQ_STATUS"))
    assert status == 0x100
    assert await bench.write(offset("IRQ_STATUS"), 0x1FF, strb=0x1) == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    assert raw == 0x100
    assert await bench.write(offset("IRQ_STATUS"), 0x100, strb=0x2) == 0
    raw, _ = await bench.read(offset("IRQ_RAW"))
    assert raw == 0x000
    assert await bench.write(offset("IRQ_ENABLE"), 0xFF) == 0

    # Random events against random clears and enables, checked by the model
    bench.random_events = 0.2
    for _ in range(150):
        choice = bench.rng.random()
        if choice < 0.4:
            await bench.write(offset("IRQ_STATUS"), bench.rng.getrandbits(8))
        elif choice < 0.6:
            await bench.write(offset("IRQ_ENABLE"), bench.rng.getrandbits(32))
        else:
            await bench.read(offset(bench.rng.choice(["IRQ_STATUS", "IRQ_RAW"])))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await make_bench(dut, 8)
    rng = bench.rng

    # Build up state: shadows, a pending commit, raw interrupts, load buffer
    bench.valid_fn = lambda t: 0
    await bench.write(offset("CTRL"), 0x7E)
    await bench.write(offset("CMD"), 1)
    await bench.write(tap_offset(LOAD_TAP_BASE, 1, 2), 0x01230321)
    await bench.write(offset("IRQ_ENABLE"), 0xFF)
    bench.event_at[bench.cycle] = 0x44
    await bench.write(offset("CMD"), 2)
    bench.event_at[bench.cycle + 1] = 0x7F
    await bench.idle(2)
    data, _ = await bench.read(offset("CNT_RST_SW"))
    assert data == 2

    # Reset falls between the setup and access phases of a write
    await bench.tick({"psel": 1, "pwrite": 1, "paddr": offset("CTRL"), "pwdata": 0x11,
                      "pstrb": 0xF})
    setup = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": offset("CTRL"),
             "pwdata": 0x11, "pstrb": 0xF}
    for _ in range(3):
        sample = await bench.tick(setup, rst_n=0)
        assert sample["pready"] == 0 and sample["pslverr"] == 0 and sample["irq"] == 0

    # A read set up in reset waits in the first cycle in which transfers are
    # accepted, one cycle after the release, and completes in the next
    await bench.tick({"psel": 1, "paddr": offset("CTRL")}, rst_n=0)
    bench.valid_fn = lambda t: 1
    released = bench.cycle
    sample = await bench.complete({"psel": 1, "penable": 1, "paddr": offset("CTRL")})
    assert sample["cycle"] == released + 2
    assert sample["prdata"] == 0x70 and sample["pslverr"] == 0
    for name in REGS:
        if REGS[name][1] == "RW":
            data, _ = await bench.read(offset(name))
            assert data == bench.build.reset_value(name), name
    for name in ["STATUS", "IRQ_RAW", "IRQ_STATUS", "SNAP_PHASE"] + COUNTERS:
        data, _ = await bench.read(offset(name))
        assert data == 0, name
    data, _ = await bench.read(tap_offset(LOAD_TAP_BASE, 1, 2))
    assert data == 0
    await bench.idle(3)
    assert all(h["cfg_activated"] == 0 for h in bench.history[-6:])

    # Write and unmapped access set up in reset complete in the first cycle with pready high
    for addr, err in ((offset("AGC_TARGET"), 0), (0x0FC, 1)):
        await bench.tick(rst_n=0)
        await bench.tick({"psel": 1, "pwrite": 1, "paddr": addr, "pwdata": 0x5A5A,
                          "pstrb": 0xF}, rst_n=0)
        released = bench.cycle
        sample = await bench.complete({"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr,
                                       "pwdata": 0x5A5A, "pstrb": 0xF})
        assert sample["cycle"] == released + 1
        assert sample["pslverr"] == err
    data, _ = await bench.read(offset("AGC_TARGET"))
    assert data == 1024

    await bench.tick(rst_n=0)
    await bench.tick({"psel": 1, "pwrite": 1, "paddr": offset("AGC_TARGET"),
                      "pwdata": 0x5A5A, "pstrb": 0xF}, rst_n=0)
    await bench.complete({"psel": 1, "penable": 1, "pwrite": 1, "paddr": offset("AGC_TARGET"),
                          "pwdata": 0x5A5A, "pstrb": 0xF})
    data, _ = await bench.read(offset("AGC_TARGET"))
    assert data == 0x5A5A

    # A read set up in the cycle of the release completes at the same time
    await bench.tick(rst_n=0)
    released = bench.cycle
    await bench.tick({"psel": 1, "paddr": offset("AGC_TARGET")})
    sample = await bench.complete({"psel": 1, "penable": 1, "paddr": offset("AGC_TARGET")})
    assert sample["cycle"] == released + 2
    assert bench.history[released]["pready"] == 0
    assert sample["prdata"] == 1024 and sample["pslverr"] == 0

    # A restart command cut by reset between its setup and access phases
    await bench.tick({"psel": 1, "pwrite": 1, "paddr": offset("CMD"), "pwdata": 8,
                      "pstrb": 0xF})
    await bench.tick({"psel": 1, "penable": 1, "pwrite": 1, "paddr": offset("CMD"),
                      "pwdata": 8, "pstrb": 0xF}, rst_n=0)
    await bench.idle(3)
    assert all(h["restart_cmd"] == 0 for h in bench.history[-4:])

    # Random traffic with resets at random points
    bench.random_events = 0.1
    for _ in range(6):
        for _ in range(rng.randrange(5, 30)):
            await random_transfer(bench)
        if rng.random() < 0.5:
            await bench.tick({"psel": 1, "pwrite": 1, "paddr": offset("CR"), "pwdata": 3,
                              "pstrb": 0xF})
        for _ in range(rng.randrange(1, 4)):
            await bench.tick(rst_n=0)
        await bench.tick()


async def random_transfer(bench):
    rng = bench.rng
    choice = rng.random()
    if choice < 0.45:
        name = rng.choice(list(REGS))
        addr = offset(name)
    elif choice < 0.75:
        addr = tap_offset(rng.choice([SNAP_TAP_BASE, LOAD_TAP_BASE]), rng.randrange(4),
                          rng.randrange(16))
    elif choice < 0.85:
        addr = offset("CMD")
    else:
        addr = rng.randrange(0x1000)
    write = rng.random() < 0.5
    data = rng.getrandbits(32)
    if addr == offset("CMD"):
        write, data = 1, rng.getrandbits(4)
    if addr == offset("CTRL") and rng.random() < 0.7:
        data &= ~1
    strb = rng.choice([0xF, 0xF, rng.getrandbits(4)])
    await bench.transfer(write, addr, data, strb)
    for _ in range(rng.choice([0, 0, 0, 1, 2])):
        await bench.tick()


@cocotb.test()
async def test_random_traffic(dut):
    bench = await make_bench(dut, 9)
    rng = bench.rng
    bench.random_events = 0.05
    bench.random_sup_err = True
    bench.random_monitors = True
    bench.prbs_add = lambda cycle: (rng.choice([0, 0, 1, 40]), rng.choice([0, 0, 3]))
    pattern = [rng.random() < 0.6 for _ in range(97)]
    bench.valid_fn = lambda t: pattern[t % 97] and not 1200 <= t < 1700
    for _ in range(900):
        if rng.random() < 0.05:
            bench.lock = rng.getrandbits(1)
            bench.sup_state = rng.randrange(5)
        await random_transfer(bench)


@cocotb.test()
async def test_restart_command(dut):
    bench = await make_bench(dut, 11)
    hist = bench.history

    # One pulse to the supervisor in the cycle of the access phase
    assert await bench.write(offset("CMD"), 8) == 0
    c = bench.cycle - 1
    await bench.idle(3)
    assert [hist[t]["restart_cmd"] for t in range(c - 1, c + 4)] == [0, 1, 0, 0, 0]
    assert all(hist[t]["load_req"] == 0 and hist[t]["load_cmd"] == 0 for t in range(c - 1, c + 4))

    # Back-to-back commands give one pulse each
    starts = []
    for _ in range(3):
        assert await bench.write(offset("CMD"), 8) == 0
        starts.append(bench.cycle - 1)
    await bench.idle(2)
    pulses = [h["cycle"] for h in hist[starts[0]:] if h["restart_cmd"]]
    assert pulses == starts

    # Every command bit in one write acts in the same clock
    assert await bench.write(offset("CTRL"), 0x72) == 0
    assert await bench.write(offset("CMD"), 0xF) == 0
    c = bench.cycle - 1
    await bench.idle(3)
    assert hist[c]["restart_cmd"] == 1 and hist[c]["load_cmd"] == 1 and hist[c + 1]["load_req"] == 1
    assert hist[c + 2]["cfg_activated"] == 1 and hist[c + 2]["cfg_cr_bypass"] == 0
    data, _ = await bench.read(tap_offset(SNAP_TAP_BASE, 0, 0))
    assert data == tap_word(*hist[c]["inp"]["bank"][0])

    # A masked byte, bit 3 of another register and an unaligned address do nothing
    mark = bench.cycle
    assert await bench.write(offset("CMD"), 0xFFFFFF08, strb=0xE) == 0
    assert await bench.write(offset("CTRL"), 0x78) == 0
    assert await bench.write(offset("CMD") + 1, 8) == 1
    assert await bench.write(offset("IRQ_STATUS"), 8) == 0
    await bench.idle(3)
    assert all(h["restart_cmd"] == 0 for h in hist[mark:])


async def read_counters(bench):
    values = []
    for name in COUNTERS:
        data, err = await bench.read(offset(name))
        assert err == 0
        values.append(data)
    return values


@cocotb.test()
async def test_event_counters(dut):
    bench = await make_bench(dut, 12)
    rng = bench.rng

    # Each event bit counts in its own counter, and the PRBS bit in none
    expected = [0] * len(COUNTERS)
    for _ in range(40):
        bits = rng.getrandbits(8)
        bench.event_at[bench.cycle] = bits
        await bench.tick()
        for i in range(len(COUNTERS)):
            expected[i] += bits >> i & 1
    assert await read_counters(bench) == expected

    # A read returns the count of its first access cycle: an increment in the
    # setup phase is seen, one in either access cycle is not
    name = "CNT_REBUILD"
    bit = COUNTERS.index(name)
    before, _ = await bench.read(offset(name))
    for delay, seen in ((0, 1), (1, 0), (2, 0)):
        bench.event_at[bench.cycle + delay] = 1 << bit
        data, _ = await bench.read(offset(name))
        assert data == before + seen, f"read with the increment {delay} cycles after setup"
        before += 1
    bench.event_at[bench.cycle] = 1 << bit
    await bench.tick()
    data, _ = await bench.read(offset(name))
    assert data == before + 1

    # A clear meeting an increment leaves 1, an increment in the setup phase is cleared
    for name in COUNTERS:
        bit = COUNTERS.index(name)
        bench.event_at[bench.next_access_cycle()] = 1 << bit
        assert await bench.write(offset(name), rng.getrandbits(32)) == 0
        data, _ = await bench.read(offset(name))
        assert data == 1, name
        bench.event_at[bench.cycle] = 1 << bit
        assert await bench.write(offset(name), 0) == 0
        data, _ = await bench.read(offset(name))
        assert data == 0, name

    # The clear takes the strobed bytes of the count
    name = "CNT_LOCK"
    bench.event_at.update({bench.cycle + t: 1 for t in range(300)})
    await bench.idle(300)
    data, _ = await bench.read(offset(name))
    assert data == 300
    assert await bench.write(offset(name), 0, strb=0x1) == 0
    data, _ = await bench.read(offset(name))
    assert data == 300 & 0xFF00
    assert await bench.write(offset(name), 0, strb=0xC) == 0
    data, _ = await bench.read(offset(name))
    assert data == 300 & 0xFF00
    assert await bench.write(offset(name), 0, strb=0x2) == 0
    data, _ = await bench.read(offset(name))
    assert data == 0

    # Random events against random clears and reads, checked by the model
    bench.random_events = 0.3
    for _ in range(200):
        name = rng.choice(COUNTERS)
        if rng.random() < 0.3:
            await bench.write(offset(name), rng.getrandbits(32), rng.choice([0xF, 0xF, 0x3, 0x1]))
        else:
            await bench.read(offset(name))


@cocotb.test()
async def test_counter_saturation(dut):
    bench = await make_bench(dut, 13)

    # Every counter one short of the top, then at the top for several more events
    await bench.hold_events(0x7F, COUNT_MAX - 1)
    assert await read_counters(bench) == [COUNT_MAX - 1] * len(COUNTERS)
    bench.event_at[bench.cycle] = 0x7F
    await bench.tick()
    assert await read_counters(bench) == [COUNT_MAX] * len(COUNTERS)
    for _ in range(5):
        bench.event_at[bench.cycle] = 0x7F
        await bench.tick()
    assert await read_counters(bench) == [COUNT_MAX] * len(COUNTERS)

    # A saturated counter cleared in the clock of an increment holds 1
    bench.event_at[bench.next_access_cycle()] = 1 << 2
    assert await bench.write(offset("CNT_REBUILD"), 0xFFFFFFFF) == 0
    data, _ = await bench.read(offset("CNT_REBUILD"))
    assert data == 1

    # Only the high byte cleared, with an increment, counts on from 0x00FF
    bench.event_at[bench.next_access_cycle()] = 1 << 3
    assert await bench.write(offset("CNT_RECENTER"), 0, strb=0x2) == 0
    data, _ = await bench.read(offset("CNT_RECENTER"))
    assert data == 0x0100


# -----------------------------------------------------------------------------
# Monitor and timing loop registers
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_monitor_registers(dut):
    bench = await make_bench(dut, 14)
    build = bench.build
    hist = bench.history

    # Field layout: SNR in 1/256 dB with its valid flag above, words as they come
    bench.monitors = {"snr_x": 0xFF80, "snr_y": 0x0C4D, "snr_valid": 1, "ted_word": 0x8001,
                      "ted_integ": 0x80000001, "prbs_sync": 2}
    expected = {"SNR_X": 0x1FF80, "SNR_Y": 0x10C4D, "TED_WORD": 0x8001,
                "TED_INTEG": 0x80000001, "PRBS_STATUS": 2 if build.en_prbs else 0}
    for name, value in expected.items():
        data, err = await bench.read(offset(name))
        assert (data, err) == (value, 0), f"{name} reads {data:#x}"
    bench.monitors["snr_valid"] = 0
    data, _ = await bench.read(offset("SNR_Y"))
    assert data == 0x0C4D

    # A read returns the inputs of its first access cycle, whatever they are in the others
    bench.random_monitors = True
    for name in ("SNR_X", "SNR_Y", "TED_WORD", "TED_INTEG", "PRBS_STATUS") * 20:
        data, err = await bench.read(offset(name))
        first = hist[-2]["inp"]
        assert err == 0
        if name == "TED_INTEG":
            assert data == first["ted_integ"]
        elif name == "TED_WORD":
            assert data == first["ted_word"]
        elif name == "PRBS_STATUS":
            assert data == (first["prbs_sync"] if build.en_prbs else 0)

    # Shadowed fields act only after a commit and a valid beat
    bench.random_monitors = False
    prbs_ctrl = 0x12 if build.en_prbs else 0
    assert await bench.write(offset("SNR_CTRL"), 0xFFFFFFF7) == 0
    assert await bench.write(offset("TED_CTRL"), 0xFFFFFFFF) == 0
    assert await bench.write(offset("PRBS_CTRL"), 0xFFFFFFF2) == 0
    for name, value in (("SNR_CTRL", 7), ("TED_CTRL", 0x001F1F01), ("PRBS_CTRL", prbs_ctrl)):
        data, _ = await bench.read(offset(name))
        assert data == value, f"{name} reads {data:#x}"
    assert hist[-1]["cfg_snr_log2"] == 10 and hist[-1]["cfg_ted_en"] == 0
    assert await bench.write(offset("CMD"), 1) == 0
    await bench.idle(3)
    active = {"cfg_snr_log2": 7, "cfg_ted_en": 1, "cfg_kp_shift": 31, "cfg_ki_shift": 31,
              "cfg_prbs_poly": 2 if build.en_prbs else 0, "cfg_prbs_inv": 1 if build.en_prbs else 0}
    for port, value in active.items():
        assert hist[-1][port] == value, f"{port} is {hist[-1][port]}"


async def read_prbs(bench):
    values = []
    for name in PRBS_ERR:
        data, err = await bench.read(offset(name))
        assert err == 0
        values.append(data)
    return values


@cocotb.test()
async def test_prbs_error_clear(dut):
    bench = await make_bench(dut, 15)
    rng = bench.rng
    hist = bench.history
    en = bench.build.en_prbs

    def clear_pulses(since):
        return [(h["cycle"], h["prbs_clear"]) for h in hist[since:] if h["prbs_clear"]]

    # Counts build up and read back, or read 0 without the checker
    bench.prbs_add = lambda cycle: (3, 5)
    await bench.idle(20)
    bench.prbs_add = lambda cycle: (0, 0)
    counts = list(bench.prbs_counts)
    assert counts[0] > 0 and counts[1] > 0
    assert await read_prbs(bench) == (counts if en else [0, 0])

    # One pulse in the access phase of a full write, for that polarization only
    mark = bench.cycle
    assert await bench.write(offset("PRBS_ERR_X"), rng.getrandbits(32)) == 0
    access = bench.cycle - 1
    await bench.idle(2)
    assert clear_pulses(mark) == ([(access, 1)] if en else [])
    assert await read_prbs(bench) == ([0, counts[1]] if en else [0, 0])

    # The addition of the clock of the clear stays in the counter
    t = bench.next_access_cycle()
    bench.prbs_add = lambda cycle: (7, 9) if cycle == t else (0, 0)
    mark = bench.cycle
    assert await bench.write(offset("PRBS_ERR_Y"), 0) == 0
    await bench.idle(2)
    assert clear_pulses(mark) == ([(t, 2)] if en else [])
    assert await read_prbs(bench) == ([7, 9] if en else [0, 0])

    # Reads, partial strobes, other registers and a bad address give no pulse
    mark = bench.cycle
    await read_prbs(bench)
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        assert await bench.write(offset("PRBS_ERR_X"), 0xFFFFFFFF, strb) == 0
        assert await bench.write(offset("PRBS_ERR_Y"), 0, strb) == 0
    assert await bench.write(offset("PRBS_STATUS"), 0xFFFFFFFF) == 0
    assert await bench.write(offset("PRBS_ERR_X") + 1, 0) == 1
    assert await bench.write(offset("CNT_LOCK"), 0) == 0
    await bench.idle(2)
    assert clear_pulses(mark) == []
    assert await read_prbs(bench) == ([7, 9] if en else [0, 0])

    # Back-to-back clears of both counters
    bench.prbs_add = lambda cycle: (1, 1)
    mark = bench.cycle
    assert await bench.write(offset("PRBS_ERR_X"), 0) == 0
    first = bench.cycle - 1
    assert await bench.write(offset("PRBS_ERR_Y"), 0) == 0
    second = bench.cycle - 1
    await bench.idle(2)
    assert clear_pulses(mark) == ([(first, 1), (second, 2)] if en else [])

    # Random clears, reads and additions, checked by the model
    bench.prbs_add = lambda cycle: (rng.choice([0, 1, 2, 100]), rng.choice([0, 4]))
    for _ in range(150):
        name = rng.choice(PRBS_REGS)
        if rng.random() < 0.4:
            await bench.write(offset(name), rng.getrandbits(32), rng.choice([0xF, 0xF, 0x3, 0x0]))
        else:
            await bench.read(offset(name))


# -----------------------------------------------------------------------------
# Register header
# -----------------------------------------------------------------------------

HEADER_VALUES = {
    "NNQ_ID_VALUE": BLOCK_ID,
    "NNQ_IRQ_EVENTS_MASK": 0x1FF,
    "NNQ_IRQ_LOCK_GAINED": 1 << 0,
    "NNQ_IRQ_LOCK_LOST": 1 << 1,
    "NNQ_IRQ_REBUILD": 1 << 2,
    "NNQ_IRQ_RECENTER": 1 << 3,
    "NNQ_IRQ_RESTART_DIV": 1 << 4,
    "NNQ_IRQ_RESTART_TMO": 1 << 5,
    "NNQ_IRQ_RESTART_SW": 1 << 6,
    "NNQ_IRQ_PRBS_ERR": 1 << 7,
    "NNQ_IRQ_LOS": 1 << 8,
    "NNQ_SKEW_RESET": 0,
    "NNQ_GRAD_POS_FIELD_MASK": 0x3F3F3F3F,
    "NNQ_FILTER_WXX": 0,
    "NNQ_FILTER_WXY": 1,
    "NNQ_FILTER_WYX": 2,
    "NNQ_FILTER_WYY": 3,
    "NNQ_NUM_FILTERS": NUM_FILTERS,
    "NNQ_TAPS_PER_FILTER": NUM_TAPS,
    "NNQ_TAP_WIDTH": TAP_W,
    "NNQ_SNAP_TAP_BASE": SNAP_TAP_BASE,
    "NNQ_LOAD_TAP_BASE": LOAD_TAP_BASE,
    "NNQ_LOAD_TAP_RE_MASK": 0x000003FF,
    "NNQ_LOAD_TAP_IM_MASK": 0x03FF0000,
    "NNQ_LOAD_TAP_RESET": 0,
    "NNQ_SUP_STATE_ACQUIRE": 0,
    "NNQ_SUP_STATE_TRACK": 1,
    "NNQ_SUP_STATE_REBUILD": 2,
    "NNQ_SUP_STATE_RECENTER": 3,
    "NNQ_SUP_STATE_RESTART": 4,
    "NNQ_CNT_MAX": COUNT_MAX,
    "NNQ_PRBS_POLY_PRBS7": 0,
    "NNQ_PRBS_POLY_PRBS15": 1,
    "NNQ_PRBS_POLY_PRBS23": 2,
    "NNQ_PRBS_POLY_PRBS31": 3,
    "NNQ_PRBS_ERR_MAX": PRBS_MAX,
}

# (macro stem, lsb, width)
HEADER_FIELDS = [
    ("BUILD_P", 0, 8), ("BUILD_G", 8, 4), ("BUILD_B", 12, 4), ("BUILD_EN_16QAM", 16, 1),
    ("BUILD_EN_PRBS", 17, 1), ("BUILD_TAPS", 20, 4),
    ("CMD_COMMIT", 0, 1), ("CMD_SNAPSHOT", 1, 1), ("CMD_TAP_LOAD", 2, 1),
    ("CMD_RESTART", 3, 1),
    ("STATUS_COMMIT_PENDING", 0, 1), ("STATUS_LOCK", 1, 1), ("STATUS_LOS", 2, 1),
    ("STATUS_SUP_STATE", 4, 3),
    ("CTRL_FMT", 0, 1), ("CTRL_FREEZE", 1, 1), ("CTRL_CR_BYPASS", 2, 1),
    ("CTRL_LEAK_EN", 3, 1), ("CTRL_DC_EN", 4, 1), ("CTRL_AGC_EN", 5, 1),
    ("CTRL_FREQ_EN", 6, 1),
    ("INGEST_DC_SHIFT", 0, 5), ("INGEST_AGC_SHIFT", 8, 5), ("INGEST_AGC_GAIN", 16, 12),
    ("AGC_TARGET_VALUE", 0, 16), ("LOS_CTRL_LOS_FLOOR", 0, 16), ("LOS_CTRL_LOS_COUNT", 16, 16),
    ("SKEW_FRAC", 0, 8), ("SKEW_INT", 8, 5),
    ("STEP_STEP_ACQ", 0, 5), ("STEP_STEP_TRK", 8, 5), ("STEP_LEAK_SHIFT", 16, 5),
    ("RADIUS_VALUE", 0, 20),
    ("CR_FREQ_SHIFT", 0, 4), ("CR_QAM_SCALE", 8, 8),
    ("SUP_CTRL_WIN_LOG2", 0, 4), ("SUP_CTRL_AUTO_EN", 4, 1), ("SUP_CTRL_LOCK_COUNT", 8, 4),
    ("SUP_CTRL_ACQ_TIMEOUT", 16, 16),
    ("SUP_TH_T_CORR", 0, 8), ("SUP_TH_T_DET", 8, 8), ("SUP_TH_T_WALK", 16, 8),
    ("NORM_VALUE", 0, 28), ("CNT_VALUE", 0, 16),
    ("DISP_LIM_GOOD_QPSK", 0, 8), ("DISP_LIM_KEEP_QPSK", 8, 8),
    ("DISP_LIM_GOOD_16QAM", 16, 8), ("DISP_LIM_KEEP_16QAM", 24, 8),
    ("DEC_LIM_DEC_GOOD", 0, 8), ("DEC_LIM_DEC_KEEP", 8, 8),
    ("TAP_RE", 0, 16), ("TAP_IM", 16, 16),
    ("SNAP_PHASE_D", 0, 1), ("LOAD_PHASE_D", 0, 1),
    ("SNR_CTRL_SNR_LOG2", 0, 4), ("SNR_VALUE", 0, 16), ("SNR_VALID", 16, 1),
    ("TED_CTRL_TED_EN", 0, 1), ("TED_CTRL_KP_SHIFT", 8, 5), ("TED_CTRL_KI_SHIFT", 16, 5),
    ("TED_WORD_VALUE", 0, 16),
    ("PRBS_CTRL_PRBS_POLY", 0, 2), ("PRBS_CTRL_PRBS_INV", 4, 1),
    ("PRBS_STATUS_SYNC_X", 0, 1), ("PRBS_STATUS_SYNC_Y", 1, 1),
]

HEADER_REGS = {
    "ID": "ID", "BUILD": "BUILD", "CMD": "CMD", "STATUS": "STATUS",
    "IRQ_STATUS": "IRQ_STATUS", "IRQ_ENABLE": "IRQ_ENABLE", "IRQ_RAW": "IRQ_RAW",
    "CTRL": "CTRL", "INGEST": "INGEST", "AGC_TARGET": "AGC_TARGET", "LOS_CTRL": "LOS_CTRL",
    "SKEW_XI": "SKEW_XI", "SKEW_XQ": "SKEW_XQ", "SKEW_YI": "SKEW_YI", "SKEW_YQ": "SKEW_YQ",
    "STEP": "STEP", "R2_QPSK": "R2_QPSK", "R2_16QAM": "R2_16QAM", "RDE_R1": "RDE_R1",
    "RDE_R2": "RDE_R2", "RDE_R3": "RDE_R3", "RDE_TH12": "RDE_TH12", "RDE_TH23": "RDE_TH23",
    "GRAD_POS0": "GRAD_POS0", "GRAD_POS1": "GRAD_POS1", "CR": "CR",
    "SUP_CTRL": "SUP_CTRL", "LOCK_TH": "LOCK_TH", "UNLOCK_TH": "UNLOCK_TH",
    "SUP_TH": "SUP_TH", "NORM_MAX": "NORM_MAX", "NORM_MIN": "NORM_MIN", "PWR_MIN": "PWR_MIN",
    "DISP_LIM": "DISP_LIM",
    "CNT_LOCK": "CNT_LOCK", "CNT_UNLOCK": "CNT_UNLOCK", "CNT_REBUILD": "CNT_REBUILD",
    "CNT_RECENTER": "CNT_RECENTER", "CNT_RST_DIV": "CNT_RST_DIV",
    "CNT_RST_TMO": "CNT_RST_TMO", "CNT_RST_SW": "CNT_RST_SW", "DEC_LIM": "DEC_LIM",
    "SUP_ERR": "SUP_ERR",
    "SNAP_PHASE": "SNAP_PHASE", "LOAD_PHASE": "LOAD_PHASE",
    "SNR_CTRL": "SNR_CTRL", "SNR_X": "SNR_X", "SNR_Y": "SNR_Y", "TED_CTRL": "TED_CTRL",
    "TED_WORD": "TED_WORD", "TED_INTEG": "TED_INTEG", "PRBS_CTRL": "PRBS_CTRL",
    "PRBS_STATUS": "PRBS_STATUS", "PRBS_ERR_X": "PRBS_ERR_X", "PRBS_ERR_Y": "PRBS_ERR_Y",
}


def parse_header(text):
    """Evaluate the header's macros: object-like ones to integers, function-like to callables."""
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    values = {}

    def to_python(expr):
        expr = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]?[lL]*\b", r"\1", expr)
        return expr.replace("/", "//")

    for line in text.splitlines():
        match = re.match(r"\s*#define\s+(NNQ_\w+)(\(([^)]*)\))?\s+(.+?)\s*$", line)
        if not match:
            continue
        name, args, expr = match.group(1), match.group(3), to_python(match.group(4))
        if args is None:
            values[name] = eval(expr, {}, dict(values))
        else:
            params = [a.strip() for a in args.split(",")]
            values[name] = eval(f"lambda {', '.join(params)}: {expr}", dict(values))
    return values


@cocotb.test()
async def test_register_header(dut):
    bench = Bench(dut, 10)
    macros = parse_header(HEADER.read_text())

    for name, stem in HEADER_REGS.items():
        assert macros[f"NNQ_{stem}_OFFSET"] == REGS[name][0], name
    for name in REGS:
        if REGS[name][1] == "RW" and not name.startswith(("GRAD_POS", "SKEW", "CR")):
            assert macros[f"NNQ_{name}_RESET"] == REGS[name][3], name
    for name, value in HEADER_VALUES.items():
        assert macros[name] == value, name
    for stem, lsb, width in HEADER_FIELDS:
        assert macros[f"NNQ_{stem}_SHIFT"] == lsb, stem
        assert macros[f"NNQ_{stem}_MASK"] == ((1 << width) - 1) << lsb, stem

    for p in range(1, 65):
        assert macros["NNQ_CR_RESET"](p) == (57 << 8) | freq_shift_reset(p), p
    for j in range(GRAD_MAX):
        assert macros["NNQ_GRAD_POS_OFFSET"](j) == (0x080 if j < 4 else 0x084)
        assert macros["NNQ_GRAD_POS_MASK"](j) == 0x3F << (8 * (j % 4))
        for p, g in ((48, 8), (4, 4), (bench.build.p, bench.build.g)):
            assert macros["NNQ_GRAD_POS_RESET"](j, p, g) == (j * (p // g) if j < g else 0)
    # Counter of each interrupt bit, and every register of the map in the header
    for i, name in enumerate(COUNTERS):
        assert macros["NNQ_CNT_OFFSET"](i) == REGS[name][0], name
    assert set(HEADER_REGS) == set(REGS)

    for f in range(NUM_FILTERS):
        for k in range(NUM_TAPS):
            assert macros["NNQ_SNAP_TAP_OFFSET"](f, k) == tap_offset(SNAP_TAP_BASE, f, k)
            assert macros["NNQ_LOAD_TAP_OFFSET"](f, k) == tap_offset(LOAD_TAP_BASE, f, k)

    # The header must also compile as C and give the same values
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check the header"
    names = [n for n, v in macros.items() if isinstance(v, int)]
    body = "\n".join(f'  printf("%s %llu\\n", "{n}", (unsigned long long)({n}));' for n in names)
    source = f'#include <stdio.h>\n#include "nnq_regs.h"\nint main(void) {{\n{body}\n  return 0;\n}}\n'
    with tempfile.TemporaryDirectory() as tmp:
        src = Path(tmp) / "header_check.c"
        exe = Path(tmp) / "header_check"
        src.write_text(source)
        subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent),
                        "-o", str(exe), str(src)], check=True)
        printed = subprocess.run([str(exe)], check=True, capture_output=True, text=True).stdout
    for line in printed.splitlines():
        name, value = line.split()
        assert int(value) == macros[name], name
