# =============================================================================
# cdc_env.py : CD compensator top-level testbench environment
# =============================================================================

import collections
import os
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

import cdc_model as cm

CLK_PERIOD_PS = 1875
# two synchronizer edges, then the ready flop of the ports
RESET_SYNC_EDGES = 3
MAX_REPORTED = 12
LANES = ("xi", "xq", "yi", "yq")


# -----------------------------------------------------------------------------
# Run settings
# -----------------------------------------------------------------------------

def setting(name, default):
    """A run setting from a plusarg (+NAME=value) or else the environment."""
    value = cocotb.plusargs.get(name)
    if value is None:
        value = os.environ.get(name, default)
    return value


def seed():
    return int(setting("NNQ_SEED", "1"))


def length(nominal, minimum=1):
    """Scale a nominal test length by NNQ_SCALE, for short CI runs."""
    scale = float(setting("NNQ_SCALE", "1.0"))
    return max(minimum, int(round(nominal * scale)))


class TbError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Value conversion
# -----------------------------------------------------------------------------

def pack_lane(samples):
    return int.from_bytes(np.asarray(samples, dtype=np.int64).astype(np.int8).tobytes(), "little")


def unpack_lane(value, count):
    return np.frombuffer(value.to_bytes(count, "little"), dtype=np.int8).astype(np.int64)


def read_uint(handle, what, errors):
    value = handle.value
    try:
        return value.to_unsigned()
    except (ValueError, AttributeError):
        try:
            return int(value)
        except ValueError:
            errors(f"{what} is not 0/1: {value}")
            return 0


