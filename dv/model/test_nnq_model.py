# =============================================================================
# test_nnq_model.py : self-tests of the bit-exact model
# =============================================================================

import math

import numpy as np
import pytest

import nnq_model as nm
from nnq_model import NnqModel

# =============================================================================
# Helpers
# =============================================================================

CTRL_FMT       = 1 << 0
CTRL_FREEZE    = 1 << 1
CTRL_CR_BYPASS = 1 << 2
CTRL_LEAK_EN   = 1 << 3
CTRL_DC_EN     = 1 << 4
CTRL_AGC_EN    = 1 << 5
CTRL_FREQ_EN   = 1 << 6


def idle(model):
    return model.step(False)


def write(model, addr, data, strb=0xF):
    err = model.apb_write(addr, data, strb)
    idle(model)
    return err


def read(model, addr):
    value = model.apb_read(addr)
    idle(model)
    return value


# LOS_CTRL with the detector off, for the hand cases whose constant or
# one-sample beats would otherwise be held as low
LOS_OFF = (nm.REG_LOS_CTRL, 16 << 16)


def commit(model, writes):
    for addr, data in writes:
        assert not write(model, addr, data)
    assert not write(model, nm.REG_CMD, nm.CMD_COMMIT)


def random_lanes(rng, S, low=-128, high=128):
    return [rng.integers(low, high, S) for _ in range(4)]


def run_stream(model, stream):
    """Step (valid, lanes) items, then flush. Returns {arrival cycle: output}."""
    arrivals = []
    outputs = {}
    for valid, lanes in stream:
        arrivals.append((model.cycle, valid))
        out = model.step(valid, *lanes) if valid else model.step(False)
        outputs[model.cycle - 1] = out
    for _ in range(nm.LATENCY):
        out = model.step(False)
        outputs[model.cycle - 1] = out
    return arrivals, outputs


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def rnd(x, n):
    return x if n == 0 else (x + (1 << (n - 1))) >> n

# =============================================================================
# Ingest arithmetic
# =============================================================================


def test_lagrange_u0_is_pure_delay():
    assert nm.lagrange_coefficients(0) == [0, 0, 1024, 0, 0]


def test_lagrange_u128_by_hand():
    # t = (640, 384, 128, -128, -384), worked through the rounding chain by hand
    assert nm.lagrange_coefficients(128) == [24, -160, 720, 480, -40]


def test_lagrange_close_to_float():
    for u in range(256):
        delay = 2 + u / 256
        exact = []
        for k in range(5):
            h = 1.0
            for i in range(5):
                if i != k:
                    h *= (delay - i) / (k - i)
            exact.append(1024 * h)
        coef = nm.lagrange_coefficients(u)
        assert max(abs(a - b) for a, b in zip(coef, exact)) < 3, u


# =============================================================================
# Angle and rotation
# =============================================================================


def test_cordic_table():
    table = [round(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(14)]
    assert list(nm.CORDIC_ANGLES) == table
    assert table == [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]


def test_angle_of_zero():
    # The specification defines ang(0) = 0 rather than the raw iteration result
    assert int(nm.angle(0, 0)) == 0
    assert int(nm.angle(np.zeros(100, dtype=np.int64), np.zeros(100, dtype=np.int64))[0]) == 0


def test_angle_hand_trace():
    # z = 1 + 0j: x, v, a after each iteration traced by hand
    x, v, a = 1, 0, 0
    for i, step in enumerate([8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]):
        if v >= 0:
            x, v, a = x + (v >> i), v - (x >> i), a + step
        else:
            x, v, a = x - (v >> i), v + (x >> i), a - step
    assert int(nm.angle(1, 0)) == a
    assert int(nm.angle(-1, 0)) == ((a + 32768 + 32768) % 65536) - 32768


def test_angle_accuracy():
    exact = [65536 * math.atan(2.0 ** -i) / (2 * math.pi) for i in range(14)]
    bound = sum(abs(t - e) for t, e in zip(nm.CORDIC_ANGLES, exact)) + exact[13] + 1
    rng = np.random.default_rng(1)
    for _ in range(2000):
        r = rng.uniform(2 ** 12, 2 ** 30)
        th = rng.uniform(-math.pi, math.pi)
        zr, zi = int(r * math.cos(th)), int(r * math.sin(th))
        expect = 65536 * math.atan2(zi, zr) / (2 * math.pi)
        got = int(nm.angle(zr, zi))
        diff = (got - expect + 32768) % 65536 - 32768
        assert abs(diff) <= bound


def test_rotation_table_and_hand_rotation():
    assert nm.ROT_COS[0] == 1023 and nm.ROT_SIN[0] == 0
    assert nm.ROT_COS[256] == 0 and nm.ROT_SIN[256] == 1023
    assert nm.ROT_COS[512] == -1023
    # phi = 0: (100 * 1023 + 512) >> 10 = 100, (-37 * 1023 + 512) >> 10 = -37
    re, im = nm.rotate(np.int64(100), np.int64(-37), np.int64(0))
    assert (int(re), int(im)) == (100, -37)
    # phi = quarter turn rotates by -90 degrees: (yr, yi) -> (yi, -yr)
    re, im = nm.rotate(np.int64(100), np.int64(-37), np.int64(16384))
    assert (int(re), int(im)) == (rnd(-37 * 1023, 10), rnd(-100 * 1023, 10))
    # index rounding: phi = 31 uses entry 0, phi = 32 uses entry 1
    assert int(nm.rotate(np.int64(0), np.int64(500), np.int64(31))[0]) == 0
    assert int(nm.rotate(np.int64(0), np.int64(500), np.int64(32))[0]) == rnd(500 * int(nm.ROT_SIN[1]), 10)

# =============================================================================
# Registers
# =============================================================================


def test_register_reset_values():
    model = NnqModel(P=48, G=8, B=8)
    expect = {
        nm.REG_ID: 0x4E4E5101,
        nm.REG_BUILD: 48 | (8 << 8) | (8 << 12) | (1 << 16) | (1 << 17) | (15 << 20),
        nm.REG_CMD: 0,
        nm.REG_STATUS: 0,
        nm.REG_IRQ_STATUS: 0,
        nm.REG_IRQ_ENABLE: 0,
        nm.REG_IRQ_RAW: 0,
        nm.REG_CTRL: 0x70,
        nm.REG_INGEST: (256 << 16) | (9 << 8) | 12,
        nm.REG_AGC_TARGET: 1024,
        nm.REG_STEP: (16 << 16) | (11 << 8) | 6,
        nm.REG_R2_QPSK: 8192,
        nm.REG_R2_16QAM: 10813,
        nm.REG_RDE_R1: 1638,
        nm.REG_RDE_R2: 8192,
        nm.REG_RDE_R3: 14746,
        nm.REG_RDE_TH12: 4915,
        nm.REG_RDE_TH23: 11469,
        nm.REG_GRAD_POS0: 0 | (6 << 8) | (12 << 16) | (18 << 24),
        nm.REG_GRAD_POS1: 24 | (30 << 8) | (36 << 16) | (42 << 24),
        nm.REG_CR: (57 << 8) | 8,
        nm.REG_SUP_CTRL: (64 << 16) | (3 << 8) | 0x17,
        nm.REG_LOCK_TH: 1200000,
        nm.REG_UNLOCK_TH: 2000000,
        nm.REG_SUP_TH: (12 << 16) | (16 << 8) | 128,
        nm.REG_NORM_MAX: 524288,
        nm.REG_NORM_MIN: 32768,
        nm.REG_PWR_MIN: 16384,
        nm.REG_CNT_LOCK: 0,
        nm.REG_CNT_RST_SW: 0,
        nm.REG_SUP_ERR: 0,
        nm.REG_LOAD_PHASE: 0,
        nm.REG_SNAP_PHASE: 0,
    }
    for addr, value in expect.items():
        assert read(model, addr) == (value, False), hex(addr)

    layout = NnqModel(P=4, G=4, B=4)
    assert read(layout, nm.REG_GRAD_POS0) == (0 | (1 << 8) | (2 << 16) | (3 << 24), False)
    assert read(layout, nm.REG_GRAD_POS1) == (0, False)
    assert read(layout, nm.REG_CR) == ((57 << 8) | 12, False)


def freq_term_of(model, fmt, y, y_last):
    beat = nm.Beat(0, True)
    beat.fmt = fmt
    beat.y = np.asarray(y, dtype=np.int64)
    beat.cr_cfg = model._cfg
    model._y_last = np.asarray(y_last, dtype=np.int64)
    model._carrier_freq_term(beat)
    return beat.freq_term


def test_16qam_frequency_term_keeps_inner_and_outer_pairs():
    model = NnqModel(P=4, G=4, B=4)
    inner, middle, outer = (29, 29), (86, 29), (86, 86)

    # a middle-ring symbol drops both pairs it belongs to
    y = np.array([[outer, middle, outer, inner], [inner, inner, outer, outer]])
    last = np.array([outer, inner])
    kept = freq_term_of(model, 1, y, last)
    pairs = [(y[0, 0], last[0]), (y[0, 3], y[0, 2]), (y[1, 0], last[1]), (y[1, 1], y[1, 0]), (y[1, 2], y[1, 1]),
             (y[1, 3], y[1, 2])]
    expect = np.zeros(2, dtype=np.int64)
    for a, b in pairs:
        z = complex(*a) * complex(*b).conjugate()
        z1 = complex(*[max(-512, min(511, (int(v) + 64) >> 7)) for v in (z.real, z.imag)])
        z2 = complex(*[max(-512, min(511, (int(v) + 64) >> 7)) for v in ((z1 * z1).real, (z1 * z1).imag)])
        expect += np.array([int((z2 * z2).real), int((z2 * z2).imag)])
    assert np.array_equal(kept, expect)

    # only middle-ring symbols leave no pair, and a QPSK beat keeps them all
    y = np.array([[middle] * 4, [middle] * 4])
    assert np.array_equal(freq_term_of(model, 1, y, np.array([middle, middle])), [0, 0])
    assert np.any(freq_term_of(model, 0, y, np.array([middle, middle])) != 0)


def test_register_access_rules():
    model = NnqModel(P=4, G=4, B=4)

    # unmapped, unaligned and word 15 of the tap ranges
    for addr in (0x01C, 0x03C, 0x094, 0x08C, 0x3FC, 0x43C, 0x504, 0x83C, 0x8FC, 0x904, 0x041, 0xFFC):
        assert model.apb_read(addr) == (0, True), hex(addr)
        assert write(model, addr, 0xFFFFFFFF), hex(addr)

    # read-only registers ignore writes without error
    assert not write(model, nm.REG_ID, 0)
    assert read(model, nm.REG_ID) == (0x4E4E5101, False)
    assert not write(model, nm.REG_SNAP_TAP, 0x1234)
    assert read(model, nm.REG_SNAP_TAP) == (0, False)

    # byte strobes and field masks
    assert not write(model, nm.REG_INGEST, 0xFFFFFFFF, strb=0b0010)
    assert read(model, nm.REG_INGEST) == ((256 << 16) | (0x1F << 8) | 12, False)
    assert not write(model, nm.REG_R2_QPSK, 0xFFFFFFFF)
    assert read(model, nm.REG_R2_QPSK) == (0xFFFFF, False)

    # load buffer keeps 10 bits per component and reads sign-extended
    addr = nm.REG_LOAD_TAP + 64 * 2 + 4 * 14
    assert not write(model, addr, 0x02000155 | 0xFC00FC00)
    assert read(model, addr) == (0xFE000155, False)
    assert not write(model, addr, 0x00000001, strb=0b0001)
    assert read(model, addr) == (0xFE000101, False)

    # CMD reads as zero
    assert read(model, nm.REG_CMD) == (0, False)


def test_fmt_rejected_without_16qam():
    model = NnqModel(P=48, G=8, B=8, en_16qam=False, en_prbs=True)
    assert read(model, nm.REG_BUILD)[0] & (3 << 16) == (2 << 16)
    assert write(model, nm.REG_CTRL, 0x71)
    assert read(model, nm.REG_CTRL) == (0x70, False)
    assert not write(model, nm.REG_CTRL, 0x60)
    assert read(model, nm.REG_CTRL) == (0x60, False)

    full = NnqModel()
    assert not write(full, nm.REG_CTRL, 0x71)
    assert read(full, nm.REG_CTRL) == (0x71, False)


def test_commit_pending_and_activation():
    model = NnqModel(P=4, G=4, B=4)
    rng = np.random.default_rng(2)
    write(model, nm.REG_CTRL, 0x06)
    assert model.config.freeze == 0

    # pending from the cycle after the commit, through a gap
    assert not model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    assert model.apb_read(nm.REG_STATUS) == (0, False)
    idle(model)
    assert model.apb_read(nm.REG_STATUS) == (0, False)
    idle(model)
    for _ in range(20):
        assert read(model, nm.REG_STATUS) == (1, False)
    assert model.config.freeze == 0

    # the activating beat sees the old set, the next cycle the new one
    assert model.apb_read(nm.REG_STATUS) == (1, False)
    model.step(True, *random_lanes(rng, 8))
    # a read samples STATUS in its setup phase, the activation cycle
    assert model.apb_read(nm.REG_STATUS) == (1, False)
    assert model.config.freeze == 1 and model.config.cr_bypass == 1
    model.step(False)
    assert model.apb_read(nm.REG_STATUS) == (0, False)

    # a beat in the commit's own cycle does not activate it
    write(model, nm.REG_CTRL, 0x70)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    model.step(True, *random_lanes(rng, 8))
    model.step(False)
    assert model.apb_read(nm.REG_STATUS) == (1, False)
    assert model.config.freeze == 1

    # last commit wins, and later shadow writes stay out of the staging set
    write(model, nm.REG_CR, 7)
    write(model, nm.REG_CMD, nm.CMD_COMMIT)
    write(model, nm.REG_CR, 9)
    model.step(True, *random_lanes(rng, 8))
    assert model.config.freq_shift == 7 and model.config.freeze == 0
    assert read(model, nm.REG_CR) == (9, False)
    assert read(model, nm.REG_STATUS) == (0, False)

# =============================================================================
# Ingest loops
# =============================================================================


def test_dc_update_by_hand():
    model = NnqModel(P=4, G=4, B=4)
    zeros = np.zeros(8, dtype=int)
    # 9 and 11 in turn sum like a constant 10 but spread at the floor, so
    # the beat is not low
    tens = np.array([9, 11] * 4)
    t0 = model.cycle
    for _ in range(6):
        model.step(True, tens, zeros, zeros, zeros)
        if model.cycle <= t0 + 4:
            assert model.dc_state[0] == 0
    # updates at t0 + 4 and t0 + 5: 20480 >> 12 = 5, then 5 + (20480 - 40) >> 12 = 9
    assert model.cycle == t0 + 6
    assert list(model.dc_state) == [9, 0, 0, 0]

    # DC_EN low zeroes D from the cycle after the first cycle it is active
    write(model, nm.REG_CTRL, 0x60)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    idle(model)
    t_a = model.cycle
    model.step(True, tens, zeros, zeros, zeros)
    assert model.dc_state[0] != 0
    idle(model)
    assert model.cycle == t_a + 2
    assert model.dc_state[0] == 0


def test_gain_update_by_hand():
    model = NnqModel(P=4, G=4, B=4)
    ones = np.array([1, -1] * 4)
    t0 = model.cycle
    model.step(True, ones, ones, ones, ones)
    while model.cycle < t0 + 8:
        assert list(model.gain_state) == [65536] * 4
        idle(model)
    # (1024 * 8 - 8) >> 9 = 15, made in cycle t0 + 7
    assert list(model.gain_state) == [65551] * 4


def pure_delay_setup(model, extra=()):
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS)] + list(extra))


def quadrant_bits(soft):
    bits = []
    last = 0
    for sr, si in soft:
        if si >= 0:
            q = 1 if sr < 0 else 0
        else:
            q = 2 if sr < 0 else 3
        bits.append([0, 1, 3, 2][(q - last) % 4])
        last = q
    return bits


