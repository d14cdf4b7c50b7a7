# =============================================================================
# test_top_regs.py : register map, commit timing and resets
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import ApbTxn, NnqEnv, build_options

FROZEN_CTRL = ex.CTRL_FREEZE | ex.CTRL_CR_BYPASS
UNITY_INGEST = (256 << 16) | (12 << 8) | 10


def table(env):
    en_16qam, en_prbs = build_options()
    return ex.reg_table(env.P, env.G, env.B, en_16qam, en_prbs)


# -----------------------------------------------------------------------------
# Checks shared by the tests
# -----------------------------------------------------------------------------

async def check_reset_values(env, skip=()):
    for reg in table(env):
        if reg.name not in skip:
            await env.read(reg.addr, expect=reg.reset)
    for f in range(4):
        for k in range(ex.NUM_TAPS):
            await env.read(ex.tap_addr(ex.ADDR["LOAD_TAP"], f, k), expect=0)


async def write_non_defaults(env, rng):
    for reg in table(env):
        if reg.kind == "RW":
            value = int(rng.integers(0, 1 << 32)) & reg.mask
            if reg.name == "CTRL" and not build_options()[0]:
                value &= ~ex.CTRL_FMT
            await env.write(reg.addr, value)
    for f in range(4):
        for k in range(ex.NUM_TAPS):
            await env.write(ex.tap_addr(ex.ADDR["LOAD_TAP"], f, k), int(rng.integers(0, 1 << 32)))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def regs_reset_values(dut):
    """Every register holds its reset value after a reset from power-up."""
    env = NnqEnv(dut, max_cycles=20000)
    await env.start()
    await check_reset_values(env)

    build = await env.read("BUILD")
    fields = (build & 0xFF, build >> 8 & 0xF, build >> 12 & 0xF, build >> 20 & 0xF)
    assert fields == (env.P, env.G, env.B, 15), f"BUILD fields {fields} for P = {env.P}"
    await env.finish(drain=4)


@cocotb.test()
async def regs_access(dut):
    """Read and write with strobes, read-only, write-only, W1C and unmapped addresses."""
    env = NnqEnv(dut, max_cycles=60000)
    await env.start()
    rng = np.random.default_rng(env.seed + 3)
    regs = table(env)
    en_16qam = build_options()[0]
    shadow = {reg.addr: reg.reset for reg in regs}

    # full writes and read back through the field masks
    for _ in range(3):
        for reg in regs:
            if reg.kind != "RW":
                continue
            value = int(rng.integers(0, 1 << 32))
            if reg.name == "CTRL" and not en_16qam:
                value &= ~ex.CTRL_FMT
            await env.write(reg.addr, value)
            shadow[reg.addr] = value & reg.mask
            await env.read(reg.addr, expect=shadow[reg.addr])
    await env.write("CTRL", 0xFFFFFFFF & ~(0 if en_16qam else ex.CTRL_FMT))
    await env.read("CTRL", expect=0x7F if en_16qam else 0x7E)
    shadow[ex.ADDR["CTRL"]] = 0x7F if en_16qam else 0x7E

    # byte strobes
    for reg in regs:
        if reg.kind != "RW":
            continue
        for _ in range(4):
            value = int(rng.integers(0, 1 << 32))
            strb = int(rng.integers(0, 16))
            if reg.name == "CTRL" and not en_16qam:
                value &= ~ex.CTRL_FMT
            await env.write(reg.addr, value, strb=strb)
            shadow[reg.addr] = ex.merge_strobe(shadow[reg.addr], value, strb) & reg.mask
            await env.read(reg.addr, expect=shadow[reg.addr])

    # tap load buffer: 10-bit fields, sign extension and strobes
    buffer = np.zeros((4, ex.NUM_TAPS, 2), dtype=np.int64)
    for f in range(4):
        for k in range(ex.NUM_TAPS):
            addr = ex.tap_addr(ex.ADDR["LOAD_TAP"], f, k)
            word = int(rng.integers(0, 1 << 32))
            await env.write(addr, word)
            buffer[f, k] = (ex.sext(word, 10), ex.sext(word >> 16, 10))
            await env.read(addr, expect=ex.tap_read_word(*buffer[f, k]))
            word = int(rng.integers(0, 1 << 32))
            strb = int(rng.integers(0, 16))
            old = (int(buffer[f, k, 0]) & 0x3FF) | ((int(buffer[f, k, 1]) & 0x3FF) << 16)
            merged = ex.merge_strobe(old, word, strb)
            await env.write(addr, word, strb=strb)
            buffer[f, k] = (ex.sext(merged, 10), ex.sext(merged >> 16, 10))
            await env.read(addr, expect=ex.tap_read_word(*buffer[f, k]))

    # read-only and write-only registers
    for reg in regs:
        if reg.kind in ("RO", "W1C"):
            await env.write(reg.addr, 0xFFFFFFFF)
            await env.read(reg.addr, expect=reg.reset)
    await env.write("CMD", 0)
    await env.read("CMD", expect=0)
    for addr in (ex.ADDR["SNAP_PHASE"], ex.tap_addr(ex.ADDR["SNAP_TAP"], 1, 3)):
        before = await env.read(addr)
        await env.write(addr, before ^ 0x01FF01FF)
        await env.read(addr, expect=before)

    # unmapped addresses: error, read data 0, no effect
    for addr in ex.unmapped_addresses():
        await env.read(addr, expect=0, expect_err=1)
        await env.write(addr, int(rng.integers(0, 1 << 32)), expect_err=1)
    for reg in regs:
        if reg.kind == "RW":
            await env.read(reg.addr, expect=shadow[reg.addr])
    for f in range(4):
        for k in range(ex.NUM_TAPS):
            await env.read(ex.tap_addr(ex.ADDR["LOAD_TAP"], f, k), expect=ex.tap_read_word(*buffer[f, k]))

    # a build without 16QAM refuses FMT
    if not en_16qam:
        before = await env.read("CTRL")
        await env.write("CTRL", before | ex.CTRL_FMT, expect_err=1)
        await env.read("CTRL", expect=before)
    await env.finish(drain=4)


