# =============================================================================
# supervisor_ref.py : cycle model of the supervisor
# =============================================================================

Y_W = 10
TAP_W = 10
NUM_TAPS = 15
FILTERS = 4
CENTER_TAP = 7
LAGS = range(-2, 3)
KEEP_BITS = 15
MIN_WIN_LOG2 = 6
SEEN = 20
DECIDE = 64
WRITE_LEAD = 7
ACQ_MAX = 0xFFFF
SUP_ERR_MAX = 0xFFFFFFFF
MEAN_MAX = 0xFFFFFFFF

# Dispersion test: |y|^2 >> DISP_SHIFT squared, numerator of NUM_BITS
DISP_SHIFT = 5
NUM_BITS = 40

# DISP_LIM bytes in 1/64 (to count a good window, to keep lock) per format
DISP_GOOD_SHIFT = {0: 0, 1: 16}
DISP_KEEP_SHIFT = {0: 8, 1: 24}

# Decision error test: DEC_LIM bytes in 1/1024 and CR_BYPASS, read three cycles
# before the decision
DEC_GOOD_SHIFT = 0
DEC_KEEP_SHIFT = 8
DEC_ONE = 1024
DEC_LEAD = 3

ACQUIRE, TRACK, REBUILD, RECENTER, RESTART = range(5)
EVT_LOCK_GAINED, EVT_LOCK_LOST, EVT_REBUILD, EVT_RECENTER = 0, 1, 2, 3
EVT_RESTART_DIV, EVT_RESTART_TMO, EVT_RESTART_SW = 4, 5, 6

XX, XY, YX, YY = range(4)


# -----------------------------------------------------------------------------
# Metrics
# -----------------------------------------------------------------------------

def normalize(values):
    """Shift every value right by max(0, L - 15), L the bit length of the largest magnitude."""
    length = max(abs(v) for v in values).bit_length()
    shift = max(0, length - KEEP_BITS)
    return [v >> shift for v in values]


def beat_sums(yx, yy, positions, p):
    """PX, PY, QX, QY and C_l of one beat over its gradient positions."""
    px = py = qx = qy = 0
    corr = {lag: 0 for lag in LAGS}
    for pos in positions:
        n = min(pos, p - 1)
        xr, xi = yx[n]
        yr, yi = yy[n]
        px += xr * xr + xi * xi
        py += yr * yr + yi * yi
        qx += ((xr * xr + xi * xi) >> DISP_SHIFT) ** 2
        qy += ((yr * yr + yi * yi) >> DISP_SHIFT) ** 2
        for lag in LAGS:
            if 0 <= n + lag < p:
                vr, vi = yy[n + lag]
                corr[lag] += complex(xr * vr + xi * vi, xi * vr - xr * vi)
    return px, py, qx, qy, corr


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def tap_metrics(taps):
    """Tap metrics of a bank given as taps[f][k] = (re, im)."""
    gain = [(sum(t[0] for t in taps[f]), sum(t[1] for t in taps[f])) for f in range(FILTERS)]
    a = cmul(gain[XX], gain[YY])
    b = cmul(gain[XY], gain[YX])
    det = (a[0] - b[0], a[1] - b[1])
    energy = [[taps[f][k][0] ** 2 + taps[f][k][1] ** 2 for k in range(NUM_TAPS)]
              for f in range(FILTERS)]
    e_k = [sum(energy[f][k] for f in range(FILTERS)) for k in range(NUM_TAPS)]
    nrm = sum(e_k)

    # centroids on b[k] = w[k - 1] + 2 w[k] + w[k + 1]
    def tap(f, k, part):
        return taps[f][k][part] if 0 <= k < NUM_TAPS else 0

    def band(f, k):
        return sum((tap(f, k - 1, part) + 2 * tap(f, k, part) + tap(f, k + 1, part)) ** 2
                   for part in range(2))

    band_k = [sum(band(f, k) for f in range(FILTERS)) for k in range(NUM_TAPS)]
    sx_k = [band(XX, k) + band(XY, k) for k in range(NUM_TAPS)]
    return {
        "det": det,
        "nrm": nrm,
        "s0": sum(band_k),
        "s1": sum((k - CENTER_TAP) * band_k[k] for k in range(NUM_TAPS)),
        "sx0": sum(sx_k),
        "sx1": sum(k * sx_k[k] for k in range(NUM_TAPS)),
    }


