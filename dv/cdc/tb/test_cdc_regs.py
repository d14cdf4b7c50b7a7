# =============================================================================
# test_cdc_regs.py : register map, errors, interrupts and saturation counters
# =============================================================================

import collections

import numpy as np

import cocotb

import cdc_model as cm
import cdc_seq as sq
import cdc_stim as st
from cdc_env import CdcEnv, length

RW_MASKS = {
    "BETA":       0xFFFFF,
    "GAIN":       0x7FF,
    "MON_CTRL":   0xF01,
    "IRQ_ENABLE": 0xF,
}
RO_NAMES = ("ID", "BUILD", "STATUS", "ACT_DATA", "MON_STATUS", "MON_X_LO", "MON_X_HI",
            "MON_Y_LO", "MON_Y_HI")


def reset_values(env):
    values = {name: 0 for name in cm.ADDR}
    values.update(ID=cm.BLOCK_ID, BUILD=env.build.build_word, GAIN=1024,
                  MON_CTRL=cm.MON_T_RESET << 8)
    values["ACT_DATA"] = None
    return values


def unmapped_addresses(env, rng, count):
    pool = [0x018, 0x01C, 0x058, 0x05C, 0x07C, 0x0C0, 0x0FC, 0x100, 0x400, 0xFFC]
    pool += [int(rng.integers(0x30, 0x400)) * 4 for _ in range(count)]
    return [addr for addr in pool if not env.model.mapped(addr)]


# -----------------------------------------------------------------------------
# Map
# -----------------------------------------------------------------------------

@cocotb.test()
async def regs_reset_values(dut):
    """Every register reads its reset value."""
    env = CdcEnv(dut)
    await env.start()
    for name, value in reset_values(env).items():
        await env.read(name, expect=value, expect_err=0)
    for index in range(cm.MON_SELS):
        await env.read(cm.mon_sel_addr(index), expect=0, expect_err=0)
    build = await env.read("BUILD")
    if (build & 0xF, build >> 8 & 0xFF) != (env.build.log2n, env.S):
        env.error(f"BUILD 0x{build:08x} for N = {env.N}")
    await env.finish(drain=4)


