#!/usr/bin/env python3
# =============================================================================
# study_qam_gap.py : noiseless 16QAM gap channel, symbol errors after settling
# =============================================================================
"""Runs the noiseless 16QAM channel of the gap cases of test_top_qam (two
sections of 0.03-sample DGD, carrier phase 0.30 rad, an input gap of 40
beats after the settling length) into the bit-exact model, and prints per
seed the symbol errors from the settling length on, the entries of the
beats that carry them against lock, and the windows decided up to lock.
"""

import argparse
import concurrent.futures
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [HERE, os.path.join(HERE, "..", "tb")]

import bits  # noqa: E402
import channel  # noqa: E402
import nnq_channel_stim as cs  # noqa: E402
import nnq_model as nm  # noqa: E402
import nnq_model_sup as sup  # noqa: E402

# -----------------------------------------------------------------------------
# Settings of the gap cases
# -----------------------------------------------------------------------------

BUILDS = {4: (4, 4, 4), 48: (48, 8, 8)}

SYMBOLS = cs.PHASE_SYMBOLS[bits.QAM16]
SETTLE = cs.PHASE_SETTLE[bits.QAM16]
PHASE_RAD = 0.30
GAP_LOST = 40

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------


def gap_scenario(P, seed):
    """The channel of gap_still: the same beats on both sides of the gap."""
    link = channel.generate(channel.ChannelConfig(symbols=SYMBOLS, seed=seed, fmt=bits.QAM16,
                                                  sections=2, dgd=0.03,
                                                  carrier_phase_rad=PHASE_RAD))
    beats = cs.beats_of(link, P)
    gap_beat = SETTLE // P + 64
    entries = beats[:gap_beat] + [None] * GAP_LOST + beats[gap_beat:]
    return cs.Scenario("qamgap", P, link, cs.setup_writes(P, fmt=bits.QAM16), entries,
                       list(range(len(beats))), info=dict(gap_beat=gap_beat))


def run(job):
    seed, P = job
    scenario = gap_scenario(P, seed)
    model = nm.NnqModel(*BUILDS[P])
    model.log_enabled = False
    capture = cs.run_model(scenario, model)
    t0 = capture.t0
    found = cs.bit_errors(scenario, capture, bits.QAM16, SETTLE)
    wrong = sorted(int(n) for a in found for n in a.error_symbols)

    # entry of each wrong symbol, to place it against the windows
    cycles = np.asarray(capture.cycles)
    entries = [int(cycles[n // P]) - nm.LATENCY - t0 for n in wrong]
    rises, _ = cs.lock_edges(model, t0, model.cycle - 1)
    lock = rises[0] - t0 if rises else None
    windows = []
    for d in cs.decided_windows(model):
        if lock is not None and d["cycle"] - t0 > lock:
            break
        ex = 1024 * max(d["EX"] / max(d["DX"], 1), d["EY"] / max(d["DY"], 1))
        windows.append((d["first_beat"] - t0, d["last_beat"] - t0, int(d["conditions"]["good"]),
                        round(ex, 1), d["action"][0] if d["action"] else ""))
    return dict(seed=seed, P=P, errors=len(wrong), first=wrong[:1], entries=entries,
                lock=lock, windows=windows, distinct=bits.distinct(found))

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--seeds", type=int, nargs="+", default=[22, 24, 29, 35])
    parser.add_argument("--builds", type=int, nargs="+", default=[48], choices=sorted(BUILDS))
    parser.add_argument("--windows", action="store_true", help="print the windows up to lock")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    jobs = [(seed, P) for P in args.builds for seed in args.seeds]
    print(f"{'P':>3s} {'seed':>4s} {'errors':>6s} {'first':>7s} {'lock beat':>9s} "
          f"{'entries of errors':s}")
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        for r in pool.map(run, jobs):
            shown = sorted(set(r["entries"]))
            text = str(shown[:8]) + (" ..." if len(shown) > 8 else "")
            print(f"{r['P']:3d} {r['seed']:4d} {r['errors']:6d} "
                  f"{(r['first'][0] if r['first'] else '-'):>7} {str(r['lock']):>9s} {text}"
                  f"{'' if r['distinct'] else '  one polarization'}", flush=True)
            if args.windows:
                for first, last, good, ed, action in r["windows"]:
                    print(f"      window {first:5d} to {last:5d} good {good} E/D {ed:6.1f} {action}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
