# =============================================================================
# ingest_ref.py : cycle-accurate reference of the ingest unit
# =============================================================================

import numpy as np

LANES = 4
HIST = 35
LATENCY = 8
N_SKEW = 128
DC_READ, DC_SHIFT, DC_UPDATE = 1, 3, 4
AGC_READ, AGC_TARGET, AGC_SHIFT, AGC_UPDATE = 2, 5, 6, 7
LOS_FLOOR_READ, LOS_UPDATE = 2, 4
RECIP = (10923, -43691, 65536, -43691, 10923)


def sat(x, width):
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(x, lo), hi)


def usat(x, width):
    return min(max(x, 0), (1 << width) - 1)


def lagrange(u):
    t = [512 + u - 256 * i for i in range(5)]
    coefs = []
    for k in range(5):
        ta, tb, tc, td = [t[i] for i in range(5) if i != k]
        q = ta * tb
        q = (q + 128) >> 8
        q = (q * tc + 128) >> 8
        q = (q * td + 128) >> 8
        coefs.append(sat((q * RECIP[k] + 32768) >> 16, 12))
    return coefs


def skew_fields(value):
    return (value >> 8) & 0x1F, value & 0xFF


def skew_set_per_beat(n_cycles, activated, cfg):
    """Skew values (one per lane) that the beat of each cycle uses."""
    starts = [c - 1 for c in range(n_cycles) if activated[c]]
    used = []
    for t in range(n_cycles):
        chosen = [0] * LANES
        for index, t_a in enumerate(starts):
            if t_a + N_SKEW > t:
                continue
            later = starts[index + 1] if index + 1 < len(starts) else None
            if later is not None and later < t_a + N_SKEW:
                continue
            chosen = list(cfg[t_a + 1]["skew"])
        used.append(chosen)
    return used


# -----------------------------------------------------------------------------
# Loss of signal
# -----------------------------------------------------------------------------

def lane_low(raw, floor):
    """Spread S s2 - s1^2 of the raw samples below LOS_FLOOR S^2."""
    s_len = len(raw)
    s1 = sum(raw)
    s2 = sum(v * v for v in raw)
    return s_len * s2 - s1 * s1 < floor * s_len * s_len


def detector(valid, data, cfg, n_cycles):
    """Low lanes of every valid beat, LOS in force in every cycle, and the
    loss carried by every valid beat."""
    low = {}
    for t, is_valid in enumerate(valid):
        if is_valid:
            floor = cfg[t + LOS_FLOOR_READ]["los_floor"]
            low[t] = [lane_low(list(data[t][lane]), floor) for lane in range(LANES)]

    los = False
    run_count = 0
    in_force = []
    carried = {}
    for c in range(n_cycles):
        in_force.append(los)
        t = c - LOS_UPDATE
        if t in low:
            need = max(1, cfg[c]["los_count"])
            if any(low[t]) != los:
                run_count += 1
                if run_count >= need:
                    los = not los
                    run_count = 0
            else:
                run_count = 0
            carried[t] = los
    return low, in_force, carried


# -----------------------------------------------------------------------------
# Unit
# -----------------------------------------------------------------------------

def run(valid, data, cfg, activated):
    """valid[t], data[t][lane] (S ints), cfg[c] and activated[c] for every cycle.

    Returns the samples of every valid beat, indexed [t][lane][m], the
    expected tags for every input cycle, and LOS in force in every cycle.
    """
    n = len(valid)
    s_len = len(data[0][0])
    beats = [t for t in range(n) if valid[t]]
    set_of = skew_set_per_beat(n, activated, cfg)
    low, in_force, carried = detector(valid, data, cfg, n + LATENCY + 1)

    out = {t: [None] * LANES for t in beats}
    for lane in range(LANES):
        dc = 0
        acc = 256 * 256
        a_dc = {}
        bsamp = {}
        power = {}
        raw_sum = {}
        for c in range(n + LATENCY):
            t = c - DC_READ
            if 0 <= t < n and valid[t]:
                raw = np.array(data[t][lane], dtype=np.int64)
                a_dc[t] = raw - ((dc + 128) >> 8)
                raw_sum[t] = int(raw.sum())

            t = c - AGC_READ
            if 0 <= t < n and valid[t]:
                gain = acc >> 8
                vals = (a_dc[t] * gain + 128) >> 8
                vals = np.clip(vals, -128, 127)
                bsamp[t] = vals
                power[t] = int((vals * vals).sum())

            conf = cfg[c]
            t = c - DC_UPDATE
            if not conf["dc_en"]:
                dc = 0
            elif 0 <= t < n and valid[t] and not in_force[c] and not low[t][lane]:
                shift = cfg[t + DC_SHIFT]["dc_shift"]
                dc = sat(dc + ((raw_sum[t] * 256 - s_len * dc) >> shift), 16)

            t = c - AGC_UPDATE
            if not conf["agc_en"]:
                acc = conf["agc_gain"] * 256
            elif 0 <= t < n and valid[t] and not in_force[c] and not low[t][lane]:
                err = cfg[t + AGC_TARGET]["agc_target"] * s_len - power[t]
                acc = usat(acc + (err >> cfg[t + AGC_SHIFT]["agc_shift"]), 20)

        stream = [0] * (HIST + 1)
        for t in beats:
            base = len(stream)
            stream.extend(int(v) for v in bsamp[t])
            integer, frac = skew_fields(set_of[t][lane])
            coefs = lagrange(frac)
            row = []
            for m in range(s_len):
                pos = base + m
                total = sum(coefs[k] * stream[pos - integer - k] for k in range(5))
                row.append(sat((total + 512) >> 10, 8))
            out[t][lane] = row

    tags = []
    prev = False
    for t in range(n):
        tags.append({
            "valid": bool(valid[t]),
            "first": bool(valid[t]) and not prev,
            "fmt": cfg[t + 1]["fmt"],
            "grad_pos": list(cfg[t + 1]["grad_pos"]),
            "hold": t in low and (any(low[t]) or carried[t]),
            "los": carried.get(t, False),
        })
        prev = bool(valid[t])
    return out, tags, in_force
