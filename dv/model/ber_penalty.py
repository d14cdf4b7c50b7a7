#!/usr/bin/env python3
# =============================================================================
# ber_penalty.py : SNR penalty at a bit error ratio of 1e-4
# =============================================================================
"""Measures, on the bit-exact model, the SNR at which DP-QPSK and DP-16QAM
reach a bit error ratio of 1e-4 after convergence on the PMD channel of the
acquisition target, and compares it with the differentially decoded format
on an AWGN channel.

The theory is exact for the decision rule of the block. Each component of a
received symbol is sliced against its own thresholds, so the probability of
every decided point is a product of two Gaussian tail differences. Bits 3
and 2 are the inner label of the decided point, and bits 1 and 0 follow from
the quadrant errors of two independent consecutive symbols, so the expected
bit errors per symbol are finite sums over the 16 (or 4) points.

The SNR is Es/N0 as the channel defines it. Every point runs the same
channel (seed, section angles, payload and noise draw scaled), bits are
counted from BER_SETTLE symbols after the model's lock, and the crossing is
interpolated linearly in log BER between the two sweep points around it.
"""

import argparse
import concurrent.futures
import dataclasses
import math
import os
import sys
import time

import numpy as np
from scipy.optimize import brentq
from scipy.special import erfc

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [HERE, os.path.join(HERE, "..", "tb")]

import bits  # noqa: E402
import channel  # noqa: E402
import nnq_channel_stim as cs  # noqa: E402
import nnq_model  # noqa: E402

TARGET_BER = 1e-4

# Symbols after lock before bits are counted, and the least start in any run
BER_SETTLE = 10_000
START_MIN = {bits.QPSK: 40_000, bits.QAM16: 60_000}

# Symbols counted per point, so that the crossing holds some 100 errors or more
COUNTED = {bits.QPSK: 500_000, bits.QAM16: 300_000}

# Sweep from the theoretical crossing up, in dB
SWEEP_STEP_DB = 0.25
SWEEP_SPAN_DB = 2.5
SWEEP_LIMIT_DB = 6.0


# -----------------------------------------------------------------------------
# Theory
# -----------------------------------------------------------------------------

def _tail(x):
    return 0.5 * erfc(x / math.sqrt(2.0))


def _levels(fmt):
    """Component levels, decision thresholds and amplitude unit of a format."""
    if fmt == bits.QPSK:
        return np.array([-1.0, 1.0]), np.array([0.0]), bits.QPSK_SCALE
    return np.array([-3.0, -1.0, 1.0, 3.0]), np.array([-2.0, 0.0, 2.0]), bits.QAM16_SCALE


def _slice_probabilities(levels, thresholds, sigma):
    """p[t, d]: a component sent at levels[t] is sliced to levels[d]."""
    edges = np.concatenate(([-np.inf], thresholds, [np.inf]))
    upper = np.array([[_tail((edges[d] - x) / sigma) for d in range(levels.size)] for x in levels])
    lower = np.array([[_tail((edges[d + 1] - x) / sigma) for d in range(levels.size)] for x in levels])
    return upper - lower


def _label(point, fmt):
    """Inner label (bits 3 and 2) and quadrant of a grid point, as the slicer reads them."""
    quad = int(bits.quadrant(point.real, point.imag))
    if fmt == bits.QPSK:
        return 0, quad
    base = bits.rotate_quadrants(point, quad)
    return (int(abs(base.real) >= 2.0) << 3) | (int(abs(base.imag) >= 2.0) << 2), quad


