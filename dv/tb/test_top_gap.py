# =============================================================================
# test_top_gap.py : valid dropout during and after acquisition
# =============================================================================

import numpy as np

import cocotb

import bits
from nnq_env import NnqEnv, length, make_model
from test_top_cma import BitCollector, channel_beats, program, symbol_counts

# Symbols on either side of a dropout in which errors are allowed, for the
# equalizer window spanning the lost samples and the differential decoder
BOUNDARY_BEFORE = 8
BOUNDARY_AFTER = 16


@cocotb.test()
async def gap_dropout(dut):
    """Beats are lost in dropouts, one during acquisition and others after
    it. The block resumes without re-acquiring: after convergence the only
    bit errors lie next to a dropout, and the model agrees throughout."""
    env = NnqEnv(dut, max_cycles=2000000)
    model = make_model(env)
    model.log_enabled = False
    sb = env.attach_model(model)
    collector = BitCollector()
    env.monitors.append(collector)
    await env.start()
    rng = np.random.default_rng(env.seed + 501)

    settle, symbols = symbol_counts(env.P)
    out, beats = channel_beats(env.P, symbols, 20.0, env.seed)
    total = len(beats)
    settle_beat = settle // env.P

    # dropouts: lost beats, with idle cycles of their own length
    drops = [(settle_beat // 3, int(rng.integers(20, 200)))]
    at = settle_beat + 50
    while len(drops) < length(6, 3):
        lost = int(rng.integers(1, 400))
        if at + lost > total - 100:
            break
        drops.append((at, lost))
        at += lost + int(rng.integers(100, max(101, (total - settle_beat) // 4)))

    entries = []
    kept = []
    boundaries = []
    position = 0
    for start, lost in drops:
        entries.extend(beats[position:start])
        kept.extend(range(position, start))
        entries.extend([None] * lost)
        position = start + lost
        boundaries.append(len(kept) * env.P)
    entries.extend(beats[position:])
    kept.extend(range(position, total))

    await program(env)
    env.adc.play(entries)
    await env.finish()

    rx = collector.stream()
    tx_index = (np.asarray(kept)[:, None] * env.P + np.arange(env.P)[None, :]).ravel()
    tx = out.tx_values[:, tx_index]
    found = bits.check_bits(rx, tx, bits.QPSK, start=settle)
    assert sb.beats == len(kept), f"{sb.beats} of {len(kept)} beats compared with the model"
    assert bits.distinct(found), "both outputs carry the same transmitted polarization"

    stray = []
    for a in found:
        for n in a.error_symbols:
            if not any(b - BOUNDARY_BEFORE <= n < b + BOUNDARY_AFTER for b in boundaries):
                stray.append((a.rx_pol, int(n)))
    env.log.info(f"dropouts {drops}, errors {[a.errors for a in found]}, stray {stray[:10]}")
    assert not stray, f"{len(stray)} bit errors away from every dropout, first {stray[:5]}"