@pytest.mark.parametrize("P,G,B", [(4, 4, 4), (48, 8, 8)])
def test_pure_delay_path_and_latency(P, G, B):
    S = 2 * P
    model = NnqModel(P=P, G=G, B=B)
    model.log_enabled = False
    pure_delay_setup(model)
    rng = np.random.default_rng(3)
    valid = rng.random(300) < 0.8
    valid[0] = True
    stream = [(bool(v), random_lanes(rng, S)) for v in valid]
    arrivals, outputs = run_stream(model, stream)

    # the sample streams over valid beats only
    lanes = [np.concatenate([lanes[i] for v, lanes in stream if v]) for i in range(4)]
    x = lanes[0] + 1j * lanes[1]
    y = lanes[2] + 1j * lanes[3]
    c_x = np.concatenate((np.zeros(2), x))[:len(x)]
    c_y = np.concatenate((np.zeros(2), y))[:len(y)]

    soft_x, soft_y = [], []
    beat = 0
    for t, v in arrivals:
        out = outputs[t + 53]
        assert out["valid"] == v
        if not v:
            continue
        for n in range(P):
            m = beat * S + 2 * n - 7
            for pol, c in ((0, c_x), (1, c_y)):
                sample = c[m] if m >= 0 else 0
                expect = (sat(2 * int(sample.real), 8), sat(2 * int(sample.imag), 8))
                assert tuple(out["soft"][pol][n]) == expect
            soft_x.append(tuple(out["soft"][0][n]))
            soft_y.append(tuple(out["soft"][1][n]))
        beat += 1

    # differential decoding over the valid symbol stream
    got_x = np.concatenate([outputs[t + 53]["bits"][0] for t, v in arrivals if v])
    got_y = np.concatenate([outputs[t + 53]["bits"][1] for t, v in arrivals if v])
    assert list(got_x) == quadrant_bits(soft_x)
    assert list(got_y) == quadrant_bits(soft_y)
    # open loop at reset: a zero word with every valid beat, 17 cycles after it
    valid_at = {t: v for t, v in arrivals}
    for t, out in outputs.items():
        assert out["ted"] == 0 and not out["irq"]
        assert out["ted_valid"] == valid_at.get(t - 17, False), t


def test_skew_swap_timing_and_fraction():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    pure_delay_setup(model)
    rng = np.random.default_rng(4)
    record = []

    def send(valid):
        if valid:
            lanes = random_lanes(rng, S, -90, 90)
            record.append((model.cycle, lanes))
            model.step(True, *lanes)
        else:
            model.step(False)

    for _ in range(10):
        send(True)

    # XI: 3 + 128/256 samples, YQ: 31 samples
    commit(model, [(nm.REG_SKEW_XI, (3 << 8) | 128), (nm.REG_SKEW_YQ, 31 << 8)])
    for _ in range(20):
        idle(model)
    t_a = model.cycle
    for i in range(200):
        send(i % 7 != 6)
    for _ in range(20):
        idle(model)

    lanes = [np.concatenate([beat[1][i] for beat in record]) for i in range(4)]

    def sample(lane, g):
        return int(lanes[lane][g]) if g >= 0 else 0

    h_frac = [24, -160, 720, 480, -40]
    swapped = 0
    for index, (t, _) in enumerate(record):
        c = model.log[t]["c"]
        new = t >= t_a + 128
        swapped += new
        for m in range(S):
            g = index * S + m
            if new:
                xi = sat((sum(h_frac[k] * sample(0, g - 3 - k) for k in range(5)) + 512) >> 10, 8)
                yq = sample(3, g - 33)
            else:
                xi = sample(0, g - 2)
                yq = sample(3, g - 2)
            assert c[0][m] == xi, (t, m)
            assert c[1][m] == sample(1, g - 2)
            assert c[2][m] == sample(2, g - 2)
            assert c[3][m] == yq, (t, m)
    assert record[10][0] == t_a and 0 < swapped < len(record) - 100


# =============================================================================
# Butterfly and tap update
# =============================================================================


def load_taps(model, taps, d):
    for f in range(4):
        for k in range(15):
            word = (int(taps[f][k][0]) & 0xFFFF) | ((int(taps[f][k][1]) & 0xFFFF) << 16)
            assert not write(model, nm.REG_LOAD_TAP + 64 * f + 4 * k, word)
    assert not write(model, nm.REG_LOAD_PHASE, d)


@pytest.mark.parametrize("P,G,B,d", [(4, 4, 4, 1), (48, 8, 8, 0), (48, 8, 8, 1)])
def test_frozen_taps_equal_convolution(P, G, B, d):
    S = 2 * P
    model = NnqModel(P=P, G=G, B=B)
    pure_delay_setup(model)
    rng = np.random.default_rng(5 + d)
    taps = rng.integers(-512, 512, (4, 15, 2))
    load_taps(model, taps, d)

    # a few beats before the load, then the load in cycle c
    stream = []
    for i in range(12):
        lanes = random_lanes(rng, S)
        model.step(True, *lanes)
        stream.append(lanes)
    c = model.cycle
    model.apb_write(nm.REG_CMD, nm.CMD_TAP_LOAD)
    for i in range(60):
        valid = i % 5 != 3
        lanes = random_lanes(rng, S)
        model.step(valid, *lanes) if valid else model.step(False)
        if valid:
            stream.append(lanes)
    for _ in range(20):
        idle(model)

    spike = np.zeros((4, 15, 2), dtype=int)
    spike[0, 7, 0] = spike[3, 7, 0] = 256
    assert np.array_equal(model.taps(c - 7)[0], spike) and model.taps(c - 7)[1] == 0
    assert np.array_equal(model.taps(c - 6)[0], taps) and model.taps(c - 6)[1] == d
    assert np.array_equal(model.taps(c + 40)[0], taps)

    # direct convolution of the delayed streams
    lanes = [np.concatenate([beat[i] for beat in stream]) for i in range(4)]
    x = np.concatenate((np.zeros(2), lanes[0] + 1j * lanes[1]))[:-2]
    y = np.concatenate((np.zeros(2), lanes[2] + 1j * lanes[3]))[:-2]
    w = taps[:, :, 0] + 1j * taps[:, :, 1]
    vx = np.convolve(x, w[0])[:len(x)] + np.convolve(y, w[1])[:len(x)]
    vy = np.convolve(x, w[2])[:len(x)] + np.convolve(y, w[3])[:len(x)]

    checked = 0
    for index, t in enumerate(sorted(model.log)):
        if t < c - 6:
            continue
        got = model.log[t]["y"]
        for n in range(P):
            m = index * S + 2 * n + d
            for pol, v in ((0, vx), (1, vy)):
                re = sat(rnd(int(round(v[m].real)), 7), 10)
                im = sat(rnd(int(round(v[m].imag)), 7), 10)
                assert (got[pol][n][0], got[pol][n][1]) == (re, im), (t, n, pol)
        checked += 1
    assert checked >= 40


def test_single_tap_update_by_hand():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, 0), LOS_OFF])
    zeros = np.zeros(S, dtype=int)
    xi = zeros.copy()
    xi[1] = 50

    # beat 0 carries one sample, beat 1 sees it at y_x[1] through tap 7
    model.step(True, xi, zeros, zeros, zeros)
    t1 = model.cycle
    for _ in range(40):
        model.step(True, zeros, zeros, zeros, zeros)

    # y = (256 * 50 + 64) >> 7 = 100, e = (100 * (8192 - 10000) + 512) >> 10 = -177
    assert tuple(model.log[t1]["y"][0][1]) == (100, 0)
    assert [tuple(v) for v in model.log[t1]["e"][0]] == [(0, 0), (-177, 0), (0, 0), (0, 0)]
    assert not model.log[t1]["e"][1].any()

    # g_xx[7] = -177 * 50 = -8850, delta = (-8850 + 32) >> 6 = -138
    acc = model.accumulators()
    expect = np.zeros((4, 15, 2), dtype=int)
    expect[0, 7, 0] = 262144 - 138
    expect[3, 7, 0] = 262144
    assert np.array_equal(acc, expect)
    assert model.taps(t1 + 15)[0][0][7][0] == 256
    assert model.taps(t1 + 16)[0][0][7][0] == 255


def test_leak_and_freeze():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_LEAK_EN), (nm.REG_STEP, (4 << 16) | (11 << 8) | 8), LOS_OFF])
    zeros = np.zeros(S, dtype=int)
    t0 = model.cycle
    for _ in range(30):
        model.step(True, zeros, zeros, zeros, zeros)
    # zero input gives zero gradients, so only the leak acts, once per valid beat
    acc = 262144
    for _ in range(30 - 23):
        acc -= acc >> 4
    assert model.accumulators()[0, 7, 0] == acc
    assert model.taps(t0 + 22)[0][0][7][0] == acc >> 10
    assert model.taps(t0 + 6)[0][0][7][0] == 256

    commit(model, [(nm.REG_CTRL, CTRL_LEAK_EN | CTRL_FREEZE)])
    for _ in range(30):
        model.step(True, zeros, zeros, zeros, zeros)
    held = model.accumulators()[0, 7, 0]
    for _ in range(30):
        model.step(True, zeros, zeros, zeros, zeros)
    assert model.accumulators()[0, 7, 0] == held


def test_snapshot_and_load_in_one_write():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    rng = np.random.default_rng(6)
    taps = rng.integers(-512, 512, (4, 15, 2))
    load_taps(model, taps, 1)
    model.apb_write(nm.REG_CMD, nm.CMD_SNAPSHOT | nm.CMD_TAP_LOAD)
    idle(model)
    assert read(model, nm.REG_SNAP_TAP + 4 * 7) == (256, False)
    assert read(model, nm.REG_SNAP_TAP + 64 * 3 + 4 * 7) == (256, False)
    assert read(model, nm.REG_SNAP_PHASE) == (0, False)

    write(model, nm.REG_CMD, nm.CMD_SNAPSHOT)
    for f in range(4):
        for k in range(15):
            word = (int(taps[f, k, 0]) & 0xFFFF) | ((int(taps[f, k, 1]) & 0xFFFF) << 16)
            assert read(model, nm.REG_SNAP_TAP + 64 * f + 4 * k) == (word, False)
    assert read(model, nm.REG_SNAP_PHASE) == (1, False)


def test_load_discards_older_updates():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, 0)])
    rng = np.random.default_rng(7)
    taps = np.zeros((4, 15, 2), dtype=int)
    taps[0, 7, 0] = taps[3, 7, 0] = 200
    load_taps(model, taps, 0)
    for _ in range(10):
        model.step(True, *random_lanes(rng, S, -40, 40))
    c = model.cycle
    model.apb_write(nm.REG_CMD, nm.CMD_TAP_LOAD)
    for _ in range(40):
        model.step(True, *random_lanes(rng, S, -40, 40))

    # loaded set in force from c - 6 until the update of beat c - 6 lands in W(c + 10)
    for t in range(c - 6, c + 10):
        assert np.array_equal(model.taps(t)[0], taps), t
    assert not np.array_equal(model.taps(c + 10)[0], taps)

# =============================================================================
# Carrier recovery against a scalar rendering of the spec
# =============================================================================

ANGLES = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]


def wrap16(x):
    return ((x + 32768) % 65536) - 32768


def ang(zr, zi):
    if zr == 0 and zi == 0:
        return 0
    if zr < 0:
        x, v, a = -zr, -zi, 32768
    else:
        x, v, a = zr, zi, 0
    for i in range(14):
        if v >= 0:
            x, v, a = x + (v >> i), v - (x >> i), a + ANGLES[i]
        else:
            x, v, a = x - (v >> i), v + (x >> i), a - ANGLES[i]
    return wrap16(a)


def rot(yr, yi, phi):
    i = ((phi + 32) >> 6) % 1024
    c = round(1023 * math.cos(2 * math.pi * i / 1024))
    s = round(1023 * math.sin(2 * math.pi * i / 1024))
    return sat(rnd(yr * c + yi * s, 10), 10), sat(rnd(yi * c - yr * s, 10), 10)


def carrier_reference(beats, P, B, freq_shift):
    """beats: list of (arrival cycle, y[2][P][2]) for valid beats, FREQ_EN always 1."""
    # gain 16 at P = 48, scaled with 48 / P to the nearest power of two
    gain = 2 ** (round(math.log2(48 / P)) + 4)
    F = (0, 0)
    F_after = []
    last = [(0, 0), (0, 0)]
    phi0 = 0
    th_prev = [0, 0]
    psi_prev = [0, 0]
    q_last = [0, 0]
    results = []
    for index, (t, y) in enumerate(beats):
        # F in force at t - 8 holds the updates of beats that arrived up to t - 32
        F_used = (0, 0)
        for (tb, value) in F_after:
            if tb <= t - 32:
                F_used = value
        dphi = ang(*F_used) >> 2

        # this beat's frequency term and update
        Fb_r = Fb_i = 0
        for pol in range(2):
            pr, pi = last[pol]
            for n in range(P):
                yr, yi = int(y[pol][n][0]), int(y[pol][n][1])
                zr, zi = yr * pr + yi * pi, yi * pr - yr * pi
                z1r, z1i = sat(rnd(zr, 6), 10), sat(rnd(zi, 6), 10)
                z2r = sat(rnd(z1r * z1r - z1i * z1i, 7), 10)
                z2i = sat(rnd(2 * z1r * z1i, 7), 10)
                Fb_r += z2r * z2r - z2i * z2i
                Fb_i += 2 * z2r * z2i
                pr, pi = yr, yi
            last[pol] = (pr, pi)
        F = (F[0] + ((gain * Fb_r - F[0]) >> freq_shift), F[1] + ((gain * Fb_i - F[1]) >> freq_shift))
        F_after.append((t, F))

        soft = [[None] * P for _ in range(2)]
        bits = [[None] * P for _ in range(2)]
        for pol in range(2):
            y1 = [rot(int(y[pol][n][0]), int(y[pol][n][1]), wrap16(phi0 + n * dphi)) for n in range(P)]
            psi = []
            for s in range(P // B):
                Vr = Vi = 0
                for n in range(s * B, (s + 1) * B):
                    r, i = y1[n]
                    v1r, v1i = sat(rnd(r * r - i * i, 6), 10), sat(rnd(2 * r * i, 6), 10)
                    Vr -= v1r * v1r - v1i * v1i
                    Vi -= 2 * v1r * v1i
                th = ang(Vr, Vi) >> 2
                diff = ((th - th_prev[pol] + 8192) % 16384) - 8192
                psi_prev[pol] = wrap16(psi_prev[pol] + diff)
                th_prev[pol] = th
                psi.append(psi_prev[pol])
            for n in range(P):
                r, i = rot(y1[n][0], y1[n][1], psi[n // B])
                soft[pol][n] = (sat(r, 8), sat(i, 8))
            bits[pol] = quadrant_bits_from(soft[pol], q_last, pol)
        phi0 = wrap16(phi0 + P * dphi)
        results.append((t, soft, bits))
    return results


def quadrant_bits_from(soft, q_last, pol):
    bits = []
    for sr, si in soft:
        q = (1 if sr < 0 else 0) if si >= 0 else (2 if sr < 0 else 3)
        bits.append([0, 1, 3, 2][(q - q_last[pol]) % 4])
        q_last[pol] = q
    return bits


@pytest.mark.parametrize("P,G,B", [(4, 4, 4), (16, 8, 8)])
def test_carrier_recovery_against_scalar_reference(P, G, B):
    S = 2 * P
    model = NnqModel(P=P, G=G, B=B)
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_FREQ_EN), (nm.REG_CR, 2)])
    rng = np.random.default_rng(8)
    arrivals = []
    outputs = {}
    for i in range(400):
        valid = (i % 37) not in (5, 6, 7) and rng.random() < 0.9
        t = model.cycle
        if valid:
            out = model.step(True, *random_lanes(rng, S))
            arrivals.append(t)
        else:
            out = model.step(False)
        outputs[t] = out
    for _ in range(60):
        t = model.cycle
        outputs[t] = model.step(False)

    beats = [(t, model.log[t]["y"]) for t in arrivals]
    reference = carrier_reference(beats, P, B, 2)
    for t, soft, bits in reference:
        out = outputs[t + 53]
        assert out["valid"]
        assert [[tuple(s) for s in pol] for pol in out["soft"]] == soft, t
        assert [list(b) for b in out["bits"]] == bits, t

# =============================================================================
# Reset
# =============================================================================