@cocotb.test()
async def regs_commit_pending(dut):
    """COMMIT_PENDING rises with the commit and falls with the first valid beat
    that arrives in a later cycle, however long the input gap."""
    env = NnqEnv(dut, max_cycles=20000)
    await env.start()
    rng = np.random.default_rng(env.seed + 5)
    await env.read("STATUS", expect=0)

    # a commit with the ADC idle stays pending
    await env.commit()
    await env.read("STATUS", expect=1)
    await env.wait_cycles(1000)
    await env.read("STATUS", expect=1)
    await env.write("CTRL", 0x70 | ex.CTRL_CR_BYPASS)
    await env.read("STATUS", expect=1)

    # the beat clears it in its own clock
    beat_cycle = env.cycle + 20
    env.adc.play([st.random_beats(rng, 1, env.S)[0]], at_cycle=beat_cycle)
    first = env.apb.start(ApbTxn(ex.ADDR["STATUS"], False), at_cycle=beat_cycle - 1)
    second = env.apb.start(ApbTxn(ex.ADDR["STATUS"], False))
    await env.apb.wait(second)
    # the read takes its data in the beat's cycle and completes after its wait state
    assert first.cycle == beat_cycle + 1, f"read in cycle {first.cycle}, beat in {beat_cycle}"
    assert first.rdata & 1 == 1, "COMMIT_PENDING fell before the clock of the beat"
    assert second.rdata & 1 == 0, "COMMIT_PENDING still set after the beat"

    # a beat in the cycle of the commit does not activate it
    commit_cycle = env.cycle + 20
    env.adc.play([st.random_beats(rng, 1, env.S)[0]], at_cycle=commit_cycle)
    txn = env.apb.start(ApbTxn(ex.ADDR["CMD"], True, ex.CMD_COMMIT), at_cycle=commit_cycle - 1)
    await env.apb.wait(txn)
    assert txn.cycle == commit_cycle
    await env.read("STATUS", expect=1)
    await env.wait_cycles(100)
    await env.read("STATUS", expect=1)
    env.adc.play([st.random_beats(rng, 1, env.S)[0]])
    await env.adc.wait_idle()
    await env.read("STATUS", expect=0)

    # a second commit while pending keeps the bit set until a beat
    await env.commit()
    await env.commit()
    await env.read("STATUS", expect=1)
    env.adc.play([st.random_beats(rng, 1, env.S)[0]])
    await env.adc.wait_idle()
    await env.read("STATUS", expect=0)
    await env.finish()


