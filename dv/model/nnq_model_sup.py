# =============================================================================
# nnq_model_sup.py : supervisor arithmetic of the bit-exact model
# =============================================================================

import numpy as np

# =============================================================================
# States, events and actions
# =============================================================================

ACQUIRE         = 0
TRACK           = 1
REBUILD         = 2
RECENTER        = 3
RESTART         = 4

STATE_NAMES     = ("ACQUIRE", "TRACK", "REBUILD", "RECENTER", "RESTART")

EVT_LOCK_GAINED = 0
EVT_LOCK_LOST   = 1
EVT_REBUILD     = 2
EVT_RECENTER    = 3
EVT_RESTART_DIV = 4
EVT_RESTART_TMO = 5
EVT_RESTART_SW  = 6
EVT_PRBS_ERR    = 7
NUM_COUNTERS    = 7

SLIP_NONE       = 0
SLIP_SKIP       = 1
SLIP_REPEAT     = 2

ACC_WIDTH       = 20
NORM_BITS       = 15
CENTER_TAP      = 7
LAGS            = (-2, -1, 0, 1, 2)
WIN_LOG2_MIN    = 6
COUNT_MAX       = 0xFFFF
SUP_ERR_MAX     = 0xFFFFFFFF

# Dispersion test: square of |y|^2 >> DISP_SHIFT against limits of DISP_LIM
DISP_SHIFT      = 5
DISP_NUM_BITS   = 40
DISP_MEAN_MAX   = 0xFFFFFFFF


def sat_acc(x):
    limit = 1 << (ACC_WIDTH - 1)
    return np.minimum(np.maximum(x, -limit), limit - 1)

# =============================================================================
# Normalization of ratio tests
# =============================================================================


def norm_shift(values):
    """Right shift that brings the largest magnitude down to 15 bits."""
    length = max(abs(int(v)).bit_length() for v in values)
    return max(0, length - NORM_BITS)


def normalize(values):
    s = norm_shift(values)
    return [int(v) >> s for v in values], s

# =============================================================================
# Tap metrics
# =============================================================================


def band_taps(taps):
    """w[k - 1] + 2 w[k] + w[k + 1] per filter and component, outside taps 0."""
    padded = np.pad(np.asarray(taps, dtype=np.int64), ((0, 0), (1, 1), (0, 0)))
    return padded[:, :-2] + 2 * padded[:, 1:-1] + padded[:, 2:]


def tap_metrics(taps):
    """Metrics of one bank of taps [4][15][2] (10-bit values)."""
    taps = np.asarray(taps, dtype=np.int64)
    re = taps[:, :, 0]
    im = taps[:, :, 1]
    energy = re * re + im * im
    h = [(int(re[f].sum()), int(im[f].sum())) for f in range(4)]

    # H_xx H_yy - H_xy H_yx
    (a, b), (c, d), (e, f), (g, h_im) = h
    det = (a * g - b * h_im - (c * e - d * f), a * h_im + b * g - (c * f + d * e))

    # centroids of the in-band response, each tap smoothed by [1 2 1]
    band = band_taps(taps)
    band_energy = (band * band).sum(axis=2)
    per_tap = band_energy.sum(axis=0)
    weight = np.arange(taps.shape[1], dtype=np.int64)
    x_energy = band_energy[0] + band_energy[1]
    return {
        "H": h,
        "DET": det,
        "NRM": int(energy.sum()),
        "S0": int(per_tap.sum()),
        "S1": int(((weight - CENTER_TAP) * per_tap).sum()),
        "SX0": int(x_energy.sum()),
        "SX1": int((weight * x_energy).sum()),
    }


