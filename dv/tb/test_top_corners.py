# =============================================================================
# test_top_corners.py : channel and operating corner cases under the supervisor
# =============================================================================

import numpy as np

import cocotb

import nnq_channel_stim as cs
import nnq_expect as ex
from nnq_env import TbError, seed
from test_top_targets import case_name, finish, run_scenario

# Cycles after the first dead beat arrives by which every update of the
# beats before it has landed
DEAD_SETTLED = 32
SAMPLE_MAX = 127
SAMPLE_MIN = -128


class DeadProbe:
    """Watches a dead input: the loss-of-signal state of the model in every
    cycle, the loop states of the design and the model when the input has
    gone dead and again when it returns, and every ingest output sample of
    the returning signal."""

    def __init__(self):
        self.env = None
        self.capture = None
        self.los = {}
        self.states = {}
        self.clipped = []
        self.samples = 0
        self.mismatch = 0

    def attach(self, env):
        self.env = env
        env.monitors.append(self)

    def detach(self):
        self.env.monitors.remove(self)

    def loop_state(self):
        dut = self.env.dut
        model = self.env.model_sb.model
        lanes = dut.u_ingest.g_lane
        design = (
            [ex.sext(int(lanes[l].u_lane.dc_est_q.value), 16) for l in range(4)],
            [int(lanes[l].u_lane.agc_acc_q.value) for l in range(4)],
        )
        return {"design": design, "D": model.dc_state.tolist(), "A": model.gain_state.tolist(),
                "F": model.freq_state.tolist(), "acc": model.accumulators()}

    def __call__(self, cycle, txn, lanes, out):
        sb = self.env.model_sb
        if not sb.active or self.capture is None:
            return
        scenario = self.scenario
        t = sb.model_cycle(cycle)
        entry = t - self.capture.t0
        self.los[t] = sb.model.los_state
        dead, back = scenario.info["dead_at"], scenario.info["dead_at"] + scenario.info["dead_beats"]

        # the state after the writes of this cycle is the one in force in the next
        if entry in (dead + DEAD_SETTLED, back + 3):
            self.states[entry] = self.loop_state()

        # ingest output of the beat that arrived 8 cycles ago, first returned
        # sample onward (the skew filter delays every lane by two samples)
        source = entry - ex.LAT_INGEST
        if back <= source < len(scenario.entries) and scenario.entries[source] is not None:
            word = int(self.env.dut.bf_in.value)
            S = scenario.P * 2
            values = np.array([(word >> (8 * i)) & 0xFF for i in range(4 * S)], dtype=np.int64)
            values = np.where(values > 127, values - 256, values).reshape(4, S)
            expect = sb.model.ingest_output(t - ex.LAT_INGEST)
            if expect is None or not np.array_equal(values, expect):
                self.mismatch += 1
            first = 2 if source == back else 0
            values = values[:, first:]
            self.samples += values.size
            hits = np.count_nonzero((values == SAMPLE_MAX) | (values == SAMPLE_MIN))
            if hits:
                self.clipped.append((source, hits))

    def check(self, scenario, capture, verdict):
        dead, back = scenario.info["dead_at"], scenario.info["dead_at"] + scenario.info["dead_beats"]
        early, late = self.states.get(dead + DEAD_SETTLED), self.states.get(back + 3)
        if early is None or late is None:
            verdict.fail("loop states not captured around the dead input")
        else:
            for name in ("design", "D", "A", "F"):
                if early[name] != late[name]:
                    verdict.fail(f"{name} moved while the input was dead: {early[name]} to {late[name]}")
            if not np.array_equal(early["acc"], late["acc"]):
                verdict.fail("taps moved while the input was dead")
            verdict.note(f"gain {late['A']} and DC {late['D']} held through the dead input")
        if self.mismatch:
            verdict.fail(f"ingest output differs from the model in {self.mismatch} beats")
        if self.samples == 0:
            verdict.fail("no ingest output sample of the returning signal read")
        elif self.clipped:
            verdict.fail(f"{sum(h for _, h in self.clipped)} clipped ingest output samples of the "
                         f"returning signal, first in the beat {self.clipped[0][0] - back} after the return")
        else:
            verdict.note(f"no clipped sample among {self.samples} ingest output samples of the "
                         f"returning signal")

        # loss of signal from the model, checked against STATUS and irq_o by the scoreboard
        t0 = capture.t0
        on = sorted(t for t, v in self.los.items() if v and t0 + dead <= t)
        if not on:
            verdict.fail("no loss of signal while the input was dead")
            return
        raised = on[0] - t0 - dead
        released = [t for t in sorted(self.los) if t > on[0] and not self.los[t]]
        cleared = released[0] - t0 - back if released else None
        verdict.note(f"loss of signal from beat {raised} of the dead input to beat {cleared} "
                     f"after the return")
        if raised > cs.LOS_COUNT_RESET + LOS_LATENCY:
            verdict.fail(f"loss of signal {raised} beats after the input went dead")
        if cleared is None or cleared > cs.LOS_COUNT_RESET + LOS_LATENCY:
            verdict.fail(f"loss of signal not released within {cs.LOS_COUNT_RESET + LOS_LATENCY} "
                         f"beats of the return")
        if any(self.los[t] for t in self.los if t < t0 + dead):
            verdict.fail("loss of signal before the input went dead")


