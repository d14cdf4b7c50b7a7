#!/usr/bin/env python3
# =============================================================================
# study_polstep.py : 16QAM rotation step under lock on the bit-exact model
# =============================================================================
"""Runs DP-16QAM with a PRBS31 payload through the PMD channel into the
bit-exact model, steps the rotation of the center section under lock, and
prints per supervisor window the lock state, SUP_ERR, the dispersion count,
the decision error E/D of each output (in 1/1024) and the PRBS flags of
the window's output bits.
"""

import argparse
import concurrent.futures
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bits  # noqa: E402
import channel  # noqa: E402
import nnq_model as nm  # noqa: E402
import nnq_model_monitor as mon  # noqa: E402
import nnq_model_sup as sup  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

SAMPLE_RATE = 50e9

# Carrier offset of 1e-4 turn and Wiener phase noise of 1e-4 rad rms per sample
FREQ_TURNS = 1e-4
PHASE_RMS_RAD = 1e-4

CHANNEL = dict(fmt=bits.QAM16, payload="prbs31", snr_db=22.0, sections=10, dgd=0.03,
               freq_offset_hz=FREQ_TURNS * SAMPLE_RATE,
               linewidth_hz=PHASE_RMS_RAD ** 2 * SAMPLE_RATE / (2 * math.pi), rms_lsb=32.0)

# 16QAM, DC, AGC and frequency loops on, and the 16QAM step word
CTRL_16QAM = 0x71
STEP_16QAM = (16 << 16) | (9 << 8) | 7

BUILDS = {4: (4, 4, 4), 48: (48, 8, 8)}

QAM_SCALE = 57
PRBS31 = 3
WINDOW = 128
LATENCY = nm.LATENCY

# Channel length per build: lock, the step and the relock target fit in it
SYMBOLS = {4: 130_000, 48: 170_000}
STEP_AFTER_LOCK = 600
RELOCK_SYMBOLS = 50_000
TAIL_SYMBOLS = 8_000

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------


class Tracker:
    """Per-beat decision sums and PRBS flags of the model's output beats."""

    def __init__(self):
        self.history = np.zeros((2, mon.PRBS_HISTORY), dtype=np.int64)
        self.beats = {}

    def add(self, arrival, out):
        soft = np.asarray(out["soft"], dtype=np.int64)
        sums = mon.snr_beat_sums(soft, QAM_SCALE)
        stream = mon.prbs_stream(np.asarray(out["bits"], dtype=np.int64), True)
        flags, self.history = mon.prbs_flags(stream, self.history, PRBS31, 0)
        self.beats[arrival] = (int(sums[0, 2]), int(sums[0, 3]), int(sums[1, 2]), int(sums[1, 3]),
                               int(flags[0].sum()), int(flags[1].sum()), stream.shape[1])


def feed(model, beats, first, last, tracker, stop=None):
    """Beats first..last-1 into the model; stop(model, b) ends the run early."""
    for b in range(first, last):
        t = model.cycle
        out = model.step(True, *beats[:, b])
        if out["valid"]:
            tracker.add(t - LATENCY, out)
        if stop is not None and stop(model, b):
            return b + 1
    return last


def drain(model, tracker, cycles=LATENCY + 70):
    for _ in range(cycles):
        t = model.cycle
        out = model.step(False)
        if out["valid"]:
            tracker.add(t - LATENCY, out)


def setup(model, dec_lim=None):
    writes = [(nm.REG_CTRL, CTRL_16QAM), (nm.REG_STEP, STEP_16QAM)]
    if dec_lim is not None:
        writes.append((0x0DC, dec_lim))
    writes.append((nm.REG_CMD, nm.CMD_COMMIT))
    for addr, data in writes:
        model.apb_write(addr, data)
        model.step(False)
        model.step(False)


