# =============================================================================
# cdc_env.py : CD compensator top-level testbench environment
# =============================================================================

import collections

import numpy as np

from cocotb.triggers import ReadOnly

import cdc_model as cm
import nnq_env_base as base
from nnq_env_base import LANES, TbError, length, read_uint, seed, setting, unpack_lane


# -----------------------------------------------------------------------------
# Register names
# -----------------------------------------------------------------------------

def addr_of(name_or_addr):
    return cm.ADDR[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr


# -----------------------------------------------------------------------------
# APB4 driver
# -----------------------------------------------------------------------------

class ApbTxn(base.ApbTxn):
    def where(self):
        return cm.NAMES.get(self.addr, f"0x{self.addr:03x}")


class ApbDriver(base.ApbDriver):
    txn_type = ApbTxn

    def drive(self, cycle):
        """Drive this cycle's pins; returns them as the model takes them."""
        dut = self.dut
        self.advance(cycle)

        if self.phase == "idle":
            pins = cm.ApbPins(0, 0, self.rng.getrandbits(1), self.rng.getrandbits(12),
                              self.rng.getrandbits(32), self.rng.getrandbits(4))
            prot = self.rng.getrandbits(3)
        else:
            txn = self.current
            pins = cm.ApbPins(1, int(self.phase == "access"), int(txn.write), txn.addr,
                              txn.data if txn.write else self.rng.getrandbits(32),
                              txn.strb if txn.write else 0)
            prot = txn.prot
        dut.psel_i.value = pins.sel
        dut.penable_i.value = pins.enable
        dut.pwrite_i.value = pins.write
        dut.paddr_i.value = pins.addr
        dut.pwdata_i.value = pins.wdata
        dut.pstrb_i.value = pins.strb
        dut.pprot_i.value = prot
        return pins


class AdcDriver(base.AdcDriver):
    idle_limit = 10_000_000


# -----------------------------------------------------------------------------
# Output sampling
# -----------------------------------------------------------------------------

class OutputSample:
    __slots__ = ("cycle", "valid", "lanes", "irq", "pready")


def sample_outputs(env, cycle):
    dut = env.dut
    err = env.error
    out = OutputSample()
    out.cycle = cycle
    out.valid = read_uint(dut.out_valid_o, "out_valid_o", err)
    out.irq = read_uint(dut.irq_o, "irq_o", err)
    out.pready = read_uint(dut.pready_o, "pready_o", err)
    out.lanes = None
    if out.valid:
        lanes = np.empty((4, env.S), dtype=np.int64)
        for index, name in enumerate(LANES):
            handle = getattr(dut, f"out_{name}_o")
            lanes[index] = unpack_lane(read_uint(handle, f"out_{name}_o", err), env.S)
        out.lanes = lanes
    return out


def describe_mismatch(cycle, expected, seen):
    diff = np.argwhere(expected != seen)
    listed = []
    for lane, index in diff[:6]:
        listed.append(f"{LANES[lane]}[{index}] expected {expected[lane, index]} "
                      f"seen {seen[lane, index]}")
    return f"cycle {cycle}: output beat differs in {len(diff)} values: " + ", ".join(listed)


# -----------------------------------------------------------------------------
# Lockstep checker against the cycle model
# -----------------------------------------------------------------------------

class ModelChecker:
    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.active = False
        self.beats = 0
        self.reads = 0
        self.writes = 0
        self.check_irq = True

    def on_reset(self):
        self.model.reset()
        self.active = True

    def on_reset_asserted(self):
        self.active = False

    def cycle(self, cycle, lanes, pins, out, txn):
        if not self.active:
            return
        env = self.env
        expect = self.model.step(lanes, pins)

        if expect.valid != out.valid:
            env.error(f"cycle {cycle}: out_valid_o {out.valid}, model {expect.valid}")
        elif out.valid:
            if not np.array_equal(expect.lanes, out.lanes):
                env.error(describe_mismatch(cycle, expect.lanes, out.lanes))
            self.beats += 1
        if self.check_irq and expect.irq != out.irq:
            env.error(f"cycle {cycle}: irq_o {out.irq}, model {expect.irq}")
        if expect.pready != out.pready:
            env.error(f"cycle {cycle}: pready_o {out.pready}, model {expect.pready}")
        if txn is None:
            return
        if not expect.done:
            env.error(f"cycle {cycle}: {txn} completed, the model completes nothing")
            return
        if txn.write:
            self.writes += 1
            if expect.slverr != txn.slverr:
                env.error(f"cycle {cycle}: {txn} pslverr {txn.slverr}, model {expect.slverr}")
        else:
            self.reads += 1
            if expect.slverr != txn.slverr or expect.rdata != txn.rdata:
                env.error(f"cycle {cycle}: {txn} gave 0x{txn.rdata:08x} pslverr {txn.slverr}, "
                          f"model 0x{expect.rdata:08x} pslverr {expect.slverr}")


# -----------------------------------------------------------------------------
# Latency check from the input valid alone
# -----------------------------------------------------------------------------

class ValidChecker:
    """Every second valid beat after reset is a B beat, whose block leaves in
    the D-th and (D+1)-th cycles after it."""

    def __init__(self, env):
        self.env = env
        self.D = env.build.latency
        self.latencies = collections.Counter()
        self.reset()

    def reset(self):
        self.parity = 0
        self.b_beats = collections.deque()
        self.expected = collections.deque()
        self.out_count = 0

    def cycle(self, cycle, valid_in, out):
        if valid_in:
            if self.parity:
                self.b_beats.append(cycle)
                self.expected.extend((cycle + self.D, cycle + self.D + 1))
            self.parity ^= 1
        while self.expected and self.expected[0] < cycle:
            self.expected.popleft()
        want = int(bool(self.expected) and self.expected[0] == cycle)
        if want != out.valid:
            self.env.error(f"cycle {cycle}: out_valid_o {out.valid}, expected {want} from "
                           f"the B beats {self.D} and {self.D + 1} cycles earlier")
        # measured latency, from the oldest unmatched B beat to a block's first beat
        if out.valid:
            if self.out_count % 2 == 0 and self.b_beats:
                self.latencies[cycle - self.b_beats.popleft()] += 1
            self.out_count += 1


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class CdcEnv(base.EnvBase):
    ID_ADDR = cm.ADDR["ID"]
    ID_VALUE = cm.BLOCK_ID

    def __init__(self, dut, max_cycles=200000, seed_value=None, with_model=True):
        super().__init__(dut, max_cycles, seed_value)
        self.N = 8 * self.S // 3
        self.build = cm.CdcBuild(self.N)
        self.D = self.build.latency
        self.apb = ApbDriver(self)
        self.adc = AdcDriver(self)
        self.valid_check = ValidChecker(self)
        self.observers = []
        self.model = cm.CdcModel(self.N) if with_model else None
        self.checker = ModelChecker(self, self.model) if with_model else None
        self.out_log = None

    def model_cycle(self, cycle=None):
        return (self.cycle if cycle is None else cycle) - self.first_cycle

    def env_cycle(self, model_cycle):
        return model_cycle + self.first_cycle

    # -------------------------------------------------------------------------
    # Clocked loop
    # -------------------------------------------------------------------------

    async def _run(self):
        while True:
            cycle = await self._next_cycle()

            # reset pin
            in_reset = self._reset_pin(cycle)
            if self.in_reset and not in_reset:
                self.valid_check.reset()
                if self.checker:
                    self.checker.on_reset()
            self.in_reset = in_reset

            # stimulus
            lanes = self.adc.drive(cycle)
            pins = self.apb.drive(cycle)

            await ReadOnly()

            # sample and check
            out = sample_outputs(self, cycle)
            txn = self.apb.sample(cycle, out.pready)
            if in_reset:
                lanes = None
                self._check_quiet(cycle, out)
                if txn is not None:
                    self.error(f"cycle {cycle}: {txn} completed in reset")
            else:
                self.valid_check.cycle(cycle, lanes is not None, out)
                if self.checker:
                    self.checker.cycle(cycle, lanes, pins, out, txn)
                if self.out_log is not None and out.valid:
                    self.out_log.append((cycle, out.lanes))
            for observer in self.observers:
                observer(cycle, lanes, pins, out, txn)
            if txn is not None:
                txn.done.set()

            self._end_cycle(cycle)

    def _reset_asserted(self):
        if self.checker:
            if self.checker.active:
                self.model.note_reset()
            self.checker.on_reset_asserted()

    def _check_quiet(self, cycle, out):
        if not self.check_quiet_reset:
            return
        pslverr = read_uint(self.dut.pslverr_o, "pslverr_o", self.error)
        if out.pready or pslverr or out.valid or out.irq:
            self.error(f"cycle {cycle}: in reset pready_o {out.pready} pslverr_o {pslverr} "
                       f"out_valid_o {out.valid} irq_o {out.irq}")

    # -------------------------------------------------------------------------
    # Register helpers
    # -------------------------------------------------------------------------

    async def write(self, name_or_addr, data, strb=0xF, expect_err=None, at_cycle=None):
        addr = addr_of(name_or_addr)
        txn = await self.apb.write(addr, data, strb, at_cycle)
        if expect_err is not None and txn.slverr != expect_err:
            self.error(f"{txn}: pslverr {txn.slverr}, expected {expect_err}")
        return txn

    async def read(self, name_or_addr, expect=None, expect_err=None, at_cycle=None):
        addr = addr_of(name_or_addr)
        txn = await self.apb.read(addr, at_cycle)
        if expect_err is not None and txn.slverr != expect_err:
            self.error(f"{txn}: pslverr {txn.slverr}, expected {expect_err}")
        if expect is not None and txn.rdata != expect:
            self.error(f"{txn}: 0x{txn.rdata:08x}, expected 0x{expect:08x}")
        return txn.rdata

    def write_at(self, name_or_addr, data, complete, strb=0xF):
        """Queue a write that completes in the given cycle."""
        return self.apb.start(ApbTxn(addr_of(name_or_addr), True, data, strb), complete - 1)

    def read_at(self, name_or_addr, taken):
        """Queue a read whose data are taken in the given cycle."""
        return self.apb.start(ApbTxn(addr_of(name_or_addr), False), taken - 1)

    async def wait_txn(self, txn):
        await self.wait_event(txn.done, f"{txn}")
        return txn

    async def commit(self, beta=None, gain=None):
        if beta is not None:
            await self.write("BETA", beta & 0xFFFFF)
        if gain is not None:
            await self.write("GAIN", gain)
        return await self.write("CMD", cm.CMD_COMMIT, expect_err=0)

    async def finish(self, drain=None):
        await self.adc.wait_idle()
        await self.wait_cycles(self.D + 8 if drain is None else drain)
        self.check()

    def cover(self, *names):
        """Fails when the model saw none of the named events."""
        self.log.info(f"model events: {dict(sorted(self.model.cover.items()))}")
        missing = [name for name in names if not self.model.cover[name]]
        if missing:
            self.error(f"stimulus missed: {', '.join(missing)}")
