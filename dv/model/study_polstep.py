#!/usr/bin/env python3
# =============================================================================
# study_polstep.py : rotation step under lock on the bit-exact model
# =============================================================================
"""Runs DP-16QAM or DP-QPSK with a PRBS31 payload through the PMD channel
into the bit-exact model, steps the rotation of the center section under
lock, and prints per supervisor window the lock state, SUP_ERR, the
dispersion count, the decision error E/D of each output (in 1/1024) and the
PRBS flags of the window's output bits. The summary gives per run the
relock time, the actions of the relock, the re-centers decided in ACQUIRE
with the good count that each met, and the bit errors from the relock on.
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

CHANNEL = dict(payload="prbs31", sections=10, dgd=0.03,
               freq_offset_hz=FREQ_TURNS * SAMPLE_RATE,
               linewidth_hz=PHASE_RMS_RAD ** 2 * SAMPLE_RATE / (2 * math.pi), rms_lsb=32.0)

# 16QAM, DC, AGC and frequency loops on, and the 16QAM step word
CTRL_16QAM = 0x71
STEP_16QAM = (16 << 16) | (9 << 8) | 7

# Channel format, Es/N0 and the writes made before the run, per format.
# QPSK runs at the reset values.
FORMATS = {
    "16qam": (bits.QAM16, 22.0, [(nm.REG_CTRL, CTRL_16QAM), (nm.REG_STEP, STEP_16QAM)]),
    "qpsk":  (bits.QPSK,  12.0, []),
}

BUILDS = {4: (4, 4, 4), 48: (48, 8, 8)}

QAM_SCALE = 57
PRBS31 = 3
WINDOW = 128
LATENCY = nm.LATENCY

# The walk centroid of this channel's relock stays far below the reset
# T_WALK, so a walk in ACQUIRE is forced. SUP_TH with T_WALK 0 is written 12
# and committed 16 cycles after the first good window's decision takes
# effect, and the reset value likewise after the second one's.
T_WALK_RESET = 12
T_WALK_FORCED = 0
WALK_WRITE = 13
WALK_COMMIT = 17

# Channel length per build: lock, the step and the relock target fit in it
SYMBOLS = {4: 130_000, 48: 170_000}

# A forced walk runs on past the target to see a late relock
WALK_SYMBOLS = {4: 150_000, 48: 200_000}
WALK_TAIL_SYMBOLS = 40_000
STEP_AFTER_LOCK = 600
RELOCK_SYMBOLS = 50_000
TAIL_SYMBOLS = 8_000

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------


class Tracker:
    """Per-beat decision sums and PRBS flags of the model's output beats."""

    def __init__(self, qam=True):
        self.qam = qam
        self.history = np.zeros((2, mon.PRBS_HISTORY), dtype=np.int64)
        self.beats = {}

    def add(self, arrival, out):
        soft = np.asarray(out["soft"], dtype=np.int64)
        sums = mon.snr_beat_sums(soft, QAM_SCALE)
        stream = mon.prbs_stream(np.asarray(out["bits"], dtype=np.int64), self.qam)
        flags, self.history = mon.prbs_flags(stream, self.history, PRBS31, 0)
        self.beats[arrival] = (int(sums[0, 2]), int(sums[0, 3]), int(sums[1, 2]), int(sums[1, 3]),
                               int(flags[0].sum()), int(flags[1].sum()), stream.shape[1])


def feed(model, beats, first, last, tracker, stop=None, ops=None):
    """Beats first..last-1 into the model, with the register writes of ops
    {cycle: [(addr, data)]} made in their cycles; stop(model, b) ends the run
    early."""
    for b in range(first, last):
        t = model.cycle
        for addr, data in (ops or {}).get(t, ()):
            model.apb_write(addr, data)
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


def setup(model, fmt, dec_lim=None):
    writes = list(FORMATS[fmt][2])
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


def sup_th(t_walk, t_det=16, t_corr=128):
    return (t_walk << 16) | (t_det << 8) | t_corr


