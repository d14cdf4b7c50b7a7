#!/usr/bin/env python3
# =============================================================================
# study_freq.py : frequency estimate wander, 16QAM against QPSK
# =============================================================================
"""Runs the frequency loop of the carrier recovery on equalized symbols of
equal power at 22 dB, with the bit-exact terms of the model, and prints the
largest and rms error of dphi after settling for QPSK, the 16QAM ring-pair
term alone and the 16QAM rule with the sub-block term. The symbols are taken
as equalized, so the supervisor is in TRACK from the start.
"""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import nnq_model as m  # noqa: E402

SYMBOL_RATE_HZ = 25e9
SNR_DB = 22.0
POWER = 8192
QAM_SCALE = 2 * math.sqrt(POWER / 10)

# Beats from an update of F to the first beat that uses it
LOOP_DELAY = 32


def thresholds(qs):
    """Midpoints between the squared radii of the three 16QAM rings."""
    inner, middle, outer = qs * qs / 2, qs * qs * 10 / 4, qs * qs * 18 / 4
    return int(round((inner + middle) / 2)), int(round((middle + outer) / 2))


def symbols(fmt, p, beats, turns, rng):
    count = beats * p
    if fmt == "qpsk":
        data = rng.integers(0, 4, size=(2, count))
        points = math.sqrt(POWER) * np.exp(1j * (np.pi / 4 + np.pi / 2 * data))
    else:
        levels = np.array([-3, -1, 1, 3]) * QAM_SCALE / 2
        points = levels[rng.integers(0, 4, size=(2, count))] + 1j * levels[
            rng.integers(0, 4, size=(2, count))]
    noise = math.sqrt(POWER / 10 ** (SNR_DB / 10) / 2)
    y = points * np.exp(2j * np.pi * (turns * np.arange(count) + 0.3))
    y = y + noise * (rng.standard_normal((2, count)) + 1j * rng.standard_normal((2, count)))
    yr = np.clip(np.round(y.real), -512, 511).astype(np.int64).reshape(2, beats, p)
    yi = np.clip(np.round(y.imag), -512, 511).astype(np.int64).reshape(2, beats, p)
    return yr, yi


def run(fmt, p, turns, seed, fine):
    shift = m.freq_shift_reset(p)
    gain = m.freq_gain(p)
    sub = m.freq_sub(p)
    width = m.FREQ_TARGET_W - gain
    settle = 2 << shift
    beats = settle + (2 << shift)
    rng = np.random.default_rng(seed)
    yr, yi = symbols(fmt, p, beats, turns, rng)
    th12, th23 = thresholds(QAM_SCALE)
    qam = fmt == "16qam"

    freq = np.zeros(2, dtype=np.int64)
    history = []
    count = 0
    phi0 = 0
    y_last = np.zeros((2, 2), dtype=np.int64)
    sum_last = np.zeros((2, 2), dtype=np.int64)
    dphi_seen = np.zeros(beats, dtype=np.int64)
    n = np.arange(p, dtype=np.int64)

    for b in range(beats):
        source = history[b - LOOP_DELAY] if b >= LOOP_DELAY else np.zeros(2, dtype=np.int64)
        dphi = m._angle_scalar(int(source[0]), int(source[1])) >> 2
        dphi_seen[b] = dphi
        phi = m.wrap(phi0 + n * dphi, 16)
        phi0 = int(m.wrap(phi0 + p * dphi, 16))

        # ring-pair or QPSK term
        br, bi = yr[:, b], yi[:, b]
        pr = np.concatenate((y_last[:, 0:1], br[:, :-1]), axis=1)
        pi = np.concatenate((y_last[:, 1:2], bi[:, :-1]), axis=1)
        y_last = np.stack((br[:, -1], bi[:, -1]), axis=1)
        diff = m.FREQ_DIFF_SHIFT_16QAM if qam else m.FREQ_DIFF_SHIFT_QPSK
        z1r = m.sat(m.rnd(br * pr + bi * pi, diff), 10)
        z1i = m.sat(m.rnd(bi * pr - br * pi, diff), 10)
        sr, si = m.cmul(z1r, z1i, z1r, z1i)
        z2r = m.sat(m.rnd(sr, 7), 10)
        z2i = m.sat(m.rnd(si, 7), 10)
        z4r, z4i = m.cmul(z2r, z2i, z2r, z2i)
        if qam:
            keep = m.ring_pair(br, bi, pr, pi, th12, th23)
            z4r = np.where(keep, z4r, 0)
            z4i = np.where(keep, z4i, 0)
        term = np.array([z4r.sum(), z4i.sum()], dtype=np.int64)

        # sub-block term
        keep = m.outer_or_inner(br, bi, th12, th23) if qam else np.zeros(br.shape, dtype=bool)
        sums_r, sums_i = m.freq_subblock_sums(br, bi, phi[None, :], keep, sub)
        fine_term, backward = m.freq_fine_term(sums_r, sums_i, sum_last[:, 0], sum_last[:, 1],
                                               dphi, sub, width)
        sum_last = np.stack((sums_r[:, -1], sums_i[:, -1]), axis=1)
        if qam and fine and count >= (1 << shift) and not backward:
            term = fine_term

        freq = m.wrap(freq + (((term << gain) - freq) >> shift), 32)
        count = min(count + 1, m.FREQ_COUNT_MAX)
        history.append(freq.copy())

    error = dphi_seen[settle:] - turns * 65536
    return float(np.abs(error).max()), float(np.sqrt(np.mean(error ** 2)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--p", type=int, nargs="+", default=[4, 48])
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.0, 1e9])
    parser.add_argument("--seeds", type=int, nargs="+", default=[900, 901])
    args = parser.parse_args()

    print(f"{'P':>3} {'GHz':>4} {'QPSK':>12} {'16QAM pairs':>12} {'16QAM':>12}   peak / rms")
    for p in args.p:
        for offset in args.offsets:
            turns = offset / SYMBOL_RATE_HZ
            cases = (("qpsk", False), ("16qam", False), ("16qam", True))
            cells = []
            for fmt, fine in cases:
                runs = [run(fmt, p, turns, seed, fine) for seed in args.seeds]
                peak = max(r[0] for r in runs)
                rms = max(r[1] for r in runs)
                cells.append(f"{peak:5.1f} / {rms:4.1f}")
            print(f"{p:>3} {offset / 1e9:>4g} " + " ".join(f"{c:>12}" for c in cells))


if __name__ == "__main__":
    main()