def test_reset_in_mid_traffic_matches_power_up():
    P, S = 4, 8
    rng = np.random.default_rng(9)
    traffic = [(rng.random() < 0.9, random_lanes(rng, S)) for _ in range(200)]
    early = [(rng.random() < 0.9, random_lanes(rng, S)) for _ in range(120)]

    fresh = NnqModel(P=P, G=4, B=4)
    _, expect = run_stream(fresh, traffic)

    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, 0x7F & ~CTRL_FMT), (nm.REG_CR, 1), (nm.REG_SKEW_XI, 5 << 8)])
    write(model, nm.REG_IRQ_ENABLE, 0xFF)
    run_stream(model, early)
    model.reset(hold=2)
    with pytest.raises(RuntimeError):
        model.apb_read(nm.REG_ID)
    assert not model.step(True, *traffic[0][1])["valid"]
    assert not model.step(True, *traffic[0][1])["valid"]
    assert model.apb_read(nm.REG_CTRL) == (0x70, False)
    assert model.apb_read(nm.REG_IRQ_ENABLE) == (0, False)
    _, got = run_stream(model, traffic)

    offset = min(got) - min(expect)
    for t, out in expect.items():
        other = got[t + offset]
        assert other["valid"] == out["valid"]
        if out["valid"]:
            assert np.array_equal(other["soft"], out["soft"])
            assert np.array_equal(other["bits"], out["bits"])

# =============================================================================
# Configuration sampling offsets
# =============================================================================


def test_cr_bypass_sampled_at_arrival_plus_14():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_FREQ_EN)])
    rng = np.random.default_rng(10)
    outputs = {}
    for _ in range(60):
        t = model.cycle
        outputs[t] = model.step(True, *random_lanes(rng, S))
    write(model, nm.REG_CTRL, CTRL_FREEZE | CTRL_FREQ_EN | CTRL_CR_BYPASS)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    idle(model)
    t_a = model.cycle
    for _ in range(80):
        t = model.cycle
        outputs[t] = model.step(True, *random_lanes(rng, S))

    # beats already in flight take the new value if it is active at their t + 14
    for t in sorted(model.log):
        soft = outputs.get(t + 53, {}).get("soft")
        if soft is None:
            continue
        bypass = np.array_equal(soft, np.clip(model.log[t]["y"], -128, 127))
        if t >= t_a - 13:
            assert bypass, t
        elif t in (t_a - 14, t_a - 15, t_a - 16):
            assert not bypass, t


def test_freeze_sampling_offset():
    P, S = 4, 8
    offset = getattr(nm, "OFS_TAP_CFG", nm.OFS_TAP_UPDATE)
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_CR_BYPASS), (nm.REG_STEP, (16 << 16) | (11 << 8) | 0)])
    rng = np.random.default_rng(11)
    for _ in range(40):
        model.step(True, *random_lanes(rng, S, -20, 20))
    write(model, nm.REG_CTRL, CTRL_CR_BYPASS | CTRL_FREEZE)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    idle(model)
    t_a = model.cycle
    for _ in range(40):
        model.step(True, *random_lanes(rng, S, -20, 20))

    # the last update made with FREEZE low is that of beat t_a - offset, in W(t_a - offset + 16)
    last = t_a - offset + 16
    assert not np.array_equal(model.taps(last - 1)[0], model.taps(last)[0])
    for t in range(last, t_a + 30):
        assert np.array_equal(model.taps(t)[0], model.taps(last)[0]), t


def test_fixed_gain_with_agc_off():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    # gain 2.0 from AGC_GAIN = 512
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS),
                   (nm.REG_INGEST, (512 << 16) | (12 << 8) | 10)])
    rng = np.random.default_rng(12)
    beats = []
    for _ in range(30):
        t = model.cycle
        lanes = random_lanes(rng, S)
        model.step(True, *lanes)
        beats.append((t, lanes))
    for _ in range(20):
        idle(model)

    # the activating beat reads A in cycle t_a + 2, after the force made in t_a + 1
    for t, lanes in beats:
        expect = np.clip(2 * np.array(lanes), -128, 127)
        assert np.array_equal(model.log[t]["bsamp"], expect), t
    assert list(model.gain_state) == [512 * 256] * 4

# =============================================================================
# Supervisor arithmetic
# =============================================================================

import nnq_model_sup as sup  # noqa: E402


class SupConfig:
    """Decision thresholds of the hand cases below."""

    t_corr = 128
    t_det = 16
    t_walk = 12
    norm_max = 1048576
    norm_min = 8192
    pwr_min = 4096
    lock_th = 2000000
    unlock_th = 4000000
    disp_good = (77, 94)
    disp_keep = (84, 100)


def window_of(px, py, corr=None, error=0, qx=0, qy=0, qam=False):
    corr = corr or [(0, 0)] * 5
    return {"PX": px, "PY": py, "C": corr, "E": error, "QX": qx, "QY": qy, "qam": qam}


def test_normalization_shift_by_hand():
    # largest magnitudes of 15 bits stay, 16 bits lose one, 41 bits lose 26
    assert sup.norm_shift([32767, -3]) == 0
    assert sup.norm_shift([-32768, 5]) == 1
    assert sup.norm_shift([1 << 40, 1]) == 26
    assert sup.norm_shift([0, 0]) == 0
    # the shift is arithmetic: -5 >>> 1 = -3
    assert sup.normalize([-5, 40000]) == ([-3, 20000], 1)


def test_correlation_test_on_shifted_values():
    # PX = PY = 131071 and C_0 = 92680 are 17 bits, so s = 2 and the test is
    # 256 * 23170^2 = 137433318400 > 128 * 32767^2 = 137430564992: singular,
    # where the unshifted values (2198933094400 < 2198989701248) are not
    taps = {"NRM": 131072, "DET": (65536, 0), "S0": 131072, "S1": 0}
    corr = [(0, 0), (0, 0), (92680, 0), (0, 0), (0, 0)]
    cond = sup.conditions(window_of(131071, 131071, corr), taps, SupConfig, 7)
    assert cond["corr_shift"] == 2 and cond["corr"] and cond["singular"]

    # one less in C_0 gives 23169 after the shift, below the threshold
    corr[2] = (92676, 0)
    cond = sup.conditions(window_of(131071, 131071, corr), taps, SupConfig, 7)
    assert not cond["corr"] and not cond["singular"]

    # a negative lag term counts the same, floor shift included
    corr[2] = (0, 0)
    corr[0] = (0, -92680)
    assert sup.conditions(window_of(131071, 131071, corr), taps, SupConfig, 7)["corr"]


def test_determinant_test_on_shifted_values():
    # DET = 16384, NRM = 65536: L = 17, s = 2, 256 * 4096^2 = 2^32 against
    # T_DET * 16384^2, equal at 16 and below at 17
    taps = {"NRM": 65536, "DET": (16384, 0), "S0": 65536, "S1": 0}
    cond = sup.conditions(window_of(1 << 20, 1 << 20), taps, SupConfig, 7)
    assert cond["det_shift"] == 2 and not cond["det"]

    class Higher(SupConfig):
        t_det = 17
    assert sup.conditions(window_of(1 << 20, 1 << 20), taps, Higher, 7)["det"]


def test_quiet_good_bad_and_walked_by_hand():
    taps = {"NRM": 131072, "DET": (65536, 0), "S0": 131072, "S1": 0}
    # PX >>> 7 = 4095 is quiet, 4096 is not
    cond = sup.conditions(window_of(4095 * 128 + 127, 1 << 30, error=10), taps, SupConfig, 7)
    assert cond["quiet"] and cond["bad"] and not cond["good"]
    cond = sup.conditions(window_of(4096 * 128, 1 << 30, error=1999999), taps, SupConfig, 7)
    assert not cond["quiet"] and cond["good"] and not cond["bad"]
    cond = sup.conditions(window_of(4096 * 128, 1 << 30, error=2000000), taps, SupConfig, 7)
    assert not cond["good"] and not cond["bad"]
    cond = sup.conditions(window_of(4096 * 128, 1 << 30, error=4000000), taps, SupConfig, 7)
    assert cond["bad"]

    # 16 |S1| > 12 S0: 16 * 98304 > 12 * 131072 is false, one more is true
    taps["S1"] = -98304
    assert not sup.conditions(window_of(1 << 30, 1 << 30), taps, SupConfig, 7)["walked"]
    taps["S1"] = -98305
    assert sup.conditions(window_of(1 << 30, 1 << 30), taps, SupConfig, 7)["walked"]

    # divergence bounds are strict
    for nrm, diverged in ((8192, False), (8191, True), (1048576, False), (1048577, True)):
        taps["NRM"] = nrm
        assert sup.conditions(window_of(1 << 30, 1 << 30), taps, SupConfig, 7)["diverged"] == diverged


def test_dispersion_test_by_hand():
    # With W = 7 and G = 8, p = 56000 is 16 bits, so s = 1, p' = 28000 and the
    # numerator is (q << 19) >> 2. The limits are 77 and 84 for QPSK, and 94
    # and 100 for a window with 16QAM beats.
    taps = {"NRM": 131072, "DET": (65536, 0), "S0": 131072, "S1": 0}
    den = 28000 * 28000
    for limit, qam, key in ((77, False, "mixed"), (84, False, "mixed_keep"),
                            (94, True, "mixed"), (100, True, "mixed_keep")):
        q = (limit * den) >> 17
        below = window_of(56000 * 128, 56000 * 128, qx=q * 128, qy=0, qam=qam)
        above = window_of(56000 * 128, 56000 * 128, qx=(q + 1) * 128, qy=0, qam=qam)
        assert not sup.conditions(below, taps, SupConfig, 7)[key]
        assert sup.conditions(above, taps, SupConfig, 7)[key]
        assert sup.dispersion_count((q + 1) * 128, 56000 * 128, 7, 8) == limit + 1

    # a window with no output power is not mixed, one with power and no
    # squared power counts no threshold
    assert sup.dispersion_count(0, 0, 7, 8) == 0
    assert sup.dispersion_count(128, 0, 7, 8) == 256
    assert sup.dispersion_count(0, 56000 * 128, 7, 8) == 0

    # a mixed window is neither good nor kept in lock at the keep limit
    q = (84 * den) >> 17
    cond = sup.conditions(window_of(56000 * 128, 56000 * 128, qx=(q + 1) * 128, error=10),
                          taps, SupConfig, 7)
    assert cond["mixed"] and cond["mixed_keep"] and cond["bad"] and not cond["good"]


def test_dispersion_limits_programmed():
    # DISP_LIM reaches the test through the commit, one byte per limit
    model = NnqModel(P=4, G=4, B=4)
    assert model.config.disp_good == (77, 94) and model.config.disp_keep == (84, 100)
    model.apb_write(nm.REG_DISP_LIM, (120 << 24) | (110 << 16) | (90 << 8) | 70)
    assert model.apb_read(nm.REG_DISP_LIM) == ((120 << 24) | (110 << 16) | (90 << 8) | 70, False)
    assert model.config.disp_good == (77, 94)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    model.step(False)
    model.step(True, *[np.zeros(8, dtype=np.int64)] * 4)
    assert model.config.disp_good == (70, 110) and model.config.disp_keep == (90, 120)

    class Moved(SupConfig):
        disp_good = (70, 110)
        disp_keep = (90, 120)

    # the same windows as above, on both sides of the moved limits
    taps = {"NRM": 131072, "DET": (65536, 0), "S0": 131072, "S1": 0}
    den = 28000 * 28000
    for limit, qam, key in ((70, False, "mixed"), (90, False, "mixed_keep"),
                            (110, True, "mixed"), (120, True, "mixed_keep")):
        q = (limit * den) >> 17
        below = window_of(56000 * 128, 56000 * 128, qx=q * 128, qam=qam)
        above = window_of(56000 * 128, 56000 * 128, qx=(q + 1) * 128, qam=qam)
        assert not sup.conditions(below, taps, Moved, 7)[key]
        assert sup.conditions(above, taps, Moved, 7)[key]


def test_reversal_point_for_centroids():
    # r is twice the centroid rounded half up, limited to 12 to 16
    expect = {60: 12, 61: 12, 62: 12, 63: 13, 64: 13, 65: 13, 66: 13, 67: 13,
              68: 14, 69: 14, 70: 14, 71: 14, 72: 14, 73: 15, 74: 15, 75: 15,
              76: 15, 77: 15, 78: 16, 79: 16, 80: 16, 81: 16, 82: 16, 83: 16, 84: 16}
    for tenths, r in expect.items():
        assert sup.rebuild_point(10, tenths) == r, tenths
    # the half-way points 6.25, 6.75, 7.25 and 7.75 round up
    assert [sup.rebuild_point(4, x) for x in (25, 27, 29, 31)] == [13, 14, 15, 16]
    assert [sup.rebuild_point(4, x) for x in (24, 26, 28, 30)] == [12, 13, 14, 15]
    assert sup.rebuild_point(0, 0) == 14

    # from taps: equal energy on taps 6 and 7 of wxx is a centroid of 6.5
    taps = np.zeros((4, 15, 2), dtype=int)
    taps[0, 6, 0] = taps[0, 7, 1] = 100
    metrics = sup.tap_metrics(taps)
    # the smoothed taps are 100, 200, 100 on 5 to 7 and 100j, 200j, 100j on 6 to 8
    assert (metrics["SX0"], metrics["SX1"]) == (120000, 780000)
    assert sup.rebuild_point(metrics["SX0"], metrics["SX1"]) == 13


def test_tap_metrics_by_hand():
    taps = np.zeros((4, 15, 2), dtype=int)
    taps[0, 7] = (200, 10)
    taps[1, 6] = (0, -50)
    taps[2, 8] = (30, 40)
    taps[3, 7] = (256, 0)
    m = sup.tap_metrics(taps)
    assert m["H"] == [(200, 10), (0, -50), (30, 40), (256, 0)]
    # (200 + 10j)(256) - (-50j)(30 + 40j) = 51200 + 2560j - (2000 - 1500j)
    assert m["DET"] == (49200, 4060)
    assert m["NRM"] == 40100 + 2500 + 2500 + 65536
    # the [1 2 1] response of a lone tap holds 1 + 4 + 1 times its energy
    assert m["S0"] == 6 * m["NRM"]
    assert m["S1"] == -6 * 2500 + 6 * 2500
    assert (m["SX0"], m["SX1"]) == (6 * 42600, 6 * (7 * 40100 + 6 * 2500))


def test_walk_centroid_on_the_band_response():
    # taps 3 and 4 of wxx at (100, -100) give b = 100, 100, -100, -100 on 2 to 5
    taps = np.zeros((4, 15, 2), dtype=int)
    taps[0, 3, 0] = 100
    taps[0, 4, 0] = -100
    m = sup.tap_metrics(taps)
    assert (m["S0"], m["S1"]) == (40000, (-5 - 4 - 3 - 2) * 10000)

    # a band-edge ripple -50, 100, -50 on 6 to 8 leaves b = -50, 0, 100, 0, -50,
    # centered, where a spike of the same energy two taps up walks by two
    taps = np.zeros((4, 15, 2), dtype=int)
    taps[1, 6:9, 1] = (-50, 100, -50)
    taps[1, 9, 0] = 100
    m = sup.tap_metrics(taps)
    assert m["NRM"] == 25000
    assert m["S0"] == 2500 + 10000 + 2500 + 10000 + 40000 + 10000
    assert m["S1"] == (-2 * 2500 + 2 * 2500) + (1 * 10000 + 2 * 40000 + 3 * 10000)

    # the edge taps use zeros outside 0 to 14
    taps = np.zeros((4, 15, 2), dtype=int)
    taps[3, 14, 1] = -20
    m = sup.tap_metrics(taps)
    assert (m["S0"], m["S1"]) == (400 + 1600, 6 * 400 + 7 * 1600)


def test_rebuild_and_recenter_on_accumulators():
    acc = np.zeros((4, 15, 2), dtype=np.int64)
    acc[0, 5] = (1000, -(1 << 19))
    acc[0, 6] = (7, 8)
    acc[1, 6] = (-(1 << 19), 3)
    acc[1, 14] = (11, 12)
    acc[2, 0] = (99, 99)
    acc[3, 3] = (98, 98)

    # r = 12: wyy[k] = conj(wxx[12 - k]), wyx[k] = -conj(wxy[12 - k]), with saturation
    out = sup.rebuild(acc, 12)
    yy = np.zeros((15, 2), dtype=np.int64)
    yy[7] = (1000, (1 << 19) - 1)
    yy[6] = (7, -8)
    yx = np.zeros((15, 2), dtype=np.int64)
    yx[6] = ((1 << 19) - 1, 3)
    assert np.array_equal(out[3], yy)
    assert np.array_equal(out[2], yx)
    assert np.array_equal(out[:2], acc[:2])

    # r = 16 reaches wxy[14] from wyx[2]
    assert tuple(sup.rebuild(acc, 16)[2, 2]) == (-11, 12)

    # a shift down from d = 0 wraps to d = 1 and skips
    down, d, slip = sup.recenter(acc, 0, True)
    assert (d, slip) == (1, sup.SLIP_SKIP)
    assert tuple(down[0, 4]) == (1000, -(1 << 19)) and tuple(down[1, 13]) == (11, 12)
    assert not down[:, 14].any() and tuple(down[2, 0]) == (0, 0)
    assert sup.recenter(acc, 1, True)[1:] == (0, sup.SLIP_NONE)

    # a shift up from d = 1 wraps to d = 0 and repeats
    up, d, slip = sup.recenter(acc, 1, False)
    assert (d, slip) == (0, sup.SLIP_REPEAT)
    assert tuple(up[2, 1]) == (99, 99) and not up[:, 0].any()
    assert sup.recenter(acc, 0, False)[1:] == (1, sup.SLIP_NONE)

