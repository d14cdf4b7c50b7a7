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
        nm.REG_INGEST: (256 << 16) | (12 << 8) | 10,
        nm.REG_AGC_TARGET: 1024,
        nm.REG_STEP: (16 << 16) | (11 << 8) | 8,
        nm.REG_R2_QPSK: 8192,
        nm.REG_R2_16QAM: 10813,
        nm.REG_RDE_R1: 1638,
        nm.REG_RDE_R2: 8192,
        nm.REG_RDE_R3: 14746,
        nm.REG_RDE_TH12: 4915,
        nm.REG_RDE_TH23: 11469,
        nm.REG_GRAD_POS0: 0 | (6 << 8) | (12 << 16) | (18 << 24),
        nm.REG_GRAD_POS1: 24 | (30 << 8) | (36 << 16) | (42 << 24),
        nm.REG_CR: 4,
        nm.REG_LOAD_PHASE: 0,
        nm.REG_SNAP_PHASE: 0,
    }
    for addr, value in expect.items():
        assert read(model, addr) == (value, False), hex(addr)

    layout = NnqModel(P=4, G=4, B=4)
    assert read(layout, nm.REG_GRAD_POS0) == (0 | (1 << 8) | (2 << 16) | (3 << 24), False)
    assert read(layout, nm.REG_GRAD_POS1) == (0, False)


def test_register_access_rules():
    model = NnqModel(P=4, G=4, B=4)

    # unmapped, unaligned and word 15 of the tap ranges
    for addr in (0x01C, 0x03C, 0x04C, 0x08C, 0x3FC, 0x43C, 0x504, 0x83C, 0x8FC, 0x904, 0x041, 0xFFC):
        assert model.apb_read(addr) == (0, True), hex(addr)
        assert write(model, addr, 0xFFFFFFFF), hex(addr)

    # read-only registers ignore writes without error
    assert not write(model, nm.REG_ID, 0)
    assert read(model, nm.REG_ID) == (0x4E4E5101, False)
    assert not write(model, nm.REG_SNAP_TAP, 0x1234)
    assert read(model, nm.REG_SNAP_TAP) == (0, False)

    # byte strobes and field masks
    assert not write(model, nm.REG_INGEST, 0xFFFFFFFF, strb=0b0010)
    assert read(model, nm.REG_INGEST) == ((256 << 16) | (0x1F << 8) | 10, False)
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
    tens = np.full(8, 10)
    t0 = model.cycle
    for _ in range(6):
        model.step(True, tens, zeros, zeros, zeros)
        if model.cycle <= t0 + 4:
            assert model.dc_state[0] == 0
    # updates at t0 + 4 and t0 + 5: 20480 >> 10 = 20, then 20 + (20480 - 160) >> 10 = 39
    assert model.cycle == t0 + 6
    assert list(model.dc_state) == [39, 0, 0, 0]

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
    zeros = np.zeros(8, dtype=int)
    t0 = model.cycle
    model.step(True, zeros, zeros, zeros, zeros)
    while model.cycle < t0 + 8:
        assert list(model.gain_state) == [65536] * 4
        idle(model)
    # (1024 * 8 - 0) >> 12 = 2, made in cycle t0 + 7
    assert list(model.gain_state) == [65538] * 4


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
    for out in outputs.values():
        assert out["ted"] == 0 and not out["ted_valid"] and not out["irq"]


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
    commit(model, [(nm.REG_CTRL, 0)])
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

    # g_xx[7] = -177 * 50 = -8850, delta = (-8850 + 128) >> 8 = -35
    acc = model.accumulators()
    expect = np.zeros((4, 15, 2), dtype=int)
    expect[0, 7, 0] = 262144 - 35
    expect[3, 7, 0] = 262144
    assert np.array_equal(acc, expect)
    assert model.taps(t1 + 15)[0][0][7][0] == 256
    assert model.taps(t1 + 16)[0][0][7][0] == 255


def test_leak_and_freeze():
    P, S = 4, 8
    model = NnqModel(P=P, G=4, B=4)
    commit(model, [(nm.REG_CTRL, CTRL_LEAK_EN), (nm.REG_STEP, (4 << 16) | (11 << 8) | 8)])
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
        F = (F[0] + ((16 * Fb_r - F[0]) >> freq_shift), F[1] + ((16 * Fb_i - F[1]) >> freq_shift))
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


def test_freeze_sampled_at_arrival_plus_23():
    P, S = 4, 8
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

    # the last update is that of beat t_a - 23, which lands in W(t_a - 7)
    assert not np.array_equal(model.taps(t_a - 8)[0], model.taps(t_a - 7)[0])
    for t in range(t_a - 7, t_a + 30):
        assert np.array_equal(model.taps(t)[0], model.taps(t_a - 7)[0]), t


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
