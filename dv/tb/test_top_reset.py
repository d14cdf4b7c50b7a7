# =============================================================================
# test_top_reset.py : resets in traffic, transfers, recoveries and skew
# =============================================================================

import copy

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import ApbTxn, NnqEnv, TbError, length, make_model
from test_top_regs import check_reset_values

# Supervisor settings of the recovery tests: windows of 64 beats, all events
# raise irq_o, so the scoreboard sees every event in its own cycle
WIN_LOG2 = 6
LOCK_COUNT = 3
IRQ_ALL = 0xFF

# Cycles of model run-ahead when looking for the next action
HORIZON = 8 << WIN_LOG2

# Reset placement against an action made in cycle a: in the window that leads
# to it, during its evaluation, in the decision cycle, in the cycle of the
# action, just after its tap write and while stale updates are discarded
ACTION_OFFSETS = (-100, -40, -1, 0, 1, 2, 9)

# Reset placement against a command completed in cycle c, which acts in c + 1
COMMAND_OFFSETS = (0, 1, 2, 6)

# Reset placement against a skew commit completed in cycle c, with the beat
# of cycle c + 1 activating it and the new set in use from c + 129
SKEW_OFFSETS = (1, 2, 64, 128, 129)


# Registers that change with traffic. They are left out of the reset-value
# check while beats run, and check_quiet_registers reads them after the release.
LIVE = ("IRQ_ENABLE", "STATUS", "IRQ_STATUS", "IRQ_RAW", "CNT_LOCK", "CNT_UNLOCK",
        "CNT_REBUILD", "CNT_RECENTER", "CNT_RST_DIV", "CNT_RST_TMO", "CNT_RST_SW", "SUP_ERR",
        "SNR_X", "SNR_Y", "TED_WORD", "TED_INTEG", "PRBS_STATUS", "PRBS_ERR_X", "PRBS_ERR_Y")


def sup_ctrl(timeout=64, auto_en=1):
    return (timeout << 16) | (LOCK_COUNT << 8) | (auto_en << 4) | WIN_LOG2


# -----------------------------------------------------------------------------
# Environment and stimulus
# -----------------------------------------------------------------------------

async def start(dut, max_cycles=400000):
    env = NnqEnv(dut, max_cycles=max_cycles)
    model = make_model(env)
    model.log_enabled = False
    sb = env.attach_model(model)
    await env.start()
    return env, sb


def play_stream(env, rng, beats, gaps=False, amp=30.0):
    """A QPSK-like beat stream, long enough to run through the whole test."""
    stream = st.qpsk_beats(rng, beats, env.P, amp=amp, noise=3.0, angle=0.3, freq=0.001)
    if gaps:
        stream = st.interleave(stream, st.gap_pattern(rng, beats, gap_prob=0.05, long_prob=0.002,
                                                      long_max=20))
    env.adc.play(stream)


async def bus_idle(env):
    while env.apb.phase != "idle" or env.apb.queue:
        await env.wait_cycles(1)


async def timed_write(env, name, data, lead=4):
    """A write whose setup phase is placed lead cycles ahead; returns its
    completion cycle, which is the cycle after the setup phase."""
    await bus_idle(env)
    setup = env.cycle + lead
    txn = env.apb.start(ApbTxn(ex.ADDR[name], True, data), at_cycle=setup)
    await env.apb.wait(txn)
    if txn.cycle != setup + 1:
        env.error(f"{txn} set up in cycle {setup} completed in cycle {txn.cycle}")
    if txn.slverr:
        env.error(f"{txn} gave pslverr")
    return txn.cycle


async def reset_with_first_write(env, cycle, hold, name="IRQ_ENABLE", data=IRQ_ALL):
    """Reset in the given cycle with a write held across the release, which
    must complete in the first cycle out of reset."""
    txn = ApbTxn(ex.ADDR[name], True, data)

    def queue_write():
        env.apb.start(txn)

    first = await env.reset_in(cycle, hold, during=queue_write)
    await env.apb.wait(txn)
    if txn.cycle != first or txn.slverr:
        env.error(f"{txn} held across the release completed in cycle {txn.cycle} with pslverr "
                  f"{txn.slverr}, expected cycle {first} without error")
    return first


