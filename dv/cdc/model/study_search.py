#!/usr/bin/env python3
# =============================================================================
# study_search.py : dispersion search with the monitor on the bit-exact model
# =============================================================================
"""Sweeps the dispersion in steps of 100 ps/nm against channels of known
dispersion and takes the swept value with the largest monitor result,
MON_X + MON_Y.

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
ROLLOFF = 0.1

# Offset of the largest expected result from the line's dispersion at N = 256,
# at |D| = 0, 250, ..., 2500 ps/nm, from expected_peak_offset()
OFFSET_STEP_PS_NM = 250
PEAK_OFFSETS_PS_NM = (0, -25, -49, -71, -90, -105, -116, -124, -129, -132, -134)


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
    """Swept dispersion values, ps/nm."""
    return list(range(-reach, reach + 1, step))


def peak_offset(d_ps_nm):
    """Expected peak offset at d_ps_nm, odd in d_ps_nm, linear between the table's rows."""
    offset = np.interp(abs(d_ps_nm), OFFSET_STEP_PS_NM * np.arange(len(PEAK_OFFSETS_PS_NM)),
                       PEAK_OFFSETS_PS_NM)
    return float(offset if d_ps_nm >= 0 else -offset)


def search_setting(d_ps_nm):
    """Setting, in ps/nm, that the search commits for the swept value d_ps_nm."""
    return d_ps_nm + peak_offset(d_ps_nm)


# -----------------------------------------------------------------------------
# Expected result
# -----------------------------------------------------------------------------

def line_pulse(d_ps_nm, delay, length=8192, rolloff=ROLLOFF):
    """Raised-cosine pulse of one symbol after the line, two samples per symbol.

    Sample n holds the pulse at time n - delay, circular over length samples.
    """
    f = np.fft.fftfreq(length)
    x = 2.0 * np.abs(f)
    low, high = (1.0 - rolloff) / 2.0, (1.0 + rolloff) / 2.0
    shape = np.where(x <= low, 1.0,
                     np.where(x <= high, 0.5 * (1.0 + np.cos(np.pi / rolloff * (x - low))), 0.0))
    turns = cm.WAVELENGTH_M ** 2 * d_ps_nm * 1e-3 * (f * cm.SAMPLE_RATE) ** 2 / (2.0 * cm.LIGHT_SPEED)
    return np.fft.ifft(shape * np.exp(2j * np.pi * (turns - f * delay)))