def addr_of(name_or_addr):
    return cm.ADDR[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr


# -----------------------------------------------------------------------------
# APB4 driver
# -----------------------------------------------------------------------------

class ApbTxn:
    def __init__(self, addr, write, data=0, strb=0xF, prot=0):
        self.addr = addr
        self.write = write
        self.data = data
        self.strb = strb
        self.prot = prot
        self.rdata = None
        self.slverr = None
        self.cycle = None
        self.setup_cycle = None
        self.start_at = None
        self.done = Event()

    def __repr__(self):
        kind = f"write 0x{self.data:08x} strb {self.strb:x}" if self.write else "read"
        name = cm.NAMES.get(self.addr, f"0x{self.addr:03x}")
        return f"APB {kind} {name}"


class ApbDriver:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.queue = collections.deque()
        self.current = None
        self.phase = "idle"
        self.rng = random.Random(env.seed + 17)

    def start(self, txn, at_cycle=None):
        """Queue a transfer; with at_cycle its setup phase is in that cycle."""
        txn.start_at = at_cycle
        self.queue.append(txn)
        return txn

    def busy(self):
        return self.current is not None or bool(self.queue)

    async def write(self, addr, data, strb=0xF, at_cycle=None):
        txn = self.start(ApbTxn(addr, True, data, strb, self.rng.randrange(8)), at_cycle)
        await self.env.wait_event(txn.done, f"{txn}")
        return txn

    async def read(self, addr, at_cycle=None):
        txn = self.start(ApbTxn(addr, False, prot=self.rng.randrange(8)), at_cycle)
        await self.env.wait_event(txn.done, f"{txn}")
        return txn

    def drive(self, cycle):
        """Drive this cycle's pins; returns them as the model takes them."""
        dut = self.dut
        if self.phase == "idle" and self.queue:
            head = self.queue[0]
            if head.start_at is None or head.start_at <= cycle:
                if head.start_at is not None and head.start_at < cycle:
                    self.env.error(f"{head} could not start in cycle {head.start_at}")
                self.current = self.queue.popleft()
                self.current.setup_cycle = cycle
                self.phase = "setup"
        elif self.phase == "setup":
            self.phase = "access"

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

    def sample(self, cycle, pready):
        """Complete the access phase of this cycle if pready is high."""
        if self.phase != "access" or not pready:
            return None
        txn = self.current
        txn.cycle = cycle
        txn.slverr = read_uint(self.dut.pslverr_o, "pslverr_o", self.env.error)
        txn.rdata = 0 if txn.write else read_uint(self.dut.prdata_o, "prdata_o", self.env.error)
        self.current = None
        self.phase = "idle"
        return txn


# -----------------------------------------------------------------------------
# Input lanes
# -----------------------------------------------------------------------------

class AdcDriver:
    """Plays per-cycle entries: None is an invalid cycle, an array (4, S) a beat."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.items = collections.deque()
        self.start_at = None
        self.idle_event = Event()
        self.idle_event.set()
        self.rng = np.random.default_rng(env.seed + 29)

    def stop(self):
        self.items.clear()
        self.start_at = None
        self.idle_event.set()

    def play(self, entries, at_cycle=None):
        self.items.extend(entries)
        if at_cycle is not None:
            self.start_at = at_cycle
        if self.items:
            self.idle_event.clear()

    def pending(self):
        return len(self.items)

    async def wait_idle(self):
        if self.items:
            await self.env.wait_event(self.idle_event, "input playback", limit=10_000_000)

    def drive(self, cycle):
        lanes = None
        if self.items and (self.start_at is None or cycle >= self.start_at):
            lanes = self.items.popleft()
            if not self.items:
                self.idle_event.set()
                self.start_at = None
        dut = self.dut
        S = self.env.S
        if lanes is None:
            # invalid beats carry junk, which the block must ignore
            junk = self.rng.integers(-128, 128, size=(4, S))
            dut.adc_valid_i.value = 0
            for index, name in enumerate(LANES):
                getattr(dut, f"adc_{name}_i").value = pack_lane(junk[index])
            return None
        lanes = np.asarray(lanes, dtype=np.int64)
        dut.adc_valid_i.value = 1
        for index, name in enumerate(LANES):
            getattr(dut, f"adc_{name}_i").value = pack_lane(lanes[index])
        return lanes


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

class CdcEnv:
    def __init__(self, dut, max_cycles=200000, seed_value=None, with_model=True):
        self.dut = dut
        self.seed = seed() if seed_value is None else seed_value
        self.log = dut._log
        self.S = len(dut.adc_xi_i) // 8
        self.N = 8 * self.S // 3
        self.build = cm.CdcBuild(self.N)
        self.D = self.build.latency
        self.cycle = 0
        self.max_cycles = max_cycles
        self.errors = []
        self.error_count = 0
        self.rst_n = 0
        self.rst_driven = 0
        self.in_reset = True
        self.release_cycle = None
        self.first_cycle = 1 << 62
        self.apb = ApbDriver(self)
        self.adc = AdcDriver(self)
        self.valid_check = ValidChecker(self)
        self.tick = Event()
        self.observers = []
        self.model = cm.CdcModel(self.N) if with_model else None
        self.checker = ModelChecker(self, self.model) if with_model else None
        self.out_log = None
        self.check_quiet_reset = True

    # -------------------------------------------------------------------------
    # Errors and waiting
    # -------------------------------------------------------------------------

    def error(self, message):
        self.error_count += 1
        if len(self.errors) < MAX_REPORTED:
            self.errors.append(message)
            self.log.error(message)

    def check(self):
        if self.error_count:
            summary = "\n".join(self.errors)
            raise TbError(f"{self.error_count} check failures, first ones:\n{summary}")

    async def wait_event(self, event, what, limit=20000):
        deadline = self.cycle + limit
        while not event.is_set():
            await self.tick.wait()
            self.check()
            if self.cycle > deadline and not self.in_reset:
                raise TbError(f"cycle {self.cycle}: {what} did not complete within {limit} cycles")

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await self.tick.wait()
            self.check()

    async def wait_until(self, cycle):
        while self.cycle < cycle:
            await self.tick.wait()
            self.check()

    def model_cycle(self, cycle=None):
        return (self.cycle if cycle is None else cycle) - self.first_cycle

    def env_cycle(self, model_cycle):
        return model_cycle + self.first_cycle

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self, first=None):
        # An explicit falling edge on rst_n, so a random start state is reset
        # before the first clock edge.
        dut = self.dut
        dut.rst_n.value = 1
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.adc_valid_i.value = 0
        await Timer(CLK_PERIOD_PS // 8, unit="ps")
        dut.rst_n.value = 0
        Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2 + 1).start(start_high=False)
        cocotb.start_soon(self._run())
        return await self.reset(first=first)

    async def reset(self, hold=4, first=None):
        """Assert rst_n for hold cycles, with a transfer pending across the release.

        The pending transfer (an ID read unless given) must complete in the
        first cycle out of reset, or one cycle later for a read.
        """
        await self.tick.wait()
        self.rst_n = 0
        await self.wait_cycles(hold)
        txn = first if first is not None else ApbTxn(cm.ADDR["ID"], False)
        self.apb.start(txn)
        await self.wait_cycles(2)
        self.rst_n = 1
        await self.wait_event(txn.done, "first transfer after reset", limit=64)
        expect = self.first_cycle + (0 if txn.write else 1)
        if txn.cycle != expect:
            self.error(f"first transfer after reset completed in cycle {txn.cycle}, "
                       f"expected {expect} (release in {self.release_cycle} + "
                       f"{RESET_SYNC_EDGES} edges)")
        if first is None and (txn.rdata != cm.BLOCK_ID or txn.slverr):
            self.error(f"ID read in the first cycle out of reset gave 0x{txn.rdata:08x} "
                       f"pslverr {txn.slverr}")
        self.check()
        return txn

    async def reset_in(self, cycle, hold=4):
        """Assert rst_n in the given cycle and release it hold cycles later.

        Transfers and beats in flight run on into the reset. Returns the
        first cycle out of reset, which lies three cycles ahead.
        """
        if cycle <= self.cycle:
            raise TbError(f"reset wanted in cycle {cycle}, already in cycle {self.cycle}")
        await self.wait_until(cycle - 1)
        self.rst_n = 0
        await self.wait_cycles(hold)
        self.rst_n = 1
        await self.wait_cycles(1)
        return self.first_cycle

    # -------------------------------------------------------------------------
    # Clocked loop
    # -------------------------------------------------------------------------

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # reset pin
            if self.rst_driven != self.rst_n:
                self.rst_driven = self.rst_n
                dut.rst_n.value = self.rst_n
                if self.rst_n:
                    self.release_cycle = cycle
                    self.first_cycle = cycle + RESET_SYNC_EDGES
                else:
                    self.first_cycle = 1 << 62
                    if self.checker:
                        if self.checker.active:
                            self.model.note_reset()
                        self.checker.on_reset_asserted()
            in_reset = self.rst_n == 0 or cycle < self.first_cycle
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

            if cycle > self.max_cycles:
                self.error(f"watchdog: cycle {cycle} passed the limit of {self.max_cycles}")

            tick = self.tick
            self.tick = Event()
            tick.set()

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
