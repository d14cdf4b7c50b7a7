# =============================================================================
# test_top_cover.py : directed runs for the test plan cover points
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import ApbTxn, NnqEnv, TbError, make_model

WIN_LOG2 = 6
AUTO_EN = 1 << 4
ALL_ONES = 0xFFFFFFFF
NORM_WIDE = (1 << 28) - 1

# Cycles from the last beat of a window to its action, and the beats that are
# filtered with a new set ahead of the action
NEW_SET_LEAD = 7


def sup_ctrl(auto=True, lock_count=1, timeout=0):
    return (timeout << 16) | (lock_count << 8) | (AUTO_EN if auto else 0) | WIN_LOG2


def sup_th(corr=255, det=0, walk=255):
    return (walk << 16) | (det << 8) | corr


# Every window good and none bad, no recovery, so lock comes after one window
CALM = {
    "SUP_CTRL": sup_ctrl(),
    "LOCK_TH": ALL_ONES,
    "UNLOCK_TH": ALL_ONES,
    "SUP_TH": sup_th(),
    "NORM_MAX": NORM_WIDE,
    "NORM_MIN": 0,
    "PWR_MIN": 0,
}


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

class Run:
    """A model-checked run with a continuous QPSK stream and action tracking."""

    def __init__(self, dut, seed_offset, max_cycles=200000):
        self.env = NnqEnv(dut, max_cycles=max_cycles)
        self.model = make_model(self.env)
        self.model.log_enabled = False
        self.sb = self.env.attach_model(self.model)
        self.rng = np.random.default_rng(self.env.seed + seed_offset)
        self.amp = 30.0
        self.period = None
        self.last_symbols = np.zeros(2, dtype=complex)

    async def start(self):
        await self.env.start()
        cocotb.start_soon(self._feed())

    def beats(self, count):
        """DP-QPSK without polarization rotation, symbols on the odd samples.

        The center spike reads sample 2n - 7, so with d = 0 it passes the
        symbols themselves, and both outputs pass the dispersion test of lock.
        """
        P = self.env.P
        rng = self.rng
        symbols = (rng.choice([-1.0, 1.0], size=(2, count * P))
                   + 1j * rng.choice([-1.0, 1.0], size=(2, count * P)))
        previous = np.concatenate((self.last_symbols[:, None], symbols[:, :-1]), axis=1)
        self.last_symbols = symbols[:, -1]
        samples = np.empty((2, 2 * count * P), dtype=complex)
        samples[:, 0::2] = 0.5 * (previous + symbols)
        samples[:, 1::2] = symbols
        samples = self.amp * samples + 2.0 * (rng.standard_normal(samples.shape)
                                              + 1j * rng.standard_normal(samples.shape))
        return st.lanes_from_complex(samples[0], samples[1], 2 * P)

    async def _feed(self):
        env = self.env
        while True:
            if len(env.adc.items) < 400:
                env.adc.play(self.beats(400))
            await env.tick.wait()

    def gap(self, first, last):
        """Invalid beats in cycles first to last, which must be in the future."""
        env = self.env
        items = env.adc.items
        for cycle in range(first, last + 1):
            index = cycle - env.cycle - 1
            if index < 0:
                raise TbError(f"cycle {env.cycle}: gap at {cycle} is already past")
            while len(items) <= index:
                items.extend(self.beats(100))
            items.insert(index, None)

    async def configure(self, values, ctrl=None):
        for name, value in values.items():
            await self.env.write(name, value)
        if ctrl is not None:
            await self.env.write("CTRL", ctrl)
        await self.env.commit()

    # -------------------------------------------------------------------------
    # Actions, in the cycles of the environment
    # -------------------------------------------------------------------------

    def actions(self):
        first = self.sb.first_cycle
        return [dict(entry, at=entry["cycle"] + first) for entry in self.model.actions]

    async def next_action(self, kind=None, limit=2000):
        seen = len(self.model.actions)
        deadline = self.env.cycle + limit
        while self.env.cycle < deadline:
            await self.env.wait_cycles(1)
            for entry in self.actions()[seen:]:
                if kind is None or entry["kind"] == kind:
                    return entry
            seen = len(self.model.actions)
        raise TbError(f"cycle {self.env.cycle}: no {kind or 'action'} within {limit} cycles")

    async def measure_period(self, kind):
        first = await self.next_action(kind)
        second = await self.next_action(kind)
        self.period = second["at"] - first["at"]
        if self.period != second["at"] - first["at"] or self.period < 100:
            raise TbError(f"action period {self.period} cycles")
        return second

    async def wait_lock(self, value=1, limit=3000):
        deadline = self.env.cycle + limit
        while self.model.lock != value:
            if self.env.cycle > deadline:
                raise TbError(f"cycle {self.env.cycle}: lock did not become {value}")
            await self.env.wait_cycles(1)

    async def command_at(self, setup_cycle, data, addr="CMD"):
        txn = self.env.apb.start(ApbTxn(ex.ADDR[addr], True, data), at_cycle=setup_cycle)
        await self.env.apb.wait(txn)
        if txn.slverr:
            self.env.error(f"write 0x{data:x} to {addr} in cycle {setup_cycle} gave pslverr")
        return txn

    async def meet(self, command, lead, offsets=(0, -1, 1)):
        """Lands a command in the cycle of the next supervisor action, trying
        each offset in turn. lead is the cycles from the command's setup
        phase to the cycle it acts in."""
        for offset in offsets:
            last = self.actions()[-1]["at"]
            target = last + self.period
            await self.command_at(target - lead + offset, command)
            await self.next_action()
            await self.env.wait_cycles(self.period // 2)

    async def gap_at_next_action(self, length=1):
        """Invalid beats from the first beat of the next action's new set on."""
        last = self.actions()[-1]["at"]
        target = last + self.period
        self.gap(target - NEW_SET_LEAD, target - NEW_SET_LEAD + length - 1)
        return await self.next_action()

    async def finish(self):
        self.env.adc.stop()
        await self.env.finish()
        if self.sb.beats == 0:
            raise TbError("no output beat compared")


def spike_taps(second=0, phase=0):
    """Center spike on wxx and wyy, with a tap of the given size after it."""
    taps = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
    for f in (0, 3):
        taps[f, ex.CENTER_TAP, 0] = ex.TAP_ONE
        taps[f, ex.CENTER_TAP + 1, 0] = second
    return taps, phase


async def lead_of(run, command, kind):
    """Cycles from a command's setup phase to the action it makes."""
    txn = await run.command_at(run.env.cycle + 2, command)
    entry = await run.next_action(kind, limit=40)
    return entry["at"] - txn.setup_cycle


# -----------------------------------------------------------------------------
# Supervisor actions from each state, and commands in their cycle
# -----------------------------------------------------------------------------

async def meet_all(run, lead_load, lead_restart, lead_commit, reload=None):
    await run.meet(ex.CMD_TAP_LOAD, lead_load)
    await run.meet(ex.CMD_RESTART, lead_restart)
    if reload is not None:
        await reload()
        await run.next_action()
    await run.meet(ex.CMD_COMMIT, lead_commit)
    await run.gap_at_next_action()


@cocotb.test()
async def cover_restarts(dut):
    """Divergence and time-out restarts from ACQUIRE and TRACK, with a tap
    load, a software restart, a commit and an input gap in the cycle of a
    restart."""
    run = Run(dut, 701)
    await run.start()
    env = run.env
    await run.configure(CALM, ctrl=ex.CTRL_FREEZE | 0x70)
    await env.load_taps(*spike_taps())

    lead_load = await lead_of(run, ex.CMD_TAP_LOAD, "load")
    lead_restart = await lead_of(run, ex.CMD_RESTART, "restart")
    # a commit acts with the first valid beat after its access phase
    lead_commit = 2

    # software restart and load in TRACK and in ACQUIRE, and a load whose
    # new set starts in a gap
    await run.wait_lock(1)
    await run.command_at(env.cycle + 2, ex.CMD_RESTART)
    await run.wait_lock(1)
    await run.command_at(env.cycle + 2, ex.CMD_TAP_LOAD)
    setup = env.cycle + 20
    run.gap(setup + lead_load - NEW_SET_LEAD - 1, setup + lead_load - NEW_SET_LEAD + 1)
    await run.command_at(setup, ex.CMD_TAP_LOAD)
    await run.wait_lock(1)

    # divergence from TRACK, then from ACQUIRE in every window
    await run.configure({"NORM_MAX": 0})
    await run.wait_lock(0)
    await run.measure_period("restart")
    await meet_all(run, lead_load, lead_restart, lead_commit)

    # acquisition time-out in every window
    await run.configure({"NORM_MAX": NORM_WIDE, "LOCK_TH": 0, "SUP_CTRL": sup_ctrl(timeout=1)})
    await run.measure_period("restart")
    await meet_all(run, lead_load, lead_restart, lead_commit)
    await run.finish()


@cocotb.test()
async def cover_rebuilds(dut):
    """Rebuilds from ACQUIRE and TRACK, with a tap load, a software restart,
    a commit and an input gap in the cycle of a rebuild."""
    run = Run(dut, 703)
    await run.start()
    env = run.env
    await run.configure(CALM, ctrl=ex.CTRL_FREEZE | 0x70)

    # the load buffer holds the center spike, so a load keeps the rebuilds going
    await env.load_taps(*spike_taps())
    lead_load = await lead_of(run, ex.CMD_TAP_LOAD, "load")
    lead_restart = await lead_of(run, ex.CMD_RESTART, "restart")

    # the determinant test flags the center spike once T_DET is at its top
    await run.wait_lock(1)
    await run.configure({"SUP_TH": sup_th(det=255)})
    await run.wait_lock(0)
    await run.measure_period("rebuild")
    await meet_all(run, lead_load, lead_restart, 2)
    await run.finish()


@cocotb.test()
async def cover_recenters(dut):
    """Re-centers in both directions from ACQUIRE and TRACK, with a tap load,
    a software restart, a commit and an input gap in the cycle of a
    re-center, and gaps across the slips of both directions."""
    run = Run(dut, 705)
    await run.start()
    env = run.env
    await run.configure(CALM, ctrl=ex.CTRL_FREEZE | 0x70)
    lead_load = await lead_of(run, ex.CMD_TAP_LOAD, "load")
    lead_restart = await lead_of(run, ex.CMD_RESTART, "restart")

    # A spike with a smaller tap after it walks down, then back up, so every
    # re-center wraps d and slips
    await env.load_taps(*spike_taps(second=128))
    await run.wait_lock(1)
    await run.configure({"SUP_TH": sup_th(walk=0)})
    entry = await run.next_action("recenter")
    if run.model.lock != 1:
        env.error("a re-center under lock dropped the lock")
    await run.measure_period("recenter")

    # gaps that hold the slip of each direction
    for _ in range(2):
        last = run.actions()[-1]["at"]
        target = last + run.period
        run.gap(target - NEW_SET_LEAD - 4, target + 12)
        entry = await run.next_action("recenter")
        if entry.get("slip") in (None, 0):
            env.error(f"re-center in cycle {entry['at']} did not slip")

    # from ACQUIRE, after a load of the same walking set, which a restart
    # replaces with the centered spike
    async def reload():
        await env.load_taps(*spike_taps(second=128))

    await reload()
    await run.measure_period("recenter")
    await meet_all(run, lead_load, lead_restart, 2, reload)
    await run.finish()


# -----------------------------------------------------------------------------
# Format switch under lock, limits of every value and accumulator
# -----------------------------------------------------------------------------

@cocotb.test()
async def cover_format_switch(dut):
    """Format switches under lock, from QPSK to 16QAM and back."""
    run = Run(dut, 707)
    await run.start()
    env = run.env
    values = dict(CALM, SUP_CTRL=sup_ctrl(auto=False))
    await run.configure(values, ctrl=ex.CTRL_FREEZE | 0x70)
    await run.wait_lock(1)
    await run.configure({}, ctrl=ex.CTRL_FREEZE | 0x70 | ex.CTRL_FMT)
    await env.wait_cycles(200)
    await run.configure({}, ctrl=ex.CTRL_FREEZE | 0x70)
    await env.wait_cycles(200)
    if run.model.lock != 1:
        env.error("lock lost across the format switches")
    await run.finish()


@cocotb.test()
async def cover_limits(dut):
    """The equalized symbol, error, soft output, tap accumulators, DC and
    gain estimates and timing integrator at their limits."""
    run = Run(dut, 709)
    run.amp = 120.0
    await run.start()
    env = run.env

    # large taps of both signs, a full-size step and no supervisor action
    taps = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
    taps[0, ex.CENTER_TAP, 0] = taps[1, ex.CENTER_TAP, 0] = 511
    taps[2, ex.CENTER_TAP, 0] = taps[3, ex.CENTER_TAP, 0] = -512
    # gain held at 1.0, so the large input reaches the butterfly
    await run.configure({"SUP_CTRL": sup_ctrl(auto=False), "STEP": (16 << 16) | (0 << 8) | 0,
                         "TED_CTRL": (0 << 16) | (0 << 8) | 1},
                        ctrl=ex.CTRL_DC_EN | ex.CTRL_FREQ_EN)
    await env.load_taps(taps, 0)
    await env.wait_cycles(400)
    await env.load_taps(taps, 1)
    await env.wait_cycles(400)

    # A late sampling phase on every lane drives the timing integrator to
    # its upper limit, the same pattern shifted by half a symbol to its lower
    for sign in (1, -1):
        pattern = np.array([100, -100 * sign, -100, 100 * sign] * (env.S // 4), dtype=np.int64)
        beats = [np.tile(pattern, (4, 1)) for _ in range(40)]
        env.adc.items.clear()
        env.adc.play(beats)
        await env.wait_cycles(60)

    # an unstable DC loop and a gain loop driven to both ends
    await run.configure({"INGEST": (256 << 16) | (0 << 8) | 0, "AGC_TARGET": 0xFFFF},
                        ctrl=0x70)
    await env.wait_cycles(300)
    await run.configure({"AGC_TARGET": 0})
    await env.wait_cycles(300)
    await run.finish()


# -----------------------------------------------------------------------------
# Skew set swaps
# -----------------------------------------------------------------------------

async def write_skews(run):
    for name in ex.SKEW_REGS:
        value = (int(run.rng.integers(0, 32)) << 8) | int(run.rng.integers(0, 256))
        await run.env.write(name, value)


@cocotb.test()
async def cover_skew_swaps(dut):
    """Skew set swaps to each set, after an abandoned computation, in an
    input gap, and a commit in the cycle a swap is due."""
    run = Run(dut, 711)
    await run.start()
    env = run.env
    swap = 128

    for _ in range(2):
        await write_skews(run)
        await env.commit()
        await env.wait_cycles(swap + 20)

    # a second commit abandons the first computation
    await write_skews(run)
    await env.commit()
    await env.wait_cycles(40)
    await write_skews(run)
    await env.commit()
    await env.wait_cycles(swap + 20)

    # swap inside a gap
    await write_skews(run)
    txn = await run.command_at(env.cycle + 2, ex.CMD_COMMIT)
    run.gap(txn.cycle + swap - 16, txn.cycle + swap + 16)
    await env.wait_cycles(swap + 60)

    # a commit in each cycle around the one where the swap is due
    for offset in range(-3, 4):
        await write_skews(run)
        txn = await run.command_at(env.cycle + 2, ex.CMD_COMMIT)
        await write_skews(run)
        await run.command_at(txn.setup_cycle + swap + offset, ex.CMD_COMMIT)
        await env.wait_cycles(swap + 20)
    await run.finish()


# -----------------------------------------------------------------------------
# Register accesses
# -----------------------------------------------------------------------------

@cocotb.test()
async def cover_registers(dut):
    """Reads and writes of every access type, partial strobes, every
    PSLVERR case, and a write in the first cycle out of reset."""
    env = NnqEnv(dut, max_cycles=20000)
    model = make_model(env)
    model.log_enabled = False
    env.attach_model(model)
    await env.start()

    # a write pending across a reset release completes in the first cycle
    await env.reset(first=ApbTxn(ex.ADDR["IRQ_ENABLE"], True, 0x5A))
    await env.read("IRQ_ENABLE", expect=0x5A)

    for name in ("IRQ_ENABLE", "CTRL", "LOAD_PHASE"):
        await env.read(name)
        await env.write(name, 0x3, strb=0x1)
        await env.write(name, 0x70)
    await env.read(ex.tap_addr(ex.ADDR["LOAD_TAP"], 2, 3))
    for name in ("ID", "STATUS", "SNR_X", "TED_INTEG", "PRBS_STATUS", "SNAP_PHASE"):
        await env.read(name)
        await env.write(name, 0xFFFFFFFF)
    await env.read(ex.tap_addr(ex.ADDR["SNAP_TAP"], 1, 14))
    await env.write(ex.tap_addr(ex.ADDR["SNAP_TAP"], 1, 14), 0x1234)
    await env.read("CMD", expect=0)
    await env.write("CMD", 0)
    await env.read("IRQ_STATUS")
    await env.write("IRQ_STATUS", 0xFF)
    for name in ("CNT_LOCK", "CNT_RST_SW", "PRBS_ERR_X"):
        await env.read(name)
        await env.write(name, 0)

    # errors
    await env.read(0x01C, expect=0, expect_err=1)
    await env.write(0x01C, 1, expect_err=1)
    await env.read(0x042, expect=0, expect_err=1)
    await env.write(0x041, 1, expect_err=1)
    await env.read(ex.ADDR["SNAP_TAP"] + 64 + 60, expect=0, expect_err=1)
    await env.write(ex.ADDR["LOAD_TAP"] + 128 + 60, 1, expect_err=1)
    await env.wait_cycles(20)
    env.check()
