#!/usr/bin/env python3
# =============================================================================
# study_convergence.py : blind acquisition of DP-QPSK against register settings
# =============================================================================
"""Runs the channel into the bit-exact model or the floating-point twin and
tabulates, per channel case, register setting and seed, the symbols to
convergence and the bit error rate after it.

A run has converged at the start of the first window of 16 beats from which
every window shows, on both polarizations, an EVM SNR no more than 1 dB
below the median of the last quarter of the run. A run that ends with that
median more than CONVERGED_MARGIN_DB below the channel SNR has not
converged, and one that ends with both outputs on one transmitted
polarization is singular.
"""

import argparse
import concurrent.futures
import csv
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bits  # noqa: E402
import channel  # noqa: E402
import nnq_float  # noqa: E402

WINDOW_BEATS = 16
WINDOW_DROP_DB = 1.0
CONVERGED_MARGIN_DB = 1.5

# -----------------------------------------------------------------------------
# Channel cases and settings
# -----------------------------------------------------------------------------

PMD = dict(snr_db=12.0, sections=10, dgd=0.03)

# Section angles that sum to zero make the 45 degree coupling the whole rotation
CASES = {
    "pmd":        dict(PMD),
    "pmd-45-fo":  dict(PMD, coupling_deg=45.0, freq_offset_hz=200e6, linewidth_hz=100e3, balanced=True),
    "pmd-low":    dict(PMD, rms_lsb=16.0),
    "pmd-high":   dict(PMD, rms_lsb=45.0),
    "pmd-dc":     dict(PMD, dc_lsb=(6.0, -4.0, 3.0, -5.0)),
    "pmd-15db":   dict(PMD, snr_db=15.0),
}

SETTINGS = {
    "reset":    dict(),
    "proposed": dict(agc_shift=9, dc_shift=12, freq_shift=8),
    "fast":     dict(agc_shift=9, dc_shift=12, freq_shift=8, step_acq=7),
}


# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------

def run_float(lanes, cfg):
    result = nnq_float.run(lanes, cfg)
    soft = np.clip(result.soft.real, -128, 127) + 1j * np.clip(result.soft.imag, -128, 127)
    return soft, result.bits


def run_exact(lanes, cfg):
    import nnq_model
    model = nnq_model.NnqModel(cfg.P, cfg.G, cfg.B)
    model.log_enabled = False
    for addr, data in nnq_float.register_writes(cfg):
        model.apb_write(addr, data)

    beats = channel.to_beats(lanes, cfg.P)
    count = beats.shape[1]
    soft = []
    hard = []
    for b in range(count + nnq_model.LATENCY):
        if b < count:
            out = model.step(True, *beats[:, b])
        else:
            out = model.step(False)
        if out["valid"]:
            soft.append(out["soft"])
            hard.append(out["bits"])

    soft = np.asarray(soft)
    soft = np.transpose(soft[..., 0] + 1j * soft[..., 1], (1, 0, 2))
    return soft, np.transpose(np.asarray(hard), (1, 0, 2))


MODELS = {"float": run_float, "exact": run_exact}


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------

@dataclasses.dataclass
class Outcome:
    case: str
    setting: str
    model: str
    seed: int
    status: str
    symbols: int
    snr_db: float
    errors: int
    bits: int

    @property
    def converged(self):
        return self.status == "converged"

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")


def window_snr(soft):
    P = soft.shape[2]
    windows = soft.shape[1] // WINDOW_BEATS
    snr = np.zeros((2, windows))
    for pol in range(2):
        for w in range(windows):
            block = soft[pol, w * WINDOW_BEATS:(w + 1) * WINDOW_BEATS]
            snr[pol, w] = nnq_float.evm_snr_db(block)
    return snr, P * WINDOW_BEATS