def run(job):
    """One run, or with walk set a second run of the same draw in which the
    walk test fires on the second good window of the relock."""
    *base, walk = job
    tail = TAIL_SYMBOLS
    if walk:
        base[6] = base[6] or WALK_SYMBOLS[base[1]]
        tail = WALK_TAIL_SYMBOLS
    result, model = run_once(base, tail=tail)
    if not walk or result.get("relock_symbols") is None:
        return result
    step_cycle = result["step_cycle"]
    decided = [d for d in model.decisions if "aborted_in" not in d and d["cycle"] >= step_cycle]
    enter = [i for i, d in enumerate(decided) if d["enter"]]
    lock_count = model.config.lock_count
    counted = decided[enter[0] - lock_count + 1:enter[0] + 1] if enter else []
    if (len(counted) != lock_count or lock_count < 2
            or any(d["action"] or not d["conditions"]["good"] for d in counted)):
        result["error"] = "no relock of plain good windows to force the walk in"
        return result

    ops = {}
    for d, t_walk in zip(counted[:2], (T_WALK_FORCED, T_WALK_RESET)):
        ops[d["cycle"] + WALK_WRITE] = [(nm.REG_SUP_TH, sup_th(t_walk))]
        ops[d["cycle"] + WALK_COMMIT] = [(nm.REG_CMD, nm.CMD_COMMIT)]
    forced, _ = run_once(base, tail, ops)
    forced["plain_relock_symbols"] = result["relock_symbols"]
    forced["forced_window"] = counted[1]["cycle"] - step_cycle
    forced["walk_fired"] = any(w["cycle"] == forced["forced_window"] and w["good_met"] >= 1
                               for w in forced.get("acquire_recenters", []))
    return forced