async def check_quiet_registers(env):
    """Status, events and monitor registers as from power-up. The scoreboard
    checks every read against the model too; these values are the
    specification's own."""
    for name in ("STATUS", "IRQ_STATUS", "IRQ_RAW", "CNT_LOCK", "CNT_UNLOCK", "CNT_REBUILD",
                 "CNT_RECENTER", "CNT_RST_DIV", "CNT_RST_TMO", "CNT_RST_SW", "SUP_ERR",
                 "SNR_X", "SNR_Y", "PRBS_STATUS", "PRBS_ERR_X", "PRBS_ERR_Y", "SNAP_PHASE"):
        await env.read(name, expect=0)
    for f, k in ((0, 7), (1, 0), (2, 14), (3, 7)):
        await env.read(ex.tap_addr(ex.ADDR["SNAP_TAP"], f, k), expect=0)


async def check_snapshot_bank_zero(env):
    for f in range(4):
        for k in range(ex.NUM_TAPS):
            await env.read(ex.tap_addr(ex.ADDR["SNAP_TAP"], f, k), expect=0)
    await env.read("SNAP_PHASE", expect=0)


def run_ahead(env, kinds, horizon=HORIZON):
    """The next action of the given kinds, found by stepping a copy of the
    model over the queued beats with no further register writes. Returns
    the action record (its cycle in model cycles), the actions before it and
    the decisions of the copy."""
    model = copy.deepcopy(env.model)
    known = len(model.actions)
    zero = np.zeros(env.S, dtype=np.int64)
    items = list(env.adc.items)
    for index in range(horizon):
        entry = items[index] if index < len(items) else None
        if entry is None:
            model.step(0, zero, zero, zero, zero)
        else:
            model.step(1, *entry)
        for action in model.actions[known:]:
            if action["kind"] in kinds:
                return action, model.actions[known:-1], model.decisions
    return None, model.actions[known:], model.decisions


def made(env, kind, model_cycle):
    return any(a["kind"] == kind and a["cycle"] == model_cycle for a in env.model.actions)


# -----------------------------------------------------------------------------
# Idle, traffic and first access
# -----------------------------------------------------------------------------

@cocotb.test()
async def reset_idle(dut):
    """Reset with no beat and no transfer in flight. A write held across the
    release completes in the first cycle out of reset, every register reads
    its reset value, and traffic after it matches the model."""
    env, sb = await start(dut)
    rng = np.random.default_rng(env.seed + 401)
    await env.write("CTRL", ex.CTRL_FREEZE | 0x70)
    await env.write("SKEW_YI", (7 << 8) | 99)
    await env.write("IRQ_ENABLE", 0x3C)
    await env.commit()
    await env.wait_cycles(20)

    await reset_with_first_write(env, env.cycle + 2, hold=3, data=0x81)
    await env.read("IRQ_ENABLE", expect=0x81)
    await check_reset_values(env, skip=("IRQ_ENABLE",))
    await check_snapshot_bank_zero(env)

    play_stream(env, rng, length(800, 300), gaps=True)
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


@cocotb.test()
async def reset_traffic(dut):
    """Resets with the beat stream running into and out of them, loops
    adapting and a tap load in force, some asserted again between the
    release and the first cycle out of reset. Every output after each
    release is bit-exact with the model from power-up, a beat in the first
    cycle out of reset is accepted, and accesses set up in that cycle
    complete one cycle later (write) and two later (read)."""
    env, sb = await start(dut)
    rng = np.random.default_rng(env.seed + 403)
    play_stream(env, rng, length(8000, 5000))

    for round_index in range(length(4, 3)):
        await env.write("IRQ_ENABLE", IRQ_ALL)
        await env.write("STEP", (16 << 16) | (11 << 8) | int(rng.integers(5, 9)))
        await env.write("SKEW_XQ", (int(rng.integers(0, 8)) << 8) | int(rng.integers(0, 256)))
        await env.commit()
        await env.load_taps(ex.random_taps(rng, 20), int(rng.integers(0, 2)))
        await env.wait_cycles(int(rng.integers(50, 400)))

        # an access set up in the first cycle out of reset, a write in even
        # rounds and a read in odd ones
        hold = int(rng.integers(1, 7))
        first = await env.reset_in(env.cycle + 1, hold)
        if round_index % 2:
            # asserted again before the block has left reset
            first = await env.reset_in(first - int(rng.integers(1, 3)), int(rng.integers(1, 4)))
        if round_index % 2:
            txn = env.apb.start(ApbTxn(ex.ADDR["ID"], False), at_cycle=first)
        else:
            txn = env.apb.start(ApbTxn(ex.ADDR["IRQ_ENABLE"], True, 0x5A), at_cycle=first)
        await env.apb.wait(txn)
        expect = first + (1 if txn.write else 2)
        if txn.cycle != expect or txn.slverr:
            env.error(f"{txn} set up in the first cycle out of reset ({first}) completed in "
                      f"{txn.cycle} pslverr {txn.slverr}, expected {expect}")
        if not txn.write and txn.rdata != ex.ID_VALUE:
            env.error(f"ID read in the first cycle out of reset gave 0x{txn.rdata:08x}")
        await check_quiet_registers(env)
        await check_reset_values(env, skip=LIVE)
        await env.wait_cycles(100)

    env.adc.stop()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