# The detector counts a beat 4 cycles after its arrival and the state is in
# force one cycle later
LOS_LATENCY = 5


class LosProbe:
    """Records the loss-of-signal state of the model in every cycle and
    leaves its changes, by entry, in the scenario for the evaluation."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.env = None
        self.capture = None
        self.trace = []

    def attach(self, env):
        self.env = env
        env.monitors.append(self)

    def detach(self):
        self.env.monitors.remove(self)
        changes, last = [], False
        for entry, value in self.trace:
            if value != last:
                changes.append(("set" if value else "clear", entry))
                last = value
        self.scenario.info["los_changes"] = changes

    def __call__(self, cycle, txn, lanes, out):
        sb = self.env.model_sb
        if not sb.active or self.capture is None:
            return
        entry = sb.model_cycle(cycle) - self.capture.t0
        if entry >= 0:
            self.trace.append((entry, bool(sb.model.los_state)))

    def check(self, scenario, capture, verdict):
        if not self.trace:
            verdict.fail("loss-of-signal trace is empty")


def with_los_probe(scenario):
    scenario.info["probe"] = LosProbe(scenario)
    return scenario


def dead_case(P, factory, codes=None):
    scenario = cs.dead_scenario(P, seed(), factory, **({"codes": codes} if codes else {}))
    probe = DeadProbe()
    probe.scenario = scenario
    scenario.info["probe"] = probe
    return scenario


CASES = {
    "coupling45": lambda P, factory: cs.coupling_scenario(P, seed()),
    "dgd05": lambda P, factory: cs.dgd_scenario(P, seed()),
    "dropout": lambda P, factory: cs.dropout_scenario(P, seed(), factory),
    "dead": lambda P, factory: dead_case(P, factory),
    "dead_stuck": lambda P, factory: dead_case(P, factory, codes=(-128, -128, 100, 100)),
    "limits": lambda P, factory: cs.limits_scenario(P, seed(), factory),
    "los": lambda P, factory: with_los_probe(cs.los_scenario(P, seed(), factory)),
    "weak": lambda P, factory: with_los_probe(cs.weak_scenario(P, seed())),
    "switch": lambda P, factory: cs.switch_scenario(P, seed()),
    "walk": lambda P, factory: cs.walk_scenario(P, seed()),
    "walk_m10": lambda P, factory: cs.walk_scenario(P, seed(), ppm=-cs.WALK_PPM),
    "window_lowered": lambda P, factory: cs.lowered_scenario(P, seed()),
}


def check_never_mixed(verdict):
    """Lock is never reported over a window in which an output carries no
    single transmitted polarization."""
    scenario, capture = verdict.scenario, verdict.capture
    locks = cs.window_locks(scenario, capture)
    mixed = [w for w in verdict.windows if min(w.carried) < 0
             and locks[w.first:w.first + cs.POL_WINDOW].any()]
    verdict.note(f"{len([w for w in verdict.windows if min(w.carried) < 0])} windows with a mixed "
                 f"output, {len(mixed)} of them under lock")
    if mixed:
        verdict.fail(f"lock reported on mixed outputs in {len(mixed)} windows, first at output "
                     f"symbol {mixed[0].first} (rho {mixed[0].rho.round(2).tolist()})")


# Corners whose outputs must never be locked while mixed
NEVER_MIXED = ("coupling45",)


@cocotb.test()
async def corner(dut):
    """The corner named by +NNQ_CASE, bit-exact with the model."""
    name = case_name()
    if name not in CASES:
        raise TbError(f"unknown case {name}")
    env, verdict = await run_scenario(dut, CASES[name])
    if name in NEVER_MIXED:
        failures = len(verdict.failures)
        check_never_mixed(verdict)
        env.log.info(f"  {verdict.notes[-1]}")
        for failure in verdict.failures[failures:]:
            env.log.error(f"  {failure}")
    finish([verdict])
