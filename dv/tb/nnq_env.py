# =============================================================================
# nnq_env.py : top-level testbench environment
# =============================================================================

import collections
import os

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly

import nnq_env_base as base
import nnq_expect as ex
from nnq_env_base import ApbTxn, TbError, length, read_uint, seed, setting, unpack_lane

TED_LATENCY = 17


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

BUILDS = {
    "NNQ_CFG_DEFAULT": (True, True),
    "NNQ_CFG_LAYOUT":  (True, True),
    "NNQ_CFG_NO16QAM": (False, True),
    "NNQ_CFG_NOPRBS":  (True, False),
}


def build_name():
    return cocotb.plusargs.get("define+NNQ_BUILD") or os.environ.get("NNQ_BUILD", "NNQ_CFG_DEFAULT")


def build_options():
    """(EN_16QAM, EN_PRBS) of the simulated build."""
    return BUILDS[build_name()]


# -----------------------------------------------------------------------------
# Value conversion
# -----------------------------------------------------------------------------

def unpack_nibbles(value, count):
    raw = np.frombuffer(value.to_bytes((count + 1) // 2, "little"), dtype=np.uint8).astype(np.int64)
    out = np.empty(2 * raw.size, dtype=np.int64)
    out[0::2] = raw & 0xF
    out[1::2] = raw >> 4
    return out[:count]


# -----------------------------------------------------------------------------
# APB4 driver
# -----------------------------------------------------------------------------

class ApbDriver(base.ApbDriver):
    async def write(self, addr, data, strb=0xF, at_cycle=None):
        txn = await super().write(addr, data, strb, at_cycle)
        return txn.slverr

    async def read(self, addr, at_cycle=None):
        txn = await super().read(addr, at_cycle)
        return txn.rdata, txn.slverr

    def drive(self, cycle):
        dut = self.dut
        self.advance(cycle)

        if self.phase == "idle":
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.paddr_i.value = self.rng.getrandbits(12)
            dut.pwrite_i.value = self.rng.getrandbits(1)
            dut.pwdata_i.value = self.rng.getrandbits(32)
            dut.pstrb_i.value = self.rng.getrandbits(4)
            dut.pprot_i.value = self.rng.getrandbits(3)
            return
        txn = self.current
        dut.psel_i.value = 1
        dut.penable_i.value = 1 if self.phase == "access" else 0
        dut.paddr_i.value = txn.addr
        dut.pwrite_i.value = int(txn.write)
        dut.pwdata_i.value = txn.data if txn.write else self.rng.getrandbits(32)
        dut.pstrb_i.value = txn.strb if txn.write else 0
        dut.pprot_i.value = txn.prot


# -----------------------------------------------------------------------------
# ADC beat driver
# -----------------------------------------------------------------------------

class AdcDriver(base.AdcDriver):
    def __init__(self, env):
        super().__init__(env)
        self.stop_on_release = False


# -----------------------------------------------------------------------------
# Output monitor
# -----------------------------------------------------------------------------

class OutputBeat:
    __slots__ = ("cycle", "valid", "soft", "bits", "ted", "ted_valid", "irq")


class OutputMonitor:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.P = env.P

    def sample(self, cycle):
        dut = self.dut
        err = self.env.error
        out = OutputBeat()
        out.cycle = cycle
        out.valid = read_uint(dut.out_valid_o, "out_valid_o", err)
        out.irq = read_uint(dut.irq_o, "irq_o", err)
        out.ted_valid = read_uint(dut.ted_valid_o, "ted_valid_o", err)
        out.ted = read_uint(dut.ted_o, "ted_o", err)
        out.soft = None
        out.bits = None
        if out.valid:
            P = self.P
            soft = np.empty((2, P, 2), dtype=np.int64)
            soft[0, :, 0] = unpack_lane(read_uint(dut.out_x_soft_i_o, "out_x_soft_i_o", err), P)
            soft[0, :, 1] = unpack_lane(read_uint(dut.out_x_soft_q_o, "out_x_soft_q_o", err), P)
            soft[1, :, 0] = unpack_lane(read_uint(dut.out_y_soft_i_o, "out_y_soft_i_o", err), P)
            soft[1, :, 1] = unpack_lane(read_uint(dut.out_y_soft_q_o, "out_y_soft_q_o", err), P)
            bits = np.empty((2, P), dtype=np.int64)
            bits[0] = unpack_nibbles(read_uint(dut.out_x_bits_o, "out_x_bits_o", err), P)
            bits[1] = unpack_nibbles(read_uint(dut.out_y_bits_o, "out_y_bits_o", err), P)
            out.soft = soft
            out.bits = bits
        return out


def describe_mismatch(what, cycle, expected, seen):
    """First differing symbol of (2, P, 2) soft or (2, P) bits arrays."""
    expected = np.asarray(expected)
    seen = np.asarray(seen)
    diff = np.argwhere(expected != seen)
    listed = []
    for index in diff[:6]:
        index = tuple(int(i) for i in index)
        where = f"{'XY'[index[0]]}[{index[1]}]"
        if len(index) == 3:
            where += ".re" if index[2] == 0 else ".im"
        listed.append(f"{where} expected {expected[index]} seen {seen[index]}")
    return f"cycle {cycle}: {what} differs in {len(diff)} values: " + ", ".join(listed)


# -----------------------------------------------------------------------------
# Scoreboard against the reference model
# -----------------------------------------------------------------------------

class ModelScoreboard:
    """Steps the transaction-level model in lockstep with the design."""

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.active = False
        self.first_cycle = None
        self.beats = 0

    def on_reset(self, first_cycle):
        self.model.reset()
        self.first_cycle = first_cycle
        self.active = True

    def on_reset_asserted(self):
        self.active = False

    def model_cycle(self, cycle):
        return cycle - self.first_cycle

    def cycle(self, cycle, txn, lanes, out):
        if not self.active or cycle < self.first_cycle:
            return
        env = self.env
        model = self.model
        if txn is not None:
            if txn.write:
                perr = model.apb_write(txn.addr, txn.data, txn.strb)
                if int(perr) != txn.slverr:
                    env.error(f"cycle {cycle}: {txn} pslverr {txn.slverr}, model {int(perr)}")
            else:
                data, perr = model.apb_read(txn.addr)
                if int(perr) != txn.slverr or int(data) != txn.rdata:
                    env.error(f"cycle {cycle}: {txn} gave 0x{txn.rdata:08x} pslverr {txn.slverr}, "
                              f"model 0x{int(data):08x} pslverr {int(perr)}")

        if lanes is None:
            zero = np.zeros(env.S, dtype=np.int64)
            expect = model.step(0, zero, zero, zero, zero)
        else:
            expect = model.step(1, lanes[0], lanes[1], lanes[2], lanes[3])

        if int(expect["valid"]) != out.valid:
            env.error(f"cycle {cycle}: out_valid_o {out.valid}, model {int(expect['valid'])}")
        elif out.valid:
            soft = np.asarray(expect["soft"], dtype=np.int64)
            bits = np.asarray(expect["bits"], dtype=np.int64)
            if not np.array_equal(soft, out.soft):
                env.error(describe_mismatch("soft output against model", cycle, soft, out.soft))
            if not np.array_equal(bits, out.bits):
                env.error(describe_mismatch("hard bits against model", cycle, bits, out.bits))
            self.beats += 1
        for name, seen in (("irq", out.irq), ("ted", out.ted), ("ted_valid", out.ted_valid)):
            want = int(expect.get(name, 0)) & (0xFFFF if name == "ted" else 1)
            if want != seen:
                env.error(f"cycle {cycle}: {name} {seen}, model {want}")

    def taps_at(self, cycle):
        """Model tap set W(cycle) as (taps (4, 15, 2), d)."""
        m = self.model_cycle(cycle)
        model = self.model
        for name in ("taps", "taps_at", "tap_set", "w_at", "W"):
            fn = getattr(model, name, None)
            if callable(fn):
                result = fn(m)
                break
        else:
            raise TbError("the model has no tap set accessor")
        if isinstance(result, dict):
            taps, phase = result["taps"], result.get("d", result.get("phase"))
        else:
            taps, phase = result
        taps = np.asarray(taps)
        if np.iscomplexobj(taps):
            taps = np.stack((taps.real, taps.imag), axis=-1)
        taps = np.asarray(taps, dtype=np.int64)
        if taps.max(initial=0) > 511 or taps.min(initial=0) < -512:
            taps = taps >> ex.ACC_FRAC
        return taps, int(phase)


# -----------------------------------------------------------------------------
# Scoreboard against the independent butterfly reference
# -----------------------------------------------------------------------------

class LoadTracker:
    """Mirrors the tap load buffer from APB writes and reports TAP_LOAD."""

    def __init__(self, env, on_load):
        self.env = env
        self.on_load = on_load
        self.reset()

    def reset(self):
        self.words = np.zeros((4, ex.NUM_TAPS), dtype=np.int64)
        self.phase = 0

    def __call__(self, cycle, txn, lanes, out):
        if txn is None or not txn.write or txn.slverr:
            return
        base = ex.ADDR["LOAD_TAP"]
        if base <= txn.addr < base + 0x100 and (txn.addr >> 2) & 15 < ex.NUM_TAPS:
            f, k = (txn.addr - base) >> 6, (txn.addr >> 2) & 15
            old = int(self.words[f, k])
            self.words[f, k] = ex.merge_strobe(old, txn.data, txn.strb) & 0x03FF03FF
        elif txn.addr == ex.ADDR["LOAD_PHASE"] and txn.strb & 1:
            self.phase = txn.data & 1
        elif txn.addr == ex.ADDR["CMD"] and txn.data & ex.CMD_TAP_LOAD:
            taps = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
            for f in range(4):
                for k in range(ex.NUM_TAPS):
                    word = int(self.words[f, k])
                    taps[f, k] = (ex.sext(word, 10), ex.sext(word >> 16, 10))
            self.on_load(cycle, taps, self.phase)


class RefScoreboard:
    """Checks every output beat against ButterflyRef from the ADC samples.

    Beats are processed a few cycles after arrival so that a tap load that
    reaches back to them (cycle c - 6) is already known.
    """

    LAG = 8

    def __init__(self, env, ref):
        self.env = env
        self.ref = ref
        self.active = False
        self.pending = collections.deque()
        self.expected = collections.deque()
        self.beats = 0

    def on_reset(self, first_cycle):
        self.ref.reset()
        if hasattr(self, "loads"):
            self.loads.reset()
        self.pending.clear()
        self.expected.clear()
        self.active = True

    def on_reset_asserted(self):
        self.active = False
        self.pending.clear()
        self.expected.clear()

    def cycle(self, cycle, txn, lanes, out):
        if not self.active:
            return
        if lanes is not None:
            self.pending.append((cycle, lanes))
        while self.pending and self.pending[0][0] <= cycle - self.LAG:
            t, beat = self.pending.popleft()
            soft, bits = self.ref.beat(t, beat)
            self.expected.append((t + ex.LATENCY, soft, bits))
        if out.valid:
            if not self.expected or self.expected[0][0] != cycle:
                return
            _, soft, bits = self.expected.popleft()
            if not np.array_equal(soft, out.soft):
                self.env.error(describe_mismatch("soft output against convolution", cycle, soft, out.soft))
            if not np.array_equal(bits, out.bits):
                self.env.error(describe_mismatch("hard bits against decoder", cycle, bits, out.bits))
            self.beats += 1


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class NnqEnv(base.EnvBase):
    ID_ADDR = ex.ADDR["ID"]
    ID_VALUE = ex.ID_VALUE

    def __init__(self, dut, max_cycles=200000, seed_value=None):
        super().__init__(dut, max_cycles, seed_value)
        self.P = self.S // 2
        self.G = min(8, self.P)
        self.B = min(8, self.P)
        self.valid_history = collections.deque([0] * ex.LATENCY, maxlen=ex.LATENCY)
        self.ted_history = collections.deque([0] * TED_LATENCY, maxlen=TED_LATENCY)
        self.scoreboards = []
        self.monitors = []
        self.apb = ApbDriver(self)
        self.adc = AdcDriver(self)
        self.out = OutputMonitor(self)
        self.model = None
        self.model_sb = None

    def attach_model(self, model):
        self.model = model
        self.model_sb = ModelScoreboard(self, model)
        self.scoreboards.append(self.model_sb)
        if not self.in_reset:
            raise TbError("attach the model before the first reset completes")
        return self.model_sb

    def attach_ref(self, ref):
        sb = RefScoreboard(self, ref)
        self.scoreboards.append(sb)
        sb.loads = LoadTracker(self, ref.load)
        self.monitors.append(sb.loads)
        if not self.in_reset:
            sb.on_reset(self.first_cycle)
        return sb

    # -------------------------------------------------------------------------
    # Clocked loop
    # -------------------------------------------------------------------------

    async def _run(self):
        dut = self.dut
        while True:
            cycle = await self._next_cycle()

            # reset pin
            in_reset = self._reset_pin(cycle)
            if self.in_reset and not in_reset:
                if self.adc.stop_on_release:
                    self.adc.stop()
                for sb in self.scoreboards:
                    sb.on_reset(cycle)
            self.in_reset = in_reset

            # stimulus
            lanes = self.adc.drive(cycle)
            self.apb.drive(cycle)

            await ReadOnly()

            # sample and check
            out = self.out.sample(cycle)
            pready = read_uint(dut.pready_o, "pready_o", self.error)
            txn = self.apb.sample(cycle, pready)
            if in_reset:
                lanes = None
                self._check_quiet(cycle, pready, out)
                if txn is not None:
                    self.error(f"cycle {cycle}: {txn} completed in reset")
            valid_in = 0 if lanes is None else 1
            expect_valid = self.valid_history[0]
            self.valid_history.append(valid_in)
            if out.valid != expect_valid:
                self.error(f"cycle {cycle}: out_valid_o {out.valid}, input valid 53 cycles "
                           f"earlier {expect_valid}")
            # one timing-error word per valid beat, 17 cycles after it
            expect_ted = self.ted_history[0]
            self.ted_history.append(valid_in)
            if out.ted_valid != expect_ted:
                self.error(f"cycle {cycle}: ted_valid_o {out.ted_valid}, input valid "
                           f"{TED_LATENCY} cycles earlier {expect_ted}")

            for sb in self.scoreboards:
                sb.cycle(cycle, txn, lanes, out)
            for monitor in self.monitors:
                monitor(cycle, txn, lanes, out)
            if txn is not None:
                txn.done.set()

            self._end_cycle(cycle)

    def _reset_asserted(self):
        self.valid_history.extend([0] * ex.LATENCY)
        self.ted_history.extend([0] * TED_LATENCY)
        for sb in self.scoreboards:
            sb.on_reset_asserted()

    def _check_quiet(self, cycle, pready, out):
        if not self.check_quiet_reset:
            return
        pslverr = read_uint(self.dut.pslverr_o, "pslverr_o", self.error)
        if pready or pslverr or out.valid or out.ted_valid or out.irq:
            self.error(f"cycle {cycle}: in reset pready_o {pready} pslverr_o {pslverr} "
                       f"out_valid_o {out.valid} ted_valid_o {out.ted_valid} irq_o {out.irq}")

    # -------------------------------------------------------------------------
    # Register helpers
    # -------------------------------------------------------------------------

    async def write(self, name_or_addr, data, strb=0xF, expect_err=0):
        addr = ex.ADDR[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        err = await self.apb.write(addr, data, strb)
        if err != expect_err:
            self.error(f"write 0x{data:08x} to 0x{addr:03x}: pslverr {err}, expected {expect_err}")
        return err

    async def read(self, name_or_addr, expect=None, expect_err=0):
        addr = ex.ADDR[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        data, err = await self.apb.read(addr)
        if err != expect_err:
            self.error(f"read 0x{addr:03x}: pslverr {err}, expected {expect_err}")
        if expect is not None and data != expect:
            self.error(f"read 0x{addr:03x}: 0x{data:08x}, expected 0x{expect:08x}")
        return data

    async def commit(self):
        return await self.write("CMD", ex.CMD_COMMIT)

    async def load_taps(self, taps, phase, command=ex.CMD_TAP_LOAD):
        """Write the load buffer and issue TAP_LOAD; returns the command's cycle."""
        for f in range(4):
            for k in range(ex.NUM_TAPS):
                await self.write(ex.tap_addr(ex.ADDR["LOAD_TAP"], f, k),
                                 ex.tap_word(taps[f, k, 0], taps[f, k, 1]))
        await self.write("LOAD_PHASE", phase)
        txn = self.apb.start(ApbTxn(ex.ADDR["CMD"], True, command))
        await self.apb.wait(txn)
        if txn.slverr:
            self.error("TAP_LOAD command gave pslverr")
        return txn.cycle

    async def snapshot(self):
        """Issue SNAPSHOT and read the bank; returns (cycle, taps, d)."""
        txn = self.apb.start(ApbTxn(ex.ADDR["CMD"], True, ex.CMD_SNAPSHOT))
        await self.apb.wait(txn)
        _, taps, phase = await self.snapshot_read()
        return txn.cycle, taps, phase

    async def snapshot_read(self):
        """Read the snapshot bank as it stands; returns (cycle, taps, d)."""
        taps = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
        for f in range(4):
            for k in range(ex.NUM_TAPS):
                word = await self.read(ex.tap_addr(ex.ADDR["SNAP_TAP"], f, k))
                taps[f, k, 0] = ex.sext(word, 16)
                taps[f, k, 1] = ex.sext(word >> 16, 16)
                for half, shift in (("real", 0), ("imaginary", 16)):
                    field = (word >> shift) & 0xFFFF
                    if ex.sext(field, 16) != ex.sext(field, 10):
                        self.error(f"SNAP_TAP filter {f} tap {k} {half} 0x{field:04x} "
                                   f"is not sign-extended from 10 bits")
        phase = await self.read("SNAP_PHASE")
        if phase > 1:
            self.error(f"SNAP_PHASE 0x{phase:08x} has bits above bit 0")
        return self.cycle, taps, phase & 1

    async def finish(self, drain=ex.LATENCY + 8):
        await self.adc.wait_idle()
        await self.wait_cycles(drain)
        self.check()


# -----------------------------------------------------------------------------
# Model loading
# -----------------------------------------------------------------------------

def make_model(env, **kwargs):
    """The bit-exact reference model for this build; fails if it is missing."""
    try:
        from nnq_model import NnqModel
    except ImportError as exc:
        raise TbError(f"reference model not importable: {exc}") from exc
    en_16qam, en_prbs = build_options()
    build = dict(P=env.P, G=env.G, B=env.B, en_16qam=en_16qam, en_prbs=en_prbs)
    build.update(kwargs)
    return NnqModel(**build)


def compare_taps(env, what, expected, seen):
    expected_taps, expected_phase = expected
    seen_taps, seen_phase = seen
    if not np.array_equal(expected_taps, seen_taps):
        diff = np.argwhere(np.asarray(expected_taps) != np.asarray(seen_taps))
        listed = []
        for f, k, c in diff[:6]:
            listed.append(f"{ex.FILTERS[f]}[{k}].{'re' if c == 0 else 'im'} expected "
                          f"{expected_taps[f, k, c]} seen {seen_taps[f, k, c]}")
        env.error(f"{what}: {len(diff)} tap values differ: " + ", ".join(listed))
    if int(expected_phase) != int(seen_phase):
        env.error(f"{what}: d expected {expected_phase} seen {seen_phase}")