# -----------------------------------------------------------------------------
# APB transfers cut by a reset
# -----------------------------------------------------------------------------

APB_CASES = (
    # (name, write, reset offset from the setup cycle, abandoned in reset)
    ("write, reset in the setup phase", True, 0, False),
    ("write, reset in the access phase", True, 1, False),
    ("read, reset in the setup phase", False, 0, False),
    ("read, reset in the wait state", False, 1, False),
    ("read, reset in the completing cycle", False, 2, False),
    ("write abandoned in reset", True, 1, True),
    ("read abandoned in reset", False, 1, True),
)


@cocotb.test()
async def reset_apb_transfer(dut):
    """Reset after PSEL and before PENABLE, and after PENABLE, of writes and
    reads, with traffic running. No transfer completes in reset. A transfer
    held across the release completes in the first cycle out of reset (a
    read one cycle later) and acts on the reset state. A transfer dropped by
    the master in reset has no effect."""
    env, sb = await start(dut)
    rng = np.random.default_rng(env.seed + 405)
    play_stream(env, rng, 6000, gaps=True)

    for name, write, offset, abandon in APB_CASES:
        # events and shadows that a reset must clear
        await env.write("IRQ_ENABLE", IRQ_ALL)
        await env.write("CMD", ex.CMD_RESTART)
        await env.write("CTRL", 0x70 | ex.CTRL_CR_BYPASS)
        await env.wait_cycles(int(rng.integers(10, 80)))
        await bus_idle(env)

        setup = env.cycle + 4
        data = int(rng.integers(1, 0x80))
        if write:
            txn = ApbTxn(ex.ADDR["IRQ_ENABLE"], True, data)
        else:
            txn = ApbTxn(ex.ADDR["IRQ_RAW"], False)
        env.apb.start(txn, at_cycle=setup)
        first = await env.reset_in(setup + offset, int(rng.integers(1, 6)),
                                   during=env.apb.abandon if abandon else None)
        if abandon:
            await env.wait_cycles(4)
            if txn.done.is_set():
                env.error(f"{name}: the dropped transfer completed in cycle {txn.cycle}")
        else:
            await env.apb.wait(txn)
            expect = first + (0 if write else 1)
            if txn.cycle != expect or txn.slverr:
                env.error(f"{name}: {txn} completed in cycle {txn.cycle} pslverr {txn.slverr}, "
                          f"expected cycle {expect} without error")
            if not write and txn.rdata != 0:
                env.error(f"{name}: IRQ_RAW read across the release gave 0x{txn.rdata:02x}")
        env.log.info(f"{name}: release in {env.release_cycle}, first cycle {first}, "
                     f"transfer done in {txn.cycle}")

        await env.read("IRQ_ENABLE", expect=data if write and not abandon else 0)
        await env.read("CTRL", expect=0x70)
        await env.read("IRQ_RAW", expect=0)
        await env.read("CNT_RST_SW", expect=0)
        await env.wait_cycles(int(rng.integers(60, 120)))

    env.adc.stop()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


# -----------------------------------------------------------------------------
# Recovery actions cut by a reset
# -----------------------------------------------------------------------------

def singular_taps():
    taps = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
    taps[0, ex.CENTER_TAP, 0] = ex.TAP_ONE
    taps[2, ex.CENTER_TAP, 0] = ex.TAP_ONE
    return taps


def walked_taps():
    taps = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
    taps[0, ex.CENTER_TAP + 3, 0] = ex.TAP_ONE
    taps[3, ex.CENTER_TAP + 3, 0] = ex.TAP_ONE
    return taps


