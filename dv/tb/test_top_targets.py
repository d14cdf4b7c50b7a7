# =============================================================================
# test_top_targets.py : acquisition, singular start and rotation step targets
# =============================================================================

import time

import cocotb

import bits
import nnq_channel_stim as cs
from nnq_env import ApbTxn, NnqEnv, TbError, make_model, seed, setting

# Cycles between STATUS reads, and the bus time kept clear for scheduled writes
POLL_INTERVAL = 16
POLL_GUARD = 6
LEAD = 16


class OutputCapture:
    def __init__(self, env, capture):
        self.env = env
        self.capture = capture

    def __call__(self, cycle, txn, lanes, out):
        sb = self.env.model_sb
        if out.valid and sb is not None and sb.active:
            t = sb.model_cycle(cycle)
            cs.record(self.capture, t, out.soft, out.bits, sb.model.state_at(t)[1])


async def poll_status(env, capture, scheduled, stop):
    """Reads STATUS through the run; the scoreboard checks every read against the model."""
    while not stop["done"]:
        soon = [c for c in scheduled if env.cycle - 2 <= c <= env.cycle + POLL_GUARD]
        if not soon:
            txn = env.apb.start(ApbTxn(cs.REG["STATUS"], False))
            await env.apb.wait(txn)
            capture.polls.append((env.model_sb.model_cycle(txn.cycle), txn.rdata))
        await env.wait_cycles(POLL_INTERVAL)


async def play(env, scenario, capture):
    """Setup writes, then the entries and scheduled writes at fixed cycles."""
    for addr, data in scenario.setup:
        await env.write(addr, data)
    start = env.cycle + LEAD
    capture.t0 = env.model_sb.model_cycle(start)
    env.adc.play(scenario.entries, at_cycle=start)

    # scheduled writes complete in the cycle of their entry
    scheduled = sorted((start + index - 1, addr, data)
                       for index, writes in scenario.ops.items() for addr, data in writes)
    stop = {"done": False}
    poller = cocotb.start_soon(poll_status(env, capture, [c for c, _, _ in scheduled], stop))
    for setup_cycle, addr, data in scheduled:
        await env.wait_until(setup_cycle - POLL_GUARD)
        while env.apb.phase != "idle" or env.apb.queue:
            await env.wait_cycles(1)
        txn = env.apb.start(ApbTxn(addr, True, data), at_cycle=setup_cycle)
        await env.apb.wait(txn)
        if txn.cycle != setup_cycle + 1:
            env.error(f"scheduled write to 0x{addr:03x} completed in cycle {txn.cycle}, "
                      f"planned {setup_cycle + 1}")
    await env.adc.wait_idle()
    await env.wait_cycles(64)
    stop["done"] = True
    await poller

    # event counters, checked against the model by the scoreboard
    for addr in cs.counter_reads() + [cs.REG["STATUS"]]:
        await env.read(addr)
    capture.counters = env.model_sb.model.counters()


async def run_scenario(dut, build, env=None):
    """Runs a scenario built by build(P, model_factory); returns its verdict."""
    started = time.time()
    if env is None:
        env = NnqEnv(dut, max_cycles=1 << 62)
        model = make_model(env)
        model.log_enabled = False
        env.attach_model(model)
        await env.start()
    else:
        await env.reset()

    def factory():
        fresh = make_model(env)
        fresh.log_enabled = False
        return fresh

    scenario = build(env.P, factory)
    capture = cs.Capture(model=env.model_sb.model)
    collector = OutputCapture(env, capture)
    env.monitors.append(collector)

    # watchdog over the whole scenario
    env.max_cycles = env.cycle + 64 + 4 * len(scenario.setup) + len(scenario.entries) + 4000
    await play(env, scenario, capture)
    env.monitors.remove(collector)
    env.check()

    verdict = cs.evaluate(scenario, capture)
    elapsed = time.time() - started
    env.log.info(f"{scenario.name} seed {env.seed}: {scenario.beats} beats, {env.model_sb.beats} "
                 f"compared with the model, {elapsed:.0f} s")
    for note in verdict.notes:
        env.log.info(f"  {note}")
    for failure in verdict.failures:
        env.log.error(f"  {failure}")
    if env.model_sb.beats < scenario.beats:
        verdict.fail(f"{env.model_sb.beats} of {scenario.beats} beats compared with the model")
    return env, verdict


def finish(verdicts):
    failures = [f"{v.scenario.name}: {f}" for v in verdicts for f in v.failures]
    if failures:
        raise TbError("\n".join(failures))


def case_name():
    name = setting("NNQ_CASE", "")
    if not name:
        raise TbError("no case selected (+NNQ_CASE)")
    return name


# Settings of the one target run that programs values other than the reset
# values, with the step word written beside them
PROGRAMMED = dict(win_log2=6, lock_count=4, timeout=128, lock_th=1_100_000, unlock_th=1_800_000,
                  pwr_min=8192, norm_max=786_432, norm_min=16_384)
PROGRAMMED_STEP = (16 << 16) | (10 << 8) | 7


def at_reset(scenario, taps=()):
    """Only the format (and any tap load) is written, so every other register
    keeps its reset value."""
    scenario.setup = list(taps) + cs.format_switch_writes(bits.QPSK)
    return scenario


def programmed(scenario):
    writes = cs.setup_writes(**PROGRAMMED)
    scenario.setup = writes[:-1] + [(cs.REG["STEP"], PROGRAMMED_STEP)] + writes[-1:]
    return scenario


CASES = {
    "lock": lambda P, factory: at_reset(cs.lock_scenario(P, seed())),
    "singular": lambda P, factory: at_reset(cs.singular_scenario(P, seed()), cs.singular_load_writes()),
    "step1": lambda P, factory: at_reset(cs.step_scenario(P, seed(), 1.0, factory)),
    "step10": lambda P, factory: at_reset(cs.step_scenario(P, seed(), 10.0, factory)),
    "step20": lambda P, factory: at_reset(cs.step_scenario(P, seed(), 20.0, factory)),
    "step35": lambda P, factory: at_reset(cs.step_scenario(P, seed(), 35.0, factory)),
    "programmed": lambda P, factory: programmed(cs.lock_scenario(P, seed())),
}


@cocotb.test()
async def target(dut):
    """The case named by +NNQ_CASE, bit-exact with the model, with the
    polarization of both outputs checked against the transmitted symbols."""
    name = case_name()
    if name not in CASES:
        raise TbError(f"unknown case {name}")
    _, verdict = await run_scenario(dut, CASES[name])
    finish([verdict])