def window_rows(model, tracker, t0, step_cycle):
    rows = []
    for d in model.decisions:
        if "aborted_in" in d:
            continue
        first, last = d["first_beat"], d["last_beat"]
        sums = np.zeros(7, dtype=np.int64)
        count = 0
        for c in range(first, last + 1):
            if c in tracker.beats:
                sums += np.asarray(tracker.beats[c])
                count += 1
        dx, ex_, dy, ey, fx, fy, nbits = (int(v) for v in sums)
        w = d["win_log2"]
        disp = max(sup.dispersion_count(d["QX"], d["PX"], w, model.G),
                   sup.dispersion_count(d["QY"], d["PY"], w, model.G))
        cond = d["conditions"]
        rows.append({
            "first": first - t0, "last": last - t0, "cycle": d["cycle"], "after_step": first >= step_cycle,
            "E": d["E"], "disp": disp,
            "ed_x": 1024.0 * ex_ / dx if dx else float("inf"),
            "ed_y": 1024.0 * ey / dy if dy else float("inf"),
            "flags_x": fx / max(nbits, 1), "flags_y": fy / max(nbits, 1), "flagged": fx + fy,
            "state": sup.STATE_NAMES[d["state"]][:3],
            "good": cond["good"], "bad": cond["bad"],
            "off_grid": cond.get("off_grid"), "off_grid_keep": cond.get("off_grid_keep"),
            "outcome": (d["action"][0] if d["action"] else
                        ("lock" if d["enter"] else ("lost" if d["lost"] else ""))),
        })
    return rows