# =============================================================================
# 16QAM phase search and inner bits
# =============================================================================


def spec_nearest(x, qs):
    points = [-3 * qs, -qs, qs, 3 * qs]
    best = None
    for p in points:
        if best is None or abs(x - p) < abs(x - best) or (abs(x - p) == abs(x - best) and p > best):
            best = p
    return best


def spec_level(x, qs):
    """Index of the point that spec_nearest picks, by the compares of the rule."""
    return 3 if x >= 2 * qs else 1 if x >= 0 else -1 if x >= -2 * qs else -3


def spec_refine(x, v, a):
    """Iterations 3 to 8 of the angle recipe from a, no fold, v = 0 holds."""
    for i in range(3, 9):
        step = round(65536 * math.atan(2.0 ** -i) / (2 * math.pi))
        if v > 0:
            x, v, a = x + (v >> i), v - (x >> i), a + step
        elif v < 0:
            x, v, a = x - (v >> i), v + (x >> i), a - step
    return a


def spec_wrapq(x):
    return ((x + 8192) % 16384) - 8192


def spec_search(y1, qs):
    """th of one sub-block [(re, im)] by the literal search and refinement."""
    best = None
    for i in range(16):
        ph = (i - 8) * 1024
        total = 0
        corr = 0
        for yr, yi in y1:
            ur, ui = rot(yr, yi, ph)
            total += (2 * ur - spec_nearest(2 * ur, qs)) ** 2 + (2 * ui - spec_nearest(2 * ui, qs)) ** 2
            corr += complex(ur, ui) * complex(spec_level(2 * ur, qs), -spec_level(2 * ui, qs))
        if best is None or total < best[0]:
            best = (total, ph, corr)
    _, ph, corr = best
    return spec_wrapq(spec_refine(int(corr.real), int(corr.imag), ph))


def no_history():
    return np.zeros((3, 16, 2, 0), dtype=np.int64)


def test_nearest_level_ties():
    qs = 57
    got = [int(nm.nearest_level(np.int64(x), qs)) for x in (114, 113, 0, -1, -114, -115, 500, -500)]
    assert got == [171, 57, 57, -57, -57, -171, 171, -171]
    for x in range(-300, 300):
        assert int(nm.nearest_level(np.int64(x), 40)) == spec_nearest(x, 40)


def test_search_exact_on_rotated_16qam():
    qs = 60
    levels = [-90, -30, 30, 90]
    rng = np.random.default_rng(20)
    for i0 in range(16):
        for turns in range(4):
            ph = (i0 - 8) * 1024
            angle_rad = 2 * math.pi * (ph + 16384 * turns) / 65536
            points = rng.choice(levels, (2, 8)) + 1j * rng.choice(levels, (2, 8))
            turned = points * np.exp(1j * angle_rad)
            y1r = np.round(turned.real).astype(np.int64)
            y1i = np.round(turned.imag).astype(np.int64)
            theta = nm.search_window(no_history(), nm.search_costs(y1r, y1i, 8, qs))
            # the refinement ends within its last step of the rounded points' phase
            assert all(abs(nm.wrap_quarter(t - ph)) <= 41 + 16 for t in theta), (i0, turns, theta)


def test_search_against_literal_rendering():
    rng = np.random.default_rng(21)
    B = 4
    for qs in (0, 20, 57, 255):
        y1r = rng.integers(-512, 512, (2, 8))
        y1i = rng.integers(-512, 512, (2, 8))
        y1r[1, 4:] = 0
        y1i[1, 4:] = 0
        theta = nm.search_window(no_history(), nm.search_costs(y1r, y1i, B, qs))
        for pol in range(2):
            for s in range(2):
                block = [(int(y1r[pol, n]), int(y1i[pol, n])) for n in range(s * B, (s + 1) * B)]
                assert theta[pol, s] == spec_search(block, qs), (qs, pol, s)
    # an all-zero sub-block ties on every phase, takes the lowest, and its
    # zero correlation leaves the test phase
    assert spec_search([(0, 0)] * 4, 57) == -8192
    zero = nm.search_window(no_history(), nm.search_costs(np.zeros((2, 4), dtype=np.int64),
                                                          np.zeros((2, 4), dtype=np.int64), 4, 57))
    assert zero.tolist() == [[-8192], [-8192]]


def send_symbols(model, symbols):
    """Pure-delay beats whose sample pairs both carry the given symbol halves."""
    S = model.S
    lanes = np.zeros((4, S), dtype=np.int64)
    lanes[0] = np.repeat([s[0] for s in symbols[0]], 2)
    lanes[1] = np.repeat([s[1] for s in symbols[0]], 2)
    lanes[2] = np.repeat([s[0] for s in symbols[1]], 2)
    lanes[3] = np.repeat([s[1] for s in symbols[1]], 2)
    t = model.cycle
    model.step(True, *lanes)
    return t


def test_inner_bits_under_quarter_turns():
    P = 8
    model = NnqModel(P=P, G=8, B=8)
    qs = 40
    commit(model, [(nm.REG_CTRL, CTRL_FMT | CTRL_FREEZE | CTRL_CR_BYPASS),
                   (nm.REG_CR, (qs << 8) | 4), (nm.REG_SUP_CTRL, 0x7)])

    # soft = 2c, so c = (30, 10) is the point (60, 20): outer real, inner imaginary.
    # (60, -20) sits in quadrant 3 and turns to (20, 60) in quadrant 0.
    base = [(30, 10), (10, 30), (30, 30), (10, 10), (20, 20), (19, 19), (30, -10), (-10, 30)]
    labels = [0b10, 0b01, 0b11, 0b00, 0b11, 0b00, 0b01, 0b10]
    turns = [lambda s: s, lambda s: (-s[1], s[0]), lambda s: (-s[0], -s[1]), lambda s: (s[1], -s[0])]
    sent = []
    for turn in turns:
        for _ in range(3):
            symbols = [[turn(s) for s in base], [turn(s) for s in base[::-1]]]
            sent.append(send_symbols(model, symbols))
    for _ in range(60):
        idle(model)

    # output n carries sample 2n - 9 of the lane, the symbol n - 5 of the stream
    for t in sent[1:]:
        bits = model.log[t]["bits"]
        for n in range(P):
            k = (n - 5) % P
            assert bits[0][n] >> 2 == labels[k], (t, n)
            assert bits[1][n] >> 2 == labels[P - 1 - k], (t, n)


def test_qam_scale_sampled_at_arrival_plus_50():
    P = 8
    model = NnqModel(P=P, G=8, B=8)
    commit(model, [(nm.REG_CTRL, CTRL_FMT | CTRL_FREEZE | CTRL_CR_BYPASS),
                   (nm.REG_CR, (40 << 8) | 4), (nm.REG_SUP_CTRL, 0x7)])
    sent = [send_symbols(model, [[(25, 25)] * P] * 2) for _ in range(60)]
    commit(model, [(nm.REG_CR, (60 << 8) | 4)])
    t_a = model.cycle
    sent += [send_symbols(model, [[(25, 25)] * P] * 2) for _ in range(70)]
    for _ in range(60):
        idle(model)

    # the next beat activates the commit, so beats from t_a - 49 see 60
    assert sent[60] == t_a
    for t in sent[2:]:
        inner = model.log[t]["bits"][0][5] >> 2
        assert inner == (0 if t >= t_a - 49 else 3), t

# =============================================================================
# Supervisor timing
# =============================================================================

SPIKE = np.zeros((4, 15, 2), dtype=np.int64)
SPIKE[0, 7, 0] = SPIKE[3, 7, 0] = 256


def supervisor_setup(model, ctrl=CTRL_FREEZE | CTRL_CR_BYPASS, sup_ctrl=0x16, extra=()):
    """Window of 64 beats, no quiet windows, lock after one good window."""
    commit(model, [(nm.REG_CTRL, ctrl), (nm.REG_SUP_CTRL, (1 << 8) | sup_ctrl),
                   (nm.REG_PWR_MIN, 0), (nm.REG_LOCK_TH, 0xFFFFFFFF),
                   (nm.REG_UNLOCK_TH, 0xFFFFFFFF), LOS_OFF] + list(extra))


def run_beats(model, count, rng, spread=60, modulus=False):
    """Beats of random samples, or of constant-modulus samples, which pass the
    dispersion test."""
    arrivals = []
    for _ in range(count):
        arrivals.append(model.cycle)
        if modulus:
            model.step(True, *[rng.choice((-spread, spread), model.S) for _ in range(4)])
        else:
            model.step(True, *random_lanes(rng, model.S, -spread, spread))
    return arrivals


def issue(model, addr, data):
    """A write that completes in the current cycle; returns that cycle."""
    c = model.cycle
    assert not model.apb_write(addr, data)
    return c


def test_rebuild_of_singular_bank_by_hand():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model)
    rng = np.random.default_rng(30)

    # both rows equal: wyx = wxx and wyy = wxy, centroid of the smoothed X
    # taps 3037800 / 481800 = 6.31, so r = 13
    taps = np.zeros((4, 15, 2), dtype=np.int64)
    taps[0, 6] = (200, 10)
    taps[0, 7] = (100, -20)
    taps[1, 6] = (0, 50)
    taps[1, 7] = (-30, 0)
    taps[2] = taps[0]
    taps[3] = taps[1]
    load_taps(model, taps, 1)
    run_beats(model, 20, rng)
    c = issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    arrivals = run_beats(model, 150, rng)

    # window from the beat of c - 6, its 64th beat arrives at c + 57
    assert model.actions[0] == {"cycle": c + 1, "kind": "load", "d": 1}
    first = [d for d in model.decisions if "aborted_in" not in d][0]
    assert (first["first_beat"], first["last_beat"]) == (c - 6, c + 57)
    assert first["window_end"] == c + 77 and first["cycle"] == c + 121
    assert first["conditions"]["singular"] and first["DET"] == (0, 0)
    assert (first["SX0"], first["SX1"], first["r"]) == (481800, 3037800, 13)

    a = c + 122
    assert model.actions[1] == {"cycle": a, "kind": "rebuild", "r": 13, "d": 1}
    expect = taps.copy()
    expect[2] = 0
    expect[3] = 0
    expect[3, 6] = (100, 20)
    expect[3, 7] = (200, -10)
    expect[2, 6] = (30, 0)
    expect[2, 7] = (0, 50)
    assert np.array_equal(model.taps(a - 8)[0], taps)
    assert np.array_equal(model.taps(a - 7)[0], expect) and model.taps(a - 7)[1] == 1
    assert model.state_at(a - 1) == (sup.ACQUIRE, 0)
    assert model.state_at(a) == (sup.REBUILD, 0)
    assert model.state_at(a + 1) == (sup.ACQUIRE, 0)
    assert arrivals[-1] > a + 2

    # the event is counted from the cycle after its pulse
    assert model.apb_read(nm.REG_CNT_REBUILD) == (1, False)
    assert model.apb_read(nm.REG_IRQ_RAW) == (1 << sup.EVT_REBUILD, False)


def test_recenter_slip_and_nco_phase():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, ctrl=CTRL_FREEZE | CTRL_FREQ_EN, extra=[(nm.REG_CR, (57 << 8) | 1)])
    rng = np.random.default_rng(31)

    # both main taps at 9: S1 = 2 S0 walks down, d = 0 wraps to 1
    taps = np.zeros((4, 15, 2), dtype=np.int64)
    taps[0, 9, 0] = taps[3, 9, 0] = 256
    load_taps(model, taps, 0)
    c = issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    arrivals = []
    for i in range(200):
        if i % 9 == 4:
            idle(model)
        else:
            arrivals += run_beats(model, 1, rng)
    for _ in range(60):
        idle(model)

    action = model.actions[1]
    a = action["cycle"]
    assert action["kind"] == "recenter" and action["down"] and action["slip"] == sup.SLIP_SKIP
    expect = np.zeros((4, 15, 2), dtype=np.int64)
    expect[0, 8, 0] = expect[3, 8, 0] = 256
    assert np.array_equal(model.taps(a - 7)[0], expect) and model.taps(a - 7)[1] == 1
    assert model.state_at(a) == (sup.RECENTER, 0)

    # the slip marks the first valid beat at or after a - 7
    slipped = [t for t in arrivals if model.log[t]["slip"] != sup.SLIP_NONE]
    first = min(t for t in arrivals if t >= a - 7)
    assert slipped == [first]
    assert model.log[first]["slip"] == sup.SLIP_SKIP

    # the output skips one symbol: sample 2n - 9 before, 2n - 7 after
    stream = np.concatenate([model.log[t]["c"][0] for t in arrivals])
    for index, t in enumerate(arrivals):
        if index < 8:
            continue
        shift = 7 if t >= first else 9
        for n in range(P):
            sample = stream[index * 2 * P + 2 * n - shift]
            assert model.log[t]["y"][0][n][0] == 2 * sample, (t, n)

    # phase base: P increments per beat, P + 1 on the skip beat
    phi0 = 0
    for t in arrivals:
        entry = model.log[t]
        assert entry["phi0"] == phi0, t
        step = P + (1 if entry["slip"] == sup.SLIP_SKIP else 0)
        phi0 = wrap16(phi0 + step * int(entry["dphi"]))
    entry = model.log[first]
    assert entry["dphi"] != 0

    # symbol phases of the skip beat start one symbol on
    out = None
    for t in arrivals:
        if t == first:
            out = model.log[t]
    for n in range(P):
        phi = wrap16(out["phi0"] + (n + 1) * int(out["dphi"]))
        r1, i1 = rot(int(out["y"][0][n][0]), int(out["y"][0][n][1]), phi)
        r2, i2 = rot(r1, i1, int(out["psi"][0][0]))
        assert tuple(out["soft"][0][n]) == (sat(r2, 8), sat(i2, 8)), n


def test_window_abort_after_software_load():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x06)
    rng = np.random.default_rng(32)
    load_taps(model, SPIKE, 0)
    t0 = model.cycle
    run_beats(model, 200, rng, modulus=True)

    # without AUTO_EN the first good window locks: decision at t0 + 63 + 64
    first = model.decisions[0]
    assert (first["first_beat"], first["cycle"]) == (t0, t0 + 127) and first["enter"]
    assert model.state_at(t0 + 127) == (sup.ACQUIRE, 0)
    assert model.state_at(t0 + 128) == (sup.TRACK, 1)
    assert [d["cycle"] for d in model.decisions] == [t0 + 127, t0 + 191]

    # a load made in c + 1 aborts the decision due at c + 30 and clears lock
    c = model.cycle
    while (c + 1 - t0) % 64 != 34:
        run_beats(model, 1, rng, modulus=True)
        c = model.cycle
    issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    run_beats(model, 200, rng, modulus=True)
    aborted = [d for d in model.decisions if "aborted_in" in d]
    assert [(d["cycle"], d["aborted_in"]) for d in aborted] == [(c + 30, c + 1)]
    assert model.state_at(c + 1) == (sup.ACQUIRE, 0) and model.state_at(c) == (sup.TRACK, 1)
    after = [d for d in model.decisions if d.get("cycle", 0) > c + 30]
    assert (after[0]["first_beat"], after[0]["last_beat"], after[0]["cycle"]) == (c - 6, c + 57, c + 121)
    assert model.apb_read(nm.REG_CNT_LOCK)[0] == 2
    assert model.apb_read(nm.REG_CNT_UNLOCK)[0] == 1
    assert model.apb_read(nm.REG_STATUS) == ((1 << 1) | (sup.TRACK << 4), False)


