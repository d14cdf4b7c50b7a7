#!/usr/bin/env python3
# =============================================================================
# study_search.py : dispersion search with the monitor on the bit-exact model
# =============================================================================
"""Sweeps BETA in steps of 100 ps/nm against channels of known dispersion and
takes the setting with the largest monitor result, MON_X + MON_Y.

Every sweep point sees a record of its own, as a sweep on live traffic does,
with fresh data and noise, a random sampling phase and the clock offset
running through the window.
"""

import argparse
import concurrent.futures
import dataclasses
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import cdc_math as cm  # noqa: E402
import channel  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

N_FFT = 256
LOG2_BLOCKS = 11
STEP_PS_NM = 100
RANGE_PS_NM = 2500
TOLERANCE_PS_NM = 300
CHANNELS_PS_NM = (-2500, -1300, 0, 1200, 2500)


@dataclasses.dataclass(frozen=True)
class Point:
    channel_ps_nm: float
    setting_ps_nm: float
    seed: int
    snr_db: float = 12.0
    clock_ppm: float = 20.0
    log2_blocks: int = LOG2_BLOCKS
    n_fft: int = N_FFT


def sweep_settings(step=STEP_PS_NM, reach=RANGE_PS_NM):
    return list(range(-reach, reach + 1, step))


# -----------------------------------------------------------------------------
# One sweep point
# -----------------------------------------------------------------------------

def point_record(point):
    """Channel lanes of one sweep point: one lead block, then the window."""
    _, samples, _ = cm.sizes(point.n_fft)
    blocks = (1 << point.log2_blocks) + 1
    rng = np.random.default_rng(point.seed)
    cfg = channel.ChannelConfig(symbols=blocks * samples + 8, seed=point.seed, snr_db=point.snr_db,
                                clock_ppm=point.clock_ppm, dispersion_ps_nm=point.channel_ps_nm,
                                timing_offset=float(rng.uniform(0.0, 2.0)))
    return channel.generate(cfg).lanes


def window_results(lanes, beta, n_fft, log2_blocks, sels=None):
    """MON_X and MON_Y of the window that starts with the second block of the lanes."""
    sels = cm.search_selects(n_fft) if sels is None else sels
    coefs = cm.coefficients(beta, cm.GAIN_ONE, n_fft)
    results = []
    for pol in range(2):
        stream = lanes[2 * pol].astype(np.int64) + 1j * lanes[2 * pol + 1].astype(np.int64)
        blocks = cm.frame(stream, n_fft)[1:(1 << log2_blocks) + 1]
        even, odd = cm.forward(blocks)
        energies = cm.monitor_energy(cm.multiply(even, coefs, 0), cm.multiply(odd, coefs, 1), sels)
        results.append(cm.monitor_window(energies))
    return tuple(results)


def run_point(point):
    lanes = point_record(point)
    beta = cm.beta_from_ps_nm(point.setting_ps_nm, point.n_fft)
    return point, window_results(lanes, beta, point.n_fft, point.log2_blocks)


# -----------------------------------------------------------------------------
# Sweeps
# -----------------------------------------------------------------------------

def sweep(channels, jobs=2, seed=1, **options):
    """Results by channel, as lists of (setting, MON_X, MON_Y)."""
    points = [Point(d, s, seed * 100_000 + 1000 * index + number, **options)
              for index, d in enumerate(channels) for number, s in enumerate(sweep_settings())]
    results = {d: [] for d in channels}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for point, (mon_x, mon_y) in pool.map(run_point, points):
            results[point.channel_ps_nm].append((point.setting_ps_nm, mon_x, mon_y))
    return results


def best_setting(rows):
    return max(rows, key=lambda row: row[1] + row[2])[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--channels", type=float, nargs="+", default=CHANNELS_PS_NM)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--log2-blocks", type=int, default=LOG2_BLOCKS)
    parser.add_argument("--table", action="store_true", help="print every sweep point")
    options = parser.parse_args()

    started = time.time()
    results = sweep(options.channels, options.jobs, options.seed, log2_blocks=options.log2_blocks)
    failed = 0
    for d in options.channels:
        rows = results[d]
        best = best_setting(rows)
        ok = abs(best - d) <= TOLERANCE_PS_NM
        failed += not ok
        print(f"channel {d:+7.0f} ps/nm: largest result at {best:+6.0f} ps/nm, "
              f"error {best - d:+5.0f} ({'pass' if ok else 'FAIL'})")
        if options.table:
            for setting, mon_x, mon_y in rows:
                print(f"    {setting:+6.0f}  {mon_x:15d}  {mon_y:15d}")
    print(f"{len(options.channels)} channels, {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