def run(job):
    seed, P, step_deg, dec_lim, snr_db = job
    Pb, G, B = BUILDS[P]
    link = dict(CHANNEL, snr_db=snr_db)
    plain = channel.generate(channel.ChannelConfig(symbols=SYMBOLS[P], seed=seed, **link))
    beats = channel.to_beats(plain.lanes, P)
    model = nm.NnqModel(Pb, G, B)
    model.log_enabled = False
    tracker = Tracker()
    setup(model, dec_lim)
    t0 = model.cycle

    # plain channel up to lock
    def locked(m, b):
        return m.lock == 1

    end = feed(model, beats, 0, beats.shape[1], tracker, locked)
    result = {"seed": seed, "P": P, "step_deg": step_deg, "dec_lim": dec_lim, "snr_db": snr_db}
    if not model.lock:
        result.update(lock_symbols=None)
        return result
    lock_cycle = model.cycle - 1
    result["lock_symbols"] = (lock_cycle - t0) * P

    # the step falls on the first beat of a window, at least STEP_AFTER_LOCK beats after lock
    decided = [d for d in model.decisions if "aborted_in" not in d]
    start = decided[-1]["first_beat"]
    step_cycle = start + WINDOW * -(-(lock_cycle + STEP_AFTER_LOCK - start) // WINDOW)
    step_beat = step_cycle - t0
    feed(model, beats, end, step_beat, tracker)

    # The stepped channel carries the same symbols and noise, and takes over
    # from the beat that holds the step. Its ADC scale differs by the step's
    # small change of the record's power.
    step_symbol = step_beat * P + P // 2
    last = step_beat + (RELOCK_SYMBOLS + TAIL_SYMBOLS) // P
    stepped = channel.generate(channel.ChannelConfig(symbols=SYMBOLS[P], seed=seed, step_symbol=step_symbol,
                                                     step_deg=step_deg, **link))
    beats = channel.to_beats(stepped.lanes, P)
    if last > beats.shape[1]:
        raise RuntimeError(f"channel of {SYMBOLS[P]} symbols too short for a step at beat {step_beat}")
    result["scale_ratio"] = stepped.scale / plain.scale
    feed(model, beats, step_beat, last, tracker)
    drain(model, tracker)

    rows = window_rows(model, tracker, t0, step_cycle)
    trace = np.frombuffer(bytes(model.state_trace), dtype=np.uint8) >> 3
    falls = [c for c in range(step_cycle, model.cycle) if trace[c - 1] and not trace[c]]
    rises = [c for c in range(step_cycle, model.cycle) if trace[c] and not trace[c - 1]]
    result.update(step_beat=step_beat, step_cycle=step_cycle, t0=t0, rows=rows,
                  actions=[(a["kind"], a["cycle"] - step_cycle) for a in model.actions],
                  counters=model.counters(), P=P)

    # lock drop and return, in windows and symbols from the step
    result["drop_windows"] = None if not falls else (falls[0] - step_cycle) / WINDOW
    back = [r for r in rises if falls and r > falls[0]]
    result["relock_symbols"] = None if not back else (back[0] - step_cycle) * P
    result["locked_at_end"] = bool(trace[model.cycle - 1])

    # windows after the first two after the step: flagged bits while lock is set
    after = [r for r in rows if r["after_step"]]
    bad_locked = []
    for index, r in enumerate(after):
        if index < 2 or not r["flagged"]:
            continue
        span = trace[r["first"] + t0 + LATENCY:r["last"] + t0 + LATENCY + 1]
        if span.any():
            bad_locked.append(r["first"])
    result["flagged_locked"] = bad_locked

    # clean bits from relock to the end
    if back:
        clean = [r for r in after if r["cycle"] > back[0] and r["flagged"]]
        result["flagged_after_relock"] = [r["first"] for r in clean]
    return result

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------


def print_rows(result, first=-4, count=40):
    print(f"seed {result['seed']} P {result['P']} step {result['step_deg']} deg "
          f"DEC_LIM {result['dec_lim']} {result['snr_db']} dB: lock at {result['lock_symbols']} symbols, "
          f"step at beat {result.get('step_beat')}, actions {result.get('actions')}")
    print(f"{'beat':>7s} {'E':>8s} {'disp':>4s} {'E/D x':>7s} {'E/D y':>7s} {'flag x':>6s} "
          f"{'flag y':>6s} {'state':>5s} {'good':>4s} {'bad':>4s} {'outcome':>8s}")
    rows = result.get("rows", [])
    after = [i for i, r in enumerate(rows) if r["after_step"]]
    if not after:
        return
    k = after[0]
    for r in rows[max(0, k + first):k + first + count]:
        print(f"{r['first']:7d} {r['E']:8d} {r['disp']:4d} {r['ed_x']:7.1f} {r['ed_y']:7.1f} "
              f"{r['flags_x']:6.3f} {r['flags_y']:6.3f} {r['state']:>5s} {int(r['good']):4d} "
              f"{int(r['bad']):4d} {r['outcome']:>8s}")


def ed_ranges(result):
    """E/D ranges in 1/1024 of windows decided in TRACK before the step and,
    after the step, of flagged windows."""
    rows = result.get("rows", [])
    clean = [max(r["ed_x"], r["ed_y"]) for r in rows if not r["after_step"] and r["state"] == "TRA"
             and not r["flagged"]]
    wrong = [min(r["ed_x"], r["ed_y"]) for r in rows if r["after_step"] and
             min(r["flags_x"], r["flags_y"]) > 0.05]
    return clean, wrong


def summary(results):
    print(f"{'P':>3s} {'seed':>4s} {'deg':>4s} {'lock':>7s} {'drop (win)':>10s} {'relock':>8s} "
          f"{'end':>4s} {'flag+lock':>9s} {'after':>6s} {'clean E/D max':>13s} {'wrong E/D min':>13s}"
          f"  actions")
    for r in results:
        clean, wrong = ed_ranges(r)
        drop = "-" if r.get("drop_windows") is None else f"{r['drop_windows']:.2f}"
        relock = "-" if r.get("relock_symbols") is None else str(r["relock_symbols"])
        print(f"{r['P']:3d} {r['seed']:4d} {r['step_deg']:4g} {str(r['lock_symbols']):>7s} {drop:>10s} "
              f"{relock:>8s} {int(r.get('locked_at_end', 0)):4d} {len(r.get('flagged_locked', [])):9d} "
              f"{len(r.get('flagged_after_relock', [])):6d} "
              f"{(max(clean) if clean else float('nan')):13.1f} "
              f"{(min(wrong) if wrong else float('nan')):13.1f}  {r.get('actions')}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--builds", type=int, nargs="+", default=[4, 48], choices=sorted(BUILDS))
    parser.add_argument("--steps", type=float, nargs="+", default=[15.0, 20.0, 25.0])
    parser.add_argument("--dec-lim", type=lambda s: int(s, 0), default=None)
    parser.add_argument("--snr", type=float, default=CHANNEL["snr_db"], help="Es/N0 in dB")
    parser.add_argument("--rows", type=int, default=0, help="windows printed per run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--json", help="file for every run's windows")
    args = parser.parse_args()

    jobs = [(seed, P, deg, args.dec_lim, args.snr) for P in args.builds for deg in args.steps
            for seed in args.seeds]
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = []
        for r in pool.map(run, jobs):
            results.append(r)
            if args.rows:
                print_rows(r, count=args.rows)
                print(flush=True)
    summary(results)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, default=float)
    return 0


if __name__ == "__main__":
    sys.exit(main())
