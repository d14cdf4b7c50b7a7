# =============================================================================
# test_carrier_wander.py : frequency estimate wander, 16QAM against QPSK
# =============================================================================
import math

import cocotb
import numpy as np

from test_carrier import Bench, Stimulus

SYMBOL_RATE_HZ = 25e9
SNR_DB = 22.0
OFFSETS_HZ = (0.0, 1e9)

# Mean |y|^2 of both formats, the R2_QPSK reset value
POWER = 8192
QPSK_AMPLITUDE = math.sqrt(POWER / 2)
QAM_SCALE = 2 * math.sqrt(POWER / 10)

# Largest 16QAM wander allowed, as a multiple of the QPSK wander
WANDER_RATIO = 2.0


def freq_shift_reset(p):
    """Build's FREQ_SHIFT reset, 2^FREQ_SHIFT * P nearest 12,288 symbols."""
    return int(math.floor(math.log2(48 * 256 / p) + 0.5))


async def wander(bench, fmt, offset_hz, seed):
    """Largest |dphi - offset| of the estimator after settling, in 2^-16 turn
    per symbol, with the outputs checked bit-exact on the way."""
    shift = freq_shift_reset(bench.p)
    settle = 2 << shift
    length = settle + (2 << shift)
    rng = np.random.default_rng(seed)
    stim = Stimulus(bench.p, length, rng)
    stim.freq_shift[:] = shift
    stim.first[:] = False
    turns = offset_hz / SYMBOL_RATE_HZ
    noise_rms = math.sqrt(POWER / 10 ** (SNR_DB / 10) / 2)
    if fmt == "16qam":
        stim.fmt[:] = 1
        stim.qam16(rng, QAM_SCALE, turns, 0.0, noise_rms, start_phase=0.3)
    else:
        stim.qpsk(rng, QPSK_AMPLITUDE, turns, 0.0, noise_rms)

    seen = []

    # the drain after the segment clears FREQ_EN, so only driven cycles count
    def probe(k):
        if settle <= k < length:
            seen.append(bench.dut.u_carrier.dphi.value.to_signed())

    await bench.run_segment(stim, name=f"{fmt} at {offset_hz / 1e9:g} GHz", probe=probe)
    error = np.asarray(seen) - turns * 65536
    return float(np.abs(error).max()), float(np.sqrt(np.mean(error**2)))


@cocotb.test()
async def test_frequency_wander(dut):
    """QPSK and 16QAM of equal power at 22 dB, at 0 and 1 GHz offset, with
    the build's FREQ_SHIFT. The 16QAM wander must not exceed twice the QPSK
    wander at either offset."""
    bench = Bench(dut)
    await bench.start()
    if not bench.en_16qam:
        dut._log.info("build without 16QAM: no 16QAM estimate")
        return
    failures = []
    for index, offset in enumerate(OFFSETS_HZ):
        qpsk = await wander(bench, "qpsk", offset, 900 + index)
        await bench.hold_reset(2)
        qam = await wander(bench, "16qam", offset, 900 + index)
        await bench.hold_reset(2)
        dut._log.info(f"{offset / 1e9:g} GHz: wander peak / rms QPSK {qpsk[0]:.1f} / {qpsk[1]:.1f}, "
                      f"16QAM {qam[0]:.1f} / {qam[1]:.1f} (2^-16 turn per symbol)")
        if qam[0] > WANDER_RATIO * qpsk[0]:
            failures.append(f"{offset / 1e9:g} GHz: 16QAM wander {qam[0]:.1f} exceeds "
                            f"{WANDER_RATIO:g} x QPSK {qpsk[0]:.1f}")
    bench.finish()
    assert not failures, "; ".join(failures)
