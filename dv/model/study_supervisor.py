#!/usr/bin/env python3
# =============================================================================
# study_supervisor.py : supervisor metrics and thresholds on the test channel
# =============================================================================
"""Runs DP-QPSK through the PMD channel into the bit-exact model and prints
the supervisor metrics of every window, the cycle of lock and whether lock
was ever reported while both outputs carried one transmitted polarization.
"""

import argparse
import concurrent.futures
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bits  # noqa: E402
import channel  # noqa: E402
import nnq_model as nm  # noqa: E402
import nnq_model_sup as sup  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

CHANNEL = dict(snr_db=12.0, sections=10, dgd=0.03)

INGEST = (256 << 16) | (9 << 8) | 12
CR = (57 << 8) | 8

RESET_THRESHOLDS = dict(lock_th=1200000, unlock_th=2000000, pwr_min=16384, t_corr=128,
                        t_det=16, t_walk=12, norm_max=524288, norm_min=32768)

# Looser error and norm limits, for comparison
LOOSE = dict(lock_th=2000000, unlock_th=4000000, pwr_min=4096, t_corr=128,
             t_det=16, t_walk=12, norm_max=1048576, norm_min=8192)

THRESHOLDS = {"reset": RESET_THRESHOLDS, "loose": LOOSE}


def register_writes(thresholds, auto_en=True, win_log2=7, lock_count=3, timeout=64):
    th = thresholds
    return [
        (nm.REG_INGEST, INGEST),
        (nm.REG_CR, CR),
        (nm.REG_SUP_CTRL, (timeout << 16) | (lock_count << 8) | (int(auto_en) << 4) | win_log2),
        (nm.REG_LOCK_TH, th["lock_th"]),
        (nm.REG_UNLOCK_TH, th["unlock_th"]),
        (nm.REG_SUP_TH, (th["t_walk"] << 16) | (th["t_det"] << 8) | th["t_corr"]),
        (nm.REG_NORM_MAX, th["norm_max"]),
        (nm.REG_NORM_MIN, th["norm_min"]),
        (nm.REG_PWR_MIN, th["pwr_min"]),
        (nm.REG_CMD, nm.CMD_COMMIT),
    ]


def singular_writes():
    """Both rows of taps equal: wxx = wyx = the center spike."""
    writes = [(nm.REG_LOAD_TAP + 4 * 7, 256), (nm.REG_LOAD_TAP + 128 + 4 * 7, 256)]
    return writes + [(nm.REG_CMD, nm.CMD_TAP_LOAD)]

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------


def window_row(d):
    """Printable metrics of one decided window, ratios in threshold units."""
    w = d["win_log2"]
    px, py = d["PX"], d["PY"]
    disp = max(sup.dispersion_count(d["QX"], px, w, 8), sup.dispersion_count(d["QY"], py, w, 8))
    corr = max(c[0] * c[0] + c[1] * c[1] for c in d["C"])
    det = d["DET"][0] ** 2 + d["DET"][1] ** 2
    return {
        "cycle": d["cycle"], "E": d["E"], "PX": px >> w, "PY": py >> w,
        "corr": 256.0 * corr / (px * py) if px and py else float("inf"),
        "det": 256.0 * det / d["NRM"] ** 2 if d["NRM"] else 0.0,
        "walk": 16.0 * abs(d["S1"]) / d["S0"] if d["S0"] else 0.0,
        "disp": disp,
        "NRM": d["NRM"], "state": sup.STATE_NAMES[d["state"]][:3],
        "action": d["action"][0] if d["action"] else ("lock" if d["enter"] else ("lost" if d["lost"] else "")),
    }


def run(job):
    seed, name, singular, auto_en, symbols = job
    out = channel.generate(channel.ChannelConfig(symbols=symbols, seed=seed, **CHANNEL))
    beats = channel.to_beats(out.lanes, 48)
    model = nm.NnqModel(48, 8, 8)
    model.log_enabled = False

    writes = register_writes(THRESHOLDS[name], auto_en=auto_en)
    if singular:
        writes = singular_writes() + writes
    for addr, data in writes:
        model.apb_write(addr, data)
        model.step(False)
        model.step(False)

    first = model.cycle
    soft = []
    hard = []
    locked_at = []
    count = beats.shape[1]
    for b in range(count + nm.LATENCY):
        result = model.step(True, *beats[:, b]) if b < count else model.step(False)
        if result["valid"]:
            soft.append(result["soft"])
            hard.append(result["bits"])
        if b < count and model.lock:
            locked_at.append(b)

    # polarization carried by each output over the locked beats
    hard = np.transpose(np.asarray(hard), (1, 0, 2)).reshape(2, -1)
    lock_beat = locked_at[0] if locked_at else None
    same_while_locked = None
    if lock_beat is not None:
        start = min(lock_beat * 48, hard.shape[1] - 4096)
        found = bits.check_bits(hard, out.tx_values, bits.QPSK, start=start)
        same_while_locked = not bits.distinct(found)
    rows = [window_row(d) for d in model.decisions if "aborted_in" not in d]
    return {
        "seed": seed, "name": name, "singular": singular, "auto_en": auto_en,
        "first": first, "lock_symbols": None if lock_beat is None else (lock_beat + 1) * 48,
        "locked_beats": len(locked_at), "same_while_locked": same_while_locked,
        "actions": [a["kind"] for a in model.actions], "rows": rows,
        "counters": model.counters(),
    }

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------


def print_windows(result, limit):
    print(f"seed {result['seed']} {result['name']} singular={result['singular']} "
          f"auto={result['auto_en']}: actions {result['actions']}")
    print(f"{'cycle':>6s} {'E':>9s} {'PX':>7s} {'PY':>7s} {'corr':>7s} {'det':>7s} "
          f"{'walk':>6s} {'disp':>5s} {'NRM':>8s} {'state':>5s} {'outcome':>8s}")
    for row in result["rows"][:limit]:
        print(f"{row['cycle']:6d} {row['E']:9d} {row['PX']:7d} {row['PY']:7d} {row['corr']:7.1f} "
              f"{row['det']:7.1f} {row['walk']:6.1f} {row['disp']:5d} {row['NRM']:8d} {row['state']:>5s} "
              f"{row['action']:>8s}")


def summary(results):
    print(f"{'thresholds':10s} {'start':9s} {'auto':4s} {'seed':>4s} {'lock at':>8s} "
          f"{'locked':>6s} {'same pol':>8s}  actions")
    for r in results:
        start = "singular" if r["singular"] else "spike"
        lock = "-" if r["lock_symbols"] is None else str(r["lock_symbols"])
        print(f"{r['name']:10s} {start:9s} {int(r['auto_en']):4d} {r['seed']:4d} {lock:>8s} "
              f"{r['locked_beats']:6d} {str(r['same_while_locked']):>8s}  {','.join(r['actions'])}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--seeds", type=int, default=4)
    parser.add_argument("--symbols", type=int, default=200_000)
    parser.add_argument("--thresholds", nargs="+", default=["reset", "loose"], choices=sorted(THRESHOLDS))
    parser.add_argument("--windows", type=int, default=16, help="windows printed for seed 1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    jobs = []
    for name in args.thresholds:
        for seed in range(1, args.seeds + 1):
            jobs.append((seed, name, False, True, args.symbols))
            jobs.append((seed, name, True, False, args.symbols))
            jobs.append((seed, name, True, True, args.symbols))
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = list(pool.map(run, jobs))

    for r in results:
        if r["seed"] == 1:
            print_windows(r, args.windows)
            print()
    summary(results)
    return 0


if __name__ == "__main__":
    sys.exit(main())