def test_window_skips_gap_and_uses_beats_counted():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x06)
    rng = np.random.default_rng(33)
    arrivals = []
    for i in range(300):
        if i % 3 == 1:
            idle(model)
        else:
            arrivals += run_beats(model, 1, rng)
    first = model.decisions[0]
    assert first["first_beat"] == arrivals[0] and first["last_beat"] == arrivals[63]
    assert first["window_end"] == arrivals[63] + 20 and first["cycle"] == arrivals[63] + 64
    second = model.decisions[1]
    assert second["first_beat"] == arrivals[64] and second["last_beat"] == arrivals[127]

    # E is the window's error power sum shifted by W
    powers = sum(int(model.log[t]["errpow"]) for t in arrivals[:64])
    assert first["E"] == powers >> 6
    assert model.apb_read(nm.REG_SUP_ERR)[0] == model.decisions[-1]["E"]


def window_log(model, arrivals):
    """Error power sum of the beats that arrived in the given cycles."""
    return sum(int(model.log[t]["errpow"]) for t in arrivals)


def test_window_keeps_its_length_when_lowered():
    # WIN_LOG2 lowered from 7 to 6 after 100 beats: the open window still
    # closes with its 128th beat, E and the means shift by 7, and the next
    # window has 64 beats
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x07)
    rng = np.random.default_rng(35)
    arrivals = run_beats(model, 100, rng)
    issue(model, nm.REG_SUP_CTRL, (1 << 8) | 0x06)
    arrivals += run_beats(model, 1, rng)
    issue(model, nm.REG_CMD, nm.CMD_COMMIT)
    arrivals += run_beats(model, 300, rng)
    assert model.config.win_log2 == 6
    first, second, third = model.decisions[:3]
    assert (first["first_beat"], first["last_beat"]) == (arrivals[0], arrivals[127])
    assert first["win_log2"] == 7 and first["E"] == window_log(model, arrivals[:128]) >> 7
    assert first["cycle"] == arrivals[127] + 64
    assert (second["first_beat"], second["last_beat"], second["win_log2"]) == (arrivals[128], arrivals[191], 6)
    assert second["E"] == window_log(model, arrivals[128:192]) >> 6
    assert (third["first_beat"], third["last_beat"]) == (arrivals[192], arrivals[255])


def test_window_keeps_its_length_when_raised():
    # WIN_LOG2 raised from 6 to 7 in mid-window: the open window closes with
    # its 64th beat, and the next one takes 128
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x06)
    rng = np.random.default_rng(36)
    arrivals = run_beats(model, 30, rng)
    issue(model, nm.REG_SUP_CTRL, (1 << 8) | 0x07)
    arrivals += run_beats(model, 1, rng)
    issue(model, nm.REG_CMD, nm.CMD_COMMIT)
    arrivals += run_beats(model, 300, rng)
    first, second = model.decisions[:2]
    assert (first["first_beat"], first["last_beat"], first["win_log2"]) == (arrivals[0], arrivals[63], 6)
    assert first["E"] == window_log(model, arrivals[:64]) >> 6
    assert (second["first_beat"], second["last_beat"], second["win_log2"]) == (arrivals[64], arrivals[191], 7)
    assert second["E"] == window_log(model, arrivals[64:192]) >> 7


@pytest.mark.parametrize("lead, takes_new", [(18, True), (19, False)])
def test_window_length_taken_with_its_first_beat(lead, takes_new):
    # the second window's first beat b is counted in t_b + 20; a commit
    # completed in t_b + 18 is active from t_b + 20 and sets that window's W,
    # one completed in t_b + 19 is active from t_b + 21 and waits a window
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x06)
    rng = np.random.default_rng(37)
    arrivals = run_beats(model, 70, rng)
    issue(model, nm.REG_SUP_CTRL, (1 << 8) | 0x07)
    arrivals += run_beats(model, 1, rng)
    first_of_second = arrivals[64]
    while model.cycle < first_of_second + lead:
        arrivals += run_beats(model, 1, rng)
    issue(model, nm.REG_CMD, nm.CMD_COMMIT)
    arrivals += run_beats(model, 400, rng)
    windows = [(d["first_beat"], d["last_beat"], d["win_log2"]) for d in model.decisions[:3]]
    if takes_new:
        assert windows[:2] == [(arrivals[0], arrivals[63], 6), (arrivals[64], arrivals[191], 7)]
    else:
        assert windows == [(arrivals[0], arrivals[63], 6), (arrivals[64], arrivals[127], 6),
                           (arrivals[128], arrivals[255], 7)]


def test_window_after_abort_takes_length_of_its_first_beat():
    # a tap load aborts the window; the next one starts with the beat of
    # c - 6 and takes the W active when that beat is counted
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x07)
    rng = np.random.default_rng(38)
    load_taps(model, SPIKE, 0)
    run_beats(model, 40, rng)
    issue(model, nm.REG_SUP_CTRL, (1 << 8) | 0x06)
    run_beats(model, 1, rng)
    issue(model, nm.REG_CMD, nm.CMD_COMMIT)
    run_beats(model, 30, rng)
    c = issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    arrivals = run_beats(model, 200, rng)
    aborted = [d for d in model.decisions if "aborted_in" in d]
    assert aborted == []
    first = model.decisions[0]
    assert first["first_beat"] == c - 6 and first["win_log2"] == 6
    assert first["last_beat"] == arrivals[63 - 6]


def freq_term(y, last):
    """F_b of one beat from its symbols and y[-1] of both polarizations."""
    y = np.asarray(y, dtype=np.int64)
    total = [0, 0]
    for pol in range(2):
        prev = (0, 0) if last is None else tuple(int(v) for v in last[pol])
        for yr, yi in y[pol].tolist():
            zr = sat(rnd(yr * prev[0] + yi * prev[1], 6), 10)
            zi = sat(rnd(yi * prev[0] - yr * prev[1], 6), 10)
            z2r = sat(rnd(zr * zr - zi * zi, 7), 10)
            z2i = sat(rnd(2 * zr * zi, 7), 10)
            total[0] += z2r * z2r - z2i * z2i
            total[1] += 2 * z2r * z2i
            prev = (yr, yi)
    return np.array(total)


def test_restart_command_timing_and_priority():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, ctrl=CTRL_FREQ_EN, sup_ctrl=0x16, extra=[(nm.REG_CR, (57 << 8) | 1)])
    write(model, nm.REG_IRQ_ENABLE, 0xFF)
    rng = np.random.default_rng(34)

    # a singular bank asks for a rebuild in the cycle after its decision
    taps = SPIKE.copy()
    taps[2] = taps[0]
    taps[3] = taps[1]
    load_taps(model, taps, 0)
    c0 = issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    run_beats(model, 20, rng)

    # the window starts with the beat of c0, the first valid one after c0 - 7
    decision = c0 + 127
    while model.cycle < decision:
        run_beats(model, 1, rng)

    # RESTART completes in the decision cycle, so the restart wins in c + 1
    c = issue(model, nm.REG_CMD, nm.CMD_RESTART | nm.CMD_TAP_LOAD)
    assert c == decision
    outputs = {}
    for _ in range(60):
        t = model.cycle
        outputs[t] = model.step(True, *random_lanes(rng, model.S, -60, 60))
    assert model.decisions[-1]["action"] == ("rebuild", 14) and not model.decisions[-1]["made"]
    assert model.actions[-1] == {"cycle": c + 1, "kind": "restart", "event": sup.EVT_RESTART_SW, "d": 0}
    assert model.state_at(c + 1) == (sup.RESTART, 0) and model.state_at(c + 2) == (sup.ACQUIRE, 0)

    # W from c - 6 is the spike until the first kept update lands in W(c + 10)
    assert not np.array_equal(model.taps(c - 7)[0], SPIKE)
    for t in range(c - 6, c + 10):
        assert np.array_equal(model.taps(t)[0], SPIKE), t
    assert not np.array_equal(model.taps(c + 10)[0], SPIKE)

    # carrier state cleared at the end of a = c + 1, each state in its own cycle:
    # phi0 from the beat of a - 15, the unwrap state from the beat of a - 41
    run_beats(model, 30, rng)
    a = c + 1
    assert model.log[a - 15]["phi0"] == 0
    assert model.log[a - 16]["phi0"] != 0 or model.log[a - 16]["dphi"] == 0
    entry = model.log[a - 41]
    assert list(entry["psi"][:, 0]) == list(entry["theta"][:, 0])
    before, entry = model.log[a - 43], model.log[a - 42]
    for pol in range(2):
        step = nm.wrap_quarter(int(entry["theta"][pol, 0]) - int(before["theta"][pol, -1]))
        assert entry["psi"][pol, 0] == wrap16(int(before["psi"][pol, -1]) + step)

    # y[-1] from the beat of a - 14, F from the update of a - 22
    assert np.array_equal(model.log[a - 14]["freq_term"], freq_term(model.log[a - 14]["y"], None))
    before, entry = model.log[a - 16], model.log[a - 15]
    assert np.array_equal(entry["freq_term"], freq_term(entry["y"], before["y"][:, -1]))

    # event pulse in c + 1, IRQ_RAW and counter from c + 2, irq_o with them
    assert not outputs[c + 1]["irq"] and outputs[c + 2]["irq"]
    counts = model.counters()
    assert counts[sup.EVT_RESTART_SW] == 1 and counts[sup.EVT_REBUILD] == 0


def test_restart_clear_of_frequency_state():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, ctrl=CTRL_FREQ_EN, sup_ctrl=0x06, extra=[(nm.REG_CR, (57 << 8) | 1)])
    rng = np.random.default_rng(35)
    run_beats(model, 60, rng)
    c = issue(model, nm.REG_CMD, nm.CMD_RESTART)
    run_beats(model, 1, rng)
    assert model.freq_state.any()
    run_beats(model, 1, rng)
    assert model.cycle == c + 2 and not model.freq_state.any()


def fine_sums(y, phi0, dphi, th12, th23, L):
    """S_s of a 16QAM beat, per polarization, from its symbols and NCO phases."""
    P = len(y[0])
    sums = []
    for pol in range(2):
        row = []
        for s in range(P // L):
            total_r = total_i = 0
            for n in range(s * L, (s + 1) * L):
                yr, yi = int(y[pol][n][0]), int(y[pol][n][1])
                m = yr * yr + yi * yi
                if th12 <= m < th23:
                    continue
                a1r = sat(rnd(yr * yr - yi * yi, 6), 10)
                a1i = sat(rnd(2 * yr * yi, 6), 10)
                a2r, a2i = a1r * a1r - a1i * a1i, 2 * a1r * a1i
                i = ((4 * wrap16(phi0 + n * dphi) + 32) >> 6) % 1024
                c = round(1023 * math.cos(2 * math.pi * i / 1024))
                sn = round(1023 * math.sin(2 * math.pi * i / 1024))
                total_r += a2r * c + a2i * sn
                total_i += a2i * c - a2r * sn
            row.append((sat(rnd(total_r, 15), 16), sat(rnd(total_i, 15), 16)))
        sums.append(row)
    return sums


def fine_target(sums, last, dphi, L, width):
    """Q_b and whether some lag product has a negative real part."""
    angle = (4 * dphi) % 65536
    j = ((angle + 32) >> 6) % 1024
    rest = (angle - 64 * j + 32768) % 65536 - 32768
    c0 = round(1023 * math.cos(2 * math.pi * j / 1024))
    s0 = round(1023 * math.sin(2 * math.pi * j / 1024))
    c = 64 * c0 - rnd(s0 * rest * 201, 15)
    sn = 64 * s0 + rnd(c0 * rest * 201, 15)
    qr = qi = 0
    backward = False
    for pol in range(2):
        prev = last[pol]
        for cur in sums[pol]:
            tr = cur[0] * prev[0] + cur[1] * prev[1]
            ti = (cur[1] * prev[0] - cur[0] * prev[1]) >> int(math.log2(L))
            backward = backward or tr < 0
            qr += tr * c - ti * sn
            qi += ti * c + tr * sn
            prev = cur
    return [sat(rnd(qr, 22), width), sat(rnd(qi, 22), width)], backward


def test_16qam_sub_block_frequency_term():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    # the constant-modulus samples lie off the 16QAM grid, so the decision
    # error test is set to pass them
    supervisor_setup(model, ctrl=CTRL_FMT | CTRL_FREQ_EN | CTRL_FREEZE, sup_ctrl=0x06,
                     extra=[(nm.REG_CR, (57 << 8) | 2), (nm.REG_DEC_LIM, 0xFFFF)])
    load_taps(model, SPIKE, 0)
    rng = np.random.default_rng(37)
    cfg = model._cfg
    L = nm.freq_sub(P)
    width = nm.FREQ_TARGET_W - nm.freq_gain(P)

    # random symbols, a restart, constant-modulus symbols until lock, then
    # random symbols again, whose lag products often point backward
    arrivals = run_beats(model, 40, rng, spread=120)
    c = issue(model, nm.REG_CMD, nm.CMD_RESTART)
    arrivals += run_beats(model, 200, rng, spread=60, modulus=True)
    arrivals += run_beats(model, 60, rng, spread=120)
    for _ in range(nm.OFS_TAP_UPDATE + 1):
        idle(model)
    a = c + 1

    # each beat's term from its own sums and those of the beat before, and
    # S_last cleared for the beat of a - 19 by the restart in a
    last = [(0, 0), (0, 0)]
    checked = 0
    for t in arrivals:
        entry = model.log[t]
        assert entry["fmt"] == 1
        sums = fine_sums(entry["y"], entry["phi0"], entry["dphi"], cfg.rde_th12, cfg.rde_th23, L)
        if t == a - 19:
            last = [(0, 0), (0, 0)]
        if t > arrivals[0]:
            target, backward = fine_target(sums, last, entry["dphi"], L, width)
            assert list(entry["freq_fine"]) == target and entry["freq_back"] == backward, t
            checked += 1
        last = [sums[0][-1], sums[1][-1]]
    assert checked == len(arrivals) - 1
    assert sum(bool(model.log[t]["freq_fine"].any()) for t in arrivals) > len(arrivals) // 2

    # F takes the ring-pair term for the first 2^FREQ_SHIFT updates made with
    # TRACK in the cycle before, then the sub-block term unless a lag product
    # points backward
    gain = 1 << nm.freq_gain(P)
    F = np.zeros(2, dtype=np.int64)
    count = 0
    used = {"fine": 0, "backward": 0}
    for t in arrivals:
        if t + 23 < a:
            continue
        if t + 23 == a:
            F[:] = 0
            count = 0
            continue
        entry = model.log[t]
        track = model.state_at(t + 22)[0] == sup.TRACK
        fine = track and count >= 4 and not entry["freq_back"]
        used["fine"] += fine
        used["backward"] += track and count >= 4 and entry["freq_back"]
        term = np.asarray(entry["freq_fine"] if fine else entry["freq_term"], dtype=np.int64)
        F = nm.wrap(F + ((term * gain - F) >> 2), 32)
        count = count + 1 if track else 0
        if t + 32 in arrivals and t + 32 + nm.OFS_ERROR < model.cycle:
            assert np.array_equal(model.log[t + 32]["dphi"], nm.angle(F[0], F[1]) >> 2), t
    assert used["fine"] > 0 and used["backward"] > 0


@pytest.mark.parametrize("P", [4, 48])
def test_16qam_sub_block_term_range(P):
    """A residual below 1 / (16 L) turn per symbol turns Q_b the same way and
    keeps every lag product forward; just above it some lag product points
    backward, so the beat takes the ring pairs."""
    L = nm.freq_sub(P)
    width = nm.FREQ_TARGET_W - nm.freq_gain(P)
    limit = 1.0 / (16 * L)
    blocks = np.arange(P // L + 1)
    for fraction, forward in ((0.5, True), (0.9, True), (-0.9, True), (1.1, False), (-1.1, False)):
        turns = fraction * limit
        phase = 2 * np.pi * 4 * L * turns * blocks
        sums = np.round(6000 * np.exp(1j * phase)).astype(complex)
        sr = np.tile(sums.real[1:].astype(np.int64), (2, 1))
        si = np.tile(sums.imag[1:].astype(np.int64), (2, 1))
        last_r = np.full(2, int(sums.real[0]))
        last_i = np.full(2, int(sums.imag[0]))
        term, backward = nm.freq_fine_term(sr, si, last_r, last_i, 0, L, width)
        assert backward == (not forward), fraction
        if forward:
            assert np.sign(term[1]) == np.sign(fraction) and term[0] > 0, fraction


def test_status_read_in_setup_phase():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x06)
    rng = np.random.default_rng(36)
    run_beats(model, 2, rng)
    c = issue(model, nm.REG_CMD, nm.CMD_RESTART)
    idle(model)
    # access in c + 1 reads cycle c, access in c + 2 reads the RESTART state of c + 1
    assert model.apb_read(nm.REG_STATUS) == (0, False)
    idle(model)
    assert model.apb_read(nm.REG_STATUS) == (sup.RESTART << 4, False)
    assert model.apb_read(nm.REG_CNT_RST_SW) == (0, False)
    idle(model)
    assert model.apb_read(nm.REG_STATUS) == (0, False)
    assert model.apb_read(nm.REG_CNT_RST_SW) == (1, False)
    assert model.cycle == c + 3


def test_counter_saturation_and_clear():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model, sup_ctrl=0x06)

    # two restarts from one below the limit stop at 0xFFFF
    model._counters[sup.EVT_RESTART_SW] = 0xFFFE
    for _ in range(2):
        issue(model, nm.REG_CMD, nm.CMD_RESTART)
        for _ in range(4):
            idle(model)
    assert read(model, nm.REG_CNT_RST_SW) == (0xFFFF, False)
    assert read(model, nm.REG_IRQ_RAW) == (1 << sup.EVT_RESTART_SW, False)

    # a write of any value clears, strobes permitting
    assert not write(model, nm.REG_CNT_RST_SW, 0x1234, strb=0)
    idle(model)
    assert read(model, nm.REG_CNT_RST_SW) == (0xFFFF, False)
    assert not write(model, nm.REG_CNT_RST_SW, 0x5A5A5A5A)
    idle(model)
    assert read(model, nm.REG_CNT_RST_SW) == (0, False)

    # IRQ_RAW ignores writes, a one written to IRQ_STATUS clears the raw bit
    assert not write(model, nm.REG_IRQ_RAW, 0xFF)
    idle(model)
    assert read(model, nm.REG_IRQ_RAW) == (1 << sup.EVT_RESTART_SW, False)
    assert not write(model, nm.REG_IRQ_STATUS, 0xFF)
    idle(model)
    assert read(model, nm.REG_IRQ_RAW) == (0, False)