def measure(soft, hard, out, channel_snr):
    snr, span = window_snr(soft)
    windows = snr.shape[1]
    final = np.median(snr[:, windows * 3 // 4:], axis=1)
    good = np.all(snr >= final[:, None] - WINDOW_DROP_DB, axis=0)
    bad = np.flatnonzero(~good)
    start = int((bad[-1] + 1) * span) if bad.size else 0

    snr_end = float(np.min(final))
    if snr_end < channel_snr - CONVERGED_MARGIN_DB or start >= soft.shape[1] * soft.shape[2]:
        return "none", start, snr_end, 0, 0
    found = bits.check_bits(hard.reshape(2, -1), out.tx_values, out.config.fmt, start=start)
    if not bits.distinct(found):
        return "singular", start, snr_end, 0, 0
    return "converged", start, snr_end, sum(a.errors for a in found), sum(a.bits for a in found)


def one_run(job):
    case, setting, model, seed, symbols = job
    spec = dict(CASES[case])
    if spec.pop("balanced", False):
        angles = np.random.default_rng(seed).uniform(-np.pi, np.pi, spec["sections"])
        spec["angles"] = tuple(angles - angles.mean())
    ccfg = channel.ChannelConfig(symbols=symbols, seed=seed, **spec)
    out = channel.generate(ccfg)
    cfg = nnq_float.FloatConfig(**SETTINGS[setting])
    soft, hard = MODELS[model](out.lanes, cfg)
    status, start, snr, errors, count = measure(soft, hard, out, ccfg.snr_db)
    return Outcome(case, setting, model, seed, status, start, snr, errors, count)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def table(outcomes):
    head = f"{'case':10s} {'setting':9s} {'model':6s} {'seed':>4s} {'symbols':>8s} {'SNR dB':>7s} {'errors':>7s} {'bits':>8s} {'BER':>9s}"
    lines = [head, "-" * len(head)]
    for o in outcomes:
        symbols = f"{o.symbols:8d}" if o.converged else f"{o.status:>8s}"
        lines.append(f"{o.case:10s} {o.setting:9s} {o.model:6s} {o.seed:4d} {symbols} {o.snr_db:7.2f} "
                     f"{o.errors:7d} {o.bits:8d} {o.ber:9.2e}")
    return "\n".join(lines)


def summary(outcomes):
    lines = []
    keys = sorted({(o.case, o.setting, o.model) for o in outcomes})
    for key in keys:
        group = [o for o in outcomes if (o.case, o.setting, o.model) == key]
        done = [o for o in group if o.converged]
        errors = sum(o.errors for o in done)
        count = sum(o.bits for o in done)
        worst = max(o.symbols for o in done) if done else None
        ber = errors / count if count else float("nan")
        singular = sum(o.status == "singular" for o in group)
        lines.append(f"{key[0]:10s} {key[1]:9s} {key[2]:6s} converged {len(done)}/{len(group)}, "
                     f"singular {singular}, worst {worst} symbols, BER {ber:.2e} ({errors} in {count})")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--model", choices=("float", "exact", "both"), default="both")
    parser.add_argument("--cases", nargs="+", default=["pmd", "pmd-45-fo", "pmd-low"], choices=sorted(CASES))
    parser.add_argument("--settings", nargs="+", default=sorted(SETTINGS), choices=sorted(SETTINGS))
    parser.add_argument("--seeds", type=int, default=6)
    parser.add_argument("--symbols", type=int, default=144_000)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--csv", help="also write the rows to this file")
    args = parser.parse_args()

    models = ("float", "exact") if args.model == "both" else (args.model,)
    jobs = [(case, setting, model, seed, args.symbols)
            for case in args.cases for setting in args.settings
            for model in models for seed in range(1, args.seeds + 1)]
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(one_run, jobs))

    print(table(outcomes))
    print()
    print(summary(outcomes))
    print(f"\nDifferential QPSK on AWGN at 12 dB: BER {bits.differential_ber(12.0):.2e}")

    if args.csv:
        with open(args.csv, "w", newline="") as handle:
            writer = csv.writer(handle)
            writer.writerow([f.name for f in dataclasses.fields(Outcome)] + ["ber"])
            for o in outcomes:
                writer.writerow([getattr(o, f.name) for f in dataclasses.fields(Outcome)] + [o.ber])
    return 0 if all(o.converged for o in outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