def reversal_point(sx0, sx1):
    if sx0 == 0:
        return 14
    return 12 + sum(1 for r in range(12, 16) if 4 * sx1 >= (2 * r + 1) * sx0)


def dispersion_count(q_sum, p_sum, win_log2, g):
    """Thresholds t of 0 to 255 with t p'^2 below the dispersion numerator, 256 past them."""
    q = min(q_sum >> win_log2, MEAN_MAX)
    p = min(p_sum >> win_log2, MEAN_MAX)
    shift = max(0, p.bit_length() - KEEP_BITS)
    den = (p >> shift) ** 2
    lift = 6 + (g.bit_length() - 1) + 2 * DISP_SHIFT
    num = min((q << lift) >> (2 * shift), (1 << NUM_BITS) - 1)
    if num == 0:
        return 0
    if num > 255 * den:
        return 256
    return sum(1 for t in range(256) if t * den < num)


def off_grid_counts(grid, limit):
    """True when, for X or Y, 1024 E' > limit D' on the pair shifted from the larger."""
    for e, d in grid:
        e_s, d_s = normalize([e, d])
        if DEC_ONE * e_s > limit * d_s:
            return True
    return False


def window_metrics(e_sum, px, py, corr, win_log2, taps, qx=0, qy=0, qam=0, g=8,
                   grid=((0, 0), (0, 0)), qam_all=0):
    """Everything a decision needs that does not depend on the thresholds."""
    tm = tap_metrics(taps)
    corr_vals = []
    for lag in LAGS:
        corr_vals += [int(corr[lag].real), int(corr[lag].imag)]
    shifted = normalize(corr_vals + [px, py])
    px_s, py_s = shifted[-2], shifted[-1]
    corr_mag = max(shifted[2 * i] ** 2 + shifted[2 * i + 1] ** 2 for i in range(len(LAGS)))
    det_s = normalize([tm["det"][0], tm["det"][1], tm["nrm"]])
    return {
        "e": e_sum >> win_log2,
        "px_mean": px >> win_log2,
        "py_mean": py >> win_log2,
        "corr_mag": corr_mag,
        "corr_pow": px_s * py_s,
        "det_mag": det_s[0] ** 2 + det_s[1] ** 2,
        "nrm_sq": det_s[2] ** 2,
        "nrm": tm["nrm"],
        "s0": tm["s0"],
        "s1": tm["s1"],
        "r": reversal_point(tm["sx0"], tm["sx1"]),
        "disp": max(dispersion_count(qx, px, win_log2, g), dispersion_count(qy, py, win_log2, g)),
        "qam": qam,
        "grid": grid,
        "qam_all": qam_all,
    }


def conditions(m, cfg, compare, dec_cfg=None):
    """Conditions of a window; compare is the configuration one cycle before the
    decision, dec_cfg the one three cycles before it."""
    dec_cfg = dec_cfg if dec_cfg is not None else cfg
    dec_lim = dec_cfg["dec_lim"]
    # Without carrier recovery the symbols are not derotated, so no window is tested
    tested = bool(m["qam_all"]) and not dec_cfg.get("cr_bypass", 0)
    off_grid = tested and off_grid_counts(m["grid"], (dec_lim >> DEC_GOOD_SHIFT) & 0xFF)
    off_grid_keep = tested and off_grid_counts(m["grid"], (dec_lim >> DEC_KEEP_SHIFT) & 0xFF)
    singular = (256 * m["corr_mag"] > cfg["t_corr"] * m["corr_pow"]
                or 256 * m["det_mag"] < cfg["t_det"] * m["nrm_sq"])
    px_mean = min(m["px_mean"], MEAN_MAX)
    py_mean = min(m["py_mean"], MEAN_MAX)
    quiet = px_mean < compare["pwr_min"] or py_mean < compare["pwr_min"]
    good_limit = (cfg["disp_lim"] >> DISP_GOOD_SHIFT[m["qam"]]) & 0xFF
    keep_limit = (cfg["disp_lim"] >> DISP_KEEP_SHIFT[m["qam"]]) & 0xFF
    mixed = m["disp"] > good_limit
    mixed_keep = m["disp"] > keep_limit
    return {
        "diverged": m["nrm"] > compare["norm_max"] or m["nrm"] < compare["norm_min"],
        "singular": singular,
        "walked": 16 * abs(m["s1"]) > cfg["t_walk"] * m["s0"],
        "quiet": quiet,
        "mixed": mixed,
        "off_grid": off_grid,
        "off_grid_keep": off_grid_keep,
        "bypassed": bool(dec_cfg.get("cr_bypass", 0)),
        "good": (min(m["e"], MEAN_MAX) < compare["lock_th"] and not quiet and not singular
                 and not mixed and not off_grid),
        "bad": min(m["e"], MEAN_MAX) >= compare["unlock_th"] or quiet or mixed_keep or off_grid_keep,
    }


