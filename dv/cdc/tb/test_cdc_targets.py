# =============================================================================
# test_cdc_targets.py : latency, engine time and output error targets
# =============================================================================

import numpy as np

import cocotb

import cdc_math
import channel
import cdc_model as cm
import cdc_seq as sq
from cdc_env import CdcEnv, length, setting

LATENCY_LIMIT = 40
ENGINE_MARGIN = 64
ERROR_LIMIT_DB = 30.0
DISPERSION_SPAN_PS_NM = 2500.0


@cocotb.test()
async def target_latency(dut):
    """Latency from the B beat to the first output beat, across continuous
    traffic, gaps, swaps and register accesses."""
    env = CdcEnv(dut, max_cycles=800000)
    await env.start()
    rng = np.random.default_rng(env.seed + 71)
    N = env.N
    for pattern in ("continuous", "one_clock", "halves", "random"):
        await sq.load_table(env, sq.random_table(rng, N, amp=1000))
        sq.background_traffic(env, rng, N + 64 + 2 * length(100, 30), pattern=pattern)
        await env.write("CMD", cm.CMD_SWAP)
        await sq.wait_no_pending(env)
        await env.commit(beta=int(rng.integers(0, 1 << 20)))
        for _ in range(20):
            await env.read("STATUS")
        await sq.wait_no_pending(env)
        await env.finish()
    seen = dict(env.valid_check.latencies)
    env.log.info(f"target 6: latency {seen} (clocks: blocks), limit {LATENCY_LIMIT}")
    if len(seen) != 1 or max(seen) > LATENCY_LIMIT or env.D not in seen:
        env.error(f"latency {seen}: not one value of at most {LATENCY_LIMIT} clocks")
    env.check()


@cocotb.test()
async def target_engine_time(dut):
    """The staging set is complete N + 8 clocks after a commit, within N + 64."""
    env = CdcEnv(dut, max_cycles=100000)
    await env.start()
    N = env.N
    rises = []
    previous = [0]

    def watch_irq(cycle, lanes, pins, out, txn):
        if out.irq and not previous[0]:
            rises.append(cycle)
        previous[0] = out.irq

    env.observers.append(watch_irq)
    await env.write("IRQ_ENABLE", cm.IRQ_ENGINE)
    x = (await env.commit(beta=4321)).cycle
    await env.wait_until(x + N + 64 + 4)
    if not rises:
        env.error(f"no ENGINE interrupt within {N + 64} clocks of the commit")
        env.check()
    # irq_o rises two cycles after the cycle of the last write
    last_write = rises[0] - 2
    clocks = last_write - x + 1
    env.log.info(f"target 7: staging set complete {clocks} clocks after the commit "
                 f"(N + {clocks - N}), limit N + {ENGINE_MARGIN}")
    if clocks > N + ENGINE_MARGIN:
        env.error(f"engine took {clocks} clocks, more than N + {ENGINE_MARGIN}")

    # STATUS.BUSY in the last cycle of the run and PENDING in the next
    await env.write("IRQ_STATUS", 0xF)
    x = (await env.commit(beta=77)).cycle
    busy = await env.wait_txn(env.read_at("STATUS", x + N + 7))
    x = (await env.commit(beta=78)).cycle
    after = await env.wait_txn(env.read_at("STATUS", x + N + 8))
    if busy.rdata & 3 != 1 or after.rdata & 3 != 2:
        env.error(f"STATUS 0x{busy.rdata:x} in the last cycle of the run and "
                  f"0x{after.rdata:x} in the next")
    env.check()


@cocotb.test()
async def target_error(dut):
    """Output error against the floating-point twin on noiseless DP-QPSK at
    dispersions across -2,500 to +2,500 ps/nm, at least 30 dB below the signal."""
    env = CdcEnv(dut, max_cycles=2000000)
    await env.start()
    N, S = env.N, env.S
    count = int(setting("CDC_DISPERSIONS", "11"))
    blocks = length(48, 8)
    worst = None
    rows = []
    seed = env.seed + 73
    for index, d in enumerate(np.linspace(-DISPERSION_SPAN_PS_NM, DISPERSION_SPAN_PS_NM, count)):
        beta = int(cdc_math.beta_from_ps_nm(float(d), N))
        await env.reset()
        await env.commit(beta=beta)
        await sq.wait_engine_idle(env)

        line = channel.generate(channel.ChannelConfig(symbols=blocks * S, seed=seed + index,
                                                      dispersion_ps_nm=float(d)))
        lanes = line.lanes.astype(np.int64)
        beats = [lanes[:, i * S:(i + 1) * S] for i in range(2 * blocks)]
        env.out_log = []
        env.adc.play(beats)
        await env.finish()
        if len(env.out_log) != 2 * blocks:
            env.error(f"{len(env.out_log)} output beats of {2 * blocks}")
            continue
        out = np.concatenate([lanes for _, lanes in env.out_log], axis=1)
        sent = np.concatenate(beats, axis=1)
        ratios = []
        for pol in range(2):
            seen = out[2 * pol] + 1j * out[2 * pol + 1]
            twin = cdc_math.float_overlap_save(sent[2 * pol] + 1j * sent[2 * pol + 1], beta, 1024, N)
            twin = np.asarray(twin)[:len(seen)]
            error = np.sum(np.abs(seen - twin) ** 2)
            ratios.append(10 * np.log10(np.sum(np.abs(twin) ** 2) / max(error, 1e-30)))
        rows.append(f"{d:9.1f} ps/nm  BETA {beta:7d}  X {ratios[0]:6.1f} dB  Y {ratios[1]:6.1f} dB")
        worst = min(ratios) if worst is None else min(worst, min(ratios))
    env.out_log = None
    env.log.info("targets 2 and 3: signal to error against the floating-point twin, "
                 f"N = {N}, {blocks} blocks per point\n" + "\n".join(rows))
    if worst is None or worst < ERROR_LIMIT_DB:
        env.error(f"worst signal to error {worst} dB, below {ERROR_LIMIT_DB} dB")
    env.check()