def dispersion_count(q_sum, p_sum, win_log2, G):
    """Thresholds t in 0 to 255 with t p'^2 below the dispersion numerator.

    The window means q = Q >> W and p = P >> W (saturated to 32 bits) give
    kappa = G 2^(2 DISP_SHIFT) q / p^2. The test 64 kappa > t is made on
    p' = p >> s, s = max(0, L - 15), against (q << (6 + log2 G + 2 DISP_SHIFT)) >> 2s
    saturated to DISP_NUM_BITS, so a limit T is exceeded when T < count.
    """
    q = min(q_sum >> win_log2, DISP_MEAN_MAX)
    p = min(p_sum >> win_log2, DISP_MEAN_MAX)
    s = norm_shift([p])
    p_n = p >> s
    lift = 6 + (G.bit_length() - 1) + 2 * DISP_SHIFT
    num = min((q << lift) >> (2 * s), (1 << DISP_NUM_BITS) - 1)
    den = p_n * p_n
    if num == 0:
        return 0
    if den == 0 or (num >> 8) >= den:
        return 256
    return -(-num // den)


def off_grid(error, decision, limit):
    """1024 E' > limit D' on the pair shifted to 15 bits by the larger one."""
    (e, d), _ = normalize([error, decision])
    return 1024 * e > limit * d


def rebuild_point(sx0, sx1):
    """Reversal point r, twice the X filters' centroid rounded into 12 to 16."""
    if sx0 == 0:
        return 14
    return 12 + sum(1 for rp in (12, 13, 14, 15) if 4 * sx1 >= (2 * rp + 1) * sx0)

# =============================================================================
# Conditions
# =============================================================================


def conditions(window, taps, cfg, win_log2, G=8, compare_cfg=None):
    """Conditions of a closed window from its sums and tap metrics.

    The ratio tests read cfg; the threshold compares (NORM_MAX, NORM_MIN,
    PWR_MIN, LOCK_TH, UNLOCK_TH) read compare_cfg, the configuration of the
    cycle before the decision, which defaults to cfg.
    """
    th = cfg if compare_cfg is None else compare_cfg
    px = window["PX"]
    py = window["PY"]
    corr = window["C"]
    nrm = taps["NRM"]

    # correlation against the output powers on one shared shift
    values = [v for c in corr for v in c] + [px, py]
    (shifted, corr_shift) = normalize(values)
    px_n, py_n = shifted[-2:]
    corr_hit = False
    for lag in range(len(corr)):
        cr, ci = shifted[2 * lag], shifted[2 * lag + 1]
        if 256 * (cr * cr + ci * ci) > cfg.t_corr * px_n * py_n:
            corr_hit = True

    # determinant against the squared norm
    (dr, di, nrm_n), det_shift = normalize([taps["DET"][0], taps["DET"][1], nrm])
    det_hit = 256 * (dr * dr + di * di) < cfg.t_det * nrm_n * nrm_n

    s0 = taps["S0"]
    s1 = taps["S1"]
    error = window["E"]
    quiet = min(px >> win_log2, SUP_ERR_MAX) < th.pwr_min or min(py >> win_log2, SUP_ERR_MAX) < th.pwr_min
    singular = corr_hit or det_hit
    disp = max(dispersion_count(window["QX"], px, win_log2, G),
               dispersion_count(window["QY"], py, win_log2, G))
    mixed = disp > cfg.disp_good[window["qam"]]
    mixed_keep = disp > cfg.disp_keep[window["qam"]]

    # decision error of a window whose beats are all 16QAM, per output, not
    # made with the carrier recovery bypassed
    grid = grid_keep = False
    if window.get("qam_all") and not window["dec_lim"][2]:
        dec_good, dec_keep, _ = window["dec_lim"]
        pairs = ((window["EX"], window["DX"]), (window["EY"], window["DY"]))
        grid = any(off_grid(e, d, dec_good) for e, d in pairs)
        grid_keep = any(off_grid(e, d, dec_keep) for e, d in pairs)
    return {
        "diverged": nrm > th.norm_max or nrm < th.norm_min,
        "singular": singular,
        "corr": corr_hit,
        "det": det_hit,
        "corr_shift": corr_shift,
        "det_shift": det_shift,
        "walked": 16 * abs(s1) > cfg.t_walk * s0,
        "quiet": quiet,
        "mixed": mixed,
        "mixed_keep": mixed_keep,
        "off_grid": grid,
        "off_grid_keep": grid_keep,
        "good": error < th.lock_th and not quiet and not singular and not mixed and not grid,
        "bad": error >= th.unlock_th or quiet or mixed_keep or grid_keep,
    }

# =============================================================================
# Window sums of one beat
# =============================================================================


def beat_sums(y, pos, P):
    """Output powers, their squares and lagged X-Y correlations over the gradient positions."""
    # plain integers beat numpy on a handful of positions
    x = y[0].tolist()
    v = y[1].tolist()
    pos = [int(n) for n in pos]
    power_x = [x[n][0] * x[n][0] + x[n][1] * x[n][1] for n in pos]
    power_y = [v[n][0] * v[n][0] + v[n][1] * v[n][1] for n in pos]
    px = sum(power_x)
    py = sum(power_y)
    qx = sum((m >> DISP_SHIFT) ** 2 for m in power_x)
    qy = sum((m >> DISP_SHIFT) ** 2 for m in power_y)
    corr = []
    for lag in LAGS:
        re = im = 0
        for n in pos:
            m = n + lag
            if 0 <= m < P:
                xr, xi = x[n]
                yr, yi = v[m]
                re += xr * yr + xi * yi
                im += xi * yr - xr * yi
        corr.append((re, im))
    return px, py, qx, qy, corr

# =============================================================================
# Tap writes of the recovery actions
# =============================================================================


def center_spike(acc_center):
    acc = np.zeros((4, 15, 2), dtype=np.int64)
    acc[0, CENTER_TAP, 0] = acc_center
    acc[3, CENTER_TAP, 0] = acc_center
    return acc


def rebuild(acc, r):
    """Y filters from the X filters reversed about r, on the accumulators."""
    out = acc.copy()
    reversed_index = r - np.arange(15)
    inside = (reversed_index >= 0) & (reversed_index <= 14)
    source = np.clip(reversed_index, 0, 14)

    xx = np.where(inside[:, None], acc[0][source], 0)
    xy = np.where(inside[:, None], acc[1][source], 0)

    # wyy = conj(wxx), wyx = -conj(wxy)
    out[3, :, 0] = xx[:, 0]
    out[3, :, 1] = sat_acc(-xx[:, 1])
    out[2, :, 0] = sat_acc(-xy[:, 0])
    out[2, :, 1] = xy[:, 1]
    return out


def recenter(acc, d, down):
    """One-tap shift of every filter and the new d with its slip."""
    out = np.zeros_like(acc)
    if down:
        out[:, :-1] = acc[:, 1:]
        return out, (1 if d == 0 else 0), (SLIP_SKIP if d == 0 else SLIP_NONE)
    out[:, 1:] = acc[:, :-1]
    return out, (0 if d == 1 else 1), (SLIP_REPEAT if d == 1 else SLIP_NONE)