def zero_taps():
    return np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)


RECOVERIES = {
    # kind and event of the action, taps loaded to provoke it, settings
    "rebuild":     dict(kind="rebuild", taps=singular_taps),
    "recenter":    dict(kind="recenter", taps=walked_taps),
    "restart_div": dict(kind="restart", event=4, taps=zero_taps),
    "restart_tmo": dict(kind="restart", event=5, timeout=2, only_timeout=True),
}


async def configure_recovery(env, case):
    await env.write("IRQ_ENABLE", IRQ_ALL)
    await env.write("SUP_CTRL", sup_ctrl(timeout=case.get("timeout", 0)))
    if case.get("only_timeout"):
        # no window is good, and no condition other than the timeout can act
        await env.write("LOCK_TH", 0)
        await env.write("SUP_TH", (255 << 16) | 255)
        await env.write("NORM_MAX", 0x0FFFFFFF)
        await env.write("NORM_MIN", 0)
    await env.commit()


async def provoke(env, case):
    """Provokes the action of the case; returns its predicted model cycle."""
    if "taps" in case:
        await env.load_taps(case["taps"](), 0)
    action, before, decisions = run_ahead(env, (case["kind"],))
    before = [a for a in before if a["kind"] != "load"]
    if action is None or before:
        for record in decisions[-4:]:
            env.log.info(f"decision in model cycle {record.get('cycle')}: action "
                         f"{record.get('action')}, {record.get('conditions')}")
        raise TbError(f"no {case['kind']} ahead of the model, or other actions first: "
                      f"{[(a['kind'], a['cycle']) for a in before]}")
    if "event" in case and action.get("event") != case["event"]:
        raise TbError(f"restart ahead with event {action.get('event')}, wanted {case['event']}")
    return action["cycle"]


async def run_recovery(dut, name):
    case = RECOVERIES[name]
    env, sb = await start(dut)
    rng = np.random.default_rng(env.seed + 407)
    play_stream(env, rng, 8000)
    await configure_recovery(env, case)

    for index, offset in enumerate(ACTION_OFFSETS):
        action_cycle = await provoke(env, case)
        reset_cycle = sb.first_cycle + action_cycle + offset
        hold = int(rng.integers(1, 6))
        env.log.info(f"{name}: action predicted in cycle {sb.first_cycle + action_cycle}, "
                     f"reset in {reset_cycle} for {hold}")
        await env.wait_until(reset_cycle - 1)
        if offset > 0 and not made(env, case["kind"], action_cycle):
            env.error(f"{name}: the model made no {case['kind']} in cycle "
                      f"{sb.first_cycle + action_cycle}")
        await reset_with_first_write(env, reset_cycle, hold)
        await check_quiet_registers(env)
        if index == 0:
            await check_reset_values(env, skip=LIVE)
        await configure_recovery(env, case)

    # the action still runs to completion after all the resets
    action_cycle = await provoke(env, case)
    await env.wait_until(sb.first_cycle + action_cycle + 80)
    if not made(env, case["kind"], action_cycle):
        env.error(f"{name}: no {case['kind']} after the resets")
    env.adc.stop()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


@cocotb.test()
async def reset_rebuild(dut):
    """Reset around a rebuild from singular taps: in the window that leads to
    it, in the decision cycle, in the cycle of the action and after it."""
    await run_recovery(dut, "rebuild")


@cocotb.test()
async def reset_recenter(dut):
    """Reset around a re-center from walked taps, placed as for the rebuild."""
    await run_recovery(dut, "recenter")


@cocotb.test()
async def reset_restart_divergence(dut):
    """Reset around a restart on divergence from all-zero taps."""
    await run_recovery(dut, "restart_div")


@cocotb.test()
async def reset_restart_timeout(dut):
    """Reset around a restart on the acquisition timeout, with LOCK_TH at 0
    so that no window is good and the other conditions switched off."""
    await run_recovery(dut, "restart_tmo")


