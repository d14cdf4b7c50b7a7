# =============================================================================
# test_top_targets.py : acquisition, singular start and rotation step targets
# =============================================================================

import time

import numpy as np

import cocotb

import bits
import nnq_channel_stim as cs
import nnq_expect as ex
import nnq_float
import nnq_model_monitor as mon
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

    # Scheduled writes complete in the cycle of their entry, and scheduled
    # reads return the register as it was in that cycle.
    scheduled = [(start + index - 1, addr, data)
                 for index, writes in scenario.ops.items() for addr, data in writes]
    scheduled += [(start + index - 1, addr, None)
                  for index, addrs in scenario.reads.items() for addr in addrs]
    scheduled.sort(key=lambda item: item[:2])
    stop = {"done": False}
    poller = cocotb.start_soon(poll_status(env, capture, [c for c, _, _ in scheduled], stop))
    for setup_cycle, addr, data in scheduled:
        await env.wait_until(setup_cycle - POLL_GUARD)
        while env.apb.phase != "idle" or env.apb.queue:
            await env.wait_cycles(1)
        write = data is not None
        txn = env.apb.start(ApbTxn(addr, write, data if write else 0), at_cycle=setup_cycle)
        await env.apb.wait(txn)
        done = setup_cycle + (1 if write else 2)
        if txn.cycle != done:
            env.error(f"scheduled {'write to' if write else 'read of'} 0x{addr:03x} completed in "
                      f"cycle {txn.cycle}, planned {done}")
        if not write:
            capture.reads.append((env.model_sb.model_cycle(txn.cycle - 1), addr, txn.rdata))
            if addr == cs.REG["STATUS"]:
                capture.polls.append((env.model_sb.model_cycle(txn.cycle), txn.rdata))
    await env.adc.wait_idle()
    await env.wait_cycles(64)
    stop["done"] = True
    await poller

    # event counters, checked against the model by the scoreboard
    for addr in cs.counter_reads() + [cs.REG["STATUS"]]:
        await env.read(addr)
    capture.irq_raw = await env.read(cs.REG["IRQ_RAW"])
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
    probe = scenario.info.get("probe")
    if probe is not None:
        probe.capture = capture
        probe.attach(env)

    # watchdog over the whole scenario
    env.max_cycles = env.cycle + 64 + 4 * len(scenario.setup) + len(scenario.entries) + 4000
    await play(env, scenario, capture)
    env.monitors.remove(collector)
    if probe is not None:
        probe.detach()
    env.check()

    verdict = cs.evaluate(scenario, capture)
    if probe is not None:
        probe.check(scenario, capture, verdict)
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


# -----------------------------------------------------------------------------
# SNR estimate against the float estimator after convergence
# -----------------------------------------------------------------------------

SNR_CTRL = 0x100
SNR_X = 0x104
SNR_Y = 0x108

# SNR windows of 2^SNR_LOG2 beats, 3,072 symbols at P = 48
SNR_LOG2 = {4: 8, 48: 6}

# Largest difference between SNR_X or SNR_Y and the float estimate, dB
SNR_TOLERANCE_DB = 0.3

# Symbols from lock to the first window that is compared
SNR_SETTLE = cs.BER_SETTLE


class SnrProbe:
    """Reads SNR_X and SNR_Y once per SNR window, between its update and the
    next, and compares them with the float estimator on the soft outputs of
    the window's beats."""

    def __init__(self):
        self.env = None
        self.seen = 0
        self.due = []
        self.readings = []

    def attach(self, env):
        self.env = env
        env.monitors.append(self)

    def detach(self):
        self.env.monitors.remove(self)

    def __call__(self, cycle, txn, lanes, out):
        sb = self.env.model_sb
        if not sb.active:
            return
        windows = sb.model.snr_windows
        while self.seen < len(windows):
            record = windows[self.seen]
            self.seen += 1
            self.due.append((sb.first_cycle + record["update"], record))
        # reads set up in the cycle of the update or later see the new value
        while self.due and self.due[0][0] <= cycle + 1:
            _, record = self.due.pop(0)
            reads = (ApbTxn(SNR_X, False), ApbTxn(SNR_Y, False))
            for read in reads:
                self.env.apb.start(read)
            self.readings.append((record, reads))

    def check(self, scenario, capture, verdict):
        lock_cycle, _ = cs.lock_symbol(scenario, capture)
        if lock_cycle is None:
            verdict.fail("SNR: no lock, so no window after convergence")
            return
        start = lock_cycle + SNR_SETTLE // scenario.P
        cycles = np.asarray(capture.cycles)
        compared = 0
        worst = 0.0
        for record, reads in self.readings:
            if record["first_beat"] < start:
                continue
            if not all(read.done.is_set() for read in reads):
                verdict.fail(f"SNR: window from cycle {record['first_beat']} not read")
                continue
            beats = 1 << record["win_log2"]
            first = record["first_beat"] + ex.LATENCY
            last = record["last_beat"] + ex.LATENCY
            index = np.flatnonzero((cycles >= first) & (cycles <= last))
            if index.size != beats:
                verdict.fail(f"SNR: window from cycle {record['first_beat']} has {index.size} "
                             f"output beats, expected {beats}")
                continue
            soft = np.concatenate([capture.soft[i] for i in index], axis=1)
            for pol, read in enumerate(reads):
                word = mon.snr_register(record["snr"][pol], True)
                if read.rdata != word:
                    verdict.fail(f"SNR: {'XY'[pol]} read 0x{read.rdata:05x} in cycle {read.cycle} "
                                 f"is not the value of the window from cycle {record['first_beat']}")
                    continue
                seen = snr_db(read.rdata)
                want = nnq_float.window_snr_db(soft[pol], bits.QPSK, cs.QAM_SCALE)
                worst = max(worst, abs(seen - want))
                if abs(seen - want) > SNR_TOLERANCE_DB:
                    verdict.fail(f"SNR: window from cycle {record['first_beat']} "
                                 f"{'XY'[pol]}: {seen:.3f} dB against float {want:.3f} dB")
            compared += 1
        if not compared:
            verdict.fail(f"SNR: no window began {SNR_SETTLE} symbols after lock")
        else:
            verdict.note(f"SNR: {compared} windows of {scenario.P << self.readings[0][0]['win_log2']} "
                         f"symbols after lock, largest difference from the float estimate "
                         f"{worst:.3f} dB")


def snr_db(word):
    return ex.sext(word & 0xFFFF, 16) / 256.0


def lock_with_snr(P, factory):
    """The lock case with the SNR window shortened, so that several windows
    fall after convergence."""
    scenario = at_reset(cs.lock_scenario(P, seed()))
    commit = (cs.REG["CMD"], cs.CMD_COMMIT)
    tail = [] if scenario.setup and scenario.setup[-1] == commit else [commit]
    scenario.setup = [(SNR_CTRL, SNR_LOG2.get(P, 6))] + scenario.setup + tail
    scenario.info["probe"] = SnrProbe()
    return scenario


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
    writes = cs.setup_writes(scenario.P, **PROGRAMMED)
    scenario.setup = writes[:-1] + [(cs.REG["STEP"], PROGRAMMED_STEP)] + writes[-1:]
    return scenario


CASES = {
    "lock": lock_with_snr,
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