@cocotb.test()
async def regs_commit_in_gap(dut):
    """During a long gap: commit A, commit B, then more shadow writes. The
    first beat makes B live, and the outputs match the frozen convolution
    with B's unity gain and zero skew."""
    env = NnqEnv(dut, max_cycles=40000)
    ref = ex.ButterflyRef(env.P, env.G)
    sb = env.attach_ref(ref)
    await env.start()
    rng = np.random.default_rng(env.seed + 7)

    # set A, half gain
    await env.write("CTRL", FROZEN_CTRL)
    await env.write("INGEST", (128 << 16) | (12 << 8) | 10)
    await env.commit()
    await env.wait_cycles(300)

    # set B, unity gain
    await env.write("INGEST", UNITY_INGEST)
    await env.commit()
    await env.wait_cycles(700)

    # later shadows that must stay out of the active set
    await env.write("CTRL", ex.CTRL_FREEZE | ex.CTRL_DC_EN | ex.CTRL_AGC_EN)
    await env.write("INGEST", (128 << 16) | (12 << 8) | 10)
    await env.write("SKEW_XI", (3 << 8) | 77)
    await env.write("SKEW_YQ", 5 << 8)
    await env.read("STATUS", expect=1)

    beats = 400
    flags = st.gap_pattern(rng, beats, gap_prob=0.15, long_prob=0.01, long_max=40)
    env.adc.play(st.interleave(st.random_beats(rng, beats, env.S, amp=[20, 40, 127]), flags))
    await env.finish()
    await env.read("STATUS", expect=0)
    assert sb.beats == beats, f"{sb.beats} of {beats} beats checked"


@cocotb.test()
async def regs_reset_alone(dut):
    """A reset with the block idle, with a write pending across its release."""
    env = NnqEnv(dut, max_cycles=20000)
    await env.start()
    rng = np.random.default_rng(env.seed + 9)
    await write_non_defaults(env, rng)
    await env.commit()

    txn = ApbTxn(ex.ADDR["IRQ_ENABLE"], True, 0xA5)
    await env.reset(hold=6, first=txn)
    assert not txn.slverr, "write in the first cycle out of reset gave pslverr"
    await env.read("IRQ_ENABLE", expect=0xA5)
    await check_reset_values(env, skip=("IRQ_ENABLE",))
    await env.read("STATUS", expect=0)
    await env.finish(drain=4)


@cocotb.test()
async def regs_reset_in_traffic(dut):
    """A reset in mid-traffic with an APB transfer held across it. Registers
    and every history return to reset, checked against the frozen
    convolution from a zero history and the center-spike taps."""
    env = NnqEnv(dut, max_cycles=40000)
    ref = ex.ButterflyRef(env.P, env.G)
    await env.start()
    rng = np.random.default_rng(env.seed + 11)

    await write_non_defaults(env, rng)
    await env.write("CTRL", 0x70)
    await env.write("SKEW_XI", (4 << 8) | 100)
    await env.commit()
    taps = ex.random_taps(rng, 40)
    await env.load_taps(taps, 1)
    env.adc.play(st.interleave(st.qpsk_beats(rng, 600, env.P), st.gap_pattern(rng, 600)))
    await env.wait_cycles(int(rng.integers(150, 300)))

    # reset with a read held in its access phase, traffic running into it
    env.adc.stop_on_release = True
    txn = ApbTxn(ex.ADDR["ID"], False)
    await env.reset(hold=5, first=txn)
    env.adc.stop_on_release = False
    await check_reset_values(env)
    await env.adc.wait_idle()
    await env.wait_cycles(60)

    # frozen datapath from reset state
    sb = env.attach_ref(ref)
    await env.write("CTRL", FROZEN_CTRL)
    await env.commit()
    beats = 300
    env.adc.play(st.interleave(st.random_beats(rng, beats, env.S, amp=[30, 127]),
                               st.gap_pattern(rng, beats)))
    await env.finish()
    assert sb.beats == beats, f"{sb.beats} of {beats} beats checked"
    cycle, snap_taps, snap_phase = await env.snapshot()
    expected = ex.taps_of(ex.center_spike())
    assert np.array_equal(snap_taps, expected) and snap_phase == 0, "snapshot is not the reset tap set"
    env.check()