def run_once(job, tail=TAIL_SYMBOLS, ops=None):
    seed, P, step_deg, dec_lim, snr_db, fmt, symbols = job
    Pb, G, B = BUILDS[P]
    symbols = symbols or SYMBOLS[P]
    link = dict(CHANNEL, fmt=FORMATS[fmt][0], snr_db=snr_db)
    plain = channel.generate(channel.ChannelConfig(symbols=symbols, seed=seed, **link))
    beats = channel.to_beats(plain.lanes, P)
    model = nm.NnqModel(Pb, G, B)
    model.log_enabled = False
    tracker = Tracker(fmt == "16qam")
    setup(model, fmt, dec_lim)
    t0 = model.cycle

    # plain channel up to lock
    def locked(m, b):
        return m.lock == 1

    end = feed(model, beats, 0, beats.shape[1], tracker, locked)
    result = {"seed": seed, "P": P, "step_deg": step_deg, "dec_lim": dec_lim, "snr_db": snr_db,
              "fmt": fmt}
    if not model.lock:
        result.update(lock_symbols=None)
        return result, model
    lock_cycle = model.cycle - 1
    result["lock_symbols"] = (lock_cycle - t0) * P

    # the step falls on the first beat of a window, at least STEP_AFTER_LOCK beats after lock
    decided = [d for d in model.decisions if "aborted_in" not in d]
    start = decided[-1]["first_beat"]
    step_cycle = start + WINDOW * -(-(lock_cycle + STEP_AFTER_LOCK - start) // WINDOW)
    step_beat = step_cycle - t0
    feed(model, beats, end, step_beat, tracker, ops=ops)

    # The stepped channel carries the same symbols and noise, and takes over
    # from the beat that holds the step. Its ADC scale differs by the step's
    # small change of the record's power.
    step_symbol = step_beat * P + P // 2
    last = step_beat + (RELOCK_SYMBOLS + tail) // P
    stepped = channel.generate(channel.ChannelConfig(symbols=symbols, seed=seed, step_symbol=step_symbol,
                                                     step_deg=step_deg, **link))
    beats = channel.to_beats(stepped.lanes, P)
    if last > beats.shape[1]:
        raise RuntimeError(f"channel of {symbols} symbols too short for a step at beat {step_beat}")
    result["scale_ratio"] = stepped.scale / plain.scale
    feed(model, beats, step_beat, last, tracker, ops=ops)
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
    result.update(relock_record(model, tracker, step_cycle, back[0] if back else None))
    return result, model


def run_caught(job):
    """A run whose channel is too short is reported, not dropped."""
    try:
        return run(job)
    except RuntimeError as error:
        seed, P, step_deg, dec_lim, snr_db, fmt, _, _ = job
        return {"seed": seed, "P": P, "step_deg": step_deg, "dec_lim": dec_lim, "snr_db": snr_db,
                "fmt": fmt, "lock_symbols": None, "error": str(error)}


def relock_record(model, tracker, step_cycle, back):
    """Actions and ACQUIRE re-centers of the relock, in cycles from the step,
    bit errors from the relock on and restarts from the step on."""
    end = back if back is not None else model.cycle
    actions = [(a["kind"], a["cycle"] - step_cycle) for a in model.actions
               if step_cycle <= a["cycle"] <= end]
    recenters = []
    trace = []
    for d in model.decisions:
        if "aborted_in" in d or not step_cycle <= d["cycle"] < end:
            continue
        cond = d["conditions"]
        kind = d["action"][0] if d["action"] else ("lock" if d["enter"] else ("lost" if d["lost"] else ""))
        met = d["good_before"]
        trace.append((d["cycle"] - step_cycle, sup.STATE_NAMES[d["state"]][:3], int(cond["good"]),
                      int(cond["walked"]), kind, met))
        if d["state"] == sup.ACQUIRE and d["action"] and d["action"][0] == "recenter":
            recenters.append({"cycle": d["cycle"] - step_cycle, "good_met": met,
                              "window_good": bool(cond["good"])})

    # each bit error is flagged three times by the PRBS31 check
    flags = np.zeros(2, dtype=np.int64)
    count = 0
    if back is not None:
        for arrival, beat in tracker.beats.items():
            if arrival + LATENCY >= back:
                flags += np.asarray(beat[4:6])
                count += beat[6]
    restarts = sum(1 for a in model.actions if a["kind"] == "restart" and a["cycle"] >= step_cycle)
    return {"relock_actions": actions, "acquire_recenters": recenters, "relock_trace": trace,
            "errors_after_relock": (flags / 3.0).tolist(), "bits_after_relock": count,
            "restarts": restarts,
            "rebuilds": sum(1 for kind, _ in actions if kind == "rebuild")}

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
    print(f"{'fmt':>5s} {'P':>3s} {'seed':>4s} {'deg':>4s} {'lock':>7s} {'drop (win)':>10s} {'relock':>8s} "
          f"{'end':>4s} {'flag+lock':>9s} {'after':>6s} {'clean E/D max':>13s} {'wrong E/D min':>13s}"
          f"  actions")
    for r in results:
        clean, wrong = ed_ranges(r)
        drop = "-" if r.get("drop_windows") is None else f"{r['drop_windows']:.2f}"
        relock = "-" if r.get("relock_symbols") is None else str(r["relock_symbols"])
        print(f"{r['fmt']:>5s} {r['P']:3d} {r['seed']:4d} {r['step_deg']:4g} {str(r['lock_symbols']):>7s} "
              f"{drop:>10s} {relock:>8s} {int(r.get('locked_at_end', 0)):4d} "
              f"{len(r.get('flagged_locked', [])):9d} {len(r.get('flagged_after_relock', [])):6d} "
              f"{(max(clean) if clean else float('nan')):13.1f} "
              f"{(min(wrong) if wrong else float('nan')):13.1f}  {r.get('actions')}")


RELOCK_HEADER = (f"{'fmt':>5s} {'P':>3s} {'deg':>4s} {'seed':>4s} {'relock':>8s} {'restarts':>8s} "
                 f"{'rebuilds':>8s} {'errors X, Y':>11s} {'bits':>9s}  "
                 f"ACQUIRE re-centers (cycle, good met)")


def relock_line(r):
    relock = r.get("relock_symbols")
    errors = r.get("errors_after_relock", [float("nan")] * 2)
    walks = [(w["cycle"], w["good_met"]) for w in r.get("acquire_recenters", [])]
    line = (f"{r['fmt']:>5s} {r['P']:3d} {r['step_deg']:4g} {r['seed']:4d} "
            f"{'-' if relock is None else relock:>8} {r.get('restarts', '-'):>8} "
            f"{r.get('rebuilds', '-'):>8} {errors[0]:5.1f} {errors[1]:5.1f} "
            f"{r.get('bits_after_relock', 0):9d}  {walks}")
    if "forced_window" in r:
        line += (f"  forced at {r['forced_window']}, fired {int(r['walk_fired'])}, "
                 f"plain relock {r['plain_relock_symbols']}")
    if "error" in r:
        line += f"  not run: {r['error']}"
    return line


def relock_summary(results):
    """Relock per run, then the worst per case against the target."""
    print(RELOCK_HEADER)
    cases = {}
    for r in results:
        print(relock_line(r))
        cases.setdefault((r["fmt"], r["P"], r["step_deg"]), []).append(r)
    print()
    for (fmt, P, deg), runs in sorted(cases.items()):
        missing = [r["seed"] for r in runs if r.get("relock_symbols") is None and "error" not in r]
        failed = [(r["seed"], r["error"]) for r in runs if "error" in r]
        times = [r["relock_symbols"] for r in runs
                 if r.get("relock_symbols") is not None and "error" not in r]
        unfired = [r["seed"] for r in runs if "forced_window" in r and not r["walk_fired"]]
        worst = max(times) if times else None
        errored = [r["seed"] for r in runs if sum(r.get("errors_after_relock", [0, 0])) > 0]
        restarted = [r["seed"] for r in runs if r.get("restarts")]
        print(f"{fmt} P {P} {deg:g} deg: {len(runs)} runs, worst relock {worst} symbols "
              f"(target {RELOCK_SYMBOLS}), over the target {sum(t > RELOCK_SYMBOLS for t in times)}, "
              f"no relock {missing}, restarts {restarted}, bit errors after relock {errored}")
        for seed, error in failed:
            print(f"  seed {seed} not run: {error}")
        if unfired:
            print(f"  forced walk without a re-center at a good count: seeds {unfired}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--builds", type=int, nargs="+", default=[4, 48], choices=sorted(BUILDS))
    parser.add_argument("--steps", type=float, nargs="+", default=[15.0, 20.0, 25.0])
    parser.add_argument("--fmt", choices=sorted(FORMATS), default="16qam")
    parser.add_argument("--dec-lim", type=lambda s: int(s, 0), default=None)
    parser.add_argument("--snr", type=float, help="Es/N0 in dB, 22 for 16QAM and 12 for QPSK if not given")
    parser.add_argument("--symbols", type=int, help="channel length, for runs that lock late")
    parser.add_argument("--walk", action="store_true",
                        help="T_WALK 0 for the decision of the second good window of the relock")
    parser.add_argument("--rows", type=int, default=0, help="windows printed per run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--json", help="file for every run's windows")
    args = parser.parse_args()

    snr = args.snr if args.snr is not None else FORMATS[args.fmt][1]
    jobs = [(seed, P, deg, args.dec_lim, snr, args.fmt, args.symbols, args.walk) for P in args.builds
            for deg in args.steps for seed in args.seeds]
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = []
        if not args.rows:
            print(RELOCK_HEADER, flush=True)
        for r in pool.map(run_caught, jobs):
            results.append(r)
            if args.rows:
                print_rows(r, count=args.rows)
                print(flush=True)
            else:
                print(relock_line(r), flush=True)
    summary(results)
    print()
    relock_summary(results)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, default=float)
    return 0


if __name__ == "__main__":
    sys.exit(main())