@cocotb.test()
async def regs_access(dut):
    """Masks and strobes of the RW registers, RO and WO registers, unmapped
    and misaligned addresses, and the CMD rules."""
    env = CdcEnv(dut, max_cycles=100000)
    await env.start()
    rng = np.random.default_rng(env.seed + 31)
    N = env.N
    masks = dict(RW_MASKS, STG_ADDR=N - 1, ACT_ADDR=N - 1)
    for index in range(cm.MON_SELS):
        masks[cm.mon_sel_addr(index)] = 0x100 | (N // 4 - 1)
    shadow = {name: value for name, value in reset_values(env).items() if name in masks}
    shadow.update({cm.mon_sel_addr(index): 0 for index in range(cm.MON_SELS)})

    # full words and strobes
    for _ in range(3):
        for name, mask in masks.items():
            value = int(rng.integers(0, 1 << 32))
            strb = int(rng.integers(0, 16))
            await env.write(name, value, strb=strb, expect_err=0)
            shadow[name] = cm.merge_strobe(shadow[name], value, strb) & mask
            await env.read(name, expect=shadow[name], expect_err=0)

    # writes to read-only registers are ignored, write-only registers read 0
    for name in RO_NAMES:
        before = await env.read(name)
        await env.write(name, int(rng.integers(0, 1 << 32)), expect_err=0)
        # ACT_DATA reads step ACT_ADDR, so only the model checks them
        if name != "ACT_DATA":
            await env.read(name, expect=before)
    for name in ("CMD", "STG_DATA"):
        await env.read(name, expect=0, expect_err=0)

    # unmapped and misaligned
    for addr in unmapped_addresses(env, rng, 8):
        await env.read(addr, expect=0, expect_err=1)
        await env.write(addr, int(rng.integers(0, 1 << 32)), expect_err=1)
    for name in ("BETA", "GAIN", "MON_CTRL", "CMD", "IRQ_ENABLE", "ID"):
        for offset in (1, 2, 3):
            addr = cm.ADDR[name] + offset
            await env.read(addr, expect=0, expect_err=1)
            await env.write(addr, 0xFFFFFFFF if name != "CMD" else cm.CMD_COMMIT, expect_err=1)
    for name, mask in RW_MASKS.items():
        await env.read(name, expect=shadow[name])
    await env.read("STATUS", expect=0)

    # CMD: both bits, strobes without byte 0, neither bit
    await env.write("CMD", cm.CMD_COMMIT | cm.CMD_SWAP, expect_err=1)
    await env.write("CMD", cm.CMD_COMMIT | cm.CMD_SWAP, strb=0xE, expect_err=0)
    await env.write("CMD", cm.CMD_COMMIT, strb=0x2, expect_err=0)
    await env.write("CMD", 0xFFFFFFFC, expect_err=0)
    await env.read("STATUS", expect=0)
    await env.write("CMD", cm.CMD_SWAP | 0xFF00, strb=0x1, expect_err=0)
    await env.read("STATUS", expect=2 | (cm.SOURCE_RESET << 2))
    await env.finish(drain=4)
    env.cover("refused_unmapped", "refused_misaligned", "refused_cmd_both", "cmd_no_byte0")
    env.check()


# -----------------------------------------------------------------------------
# Staging and active address steps
# -----------------------------------------------------------------------------

SNAPSHOT_NAMES = [name for name in cm.ADDR if name not in ("ACT_DATA", "MON_SEL0")]


async def snapshot(env):
    """Every readable register but ACT_DATA, whose read steps ACT_ADDR."""
    values = {}
    for name in SNAPSHOT_NAMES:
        values[name] = await env.read(name, expect_err=0)
    for index in range(cm.MON_SELS):
        values[f"MON_SEL{index}"] = await env.read(cm.mon_sel_addr(index), expect_err=0)
    return values


class AddressSteps:
    """Reads both addresses after every access, against the model and the
    count of steps, and the other registers against their values before."""

    def __init__(self, env):
        self.env = env
        self.stg = env.model.stg_addr
        self.act = env.model.act_addr
        self.before = None
        self.accesses = collections.Counter()

    async def settle(self):
        self.before = await snapshot(self.env)

    async def check(self, what, stg_step=0, act_step=0, full=True):
        env, model = self.env, self.env.model
        N = env.N
        self.stg = (self.stg + stg_step) % N
        self.act = (self.act + act_step) % N
        self.accesses[what] += 1
        if (model.stg_addr, model.act_addr) != (self.stg, self.act):
            env.error(f"after {what}: model STG_ADDR {model.stg_addr} ACT_ADDR {model.act_addr}, "
                      f"{self.stg} and {self.act} by the steps taken")
        await env.read("STG_ADDR", expect=model.stg_addr, expect_err=0)
        await env.read("ACT_ADDR", expect=model.act_addr, expect_err=0)
        if not full:
            return
        after = await snapshot(env)
        for name, value in after.items():
            if name in ("STG_ADDR", "ACT_ADDR"):
                continue
            if value != self.before[name]:
                env.error(f"after {what}: {name} 0x{value:08x}, 0x{self.before[name]:08x} before")
        self.before = after

    async def stage(self, word, strb=0xF, refused=False, full=True):
        await self.env.write("STG_DATA", word, strb=strb, expect_err=int(refused))
        await self.check("refused STG_DATA write" if refused else "STG_DATA write",
                         stg_step=0 if refused else 1, full=full)

    async def active(self, full=True):
        await self.env.read("ACT_DATA", expect_err=0)
        await self.check("ACT_DATA read", act_step=1, full=full)


@cocotb.test()
async def regs_address_steps(dut):
    """STG_ADDR steps after every accepted STG_DATA write, ACT_ADDR after
    every ACT_DATA read, both wrapping at N, and nothing else moves."""
    env = CdcEnv(dut, max_cycles=400000)
    await env.start()
    rng = np.random.default_rng(env.seed + 34)
    N = env.N

    def word():
        return int(rng.integers(0, 1 << 32))

    # settings away from their reset values, monitor off
    for name, mask in RW_MASKS.items():
        await env.write(name, word() & (mask & ~1 if name == "MON_CTRL" else mask))
    for index in range(cm.MON_SELS):
        await env.write(cm.mon_sel_addr(index), word())

    # The full snapshot costs over a hundred cycles, so it is taken around
    # the wrap, at the ends and at every eighth access.
    def snapshot_due(index):
        return index < 5 or index > N or index % 8 == 0

    # staging writes from N - 3, across the wrap and past the start
    steps = AddressSteps(env)
    await steps.settle()
    await env.write("STG_ADDR", N - 3, expect_err=0)
    steps.stg = N - 3
    await steps.check("STG_ADDR write")
    for index in range(N + 4):
        strb = 0 if index == 3 else int(rng.integers(1, 16))
        await steps.stage(word(), strb=strb, full=snapshot_due(index))

    # accesses next to STG_DATA that must not step it
    await env.read("STG_DATA", expect=0, expect_err=0)
    await steps.check("STG_DATA read")
    await env.write(cm.ADDR["STG_DATA"] + 2, word(), expect_err=1)
    await steps.check("misaligned STG_DATA write")

    # active reads from N - 2, across the wrap and past the start
    await env.write("ACT_ADDR", N - 2, expect_err=0)
    steps.act = N - 2
    await steps.check("ACT_ADDR write")
    for index in range(N + 3):
        await steps.active(full=snapshot_due(index))
    await env.write("ACT_DATA", word(), expect_err=0)
    await steps.check("ACT_DATA write")
    await env.read(cm.ADDR["ACT_DATA"] + 1, expect=0, expect_err=1)
    await steps.check("misaligned ACT_DATA read")

    # refused while the engine runs
    # The run lasts N + 7 cycles, too short for a full snapshot, so only the
    # addresses are read back until it has ended.
    await env.commit()
    for _ in range(3):
        await steps.stage(word(), refused=True, full=False)
    if not env.model.busy:
        env.error("stimulus missed: the engine ended before the last refused write")

    # refused while the swap is pending in an input gap
    await sq.wait_engine_idle(env)
    await steps.settle()
    for _ in range(3):
        await steps.stage(word(), refused=True)
        await steps.active()
    if not env.model.pending:
        env.error("stimulus missed: no swap pending during the refused writes")

    # accepted again once the swap has taken place
    sq.background_traffic(env, rng, 4)
    await sq.wait_no_pending(env)
    await env.finish()
    await steps.settle()
    for _ in range(3):
        await steps.stage(word(), strb=int(rng.integers(1, 16)))
        await steps.active()

    env.log.info(f"accesses checked: {dict(steps.accesses)}")
    await env.finish(drain=4)
    env.cover("refused_stage_busy", "refused_stage_pending", "refused_stage_pending_gap")
    env.check()


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------

@cocotb.test()
async def regs_interrupts(dut):
    """Each source sets its bit, W1C with strobes, enables, irq_o timing, and
    a clear that meets an event."""
    env = CdcEnv(dut, max_cycles=200000)
    await env.start()
    rng = np.random.default_rng(env.seed + 32)
    N = env.N

    # engine, with irq_o masked and then enabled
    x = (await env.commit(beta=1234, gain=2047)).cycle
    await env.wait_until(x + N + 10)
    await env.read("IRQ_STATUS", expect=cm.IRQ_ENGINE)
    await env.write("IRQ_ENABLE", cm.IRQ_SWAP)
    await env.wait_cycles(4)
    await env.write("IRQ_ENABLE", cm.IRQ_ENGINE)
    await env.wait_cycles(4)
    await env.write("IRQ_STATUS", cm.IRQ_ENGINE, strb=0xE)
    await env.read("IRQ_STATUS", expect=cm.IRQ_ENGINE)
    await env.write("IRQ_STATUS", cm.IRQ_ENGINE, strb=0x1)
    await env.wait_cycles(3)
    await env.read("IRQ_STATUS", expect=0)

    # swap, monitor and saturation
    await env.write("IRQ_ENABLE", 0xF)
    await env.write("MON_CTRL", 1)
    await env.write(cm.mon_sel_addr(0), 0x100)
    env.adc.play(st.random_beats(rng, 8, env.S, amp=127))
    await sq.wait_no_pending(env)
    await env.finish()
    await env.read("IRQ_STATUS", expect=cm.IRQ_SWAP | cm.IRQ_MONITOR | cm.IRQ_SAT)
    for bit in (cm.IRQ_SAT, cm.IRQ_SWAP, cm.IRQ_MONITOR, cm.IRQ_ENGINE):
        await env.write("IRQ_STATUS", bit)
        await env.wait_cycles(int(rng.integers(0, 3)))
    await env.write("MON_CTRL", 0)

    # a clear in the cycle of the engine's last write keeps the bit
    x = (await env.commit(beta=99)).cycle
    await env.wait_txn(env.write_at("IRQ_STATUS", cm.IRQ_ENGINE, x + N + 7))
    await env.wait_cycles(2)
    await env.read("IRQ_STATUS", expect=cm.IRQ_ENGINE)

    # a clear in the swap's cycle keeps the bit
    sq.background_traffic(env, rng, 40)
    m = await sq.next_multiply(env, lead=4)
    await env.wait_txn(env.write_at("IRQ_STATUS", cm.IRQ_SWAP, m))
    await env.wait_cycles(2)
    status = await env.read("IRQ_STATUS")
    if status & (cm.IRQ_ENGINE | cm.IRQ_SWAP) != cm.IRQ_ENGINE | cm.IRQ_SWAP:
        env.error(f"IRQ_STATUS 0x{status:x} after clears in the cycles of the events")
    await env.finish()
    await env.write("IRQ_STATUS", 0xF)
    await env.write("IRQ_ENABLE", 0)
    env.cover("irq_clear_meets_event")
    env.check()


# -----------------------------------------------------------------------------
# Saturation counters
# -----------------------------------------------------------------------------

@cocotb.test()
async def regs_saturation(dut):
    """Counts per polarization, and a clear in the cycle of an addition."""
    env = CdcEnv(dut, max_cycles=200000)
    await env.start()
    rng = np.random.default_rng(env.seed + 33)
    N, S = env.N, env.S

    await env.commit(gain=2047)
    await sq.wait_engine_idle(env)

    def beats(count, loud):
        data = st.random_beats(rng, count, S, amp=20)
        for beat in data:
            if loud is not None:
                beat[2 * loud: 2 * loud + 2] = rng.integers(-128, 128, size=(2, S))
        return data

    for loud, name in ((0, "SAT_X"), (1, "SAT_Y")):
        quiet = "SAT_Y" if loud == 0 else "SAT_X"
        # quiet blocks first, so the overlap holds no loud samples
        env.adc.play(beats(4, None))
        await env.finish()
        await env.write("SAT_X", 0)
        await env.write("SAT_Y", 0)
        env.adc.play(beats(2 * length(20, 6), loud))
        await env.finish()
        await env.read(quiet, expect=0)
        count = await env.read(name)
        if count == 0:
            env.error(f"{name} 0 after loud input on that polarization")

        # clear in the cycle of an addition
        env.adc.play(beats(2 * length(20, 6), loud))
        key = 0 if loud == 0 else 1
        target = None
        while target is None:
            now = env.model_cycle()
            due = sorted(c for c, add in env.model.sat_adds.items() if add[key] and c >= now + 3)
            if due:
                target = env.env_cycle(due[0])
            else:
                await env.wait_cycles(1)
        await env.wait_txn(env.write_at(name, 0, target))
        await env.read(name)
        await env.finish()
        # a clear takes no notice of the strobes
        await env.write(name, 0xFFFFFFFF, strb=0, expect_err=0)
        await env.read(name, expect=0)
    env.cover("sat_x", "sat_y", "sat_clear_meets_add_x", "sat_clear_meets_add_y")
    env.check()