def theory_ber(snr_db, fmt):
    """Bit error ratio of the differentially decoded format on AWGN, Es/N0 in dB."""
    levels, thresholds, unit = _levels(fmt)
    sigma = math.sqrt(10.0 ** (-snr_db / 10.0) / 2.0) / unit
    p = _slice_probabilities(levels, thresholds, sigma)
    points = [complex(a, b) for a in levels for b in levels]
    labels = [_label(z, fmt) for z in points]
    count = levels.size
    inner = 0.0
    turn = np.zeros(4)
    for t, (sent_label, sent_quad) in enumerate(labels):
        for d, (seen_label, seen_quad) in enumerate(labels):
            prob = p[t // count, d // count] * p[t % count, d % count]
            inner += prob * bin(sent_label ^ seen_label).count("1")
            turn[(seen_quad - sent_quad) % 4] += prob
    inner /= len(points)
    turn /= len(points)

    # bits 1 and 0 see the difference of two independent quadrant errors (Gray: 0, 1, 2, 1 bits)
    weight = np.array([0, 1, 2, 1])
    outer = sum(turn[a] * turn[b] * weight[(b - a) % 4] for a in range(4) for b in range(4))
    return (inner + outer) / bits.BITS_PER_SYMBOL[fmt]


def theory_snr(fmt, ber=TARGET_BER):
    return brentq(lambda s: math.log(theory_ber(s, fmt)) - math.log(ber), 0.0, 25.0, xtol=1e-6)


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------

@dataclasses.dataclass
class Point:
    fmt: str
    snr_db: float
    seed: int
    errors: int
    bits: int
    lock_symbol: int
    start: int
    restarts: int
    seconds: float

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")


def measure(fmt, snr_db, seed, P=48):
    started = time.time()
    G = B = min(8, P)
    symbols = START_MIN[fmt] + BER_SETTLE + COUNTED[fmt] + 4 * P
    cfg = channel.ChannelConfig(symbols=symbols, seed=seed, fmt=fmt, snr_db=snr_db,
                                sections=cs.PMD["sections"], dgd=cs.PMD["dgd"])
    scenario = cs.scenario_from(f"ber_{fmt}_{snr_db:g}", P, cfg, cs.setup_writes(P, fmt=fmt), fmt=fmt)
    model = nnq_model.NnqModel(P, G, B)
    model.log_enabled = False
    capture = cs.run_model(scenario, model)
    _, lock_at = cs.lock_symbol(scenario, capture)
    restarts = len(cs.actions_between(model, capture.t0, model.cycle, ("restart",)))
    start = START_MIN[fmt] if lock_at is None else max(START_MIN[fmt], lock_at + BER_SETTLE)
    stop = start + COUNTED[fmt]
    found = cs.bit_errors(scenario, capture, fmt, start, stop)
    return Point(fmt, snr_db, seed, sum(a.errors for a in found), sum(a.bits for a in found),
                 -1 if lock_at is None else lock_at, start, restarts, time.time() - started)


def crossing(points, ber=TARGET_BER):
    """SNR where log BER crosses log ber, between the last point above and the first below."""
    ordered = sorted(points, key=lambda p: p.snr_db)
    for low, high in zip(ordered, ordered[1:]):
        if low.ber >= ber > high.ber and low.errors and high.errors:
            a, b = math.log10(low.ber), math.log10(high.ber)
            return low.snr_db + (math.log10(ber) - a) / (b - a) * (high.snr_db - low.snr_db), low, high
    return None, None, None


def sweep(fmt, seeds, jobs, log):
    start = math.floor(theory_snr(fmt) / SWEEP_STEP_DB) * SWEEP_STEP_DB
    grid = list(np.arange(start, start + SWEEP_SPAN_DB + 1e-9, SWEEP_STEP_DB))
    points = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        while True:
            runs = [pool.submit(measure, fmt, float(s), seed) for s in grid for seed in seeds]
            for run in runs:
                point = run.result()
                points.append(point)
                log(f"{fmt:6s} {point.snr_db:6.2f} dB seed {point.seed}: {point.errors:6d} errors in "
                    f"{point.bits:8d} bits, BER {point.ber:.2e}, lock at {point.lock_symbol}, "
                    f"restarts {point.restarts}, counted from {point.start}, {point.seconds:.0f} s")
            pooled = pool_seeds(points)
            below = [p for p in pooled if p.ber < TARGET_BER]
            top = max(p.snr_db for p in pooled)
            if below or top >= start + SWEEP_LIMIT_DB:
                return pooled
            grid = [top + SWEEP_STEP_DB * (k + 1) for k in range(4)]


def pool_seeds(points):
    """One point per SNR with the errors and bits of every seed."""
    merged = {}
    for p in points:
        key = round(p.snr_db, 6)
        if key not in merged:
            merged[key] = dataclasses.replace(p, seed=-1)
        else:
            m = merged[key]
            m.errors += p.errors
            m.bits += p.bits
            m.restarts += p.restarts
            m.lock_symbol = max(m.lock_symbol, p.lock_symbol)
    return list(merged.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--formats", nargs="+", default=[bits.QPSK, bits.QAM16])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=None, help="file for the result table")
    args = parser.parse_args()

    def log(text):
        print(text, flush=True)

    started = time.time()
    rows = []
    for fmt in args.formats:
        points = sweep(fmt, args.seeds, args.jobs, log)
        measured, low, high = crossing(points)
        theory = theory_snr(fmt)
        rows.append((fmt, measured, theory, low, high))

    lines = [f"Bit error ratio {TARGET_BER:g}, seeds {' '.join(map(str, args.seeds))}, "
             f"{time.time() - started:.0f} s", "",
             f"{'Format':10s}{'Measured dB':>14s}{'Theory dB':>12s}{'Penalty dB':>13s}"
             f"{'Errors at bracket':>22s}"]
    for fmt, measured, theory, low, high in rows:
        name = {bits.QPSK: "DP-QPSK", bits.QAM16: "DP-16QAM"}[fmt]
        if measured is None:
            lines.append(f"{name:10s}{'not found':>14s}{theory:12.2f}{'-':>13s}")
            continue
        bracket = f"{low.errors}/{low.bits}, {high.errors}/{high.bits}"
        lines.append(f"{name:10s}{measured:14.2f}{theory:12.2f}{measured - theory:13.2f}  {bracket}")
    table = "\n".join(lines)
    print(table)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(table + "\n")
    if any(measured is None for _, measured, _, _, _ in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