# -----------------------------------------------------------------------------
# Cycle model
# -----------------------------------------------------------------------------

class Supervisor:
    """Outputs of cycle t from the inputs of cycle t and the beats seen up to t."""

    def __init__(self, p, g, qam=True):
        self.p = p
        self.g = g
        self.qam = qam
        self.reset()

    def reset(self):
        self.lock = False
        self.lock_shown = False
        self.pending = None
        self.good = 0
        self.acq = 0
        self.sup_err = 0
        self.count = 0
        self.win_log2 = MIN_WIN_LOG2
        self.skip_until = None
        self.sums = None
        self.evaluation = None
        self.decisions = 0
        self.last_conditions = None
        self.last_decision = None
        self.cfg_last = None
        self.cfg_history = []

    def outputs(self, load, sw_restart):
        pend = self.pending or {}
        kind = pend.get("kind")
        act = {
            "restart": sw_restart or kind == "restart",
            "rebuild": kind == "rebuild" and not sw_restart and not load,
            "recenter": kind == "recenter" and not sw_restart and not load,
        }
        act["rebuild_r"] = pend["r"] if act["rebuild"] else 0
        act["recenter_up"] = act["recenter"] and pend["up"]
        if act["restart"]:
            state = RESTART
        elif act["rebuild"]:
            state = REBUILD
        elif act["recenter"]:
            state = RECENTER
        else:
            state = TRACK if self.lock else ACQUIRE
        events = 0
        if self.lock and not self.lock_shown:
            events |= 1 << EVT_LOCK_GAINED
        if self.lock_shown and not self.lock:
            events |= 1 << EVT_LOCK_LOST
        if act["rebuild"]:
            events |= 1 << EVT_REBUILD
        if act["recenter"]:
            events |= 1 << EVT_RECENTER
        if kind == "restart" and not sw_restart:
            events |= 1 << (EVT_RESTART_DIV if pend["div"] else EVT_RESTART_TMO)
        if sw_restart:
            events |= 1 << EVT_RESTART_SW
        # The good count is shown where it selects the 16QAM error, which an
        # action cycle never does, so it reads 0 there even when a re-center
        # keeps the count for the cycles after.
        action = sw_restart or load or self.pending is not None
        good = self.good > 0 and not action
        return {"act": act, "state": state, "good": good, "lock": self.lock, "events": events,
                "sup_err": self.sup_err}

    def step(self, t, seen, bank, load, sw_restart, cfg):
        """Advance over cycle t. seen is the beat at the error power in cycle t or None."""
        out = self.outputs(load, sw_restart)
        action = sw_restart or load or self.pending is not None
        self.lock_shown = self.lock
        compare = self.cfg_last if self.cfg_last is not None else cfg
        self.cfg_last = dict(cfg)
        dec_cfg = self.cfg_history[0] if len(self.cfg_history) == DEC_LEAD else cfg
        self.cfg_history = (self.cfg_history + [dict(cfg)])[-DEC_LEAD:]

        # A beat with loss of signal drops lock and clears the window. One that
        # is held without the loss is counted like any other.
        los = seen is not None and seen.get("los", False)
        if los:
            seen = None

        if action:
            kept = out["act"]["recenter"] and not los
            self.lock = kept and self.lock
            self.good = self.good if kept else 0
            if out["act"]["restart"]:
                self.acq = 0
            self.pending = None
            self.evaluation = None
            self.count = 0
            # Beats that arrived before t - 7 were filtered with the old taps
            self.skip_until = t + SEEN - WRITE_LEAD
            return out

        if los:
            self.lock = False
            self.good = 0
            self.evaluation = None
            self.count = 0
            return out

        if self.evaluation is not None and t == self.evaluation["close"] + DECIDE - SEEN:
            self.decide(self.evaluation["metrics"], cfg, compare, dec_cfg)
            self.evaluation = None

        if seen is not None and (self.skip_until is None or t >= self.skip_until):
            self.count_beat(t, seen, bank, cfg)
        return out

    def count_beat(self, t, beat, bank, cfg):
        px, py, qx, qy, corr = beat_sums(beat["yx"], beat["yy"], beat["pos"][:self.g], self.p)
        if self.count == 0:
            self.sums = [0, 0, 0, {lag: 0 for lag in LAGS}, 0, 0, 0, [0, 0], [0, 0], 1]
            # A window keeps the W of the cycle in which its first beat is counted
            self.win_log2 = max(MIN_WIN_LOG2, cfg["win_log2"])
        s = self.sums
        s[0] += beat["err_pow"]
        s[1] += px
        s[2] += py
        s[4] += qx
        s[5] += qy
        s[6] |= beat.get("qam", 0)
        # DX, DY and EX, EY over exactly the beats counted here
        for pol in range(2):
            s[7][pol] += beat["dec"][pol]
            s[8][pol] += beat["err"][pol]
        s[9] &= beat.get("qam", 0) if self.qam else 0
        for lag in LAGS:
            s[3][lag] += corr[lag]
        self.count += 1
        win_log2 = self.win_log2
        if self.count == 1 << win_log2:
            self.count = 0
            assert self.evaluation is None
            self.evaluation = {
                "close": t,
                "length": 1 << win_log2,
                "opened_with": win_log2,
                "metrics": window_metrics(s[0], s[1], s[2], s[3], win_log2, bank,
                                          s[4], s[5], s[6], self.g,
                                          [(s[8][pol], s[7][pol]) for pol in range(2)], s[9]),
            }

    def decide(self, m, cfg, compare, dec_cfg=None):
        c = conditions(m, cfg, compare, dec_cfg)
        self.last_conditions = c
        self.last_decision = {"metrics": m, "conditions": c, "lock": self.lock}
        self.decisions += 1
        self.sup_err = min(m["e"], SUP_ERR_MAX)
        auto = cfg["auto_en"]
        action = None
        if auto and c["diverged"]:
            action = {"kind": "restart", "div": True}
        elif auto and c["singular"]:
            action = {"kind": "rebuild", "r": m["r"]}
        elif auto and c["walked"]:
            action = {"kind": "recenter", "up": m["s1"] < 0}

        if not self.lock:
            # a walked window still counts toward lock
            need = max(1, cfg["lock_count"])
            counted = action is None or action["kind"] == "recenter"
            gain = counted and c["good"] and self.good + 1 >= need
            if gain:
                self.lock = True
                self.good = 0
                self.acq = 0
            else:
                self.good = self.good + 1 if (c["good"] and counted) else 0
                self.acq_count()
                action = self.acq_timeout(action, auto, compare)
        elif action is None and c["bad"]:
            self.lock = False
            # a window lost for want of input power starts the acquisition count
            if c["quiet"]:
                self.acq_count()
                action = self.acq_timeout(action, auto, compare)
        elif action is not None and action["kind"] != "recenter":
            self.lock = False
        self.pending = action

    def acq_count(self):
        self.acq = min(ACQ_MAX, self.acq + 1)

    def acq_timeout(self, action, auto, compare):
        if action is None and auto and compare["acq_timeout"] != 0 and self.acq >= compare["acq_timeout"]:
            return {"kind": "restart", "div": False}
        return action
