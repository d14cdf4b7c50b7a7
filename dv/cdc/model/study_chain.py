#!/usr/bin/env python3
# =============================================================================
# study_chain.py : compensator ahead of the equalizer, on the models
# =============================================================================
"""Runs the equalizer's acquisition channel with added dispersion through the
compensator, once through the bit-exact model and once through the
floating-point twin rounded to the lane format, and each output through the
equalizer's bit-exact model. Reports lock, bit error ratio after convergence
and the SNR estimates of both chains, window by window.
"""

import argparse
import dataclasses
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
for folder in (HERE, os.path.join(ROOT, "dv", "model"), os.path.join(ROOT, "dv", "tb")):
    sys.path.insert(0, folder)

import cdc_math as cm  # noqa: E402
import channel  # noqa: E402
import nnq_channel_stim as cs  # noqa: E402
from nnq_model import NnqModel  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

N_FFT = 256
P = 48
SNR_CTRL = 0x100
SNR_LOG2 = 6
SNR_TOLERANCE_DB = 0.3
DISPERSIONS_PS_NM = (2000, -2000)


@dataclasses.dataclass
class ChainResult:
    name: str
    lock_symbols: int
    ber: float
    errors: int
    bits: int
    snr: list          # (first beat, snr X dB, snr Y dB) of every window
    failures: list
    notes: list


# -----------------------------------------------------------------------------
# Compensation
# -----------------------------------------------------------------------------

def compensate(lanes, d_ps_nm, exact=True, n_fft=N_FFT):
    """Lanes after the compensator, bit-exact or the twin rounded to 8 bits."""
    beta = cm.beta_from_ps_nm(d_ps_nm, n_fft)
    out = []
    for pol in range(2):
        stream = lanes[2 * pol].astype(np.int64) + 1j * lanes[2 * pol + 1].astype(np.int64)
        if exact:
            pairs, _ = cm.overlap_save(stream, beta, cm.GAIN_ONE, n_fft)
        else:
            twin = cm.float_overlap_save(stream, beta, cm.GAIN_ONE, n_fft)
            pairs = np.stack((twin.real, twin.imag), axis=-1)
            pairs = np.clip(np.floor(pairs + 0.5), -128, 127).astype(np.int64)
        out.extend((pairs[:, 0], pairs[:, 1]))
    return np.asarray(out).astype(np.int8)


def channel_link(d_ps_nm, seed, symbols=cs.LOCK_TARGET + 8_000):
    """The equalizer's acquisition channel with the dispersion added."""
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, dispersion_ps_nm=d_ps_nm, **cs.PMD)
    return channel.generate(cfg)


def chain_scenario(d_ps_nm, seed, exact, link=None):
    link = channel_link(d_ps_nm, seed) if link is None else link
    link = dataclasses.replace(link, lanes=compensate(link.lanes, d_ps_nm, exact))
    entries, source = cs.plain_entries(cs.beats_of(link, P))
    setup = [(SNR_CTRL, SNR_LOG2)] + cs.setup_writes(P)
    return cs.Scenario("lock", P, link, setup, entries, source, info=dict(fmt="qpsk"))


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

def run_chain(d_ps_nm, seed, exact):
    scenario = chain_scenario(d_ps_nm, seed, exact)
    model = NnqModel(P=P, G=8, B=8)
    model.log_enabled = False
    capture = cs.run_model(scenario, model)
    verdict = cs.evaluate(scenario, capture)
    lock_cycle, lock = cs.lock_symbol(scenario, capture)
    errors = count = 0
    if lock_cycle is not None:
        start = cs.output_symbol_at_cycle(scenario, capture, lock_cycle) + cs.BER_SETTLE
        found = cs.bit_errors(scenario, capture, "qpsk", start)
        errors = sum(a.errors for a in found)
        count = sum(a.bits for a in found)
    snr = [(w["first_beat"], w["snr"][0] / 256.0, w["snr"][1] / 256.0) for w in model.snr_windows]
    name = "exact" if exact else "twin"
    return ChainResult(name, lock, errors / count if count else 1.0, errors, count, snr,
                       verdict.failures, verdict.notes), lock_cycle


def compare(d_ps_nm, seed):
    """Both chains on one channel; returns the failures against target 4."""
    exact, exact_lock = run_chain(d_ps_nm, seed, True)
    twin, twin_lock = run_chain(d_ps_nm, seed, False)
    failures = [f"{r.name}: {f}" for r in (exact, twin) for f in r.failures]
    worst = None
    if exact_lock is not None and twin_lock is not None:
        settle = max(exact_lock, twin_lock) + cs.BER_SETTLE // P
        pairs = [(a, b) for a, b in zip(exact.snr, twin.snr) if a[0] == b[0] and a[0] >= settle]
        if not pairs:
            failures.append("no SNR window after convergence of both chains")
        else:
            worst = max(max(abs(a[1] - b[1]), abs(a[2] - b[2])) for a, b in pairs)
            if worst > SNR_TOLERANCE_DB:
                failures.append(f"SNR estimates differ by {worst:.3f} dB")
    return exact, twin, worst, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dispersion", type=float, nargs="+", default=DISPERSIONS_PS_NM)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    failed = 0
    for d in options.dispersion:
        started = time.time()
        exact, twin, worst, failures = compare(d, options.seed)
        for r in (exact, twin):
            snr = np.array([s[1:] for s in r.snr[-8:]])
            print(f"{d:+6.0f} ps/nm {r.name:5s}: lock after {r.lock_symbols} symbols, "
                  f"{r.errors} errors in {r.bits} bits ({r.ber:.2e}), "
                  f"SNR of the last windows {snr.mean(axis=0).round(2).tolist() if snr.size else []} dB")
        worst_text = "none" if worst is None else f"{worst:.3f} dB"
        print(f"{d:+6.0f} ps/nm: largest SNR difference {worst_text}, {time.time() - started:.0f} s")
        for line in failures:
            print(f"    FAIL {line}")
        failed += bool(failures)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