async def run_command(dut, command, kind):
    env, sb = await start(dut)
    rng = np.random.default_rng(env.seed + 409)
    play_stream(env, rng, 6000, gaps=True)
    await configure_recovery(env, {})

    for offset in COMMAND_OFFSETS:
        if command == ex.CMD_TAP_LOAD:
            taps = ex.random_taps(rng, 30)
            for f in range(4):
                for k in range(ex.NUM_TAPS):
                    await env.write(ex.tap_addr(ex.ADDR["LOAD_TAP"], f, k),
                                    ex.tap_word(taps[f, k, 0], taps[f, k, 1]))
            await env.write("LOAD_PHASE", 1)
        await env.wait_cycles(int(rng.integers(0, 40)))
        await bus_idle(env)
        setup = env.cycle + 4
        done = setup + 1
        txn = env.apb.start(ApbTxn(ex.ADDR["CMD"], True, command), at_cycle=setup)
        hold = int(rng.integers(1, 6))

        if offset == 0:
            # the command is held across the reset and acts on the reset state
            first = await env.reset_in(done, hold)
            await env.apb.wait(txn)
            if txn.cycle != first or txn.slverr:
                env.error(f"{txn} held across the release completed in cycle {txn.cycle} "
                          f"pslverr {txn.slverr}, expected {first}")
            await env.wait_cycles(4)
            if not made(env, kind, sb.model_cycle(first + 1)):
                env.error(f"the model made no {kind} in cycle {first + 1}")
            await env.read("CNT_RST_SW", expect=int(command == ex.CMD_RESTART))
        else:
            await env.wait_until(done + offset - 1)
            if txn.cycle != done:
                env.error(f"{txn} completed in cycle {txn.cycle}, expected {done}")
            if offset > 1 and not made(env, kind, sb.model_cycle(done + 1)):
                env.error(f"the model made no {kind} in cycle {done + 1}")
            await reset_with_first_write(env, done + offset, hold)
            await check_quiet_registers(env)
        await env.read("LOAD_PHASE", expect=0)
        await env.read(ex.tap_addr(ex.ADDR["LOAD_TAP"], 3, 7), expect=0)
        await configure_recovery(env, {})
        await env.wait_cycles(int(rng.integers(60, 200)))

    env.adc.stop()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"


@cocotb.test()
async def reset_restart_software(dut):
    """Reset in the cycle of a RESTART command, in the cycle of the restart
    it requests and after it. The restart counter and event read 0 after."""
    await run_command(dut, ex.CMD_RESTART, "restart")


@cocotb.test()
async def reset_tap_load(dut):
    """Reset in the cycle of a TAP_LOAD command, in the cycle of the load and
    after it. The loaded set and the load buffer are gone after the reset."""
    await run_command(dut, ex.CMD_TAP_LOAD, "load")


# -----------------------------------------------------------------------------
# Skew engine cut by a reset
# -----------------------------------------------------------------------------

async def write_skews(env, rng):
    for name in ex.SKEW_REGS:
        await env.write(name, (int(rng.integers(1, 32)) << 8) | int(rng.integers(1, 256)))


@cocotb.test()
async def reset_skew_engine(dut):
    """Reset while the skew engine computes the set of a commit, and in the
    cycles around its swap. After the reset every lane runs with skew 0,
    no set computed before the reset is swapped in, and a commit pending in
    an input gap across the reset is dropped."""
    env, sb = await start(dut)
    rng = np.random.default_rng(env.seed + 411)
    play_stream(env, rng, 5000)

    for offset in SKEW_OFFSETS:
        await write_skews(env, rng)
        done = await timed_write(env, "CMD", ex.CMD_COMMIT)
        await reset_with_first_write(env, done + offset, int(rng.integers(1, 6)))
        for name in ex.SKEW_REGS:
            await env.read(name, expect=0)
        await env.read("STATUS", expect=0)
        # past the cycle in which the abandoned set would have been swapped in
        await env.wait_until(done + 300)

    # a commit pending across the reset, in an input gap
    items = list(env.adc.items)
    env.adc.stop()
    await env.wait_cycles(ex.LATENCY + 4)
    await write_skews(env, rng)
    await env.commit()
    await env.read("STATUS", expect=1)
    await reset_with_first_write(env, env.cycle + 3, 3)
    await env.read("STATUS", expect=0)
    env.adc.play(items[:length(1200, 400)])

    # a new skew commit right after the reset is applied as from power-up
    await write_skews(env, rng)
    await env.commit()
    await env.wait_cycles(300)
    await write_skews(env, rng)
    await env.commit()
    await env.adc.wait_idle()
    await env.finish()
    assert sb.beats > 0, "no output beat compared"