def test_clear_meeting_an_increment_leaves_one():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    supervisor_setup(model)
    rng = np.random.default_rng(37)
    taps = SPIKE.copy()
    taps[2] = taps[0]
    taps[3] = taps[1]
    load_taps(model, taps, 0)
    c0 = issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    model._counters[sup.EVT_REBUILD] = 7

    # the rebuild pulses in c0 + 128, the cycle of the clear
    while model.cycle < c0 + 128:
        run_beats(model, 1, rng)
    issue(model, nm.REG_CNT_REBUILD, 0)
    run_beats(model, 2, rng)
    assert model.counters()[sup.EVT_REBUILD] == 1
    assert model.actions[-1]["kind"] == "rebuild" and model.actions[-1]["cycle"] == c0 + 128
    assert model.apb_read(nm.REG_CNT_REBUILD) == (1, False)


def test_divergence_and_timeout_restarts():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    rng = np.random.default_rng(38)

    # NORM_MAX below the spike norm of 131072
    supervisor_setup(model, extra=[(nm.REG_NORM_MAX, 131071)])
    t0 = model.cycle
    run_beats(model, 140, rng)
    assert model.actions[0]["kind"] == "restart" and model.actions[0]["event"] == sup.EVT_RESTART_DIV
    assert model.actions[0]["cycle"] == t0 + 128
    assert model.counters()[sup.EVT_RESTART_DIV] == 1

    # never good: the second window in ACQUIRE times out
    model.reset()
    supervisor_setup(model, extra=[(nm.REG_LOCK_TH, 0), (nm.REG_SUP_CTRL, (2 << 16) | (1 << 8) | 0x16)])
    t0 = model.cycle
    run_beats(model, 320, rng)
    assert [d["acq_count"] for d in model.decisions[:2]] == [1, 2]
    assert model.actions[0] == {"cycle": t0 + 192, "kind": "restart", "event": sup.EVT_RESTART_TMO, "d": 0}
    assert model.decisions[2]["acq_count"] == 1

def walk_run(lock_count, seed):
    """Main taps two places down, each window good, frozen taps: two windows
    walk before the response sits at tap 7. Returns the model, the load cycle
    and the decided windows."""
    model = NnqModel(P=4, G=4, B=4)
    supervisor_setup(model, extra=[(nm.REG_SUP_CTRL, (lock_count << 8) | 0x16)])
    rng = np.random.default_rng(seed)
    taps = np.zeros((4, 15, 2), dtype=np.int64)
    taps[0, 9, 0] = taps[3, 9, 0] = 256
    load_taps(model, taps, 0)
    c = issue(model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    run_beats(model, 420, rng, modulus=True)
    decided = [d for d in model.decisions if "aborted_in" not in d]
    return model, c, decided


def test_walked_windows_count_toward_lock():
    # the beats start with the load's cycle c, and each re-center aborts the
    # window, so decisions come 121 cycles apart, and the good count runs 1, 2
    # through both re-centers to lock on the third
    model, c, decided = walk_run(3, 39)
    first, second, third = decided[:3]
    assert [d["cycle"] for d in decided[:3]] == [c + 127, c + 248, c + 369]
    assert all(d["state"] == sup.ACQUIRE and d["conditions"]["good"] for d in decided[:3])
    assert first["conditions"]["walked"] and second["conditions"]["walked"]
    assert not third["conditions"]["walked"]
    assert [d["action"] for d in decided[:3]] == [("recenter", True), ("recenter", True), None]
    assert [d["good_before"] for d in decided[:3]] == [0, 1, 2]
    assert [d["good_count"] for d in decided[:2]] == [1, 2] and third["enter"]
    assert [(a["cycle"], a["kind"]) for a in model.actions] == [
        (c + 1, "load"), (c + 128, "recenter"), (c + 249, "recenter")]

    assert model.state_at(c + 128) == (sup.RECENTER, 0)
    assert model.state_at(c + 129) == (sup.ACQUIRE, 0)
    assert model.state_at(c + 369) == (sup.ACQUIRE, 0)
    assert model.state_at(c + 370) == (sup.TRACK, 1)
    assert model.apb_read(nm.REG_CNT_RECENTER)[0] == 2
    assert model.apb_read(nm.REG_CNT_LOCK)[0] == 1
    assert model.apb_read(nm.REG_CNT_UNLOCK)[0] == 0


def test_walked_window_gains_lock_and_recenters():
    # at LOCK_COUNT 2 the second walked window gains lock in the decision
    # that re-centers: RECENTER with LOCK in the action cycle, then TRACK
    model, c, decided = walk_run(2, 40)
    first, second = decided[:2]
    assert first["good_count"] == 1 and not first["enter"]
    assert second["enter"] and second["action"] == ("recenter", True)
    assert second["good_before"] == 1 and second["good_count"] == 0
    a = c + 249
    assert model.actions[-1] == {"cycle": a, "kind": "recenter", "down": True,
                                 "slip": sup.SLIP_NONE, "d": 0}
    assert model.state_at(a - 1) == (sup.ACQUIRE, 0)
    assert model.state_at(a) == (sup.RECENTER, 1)
    assert model.state_at(a + 1) == (sup.TRACK, 1)
    assert model.state_at(c + 371) == (sup.TRACK, 1)
    assert model.apb_read(nm.REG_CNT_LOCK)[0] == 1
    assert model.apb_read(nm.REG_CNT_UNLOCK)[0] == 0
    assert model.apb_read(nm.REG_CNT_RECENTER)[0] == 2

# =============================================================================
# Timing-error word
# =============================================================================

import nnq_model_monitor as mon  # noqa: E402


def test_gardner_sum_and_loop_filter_by_hand():
    # XI carries 10, 20, .., 80 after a zero history, the other lanes are 0
    c = np.zeros((4, 8), dtype=np.int64)
    c[0] = 10 * np.arange(1, 9)
    history = np.array([[-5, 7], [0, 0], [0, 0], [0, 0]])

    # n = 0 .. 3: (10 + 5) * 7 + (30 - 10) * 20 + (50 - 30) * 40 + (70 - 50) * 60
    assert mon.gardner_sum(c, history) == 105 + 400 + 800 + 1200
    u, history = mon.ted_detector(c, history, 4)
    assert mon.ted_sum_shift(4) == 4 and mon.ted_sum_shift(48) == 8
    assert u == (2505 + 8) >> 4 and list(history[0]) == [70, 80]

    # KP_SHIFT 0, KI_SHIFT 2: I = 157 * 2^14, w = (I + 157 * 2^16 + 2^15) >> 16
    word, integ = mon.ted_loop(157, 0, 1, 0, 2)
    assert integ == 157 << 14 and word == ((157 << 14) + (157 << 16) + 32768) >> 16 == 196
    assert mon.ted_loop(157, integ, 0, 0, 2) == (0, integ)
    assert mon.ted_loop(-32768, -(1 << 31) + 5, 1, 0, 0) == (-32768, -(1 << 31))


def test_ted_word_timing_and_registers():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS),
                   (nm.REG_TED_CTRL, (2 << 16) | (0 << 8) | 1)])
    lanes = [10 * np.arange(1, 9), np.zeros(8), np.zeros(8), np.zeros(8)]
    t = model.cycle
    outputs = {t: model.step(True, *lanes)}
    for _ in range(20):
        cycle = model.cycle
        outputs[cycle] = idle(model)

    # c = (0, 0, 10, .., 60) after the skew delay of two samples: g = 400 + 800
    u = (1200 + 8) >> 4
    word = ((u << 14) + (u << 16) + 32768) >> 16
    for cycle, out in outputs.items():
        assert out["ted_valid"] == (cycle == t + 17), cycle
        assert out["ted"] == (word if cycle >= t + 17 else 0), cycle
    assert model.ted_integrator == u << 14
    assert model.apb_read(nm.REG_TED_WORD) == (word, False)
    assert model.apb_read(nm.REG_TED_INTEG) == (u << 14, False)

# =============================================================================
# SNR estimate
# =============================================================================


def test_log_table_and_lg_by_hand():
    assert len(mon.LOG_TABLE) == 256
    assert mon.LOG_TABLE[0] == 555 and mon.LOG_TABLE[128] == 115774 and mon.LOG_TABLE[255] == 197005
    assert mon.LG_STEP == round(65536 * 10 * math.log10(2))

    # lg reads eight bits below the leading one, zeros below the last bit
    assert mon.lg(1) == 555
    assert mon.lg(3) == 197283 + mon.LOG_TABLE[128]
    assert mon.lg(384) == 8 * 197283 + mon.LOG_TABLE[128]
    assert mon.lg(385) == 8 * 197283 + mon.LOG_TABLE[129]
    assert mon.lg(771) == mon.lg(770) == 9 * 197283 + mon.LOG_TABLE[129]
    assert mon.lg((1 << 40) + (1 << 39) + 1) == 40 * 197283 + mon.LOG_TABLE[128]
    rng = np.random.default_rng(40)
    for x in list(range(1, 3000)) + [int(v) for v in rng.integers(1, 1 << 62, 2000)]:
        assert abs(mon.lg(x) / 65536 - 10 * math.log10(x)) <= 0.0085

    # limits of the code
    assert mon.snr_code(0, 0) == -32768 and mon.snr_code(0, 5) == -32768
    assert mon.snr_code(5, 0) == 32767
    assert mon.snr_code(1 << 60, 1) == 32767 and mon.snr_code(1, 1 << 60) == -32768
    assert mon.snr_code(77, 77) == 0


def run_snr_window(fmt, x, y, beats=128):
    """Pure-delay beats of constant (x, y) symbol halves; returns the model and arrivals."""
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    ctrl = CTRL_FREEZE | CTRL_CR_BYPASS | (CTRL_FMT if fmt else 0)
    commit(model, [(nm.REG_CTRL, ctrl), (nm.REG_SNR_CTRL, 3)])
    arrivals = [send_symbols(model, [[x] * P, [y] * P]) for _ in range(beats)]
    return model, arrivals


def test_snr_of_hand_made_qpsk_window():
    # soft X = (40, -44), Y = (30, 36) in every symbol of the second window
    model, arrivals = run_snr_window(0, (20, -22), (15, 18))
    assert model.apb_read(nm.REG_SNR_X) == (0, False)
    last = arrivals[-1]
    while model.cycle < last + 96:
        idle(model)

    # D / E = 84^2 / (2 (40^2 + 44^2) - 84^2) = 441 for X, 66^2 / 36 = 121 for Y
    window = model.snr_windows[1]
    assert window["win_log2"] == 6 and window["first_beat"] == arrivals[64]
    npx = 64 * 4
    assert window["D"][0] == (npx * 84) ** 2 and window["E"][0] == 16 * npx * npx
    assert window["D"][0] == 441 * window["E"][0] and window["D"][1] == 121 * window["E"][1]

    # D = 441 * 2^20 and E = 2^20: the table entries of 441 and 1
    code_x = rnd(8 * 197283 + mon.LOG_TABLE[441 - 256] - mon.LOG_TABLE[0], 8)
    assert window["snr"][0] == code_x and abs(code_x / 256 - 10 * math.log10(441)) < 0.02
    assert abs(window["snr"][1] / 256 - 10 * math.log10(121)) < 0.02

    # written in t_bN + 96, read one cycle later, with SNR_VALID
    assert model.apb_read(nm.REG_SNR_X)[0] == (1 << 16) | model.snr_windows[0]["snr"][0]
    idle(model)
    assert model.apb_read(nm.REG_SNR_X) == ((1 << 16) | code_x, False)
    assert model.apb_read(nm.REG_SNR_Y) == ((1 << 16) | window["snr"][1], False)


def test_snr_of_hand_made_16qam_window():
    # |v| = 40 and 44 sit below QS = 57: l = 57, E per component (80 - 57)^2 and (88 - 57)^2
    model, arrivals = run_snr_window(1, (20, -22), (15, 18))
    for _ in range(100):
        idle(model)
    window = model.snr_windows[1]
    assert window["qam"]
    npx = 64 * 4
    assert window["D"][0] == npx * 2 * 57 ** 2 and window["E"][0] == npx * (23 ** 2 + 31 ** 2)
    assert abs(window["snr"][0] / 256 - 10 * math.log10(2 * 57 ** 2 / (23 ** 2 + 31 ** 2))) < 0.02

# =============================================================================
# PRBS checker
# =============================================================================

import bits as bitlib  # noqa: E402


def prbs_symbols(stream, offset):
    """Soft symbol halves whose decoded bits are the stream, after a pure delay."""
    values = bitlib.pack_symbols(stream, bitlib.QPSK)
    quads = (np.cumsum(bitlib.BITS_TO_QUAD[values]) + offset) % 4
    points = [(20, 20), (-20, 20), (-20, -20), (20, -20)]
    return [points[q] for q in quads]


def send_prbs(model, stream_x, stream_y):
    P = model.P
    sx = prbs_symbols(stream_x, 0)
    sy = prbs_symbols(stream_y, 0)
    arrivals = []
    for start in range(0, len(sx) - P + 1, P):
        arrivals.append(send_symbols(model, [sx[start:start + P], sy[start:start + P]]))
    return arrivals


def test_prbs_flags_of_one_error_is_three():
    clean = bitlib.prbs(31, 4000, 12345)
    flags, _ = mon.prbs_flags(clean[None, :], np.zeros((1, 31), dtype=np.int64), 3, 0)
    assert not flags[0, 31:].any()
    broken = clean.copy()
    broken[2000] ^= 1
    flags, _ = mon.prbs_flags(broken[None, :], np.zeros((1, 31), dtype=np.int64), 3, 0)
    assert flags[0, 31:].sum() == 3 and list(np.flatnonzero(flags[0])[-3:]) == [2000, 2028, 2031]

    # inverted pattern, and the bit order of a 16QAM beat
    flags, _ = mon.prbs_flags(1 - clean[None, :], np.zeros((1, 31), dtype=np.int64), 3, 1)
    assert not flags[0, 31:].any()
    assert list(mon.prbs_stream(np.array([[0b1011, 0b0100]]), True)[0]) == [1, 0, 1, 1, 0, 1, 0, 0]
    assert list(mon.prbs_stream(np.array([[0b10, 0b01]]), False)[0]) == [1, 0, 0, 1]


