#!/usr/bin/env python3
# =============================================================================
# study_timing.py : timing loop gains, settling and residual phase
# =============================================================================
"""Measures the Gardner detector gain and noise at the AGC target on the test
channel, then runs the timing loop closed through the synthesizer model of
the testbench, once as a linear model and once with the bit-exact detector
and loop filter, and prints the settling time and the residual sampling-phase
error for each pair of KP_SHIFT and KI_SHIFT.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel  # noqa: E402
import nnq_model_monitor as mon  # noqa: E402

# -----------------------------------------------------------------------------
# Loop settings, shared with the closed-loop test
# -----------------------------------------------------------------------------

PMD = dict(sections=10, dgd=0.03, rms_lsb=32.0)
SNR_DB = 20.0

# The synthesizer advances the sampling phase by this many samples per LSB of
# every word it takes, and takes a word two clocks after ted_valid_o
SYNTH_GAIN = 2.0 ** -12
SYNTH_DELAY = 2

# Clocks from the beat at the ADC ports to its word on ted_o
BLOCK_DELAY = 17
LOOP_DELAY = BLOCK_DELAY + SYNTH_DELAY

# The test channel puts symbol centers on odd samples of its record
RECORD_START = 64.0
CENTER = 1.0

# Start error of the closed-loop runs, samples
START_ERROR = 0.5

# Settled once the phase error, averaged over SETTLE_AVERAGE beats, stays
# within SETTLE_BAND samples of the symbol center
SETTLE_AVERAGE = 256
SETTLE_BAND = 0.05

RESET_KP_SHIFT = 0
RESET_KI_SHIFT = 7


def wrap(tau):
    """Sampling-phase error in samples, wrapped to one symbol (-1 to 1)."""
    return (np.asarray(tau) + 1.0) % 2.0 - 1.0


# -----------------------------------------------------------------------------
# Detector gain at the AGC target
# -----------------------------------------------------------------------------

def source_record(P, beats, seed):
    cfg = channel.ChannelConfig(symbols=(beats + 64) * P, seed=seed, snr_db=SNR_DB, **PMD)
    return channel.generate(cfg).lanes.astype(float)


def sample_lanes(source, times):
    lanes = [channel.interpolate(source[lane], times, half=12) for lane in range(4)]
    return np.clip(np.round(lanes), -128, 127).astype(np.int64)


def detector_outputs(P, source, error, beats):
    S = 2 * P
    times = RECORD_START + CENTER + error + np.arange(beats * S)
    lanes = sample_lanes(source, times)
    history = np.zeros((4, 2), dtype=np.int64)
    outputs = []
    for beat in range(beats):
        u, history = mon.ted_detector(lanes[:, beat * S:(beat + 1) * S], history, P)
        outputs.append(u)
    return np.array(outputs[1:], dtype=float)


def detector_gain(P, seed=1, beats=300, step=0.1):
    """Slope of the mean detector output (LSB per sample) and its noise."""
    source = source_record(P, beats, seed)
    late = detector_outputs(P, source, step, beats)
    early = detector_outputs(P, source, -step, beats)
    centered = detector_outputs(P, source, 0.0, beats)
    return (late.mean() - early.mean()) / (2 * step), centered.std()


# -----------------------------------------------------------------------------
# Linear loop model
# -----------------------------------------------------------------------------

def linear_loop(gain, noise, kp_shift, ki_shift, ppm, P, beats, seed=1):
    """Phase error per beat of the loop with a linear detector and white noise."""
    rng = np.random.default_rng(seed)
    drift = -2 * P * (1.0 - 1.0 / (1.0 + ppm * 1e-6))
    kp = 2.0 ** -kp_shift
    ki = 2.0 ** -ki_shift
    tau = START_ERROR
    integ = 0.0
    words = [0.0] * (LOOP_DELAY - 1)
    errors = np.empty(beats)
    for beat in range(beats):
        errors[beat] = tau
        u = gain * tau + noise * rng.standard_normal()
        integ += ki * u
        words.append(integ + kp * u)
        tau += drift - SYNTH_GAIN * words[beat]
    return errors


def loop_roots(gain, kp_shift, ki_shift):
    """Largest root magnitude of the linear loop without noise."""
    a = gain * SYNTH_GAIN * 2.0 ** -kp_shift
    b = gain * SYNTH_GAIN * 2.0 ** -ki_shift
    # (1 - z^-1)^2 + (a (1 - z^-1) + b) z^-D = 0, times z^(D+2)
    D = LOOP_DELAY
    poly = np.zeros(D + 3)
    poly[0], poly[1], poly[2] = 1.0, -2.0, 1.0
    poly[D + 1] += a + b
    poly[D + 2] -= a
    return np.abs(np.roots(poly)).max()


def settling(errors):
    """First beat from which the error, averaged over the SETTLE_AVERAGE
    beats up to and including each beat, stays within the band."""
    kernel = np.ones(SETTLE_AVERAGE) / SETTLE_AVERAGE
    averaged = np.convolve(errors, kernel, mode="valid")
    outside = np.nonzero(np.abs(averaged) > SETTLE_BAND)[0]
    return 0 if outside.size == 0 else int(outside[-1]) + SETTLE_AVERAGE


def residual(errors, settle):
    """Mean, rms and peak of the phase error from the settling beat on."""
    tail = np.asarray(errors[settle:])
    if tail.size == 0:
        return float("nan"), float("nan"), float("nan")
    return tail.mean(), np.sqrt((tail ** 2).mean()), np.abs(tail).max()


# -----------------------------------------------------------------------------
# Closed loop with the bit-exact detector and loop filter
# -----------------------------------------------------------------------------

def closed_loop(P, kp_shift, ki_shift, ppm, beats, seed=1):
    """The testbench synthesizer around the model's detector and loop filter;
    returns the phase error of every beat and the words."""
    S = 2 * P
    source = source_record(P, beats, seed)
    ratio = 1.0 / (1.0 + ppm * 1e-6)
    position = RECORD_START
    phase = CENTER + START_ERROR
    history = np.zeros((4, 2), dtype=np.int64)
    integ = 0
    pending = [0] * (LOOP_DELAY - 1)
    errors = np.empty(beats)
    words = np.empty(beats)
    for beat in range(beats):
        errors[beat] = wrap(position + phase - RECORD_START - CENTER)
        times = position + np.arange(S) * ratio + phase
        position += S * ratio
        u, history = mon.ted_detector(sample_lanes(source, times), history, P)
        word, integ = mon.ted_loop(u, integ, 1, kp_shift, ki_shift)
        words[beat] = word
        pending.append(word)
        phase -= SYNTH_GAIN * pending[beat]
    return errors, words


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", type=int, nargs="+", default=[4, 48])
    parser.add_argument("--ppm", type=float, nargs="+", default=[200.0, -200.0])
    parser.add_argument("--kp", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--ki", type=int, nargs="+", default=[9, 10, 11, 12, 13])
    parser.add_argument("--beats", type=int, default=6000)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1],
                        help="draws of the test channel for the bit-exact closed loop")
    parser.add_argument("--exact", action="store_true",
                        help="run the bit-exact closed loop instead of the linear model")
    args = parser.parse_args()

    for P in [] if args.exact else args.sizes:
        gain, noise = detector_gain(P)
        print(f"P = {P}: detector gain {gain:.1f} LSB per sample, noise {noise:.1f} LSB, "
              f"loop delay {LOOP_DELAY} beats")
        print(f"{'KP':>3} {'KI':>3} {'root':>7} {'root2':>7} {'ppm':>6} {'settle':>7} {'mean':>8} "
              f"{'rms':>7} {'peak':>7}")
        for kp_shift in args.kp:
            for ki_shift in args.ki:
                root = loop_roots(gain, kp_shift, ki_shift)
                root_double = loop_roots(2 * gain, kp_shift, ki_shift)
                for ppm in args.ppm:
                    errors = linear_loop(gain, noise, kp_shift, ki_shift, ppm, P, args.beats)
                    settle = settling(errors)
                    mean, rms, peak = residual(errors, settle)
                    print(f"{kp_shift:3d} {ki_shift:3d} {root:7.4f} {root_double:7.4f} "
                          f"{ppm:6.0f} {settle:7d} {mean:8.4f} {rms:7.4f} {peak:7.4f}")
    if args.exact:
        for P in args.sizes:
            for kp_shift in args.kp:
                for ki_shift in args.ki:
                    for ppm in args.ppm:
                        for seed in args.seeds:
                            errors, words = closed_loop(P, kp_shift, ki_shift, ppm, args.beats, seed)
                            settle = settling(errors)
                            mean, rms, peak = residual(errors, settle)
                            print(f"bit-exact P = {P}, {ppm:+.0f} ppm, seed {seed}, KP {kp_shift} "
                                  f"KI {ki_shift}: settle {settle} beats, mean {mean:.4f}, rms "
                                  f"{rms:.4f}, peak {peak:.4f} samples, word mean "
                                  f"{words[settle:].mean():.1f}")


if __name__ == "__main__":
    main()
