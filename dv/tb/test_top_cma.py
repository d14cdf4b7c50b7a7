# =============================================================================
# test_top_cma.py : blind CMA acquisition of DP-QPSK through PMD
# =============================================================================

import numpy as np

import cocotb

import bits
import channel
from nnq_env import NnqEnv, length, make_model

# PMD channel of the acquisition target
PMD = dict(sections=10, dgd=0.03, rms_lsb=32.0)

# Loop settings for the channel (DC shift 12, AGC shift 8, frequency shift 8)
INGEST = (256 << 16) | (8 << 8) | 12
FREQ_SHIFT = 8

# Bit error ratio bound after convergence at 12 dB, about ten times the
# ideal differential QPSK ratio to leave room for the 8-bit soft path
BER_12DB = 1e-3

# Symbols after which the taps are taken as converged, per build
SETTLE = {4: 15000, 48: 48000}


class BitCollector:
    def __init__(self):
        self.beats = []

    def __call__(self, cycle, txn, lanes, out):
        if out.valid:
            self.beats.append(out.bits.copy())

    def stream(self):
        return np.concatenate(self.beats, axis=1) if self.beats else np.zeros((2, 0), dtype=np.int64)


def channel_beats(P, symbols, snr_db, seed):
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=snr_db, **PMD)
    out = channel.generate(cfg)
    beats = channel.to_beats(out.lanes, P)
    return out, [beats[:, b, :].astype(np.int64) for b in range(beats.shape[1])]


# Lock thresholds of the supervisor study at G = 8, scaled by G because the
# error power of a beat sums 2 G symbols
LOCK_TH_G8 = 1200000
UNLOCK_TH_G8 = 2000000


async def program(env):
    await env.write("INGEST", INGEST)
    await env.write("CR", (57 << 8) | FREQ_SHIFT)
    await env.write("LOCK_TH", LOCK_TH_G8 * env.G // 8)
    await env.write("UNLOCK_TH", UNLOCK_TH_G8 * env.G // 8)
    await env.commit()


def symbol_counts(P):
    settle = SETTLE.get(P, 48000)
    return settle, length(2 * settle, settle + 4000)


async def run_cma(dut, snr_db, max_ber):
    env = NnqEnv(dut, max_cycles=2000000)
    model = make_model(env)
    model.log_enabled = False
    sb = env.attach_model(model)
    collector = BitCollector()
    env.monitors.append(collector)
    await env.start()

    settle, symbols = symbol_counts(env.P)
    out, beats = channel_beats(env.P, symbols, snr_db, env.seed)
    await program(env)
    env.adc.play(beats)
    await env.finish()

    rx = collector.stream()
    found = bits.check_bits(rx, out.tx_values[:, :rx.shape[1]], bits.QPSK, start=settle)
    errors = sum(a.errors for a in found)
    count = sum(a.bits for a in found)
    env.log.info(f"{symbols} symbols at {snr_db} dB: polarizations {[a.tx_pol for a in found]}, "
                 f"delays {[a.delay for a in found]}, {errors} errors in {count} bits after {settle}, "
                 f"{sb.beats} beats bit-exact")
    assert sb.beats == len(beats), f"{sb.beats} of {len(beats)} beats compared with the model"
    assert bits.distinct(found), "both outputs carry the same transmitted polarization"
    assert errors <= max_ber * count, f"{errors} bit errors in {count} bits after convergence"


@cocotb.test()
async def cma_qpsk_12db(dut):
    """DP-QPSK at 12 dB through 10 PMD sections: blind convergence to two
    distinct polarizations, bit-exact with the model throughout."""
    await run_cma(dut, 12.0, BER_12DB)


@cocotb.test()
async def cma_qpsk_20db(dut):
    """The same channel at 20 dB: no bit error after convergence."""
    await run_cma(dut, 20.0, 0.0)