def test_prbs_sync_error_count_and_event():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS)])
    write(model, nm.REG_IRQ_ENABLE, 1 << 7)
    stream_x = bitlib.prbs(31, 8 * 400, 777)
    stream_y = bitlib.prbs(31, 8 * 400, 999)
    stream_x[8 * 300 + 3] ^= 1
    arrivals = send_prbs(model, stream_x, stream_y)
    for _ in range(60):
        idle(model)

    # one bit error, flagged three times, in X only
    assert model.apb_read(nm.REG_PRBS_STATUS) == (3, False)
    assert model.apb_read(nm.REG_PRBS_ERR_X) == (3, False)
    assert model.apb_read(nm.REG_PRBS_ERR_Y) == (0, False)
    assert model.apb_read(nm.REG_IRQ_RAW)[0] & 0x80
    assert len(arrivals) == 400

    # a write of any value clears
    write(model, nm.REG_PRBS_ERR_X, 0)
    idle(model)
    assert model.apb_read(nm.REG_PRBS_ERR_X) == (0, False)


def test_prbs_event_timing_and_clear_meeting_an_addition():
    P = 4
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS)])
    write(model, nm.REG_IRQ_ENABLE, 1 << 7)
    stream = bitlib.prbs(31, 8 * 220, 4242)
    for index in (8 * 100 + 1, 8 * 150 + 5, 8 * 150 + 6):
        stream[index] ^= 1
    sx = prbs_symbols(stream, 0)
    outputs = {}
    arrivals = []
    for start in range(0, len(sx) - P + 1, P):
        t = model.cycle
        arrivals.append(t)
        outputs[t] = model.step(True, *send_lanes(model, sx[start:start + P]))
    for _ in range(60):
        t = model.cycle
        outputs[t] = idle(model)

    # Symbols leave five behind, so bit 801 is bit 811 of the output stream, in beat 101.
    # Its event pulses in t_b + 57, and irq_o follows IRQ_RAW one cycle later.
    rise = [t for t in arrivals if outputs[t + 58]["irq"] and not outputs[t + 57]["irq"]]
    assert rise == [arrivals[101]]
    assert model.prbs_state()[1][0] == 9

    # a clear in t_b + 56 of beat 151 keeps that beat's addition and all later ones
    model.reset()
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS)])
    for start in range(0, len(sx) - P + 1, P):
        if start // P == 151 + 56:
            assert not model.apb_write(nm.REG_PRBS_ERR_X, 0)
        model.step(True, *send_lanes(model, sx[start:start + P]))
    for _ in range(60):
        idle(model)
    assert model.prbs_state()[1][0] == 6


def send_lanes(model, symbols):
    S = model.S
    lanes = np.zeros((4, S), dtype=np.int64)
    lanes[0] = np.repeat([s[0] for s in symbols], 2)
    lanes[1] = np.repeat([s[1] for s in symbols], 2)
    return lanes


def test_prbs_absent_without_en_prbs():
    P = 4
    model = NnqModel(P=P, G=4, B=4, en_prbs=False)
    commit(model, [(nm.REG_CTRL, CTRL_FREEZE | CTRL_CR_BYPASS)])
    assert model.apb_read(nm.REG_PRBS_CTRL) == (0, False)
    write(model, nm.REG_PRBS_CTRL, 0x12)
    assert model.apb_read(nm.REG_PRBS_CTRL) == (0, False)
    write(model, nm.REG_IRQ_ENABLE, 0xFF)
    stream = bitlib.prbs(31, 8 * 120, 31)
    stream[8 * 100] ^= 1
    send_prbs(model, stream, stream)
    for _ in range(60):
        idle(model)
    for reg in nm.PRBS_REGS:
        assert model.apb_read(reg) == (0, False)
    assert model.apb_read(nm.REG_IRQ_RAW) == (0, False)


def test_float_snr_estimate_matches_integer_window():
    import nnq_float
    rng = np.random.default_rng(41)
    for fmt, qam in ((bitlib.QPSK, False), (bitlib.QAM16, True)):
        for noise in (2.0, 6.0, 15.0):
            levels = np.array([28, 85]) if qam else np.array([40])
            centers = rng.choice(levels, (2, 64, 4, 2)) * rng.choice([-1, 1], (2, 64, 4, 2))
            soft = np.clip(np.round(centers + rng.normal(0, noise, centers.shape)), -128, 127)
            soft = soft.astype(np.int64)
            total = np.zeros((2, 4), dtype=np.int64)
            for beat in range(64):
                total += mon.snr_beat_sums(soft[:, beat], 57)
            for pol in range(2):
                d, e = mon.snr_window_power(total[pol], 2 * 64 * 4, qam)
                code = mon.snr_code(d, e)
                assert abs(code / 256 - nnq_float.window_snr_db(soft[pol], fmt, 57)) < 0.02


def test_search_window_sums_the_history():
    rng = np.random.default_rng(22)
    history = np.concatenate((rng.integers(0, 1000, (1, 16, 2, 1)),
                              rng.integers(-30000, 30000, (2, 16, 2, 1))))
    costs = np.concatenate((rng.integers(0, 1000, (1, 16, 2, 6)),
                            rng.integers(-30000, 30000, (2, 16, 2, 6))))
    theta = nm.search_window(history, costs)
    full = np.concatenate((history, costs), axis=3)
    for pol in range(2):
        for s in range(6):
            window = full[:, :, pol, s] + full[:, :, pol, s + 1]
            i = int(np.argmin(window[0]))
            want = spec_wrapq(spec_refine(int(window[1, i]), int(window[2, i]), (i - 8) * 1024))
            assert theta[pol, s] == want


def test_search_refinement_range():
    # v = 0 keeps the start, and the correction never passes 2559 units
    assert spec_refine(5000, 0, 1024) == 1024
    assert int(nm.refine(5000, 0, 1024)) == 1024
    rng = np.random.default_rng(23)
    x = rng.integers(-70000, 70000, 4000)
    v = rng.integers(-70000, 70000, 4000)
    got = nm.refine(x, v, np.zeros_like(x))
    assert np.all(np.abs(got) <= 2559)
    for k in range(200):
        assert int(got[k]) == spec_refine(int(x[k]), int(v[k]), 0)

    # pinned cases: a residual of 685 units, both signs, one past the range, a
    # tiny window whose shifts run out of bits, and the far half-plane
    pins = {(4560, 300): 687, (4560, -300): -687, (4560, 1200): 2559, (40, 1): 35,
            (-4560, 300): 2559, (-40, -1): -2559, (0, 0): 0}
    for (xr, xi), want in pins.items():
        assert int(nm.refine(xr, xi, 0)) == want == spec_refine(xr, xi, 0), (xr, xi)

    # a window within the correction range ends within the last step of its angle
    for deg in np.linspace(-13.5, 13.5, 55):
        z = 40000 * np.exp(1j * np.deg2rad(deg))
        a = int(nm.refine(int(round(z.real)), int(round(z.imag)), 0))
        assert abs(a - deg / 360 * 65536) <= 42, deg