def tone_lows(n_fft):
    """Low bin k of every pair that search_selects enables."""
    lows = []
    for select, (enable, pair) in enumerate(cm.search_selects(n_fft)):
        if enable:
            odd = int(select >= cm.MON_SELS // 2)
            lows.append(int(cm.lane_bins(n_fft, odd)[2 * pair]))
    return np.array(lows)


def expected_tone(d_ps_nm, settings_ps_nm, n_fft=N_FFT, delays=8, length=8192):
    """|E C|^2 of a line of d_ps_nm at each setting, for unit symbols without
    noise, averaged over the sampling phase. C is the monitor's block sum in
    floating point."""
    lows = np.asarray(tone_lows(n_fft))
    highs = lows + n_fft // 2
    symbols = np.arange(-length // 4 + n_fft // 4, length // 4 + n_fft // 4)
    index = (np.arange(n_fft)[:, None] - 2 * symbols[None, :]) % length
    coefs = [cm.float_coefficients(-s * cm.beta_per_ps_nm(n_fft), cm.GAIN_ONE, n_fft) for s in settings_ps_nm]
    tone = np.zeros(len(settings_ps_nm))
    for step in range(delays):
        spectra = np.fft.fft(line_pulse(d_ps_nm, 2.0 * step / delays, length)[index], axis=0)
        pairs = np.sum(spectra[lows] * np.conj(spectra[highs]), axis=1)
        for number, h in enumerate(coefs):
            tone[number] += abs(np.sum(pairs * h[lows] * np.conj(h[highs]))) ** 2 / delays
    return tone


def expected_peak_offset(d_ps_nm, n_fft=N_FFT, reach=300.0, step=10.0):
    """Setting of the largest expected result less d_ps_nm, by a parabola through the top three."""
    settings = d_ps_nm + np.arange(-reach, reach + step / 2, step)
    tone = expected_tone(d_ps_nm, settings, n_fft)
    top = int(np.argmax(tone))
    if not 0 < top < len(tone) - 1:
        raise ValueError(f"no expected peak within {reach} ps/nm of {d_ps_nm} ps/nm")
    left, mid, right = tone[top - 1:top + 2]
    return settings[top] + step * 0.5 * (left - right) / (left - 2.0 * mid + right) - d_ps_nm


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


def window_spectra(lanes, n_fft, log2_blocks):
    """Forward transform halves of both polarizations, for the window that
    starts with the second block of the lanes."""
    spectra = []
    for pol in range(2):
        stream = lanes[2 * pol].astype(np.int64) + 1j * lanes[2 * pol + 1].astype(np.int64)
        blocks = cm.frame(stream, n_fft)[1:(1 << log2_blocks) + 1]
        spectra.append(cm.forward(blocks))
    return spectra


def spectra_results(spectra, beta, n_fft, sels=None):
    sels = cm.search_selects(n_fft) if sels is None else sels
    coefs = cm.coefficients(beta, cm.GAIN_ONE, n_fft)
    results = []
    for even, odd in spectra:
        energies = cm.monitor_energy(cm.multiply(even, coefs, 0), cm.multiply(odd, coefs, 1), sels)
        results.append(cm.monitor_window(energies))
    return tuple(results)


def window_results(lanes, beta, n_fft, log2_blocks, sels=None):
    """MON_X and MON_Y of the window that starts with the second block of the lanes."""
    return spectra_results(window_spectra(lanes, n_fft, log2_blocks), beta, n_fft, sels)


def run_point(point):
    lanes = point_record(point)
    beta = cm.beta_from_ps_nm(point.setting_ps_nm, point.n_fft)
    return point, window_results(lanes, beta, point.n_fft, point.log2_blocks)


def run_swept_point(point):
    """Results of one swept value at its search setting and, on the same record, at the value itself."""
    spectra = window_spectra(point_record(point), point.n_fft, point.log2_blocks)
    results = []
    for setting in (search_setting(point.setting_ps_nm), point.setting_ps_nm):
        results.append(spectra_results(spectra, cm.beta_from_ps_nm(setting, point.n_fft), point.n_fft))
    return point, results


# -----------------------------------------------------------------------------
# Sweeps
# -----------------------------------------------------------------------------

def sweep(channels, jobs=2, seed=1, report=None, **options):
    """Results by channel, as lists of (swept value, MON_X, MON_Y) at the
    search settings, and the same at settings equal to the swept values.
    report, if given, is called with each point and its results in turn."""
    points = [Point(d, s, seed * 100_000 + 1000 * index + number, **options)
              for index, d in enumerate(channels) for number, s in enumerate(sweep_settings())]
    searched = {d: [] for d in channels}
    plain = {d: [] for d in channels}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for point, (at_search, at_value) in pool.map(run_swept_point, points):
            searched[point.channel_ps_nm].append((point.setting_ps_nm, *at_search))
            plain[point.channel_ps_nm].append((point.setting_ps_nm, *at_value))
            if report is not None:
                report(point, at_search, at_value)
    return searched, plain


def best_setting(rows):
    return max(rows, key=lambda row: row[1] + row[2])[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--channels", type=float, nargs="+", default=CHANNELS_PS_NM)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--log2-blocks", type=int, default=LOG2_BLOCKS)
    parser.add_argument("--table", action="store_true", help="print every sweep point")
    parser.add_argument("--offsets", action="store_true",
                        help="print the expected peak offsets and stop")
    options = parser.parse_args()

    if options.offsets:
        for number, value in enumerate(PEAK_OFFSETS_PS_NM):
            d = OFFSET_STEP_PS_NM * number
            print(f"{d:5d} ps/nm: expected offset {expected_peak_offset(d):+7.1f}, table {value:+4d}")
        return 0

    def report(point, at_search, at_value):
        print(f"    {point.channel_ps_nm:+6.0f}  {point.setting_ps_nm:+6.0f}  "
              f"{search_setting(point.setting_ps_nm):+8.1f}  {at_search[0]:12d}  {at_search[1]:12d}  "
              f"{at_value[0]:12d}  {at_value[1]:12d}", flush=True)

    started = time.time()
    searched, plain = sweep(options.channels, options.jobs, options.seed,
                            report=report if options.table else None, log2_blocks=options.log2_blocks)
    failed = 0
    for d in options.channels:
        best = best_setting(searched[d])
        ok = abs(best - d) <= TOLERANCE_PS_NM
        failed += not ok
        print(f"channel {d:+7.0f} ps/nm: largest result at {best:+6.0f} ps/nm, "
              f"error {best - d:+5.0f} ({'pass' if ok else 'FAIL'}), "
              f"without the peak offset {best_setting(plain[d]):+6.0f} ps/nm")
    print(f"{len(options.channels)} channels, seed {options.seed}, {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
