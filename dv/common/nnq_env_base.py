# =============================================================================
# nnq_env_base.py : common parts of the top-level testbench environments
# =============================================================================

import collections
import os
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Timer

CLK_PERIOD_PS = 1875
# two synchronizer edges, then the ready flop of the ports
RESET_SYNC_EDGES = 3
MAX_REPORTED = 12
NEVER = 1 << 62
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


# -----------------------------------------------------------------------------
# APB4 transfers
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

    def where(self):
        return f"@0x{self.addr:03x}"

    def __repr__(self):
        kind = f"write 0x{self.data:08x} strb {self.strb:x}" if self.write else "read"
        return f"APB {kind} {self.where()}"


class ApbDriver:
    """Queue and phases of the transfers. A block's driver sets the pins."""

    txn_type = ApbTxn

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

    async def wait(self, txn):
        await self.env.wait_event(txn.done, f"{txn}")
        return txn

    async def write(self, addr, data, strb=0xF, at_cycle=None):
        txn = self.txn_type(addr, True, data, strb, self.rng.randrange(8))
        return await self.wait(self.start(txn, at_cycle))

    async def read(self, addr, at_cycle=None):
        txn = self.txn_type(addr, False, prot=self.rng.randrange(8))
        return await self.wait(self.start(txn, at_cycle))

    def advance(self, cycle):
        """Moves to the phase of this cycle, taking the next queued transfer."""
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

    def abandon(self):
        """Drops the transfer in flight, as a master reset with the block would."""
        txn = self.current
        self.current = None
        self.phase = "idle"
        return txn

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

    idle_limit = 20000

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
            await self.env.wait_event(self.idle_event, "input playback", limit=self.idle_limit)

    def drive(self, cycle):
        lanes = None
        if self.items and (self.start_at is None or cycle >= self.start_at):
            lanes = self.items.popleft()
            if not self.items:
                self.idle_event.set()
                self.start_at = None
        dut = self.dut
        if lanes is None:
            # invalid beats carry junk, which the block must ignore
            junk = self.rng.integers(-128, 128, size=(4, self.env.S))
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
# Environment
# -----------------------------------------------------------------------------

class EnvBase:
    """Clock, reset pin, error list and waits. A block's environment sets
    ID_ADDR and ID_VALUE, and adds its drivers, checkers and clocked loop."""

    ID_ADDR = 0x000
    ID_VALUE = 0

    def __init__(self, dut, max_cycles, seed_value):
        self.dut = dut
        self.seed = seed() if seed_value is None else seed_value
        self.log = dut._log
        self.S = len(dut.adc_xi_i) // 8
        self.cycle = 0
        self.max_cycles = max_cycles
        self.errors = []
        self.error_count = 0
        self.rst_n = 0
        self.rst_driven = 0
        self.in_reset = True
        self.release_cycle = None
        self.first_cycle = NEVER
        self.tick = Event()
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
        first cycle out of reset, or one cycle later for a read. Returns that
        transfer.
        """
        await self.tick.wait()
        self.rst_n = 0
        await self.wait_cycles(hold)
        txn = first if first is not None else self.apb.txn_type(self.ID_ADDR, False)
        self.apb.start(txn)
        await self.wait_cycles(2)
        self.rst_n = 1
        await self.wait_event(txn.done, "first transfer after reset", limit=64)
        expect = self.first_cycle + (0 if txn.write else 1)
        if txn.cycle != expect:
            self.error(f"first transfer after reset completed in cycle {txn.cycle}, "
                       f"expected {expect} (release in {self.release_cycle} + "
                       f"{RESET_SYNC_EDGES} edges)")
        if first is None and (txn.rdata != self.ID_VALUE or txn.slverr):
            self.error(f"ID read in the first cycle out of reset gave 0x{txn.rdata:08x} "
                       f"pslverr {txn.slverr}")
        self.check()
        return txn

    async def reset_in(self, cycle, hold=4, during=None):
        """Assert rst_n in the given cycle and release it hold cycles later.

        Transfers and beats in flight run on into the reset, so a test can
        place the assertion against them. during, if given, is called in the
        first cycle of the reset. Returns the first cycle out of reset, which
        lies three cycles ahead of the return.
        """
        if cycle <= self.cycle:
            raise TbError(f"reset wanted in cycle {cycle}, already in cycle {self.cycle}")
        await self.wait_until(cycle - 1)
        self.rst_n = 0
        await self.wait_cycles(1)
        if during is not None:
            during()
        await self.wait_cycles(hold - 1)
        self.rst_n = 1
        await self.wait_cycles(1)
        return self.first_cycle

    # -------------------------------------------------------------------------
    # Clocked loop steps
    # -------------------------------------------------------------------------

    async def _run(self):
        raise NotImplementedError

    def _reset_asserted(self):
        pass

    async def _next_cycle(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        return self.cycle

    def _reset_pin(self, cycle):
        """Drives rst_n as the test set it. True while the ports are closed."""
        if self.rst_driven != self.rst_n:
            self.rst_driven = self.rst_n
            self.dut.rst_n.value = self.rst_n
            if self.rst_n:
                self.release_cycle = cycle
                self.first_cycle = cycle + RESET_SYNC_EDGES
            else:
                self.first_cycle = NEVER
                self._reset_asserted()
        return self.rst_n == 0 or cycle < self.first_cycle

    def _end_cycle(self, cycle):
        if cycle > self.max_cycles:
            self.error(f"watchdog: cycle {cycle} passed the limit of {self.max_cycles}")
        tick = self.tick
        self.tick = Event()
        tick.set()