def test_search_window_needs_whole_sub_blocks():
    with pytest.raises(ValueError):
        NnqModel(P=48, G=8, B=6)
    for P, B in ((48, 8), (4, 4), (8, 2)):
        model = NnqModel(P=P, G=min(8, P), B=B)
        assert model._search_hist.shape == (3, 16, 2, 16 // B - 1)


def test_low_beat_keeps_the_windows():
    # a constant beat on a live signal is held from the loops but carries no
    # loss, so the supervisor counts it and every window closes where it
    # would have closed without it
    def window_ends(low_at):
        rng = np.random.default_rng(6)
        model = NnqModel(P=4, G=4, B=4)
        flags = None
        for t in range(500):
            beat = [rng.integers(-60, 60, 8) for _ in range(4)]
            if t == low_at:
                beat = [np.full(8, 3, dtype=np.int64) for _ in range(4)]
            model.step(True, *beat)
            if t == low_at + 8:
                record = model._beats[low_at]
                flags = (bool(record.low.all()), record.hold, record.los)
        return [d["window_end"] for d in model.decisions], flags

    plain, _ = window_ends(-100)
    ends, flags = window_ends(100)
    assert flags == (True, True, False)
    assert len(plain) >= 3 and ends == plain


def test_loss_of_signal_by_hand():
    # constant beats set LOS with the 16th, in force 5 cycles after its
    # arrival, across an input gap, and 16 live beats clear it. D and A
    # never move on a low beat.
    rng = np.random.default_rng(5)
    model = NnqModel(P=4, G=4, B=4)
    live = lambda: [rng.integers(-60, 60, 8) for _ in range(4)]
    dead = [np.full(8, code, dtype=np.int64) for code in (100, -128, 3, 0)]
    for _ in range(40):
        model.step(True, *live())
    trace = []
    for _ in range(15):
        model.step(True, *dead)
        trace.append(model.los_state)
    dc, gain = model.dc_state, model.gain_state
    model.step(False, *dead)
    model.step(True, *dead)
    for _ in range(4):
        model.step(True, *dead)
        trace.append(model.los_state)
    assert not any(trace[:18]) and trace[18]
    for _ in range(40):
        model.step(True, *dead)
    assert np.array_equal(model.dc_state, dc) and np.array_equal(model.gain_state, gain)
    back = []
    for _ in range(24):
        model.step(True, *live())
        back.append(model.los_state)
    assert all(back[:19]) and not back[19]
    assert model.apb_read(nm.REG_IRQ_RAW)[0] & 0x100

    # LOS_FLOOR 0 turns the detector off
    assert model.apb_read(nm.REG_LOS_CTRL) == ((16 << 16) | 1, False)
    model.apb_write(nm.REG_LOS_CTRL, 16 << 16)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    model.step(True, *live())
    for _ in range(40):
        model.step(True, *dead)
    assert not model.los_state

# =============================================================================
# Decision error test of 16QAM windows
# =============================================================================


def grid_window(ex, dx, ey, dy, qam_all=True, limits=(32, 48, 0)):
    window = window_of(56000 * 128, 56000 * 128, error=10, qam=True)
    window.update(EX=ex, DX=dx, EY=ey, DY=dy, qam_all=qam_all, dec_lim=limits)
    return window


GRID_TAPS = {"NRM": 131072, "DET": (65536, 0), "S0": 131072, "S1": 0}


def test_decision_error_edges_by_hand():
    # D = 29241 fits 15 bits, so no shift: 1024 E > 32 D from E = 914
    assert 1024 * 913 <= 32 * 29241 < 1024 * 914
    assert not sup.off_grid(913, 29241, 32) and sup.off_grid(914, 29241, 32)
    assert 1024 * 1370 <= 48 * 29241 < 1024 * 1371
    assert not sup.off_grid(1370, 29241, 48) and sup.off_grid(1371, 29241, 48)

    # each limit on each output, the other output on the grid
    for output in (0, 1):
        for e, off, keep in ((913, False, False), (914, True, False), (1370, True, False),
                             (1371, True, True)):
            pair = [(0, 29241), (0, 29241)]
            pair[output] = (e, 29241)
            cond = sup.conditions(grid_window(pair[0][0], pair[0][1], pair[1][0], pair[1][1]),
                                  GRID_TAPS, SupConfig, 7)
            assert (cond["off_grid"], cond["off_grid_keep"]) == (off, keep)
            assert cond["good"] == (not off) and cond["bad"] == keep

    # the pair is shifted by the larger of the two: D of 24 bits loses 9,
    # so E = 914 * 512 + 511 still reads 914 and 913 * 512 + 511 reads 913
    d = 29241 << 9
    assert sup.norm_shift([913 << 9, d]) == 9
    assert not sup.off_grid((913 << 9) + 511, d, 32)
    assert sup.off_grid(914 << 9, d, 32)

    # E larger than D sets the shift, and a small E can shift away to 0
    assert sup.off_grid(1 << 30, 1 << 20, 255)
    assert not sup.off_grid(0, 1 << 40, 0) and sup.off_grid(1, 1 << 14, 0)
    assert not sup.off_grid(3, 1 << 16, 0)

    # D = 0: no output power is on the grid, any error power is off it
    assert not sup.off_grid(0, 0, 0) and not sup.off_grid(0, 0, 255)
    assert sup.off_grid(1, 0, 255)
    cond = sup.conditions(grid_window(100, 0, 0, 0), GRID_TAPS, SupConfig, 7)
    assert cond["off_grid"] and cond["off_grid_keep"] and cond["bad"] and not cond["good"]

    # nor is a window decided with the carrier recovery bypassed
    cond = sup.conditions(grid_window(100, 0, 0, 0, limits=(32, 48, 1)), GRID_TAPS, SupConfig, 7)
    assert not cond["off_grid"] and not cond["off_grid_keep"] and cond["good"]

    # a window with a QPSK beat, or of a build without 16QAM, is not tested
    cond = sup.conditions(grid_window(1 << 20, 1 << 20, 1 << 20, 1 << 20, qam_all=False),
                          GRID_TAPS, SupConfig, 7)
    assert not cond["off_grid"] and not cond["off_grid_keep"] and cond["good"] and not cond["bad"]

    # a window without the sums, as the QPSK hand cases above, is not tested
    cond = sup.conditions(window_of(56000 * 128, 56000 * 128, error=10), GRID_TAPS, SupConfig, 7)
    assert not cond["off_grid"] and cond["good"]


def test_decision_error_register():
    model = NnqModel(P=4, G=4, B=4)
    assert model.apb_read(nm.REG_DEC_LIM) == ((40 << 8) | 32, False)
    assert (model.config.dec_good, model.config.dec_keep) == (32, 40)
    model.apb_write(nm.REG_DEC_LIM, 0xFFFF2A10)
    assert model.apb_read(nm.REG_DEC_LIM) == (0x2A10, False)
    assert (model.config.dec_good, model.config.dec_keep) == (32, 40)
    model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    model.step(False)
    model.step(True, *[np.zeros(8, dtype=np.int64)] * 4)
    assert (model.config.dec_good, model.config.dec_keep) == (0x10, 0x2A)

    # a build without 16QAM keeps the register
    plain = NnqModel(P=4, G=4, B=4, en_16qam=False)
    assert plain.apb_read(nm.REG_DEC_LIM) == ((40 << 8) | 32, False)
    assert not plain.apb_write(nm.REG_DEC_LIM, 0x1234)
    assert plain.apb_read(nm.REG_DEC_LIM) == (0x1234, False)


# 16QAM symbols of random inner and outer levels (soft magnitudes) after the
# carrier recovery: on the grid of QS = 57 (28, 86), shrunk to about 25 /
# 1024 (24, 72), which lies inside the reset DEC_GOOD, and to about 95 /
# 1024 (20, 60), beyond both reset limits (32 and 40)
ON_GRID, NEAR, BEYOND = (28, 86), (24, 72), (20, 60)


def off_by_hand(error, decision, limit):
    """1024 E' > limit D', with the pair shifted to 15 bits by its larger value."""
    shift = max(0, max(error, decision).bit_length() - 15)
    return 1024 * (error >> shift) > limit * (decision >> shift)


class GridRun:
    """Pure-delay beats of random 16QAM symbols at given levels, with every
    output kept by the arrival of its beat."""

    def __init__(self, en_16qam=True, extra=(), seed=60, bypass=False):
        self.model = NnqModel(P=4, G=4, B=4, en_16qam=en_16qam)
        self.rng = np.random.default_rng(seed)
        self.soft = {}
        self.ctrl = CTRL_FREEZE | (CTRL_FMT if en_16qam else 0) | (CTRL_CR_BYPASS if bypass else 0)
        supervisor_setup(self.model, ctrl=self.ctrl, sup_ctrl=0x06, extra=list(extra))
        load_taps(self.model, SPIKE, 0)

    def step(self, valid, lanes=None):
        t = self.model.cycle
        out = self.model.step(valid, *lanes) if valid else self.model.step(False)
        if out["valid"]:
            self.soft[t - nm.LATENCY] = np.asarray(out["soft"], dtype=np.int64)
        return t

    def beat(self, levels_x, levels_y):
        P, S = self.model.P, self.model.S
        lanes = np.zeros((4, S), dtype=np.int64)
        for pol, (inner, outer) in enumerate((levels_x, levels_y)):
            outer_part = self.rng.integers(0, 2, (2, P)) == 1
            halves = np.where(outer_part, outer // 2, inner // 2)
            lanes[2 * pol:2 * pol + 2] = np.repeat(self.rng.choice((-1, 1), (2, P)) * halves, 2, axis=1)
        return self.step(True, lanes)

    def beats(self, count, levels_x, levels_y):
        return [self.beat(levels_x, levels_y) for _ in range(count)]

    def write(self, addr, data):
        err = self.model.apb_write(addr, data)
        self.step(False)
        return err

    def commit(self, writes):
        for addr, data in writes:
            assert not self.write(addr, data)
        assert not self.write(nm.REG_CMD, nm.CMD_COMMIT)

    def sums(self, record, qs=57):
        """(DX, EX, DY, EY) from the soft outputs of the record's beats."""
        total = np.zeros((2, 2), dtype=np.int64)
        for t in range(record["first_beat"], record["last_beat"] + 1):
            if t not in self.soft:
                continue
            v = np.abs(self.soft[t]).reshape(2, -1)
            level = np.where(v >= qs, 3 * qs, qs)
            total[:, 0] += (level * level).sum(axis=1)
            total[:, 1] += ((2 * v - level) ** 2).sum(axis=1)
        return [int(total[0, 0]), int(total[0, 1]), int(total[1, 0]), int(total[1, 1])]

    def expect(self, record, limits):
        """(off_grid, off_grid_keep) by hand from the outputs, for a tested window."""
        dx, ex, dy, ey = self.sums(record)
        return tuple(off_by_hand(ex, dx, limit) or off_by_hand(ey, dy, limit) for limit in limits)

    def decided(self):
        return [d for d in self.model.decisions if "aborted_in" not in d]


def grid_flags(record):
    return record["conditions"]["off_grid"], record["conditions"]["off_grid_keep"]


@pytest.mark.parametrize("levels_x, levels_y, off, keep", [
    (ON_GRID, ON_GRID, False, False),
    (NEAR, NEAR, False, False),
    (BEYOND, ON_GRID, True, True),
    (ON_GRID, BEYOND, True, True),
])
def test_decision_error_of_soft_outputs(levels_x, levels_y, off, keep):
    run = GridRun()
    run.beats(300, levels_x, levels_y)
    for record in run.decided()[:4]:
        assert record["qam_all"] and record["dec_lim"] == (32, 40, 0)
        assert [record[k] for k in ("DX", "EX", "DY", "EY")] == run.sums(record)
        assert grid_flags(record) == run.expect(record, (32, 40))
        cond = record["conditions"]
        assert not cond["mixed"] and not cond["singular"] and not cond["quiet"]
        assert cond["good"] == (not cond["off_grid"]) and cond["bad"] == cond["off_grid_keep"]

    # the third window on each side of the limits, as the levels were chosen
    third = run.decided()[2]
    assert grid_flags(third) == (off, keep)


def test_decision_error_limits_programmed():
    # DEC_GOOD on both sides of the E/D of the third window on the NEAR levels
    run = GridRun(seed=61)
    run.beats(300, NEAR, NEAR)
    third = run.decided()[2]
    dx, ex, dy, ey = run.sums(third)
    ratio = max(1024 * ex / dx, 1024 * ey / dy)
    below, above = math.floor(ratio), math.ceil(ratio)
    assert 16 < below < above < 32
    for limit, off in ((below, True), (above, False)):
        run = GridRun(extra=[(nm.REG_DEC_LIM, (255 << 8) | limit)], seed=61)
        run.beats(300, NEAR, NEAR)
        record = run.decided()[2]
        assert record["dec_lim"] == (limit, 255, 0)
        assert grid_flags(record) == (off, False) == run.expect(record, (limit, 255))

    # DEC_KEEP likewise makes the window bad
    run = GridRun(extra=[(nm.REG_DEC_LIM, (below << 8) | below)], seed=61)
    run.beats(300, NEAR, NEAR)
    record = run.decided()[2]
    assert grid_flags(record) == (True, True) and record["conditions"]["bad"]


@pytest.mark.parametrize("active, applies", [(61, True), (62, False)])
def test_decision_error_limits_sampled_at_61(active, applies):
    # DEC_GOOD drops from 255 to 1 with a commit in cycle c, active from
    # c + 2 with a beat in every cycle. The second window is off the grid
    # only when the new limit is active in t_bN + 61.
    run = GridRun(extra=[(nm.REG_DEC_LIM, (255 << 8) | 255)], seed=62)
    arrivals = run.beats(128, NEAR, NEAR)
    last = arrivals[-1]
    assert not run.model.apb_write(nm.REG_DEC_LIM, (255 << 8) | 1)
    while run.model.cycle < last + active - 2:
        run.beat(NEAR, NEAR)
    assert not run.model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    run.beats(10, NEAR, NEAR)
    second = run.decided()[1]
    assert second["last_beat"] == last and second["cycle"] == last + 64
    assert second["dec_lim"] == ((1, 255, 0) if applies else (255, 255, 0))
    assert grid_flags(second) == (applies, False)


@pytest.mark.parametrize("active, tested", [(61, False), (62, True)])
def test_decision_error_not_made_with_bypass(active, tested):
    # CR_BYPASS set by a commit active in t_bN + 61 turns the test off for
    # the window of bN; one cycle later it does not
    run = GridRun(seed=63)
    arrivals = run.beats(128, BEYOND, BEYOND)
    last = arrivals[-1]
    assert not run.model.apb_write(nm.REG_CTRL, run.ctrl | CTRL_CR_BYPASS)
    while run.model.cycle < last + active - 2:
        run.beat(BEYOND, BEYOND)
    assert not run.model.apb_write(nm.REG_CMD, nm.CMD_COMMIT)
    run.beats(10, BEYOND, BEYOND)
    first, second = run.decided()[:2]
    assert grid_flags(first) == (True, True)
    assert second["last_beat"] == last and second["dec_lim"][2] == int(not tested)
    assert grid_flags(second) == ((True, True) if tested else (False, False))
    assert run.expect(second, (32, 40)) == (True, True)

    # with the bypass throughout, no window is tested
    run = GridRun(seed=63, bypass=True)
    run.beats(200, BEYOND, BEYOND)
    for record in run.decided()[:2]:
        assert record["qam_all"] and grid_flags(record) == (False, False)


def test_decision_error_skips_window_with_qpsk_beat():
    # one QPSK beat in the second window: not tested although its outputs lie
    # beyond both limits, and the 16QAM dispersion limits still apply to it
    run = GridRun(seed=64)
    run.beats(90, BEYOND, BEYOND)
    run.commit([(nm.REG_CTRL, run.ctrl & ~CTRL_FMT)])
    run.beat(BEYOND, BEYOND)
    run.commit([(nm.REG_CTRL, run.ctrl)])
    run.beats(200, BEYOND, BEYOND)
    first, second, third = run.decided()[:3]
    assert first["qam_all"] and grid_flags(first) == (True, True) and not first["enter"]
    assert second["qam"] and not second["qam_all"]
    assert [second[k] for k in ("DX", "EX", "DY", "EY")] == run.sums(second)
    assert run.expect(second, (32, 40)) == (True, True)
    assert grid_flags(second) == (False, False) and second["enter"]
    assert third["qam_all"] and grid_flags(third) == (True, True)
    assert third["conditions"]["bad"] and third["lost"]


def test_decision_error_of_aborted_window():
    # a software load in mid-window aborts it, and the next window sums only
    # its own beats
    run = GridRun(seed=65)
    run.beats(40, BEYOND, BEYOND)
    a = issue(run.model, nm.REG_CMD, nm.CMD_TAP_LOAD) + 1
    run.beats(8, BEYOND, BEYOND)
    run.beats(200, ON_GRID, ON_GRID)
    first = run.decided()[0]
    assert first["first_beat"] == a - 7
    assert [first[k] for k in ("DX", "EX", "DY", "EY")] == run.sums(first)
    assert grid_flags(first) == run.expect(first, (32, 40))

    # an abort after the window closed drops its decision and its sums, and
    # the next window on the grid locks
    run = GridRun(seed=66)
    run.beats(64 + 30, BEYOND, BEYOND)
    issue(run.model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    run.beats(250, ON_GRID, ON_GRID)
    aborted = [d for d in run.model.decisions if "aborted_in" in d]
    assert len(aborted) == 1 and "beats" not in aborted[0] and "conditions" not in aborted[0]
    later = [d for d in run.decided() if d["first_beat"] > aborted[0]["last_beat"]]
    for record in later:
        assert [record[k] for k in ("DX", "EX", "DY", "EY")] == run.sums(record)
        assert grid_flags(record) == run.expect(record, (32, 40))
    assert grid_flags(later[1]) == (False, False) and later[1]["conditions"]["good"]
    assert run.model.lock


def test_decision_error_with_no_decision_power():
    # QAM_SCALE 0 puts every level at 0, so D = 0 and any output is off the grid
    run = GridRun(extra=[(nm.REG_CR, 4)], seed=67, bypass=True)
    run.commit([(nm.REG_CTRL, run.ctrl & ~CTRL_CR_BYPASS)])
    run.beats(300, ON_GRID, ON_GRID)
    third = run.decided()[2]
    assert third["DX"] == 0 and third["DY"] == 0 and third["EX"] > 0
    assert grid_flags(third) == (True, True) and not third["enter"]

    # zero outputs take the inner level QS, so E = D: far off the grid
    run = GridRun(seed=68)
    zero = np.zeros((4, run.model.S), dtype=np.int64)
    for _ in range(140):
        run.step(True, zero)
    first = run.decided()[0]
    assert first["DX"] == first["EX"] == 512 * 57 ** 2 and first["qam_all"]
    assert grid_flags(first) == (True, True) and not first["enter"]

    # with QAM_SCALE 0 as well, D = E = 0 and the window is on the grid
    run = GridRun(extra=[(nm.REG_CR, 4)], seed=69)
    for _ in range(140):
        run.step(True, zero)
    first = run.decided()[0]
    assert first["DX"] == 0 and first["EX"] == 0 and first["qam_all"]
    assert grid_flags(first) == (False, False) and first["enter"]


def test_decision_error_absent_without_16qam():
    # outputs beyond both limits in a build without 16QAM: no window is tested
    run = GridRun(en_16qam=False, extra=[(nm.REG_DEC_LIM, 0)], seed=70)
    assert run.write(nm.REG_CTRL, run.ctrl | CTRL_FMT)
    run.beats(200, BEYOND, BEYOND)
    for record in run.decided()[:2]:
        assert not record["qam"] and not record["qam_all"]
        assert grid_flags(record) == (False, False)


@pytest.mark.parametrize("command, state", [(nm.CMD_RESTART, sup.RESTART), (nm.CMD_TAP_LOAD, sup.ACQUIRE)])
def test_decision_in_cycle_of_restart_does_not_lock(command, state):
    # a good window decided in cycle d, the cycle of a RESTART or TAP_LOAD
    # command, whose action is made in d + 1: no TRACK, no lock event
    run = GridRun(seed=71)
    arrivals = run.beats(64, ON_GRID, ON_GRID)
    decide = arrivals[-1] + 64
    while run.model.cycle < decide:
        run.beat(ON_GRID, ON_GRID)
    issue(run.model, nm.REG_CMD, command)
    run.beats(4, ON_GRID, ON_GRID)
    first = run.decided()[0]
    assert first["cycle"] == decide and first["conditions"]["good"] and first["state"] == sup.ACQUIRE
    assert run.model.state_at(decide) == (sup.ACQUIRE, 0)
    assert run.model.state_at(decide + 1) == (state, 0)
    assert run.model.state_at(decide + 2) == (sup.ACQUIRE, 0)
    assert run.model.apb_read(nm.REG_CNT_LOCK)[0] == 0
    assert run.model.apb_read(nm.REG_SUP_ERR)[0] == first["E"]


# =============================================================================
# 16QAM error from the first good window
# =============================================================================

# LOCK_COUNT 3 on windows of 64 beats
SUP_CTRL_COUNT3 = (nm.REG_SUP_CTRL, (3 << 8) | 0x06)


def error_kinds(model, t):
    """(CMA, radius-directed) errors of the beat that arrived in t, from its logged outputs."""
    entry = model.log[t]
    cfg = model.config
    y = entry["y"].astype(np.int64)[:, entry["pos"], :]
    yr, yi = y[..., 0], y[..., 1]
    m = yr * yr + yi * yi
    rde = np.where(m < cfg.rde_th12, cfg.rde_r1, np.where(m < cfg.rde_th23, cfg.rde_r2, cfg.rde_r3))

    def error(radius):
        return np.stack((nm.sat(nm.rnd(yr * (radius - m), 10), 12),
                         nm.sat(nm.rnd(yi * (radius - m), 10), 12)), axis=-1)

    return error(cfg.r2_16qam), error(rde)


def error_kind(model, t):
    """Which error the beat of t took, or None where both are equal."""
    cma, rde = error_kinds(model, t)
    if np.array_equal(cma, rde):
        return None
    logged = model.log[t]["e"]
    if np.array_equal(logged, rde):
        return "rde"
    assert np.array_equal(logged, cma), t
    return "cma"


def test_16qam_error_directed_from_first_good_window():
    # the first window is good, so the good count is 1 from its decision
    # cycle t_bN + 64 plus one, and the beats whose error is formed from
    # then on (t_b + 14) take the RDE radius; TRACK keeps it
    run = GridRun(extra=[SUP_CTRL_COUNT3], seed=62)
    arrivals = run.beats(64 * 5, ON_GRID, ON_GRID)
    first, second, third = run.decided()[:3]
    assert first["conditions"]["good"] and first["good_count"] == 1 and first["state"] == sup.ACQUIRE
    effect = first["cycle"] + 1
    kinds = {t: error_kind(run.model, t) for t in arrivals if first["first_beat"] <= t < third["cycle"]}
    assert all(kind in (None, "cma") for t, kind in kinds.items() if t + 14 < effect)
    assert all(kind in (None, "rde") for t, kind in kinds.items() if t + 14 >= effect)
    assert kinds[effect - 15] == "cma" and kinds[effect - 14] == "rde"
    assert third["enter"] and run.model.state_at(third["cycle"] + 1)[0] == sup.TRACK
    tracked = [t for t in arrivals if t > third["cycle"] - 14 and t in run.model.log]
    assert len(tracked) > 20 and all(error_kind(run.model, t) in (None, "rde") for t in tracked)


def test_16qam_error_back_to_cma_when_good_count_clears():
    # a window off the grid after a good one clears the good count, and the
    # beats whose error is formed after that decision take R2_16QAM again
    run = GridRun(extra=[SUP_CTRL_COUNT3], seed=63)
    run.beats(64, ON_GRID, ON_GRID)
    arrivals = run.beats(64 * 3, BEYOND, BEYOND)
    first, second = run.decided()[:2]
    assert first["conditions"]["good"] and first["good_count"] == 1
    assert not second["conditions"]["good"] and second["good_count"] == 0
    effect = second["cycle"] + 1
    late = [t for t in arrivals if effect - 20 <= t + 14 < effect + 20]
    assert all(error_kind(run.model, t) in (None, "rde" if t + 14 < effect else "cma") for t in late)


def test_16qam_error_stays_cma_while_no_window_is_good():
    # windows off the grid leave the good count at 0, so ACQUIRE keeps R2_16QAM
    run = GridRun(extra=[SUP_CTRL_COUNT3], seed=64)
    arrivals = run.beats(64 * 4, BEYOND, BEYOND)
    decided = run.decided()[:3]
    assert all(not d["conditions"]["good"] and d["good_count"] == 0 for d in decided)
    kinds = [error_kind(run.model, t) for t in arrivals if t in run.model.log]
    assert "cma" in kinds and "rde" not in kinds


def test_16qam_error_stays_directed_through_a_recenter():
    # a good walked window in ACQUIRE re-centers and keeps its good count of
    # 1, so only the beat whose error meets the action cycle takes R2_16QAM
    run = GridRun(extra=[(nm.REG_SUP_CTRL, (3 << 8) | 0x16)], seed=65)
    taps = np.zeros((4, 15, 2), dtype=np.int64)
    taps[0, 8, 0] = taps[3, 8, 0] = 256
    load_taps(run.model, taps, 1)
    issue(run.model, nm.REG_CMD, nm.CMD_TAP_LOAD)
    arrivals = run.beats(64 * 4, ON_GRID, ON_GRID)
    first, second = run.decided()[:2]
    assert first["conditions"]["good"] and first["conditions"]["walked"]
    assert first["action"] == ("recenter", True) and first["good_count"] == 1
    a = first["cycle"] + 1
    assert run.model.actions[-1]["cycle"] == a and run.model.actions[-1]["kind"] == "recenter"
    assert run.model.state_at(a) == (sup.RECENTER, 0)
    assert run.model.state_at(a + 1) == (sup.ACQUIRE, 0)
    kinds = {t: error_kind(run.model, t) for t in arrivals
             if t in run.model.log and a - 40 <= t + 14 < second["cycle"]}
    assert all(kind in (None, "cma") for t, kind in kinds.items() if t + 14 <= a)
    assert all(kind in (None, "rde") for t, kind in kinds.items() if t + 14 > a)
    assert kinds[a - 14] == "cma" and kinds[a - 13] == "rde"
