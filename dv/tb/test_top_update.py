# =============================================================================
# test_top_update.py : tap updates between snapshots
# =============================================================================

import numpy as np

import cocotb

import nnq_expect as ex
import nnq_stim as st
from nnq_env import NnqEnv, TbError, compare_taps, length, make_model

UNITY_INGEST = (256 << 16) | (12 << 8) | 10


def grad_pos_words(pos):
    pos = (list(pos) + [0] * 8)[:8]
    return (sum(pos[j] << (8 * j) for j in range(4)),
            sum(pos[4 + j] << (8 * j) for j in range(4)))


# Window 2^7, LOCK_COUNT 3, timeout 64, AUTO_EN off
SUP_CTRL_QUIET = (64 << 16) | (3 << 8) | 0x07


async def program(env, ref, rng, leak_shift=None):
    """CMA with the ingest reduced to a 2-sample delay and the carrier
    recovery bypassed, with a random step and random gradient positions."""
    step = int(rng.integers(5, 10))
    pos = [int(p) for p in rng.integers(0, env.P + 4, size=8)]
    ctrl = ex.CTRL_CR_BYPASS | (ex.CTRL_LEAK_EN if leak_shift is not None else 0)
    await env.write("CTRL", ctrl)
    await env.write("INGEST", UNITY_INGEST)
    await env.write("STEP", ((leak_shift or 16) << 16) | (11 << 8) | step)
    word0, word1 = grad_pos_words(pos)
    await env.write("GRAD_POS0", word0)
    await env.write("GRAD_POS1", word1)
    # supervisor quiet: no recovery and no lock, so the step stays STEP_ACQ
    await env.write("SUP_CTRL", SUP_CTRL_QUIET)
    await env.write("LOCK_TH", 0)
    await env.commit()
    ref.configure(adapt=True, r2=8192, step=step, pos=pos, leak_shift=leak_shift)
    return step, pos


class LogUpdate:
    """Taps rebuilt from a loaded set and the model's logged errors and
    butterfly inputs, with every update landing 16 cycles after its beat."""

    def __init__(self, env, model_sb, taps, phase, load_cycle, step):
        self.env = env
        self.model_sb = model_sb
        self.acc = np.asarray(taps, dtype=np.int64) << ex.ACC_FRAC
        self.phase = phase
        self.step = step
        self.first_beat = model_sb.model_cycle(load_cycle) - ex.LOAD_LEAD
        self.history = np.zeros((4, ex.HIST), dtype=np.int64)
        self.next_beat = None
        self.applied = 0

    def advance(self, until):
        """Apply the updates that land in W(t) for t up to `until` (model cycles)."""
        log = self.model_sb.model.log
        for t in sorted(k for k in log if (self.next_beat is None or k >= self.next_beat)):
            if t + ex.D_UPD > until:
                break
            entry = log[t]
            c = np.asarray(entry["c"], dtype=np.int64)
            window = np.concatenate((self.history, c), axis=1)
            self.history = window[:, -ex.HIST:]
            self.next_beat = t + 1
            if t < self.first_beat:
                continue
            if int(entry["d"]) != self.phase:
                raise TbError(f"beat {t} used d = {entry['d']}, loaded {self.phase}")
            pos = np.asarray(entry["pos"], dtype=np.int64)
            err = np.asarray(entry["e"], dtype=np.int64)
            k = np.arange(ex.NUM_TAPS)[None, :]
            idx = ex.HIST + 2 * pos[:, None] + self.phase - k
            for f in range(4):
                a, b = ex.FILTER_OUT[f], ex.FILTER_IN[f]
                er = err[a, :, 0][:, None]
                ei = err[a, :, 1][:, None]
                xr = window[2 * b][idx]
                xi = window[2 * b + 1][idx]
                g_re = (er * xr + ei * xi).sum(axis=0)
                g_im = (ei * xr - er * xi).sum(axis=0)
                self.acc[f, :, 0] = ex.sat(self.acc[f, :, 0] + ex.rnd(g_re, self.step), 20)
                self.acc[f, :, 1] = ex.sat(self.acc[f, :, 1] + ex.rnd(g_im, self.step), 20)
            self.applied += 1

    def taps(self):
        return ex.taps_of(self.acc), self.phase


async def run_updates(dut, with_model):
    env = NnqEnv(dut, max_cycles=400000)
    ref = ex.ButterflyRef(env.P, env.G)
    ref_sb = env.attach_ref(ref)
    model_sb = None
    if with_model:
        model_sb = env.attach_model(make_model(env))
    await env.start()
    rng = np.random.default_rng(env.seed + 201)
    snapshots = length(24, 4)
    sent = 0
    if with_model:
        model_sb.model.log = {}

    # leakage off, taps near the center spike
    step, _ = await program(env, ref, rng)
    taps = ex.random_taps(rng, 12)
    phase = int(rng.integers(0, 2))
    load_cycle = await env.load_taps(taps, phase)
    tracker = LogUpdate(env, model_sb, taps, phase, load_cycle, step) if with_model else None

    beats = length(2400, 300)
    stream = st.qpsk_beats(rng, beats, env.P, amp=32.0, noise=3.0, angle=0.4)
    env.adc.play(st.interleave(stream, st.gap_pattern(rng, beats, gap_prob=0.1, long_prob=0.01, long_max=40)))
    sent += beats
    for number in range(snapshots):
        await env.wait_cycles(int(rng.integers(1, 120)))
        cycle, snap_taps, snap_phase = await env.snapshot()
        compare_taps(env, f"snapshot {number} in cycle {cycle} against the independent update",
                     ref.taps_at(cycle - ex.SNAP_LAG), (snap_taps, snap_phase))
        if with_model:
            at = model_sb.model_cycle(cycle) - ex.SNAP_LAG
            compare_taps(env, f"snapshot {number} in cycle {cycle} against model W", model_sb.taps_at(cycle - ex.SNAP_LAG),
                         (snap_taps, snap_phase))
            tracker.advance(at)
            compare_taps(env, f"snapshot {number} in cycle {cycle} against the sum of logged e x*",
                         tracker.taps(), (snap_taps, snap_phase))
        env.check()
    await env.adc.wait_idle()

    # leakage on, new step and positions, after the loop has drained
    await env.wait_cycles(40)
    await program(env, ref, rng, leak_shift=int(rng.integers(6, 14)))
    beats = length(800, 100)
    stream = st.qpsk_beats(rng, beats, env.P, amp=32.0, noise=3.0, angle=-0.2)
    env.adc.play(st.interleave(stream, st.gap_pattern(rng, beats, gap_prob=0.1)))
    sent += beats
    for number in range(max(2, snapshots // 4)):
        await env.wait_cycles(int(rng.integers(1, 150)))
        cycle, snap_taps, snap_phase = await env.snapshot()
        compare_taps(env, f"leak snapshot {number} in cycle {cycle}",
                     ref.taps_at(cycle - ex.SNAP_LAG), (snap_taps, snap_phase))
        env.check()
    await env.finish()
    assert ref_sb.beats == sent, f"{ref_sb.beats} of {sent} beats checked"
    if with_model:
        assert tracker.applied > 0, "no logged update was summed"


@cocotb.test()
async def update_independent(dut):
    """Snapshot taps and every output equal an independent CMA loop on the
    ADC samples, with leakage off and then on."""
    await run_updates(dut, with_model=False)


@cocotb.test()
async def update_against_model(dut):
    """Snapshot taps equal the model's W and the loaded taps plus the rounded,
    scaled sums of the model's logged e x* terms."""
    await run_updates(dut, with_model=True)
