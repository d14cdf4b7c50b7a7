# =============================================================================
# test_channel.py : self-tests of the channel, bit checker and float twin
# =============================================================================

import dataclasses
import json
import pathlib

import numpy as np
import pytest

import bits
import channel
import nnq_float

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def lane_symbols(out, pol, phase=1):
    """Complex lane samples of one polarization at sample 2k + phase, in symbol units."""
    lanes = out.lanes.astype(float) / out.scale
    z = lanes[2 * pol] + 1j * lanes[2 * pol + 1]
    return z[phase::2]


def spec_lagrange(u):
    """Skew coefficients by the integer recipe of the specification."""
    recip = (10923, -43691, 65536, -43691, 10923)
    t = [512 + u - 256 * i for i in range(5)]
    coef = []
    for k in range(5):
        ta, tb, tc, td = [t[i] for i in range(5) if i != k]
        q = (ta * tb + 128) >> 8
        q = (q * tc + 128) >> 8
        q = (q * td + 128) >> 8
        coef.append(max(-2048, min(2047, (q * recip[k] + 32768) >> 16)))
    return np.array(coef)


# -----------------------------------------------------------------------------
# Payload and coding
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("order", [7, 9, 11, 15])
def test_prbs_is_maximal_length(order):
    period = (1 << order) - 1
    seq = bits.prbs(order, 2 * period + 5, state=0x5A5A & period or 1)
    assert np.array_equal(seq[:period], seq[period:2 * period])
    assert seq[:period].sum() == (period + 1) // 2
    for shorter in range(1, period):
        if period % shorter == 0:
            assert not np.array_equal(seq[:period - shorter], seq[shorter:period])


def test_gray_code_of_quadrant_difference():
    assert list(bits.QUAD_TO_BITS) == [0b00, 0b01, 0b11, 0b10]
    quads = np.array([0, 1, 3, 2, 2, 0, 3])
    points = np.array([1 + 1j, -1 + 1j, -1 - 1j, 1 - 1j])
    soft = points[quads]
    values, last = bits.decide(soft, bits.QPSK)
    expected = [0b00, 0b01, 0b11, 0b10, 0b00, 0b11, 0b10]
    assert list(values) == expected
    assert last == 3
    assert list(bits.quadrant(points.real, points.imag)) == [0, 1, 2, 3]


def test_quadrant_counts_zero_as_positive():
    re = np.array([0, -1, 0, -1, 0])
    im = np.array([0, 0, -1, -1, 5])
    assert list(bits.quadrant(re, im)) == [0, 1, 3, 2, 0]


@pytest.mark.parametrize("fmt", [bits.QPSK, bits.QAM16])
def test_encode_decode_round_trip_under_rotation(fmt):
    rng = np.random.default_rng(7)
    values = rng.integers(0, 1 << bits.BITS_PER_SYMBOL[fmt], 4000)
    symbols, quads = bits.encode(values, fmt)
    assert np.isclose(np.mean(np.abs(symbols) ** 2), 1.0, rtol=0.05)
    assert np.array_equal(bits.quadrant(symbols.real, symbols.imag), quads)
    for turns in range(4):
        rotated = symbols * 1j ** turns * 40.0
        decoded, _ = bits.decide(rotated, fmt, threshold=2.0 * 40.0 * bits.QAM16_SCALE)
        assert np.array_equal(decoded[1:], values[1:])


def test_pack_and_unpack_are_inverse():
    rng = np.random.default_rng(3)
    stream = rng.integers(0, 2, 400).astype(np.uint8)
    for fmt in (bits.QPSK, bits.QAM16):
        values = bits.pack_symbols(stream, fmt)
        assert np.array_equal(bits.unpack_symbols(values[None, :], fmt)[0], stream)


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------

def test_checker_finds_swap_delay_and_counts_errors():
    rng = np.random.default_rng(11)
    tx = rng.integers(0, 4, (2, 6000))
    delay = 9
    rx = np.zeros_like(tx)
    rx[0, delay:] = tx[1, :-delay]
    rx[1, delay + 1:] = tx[0, :-delay - 1]
    flips = [(0, 3000, 1), (0, 3001, 3), (1, 4500, 2), (1, 5999, 1)]
    for pol, n, mask in flips:
        rx[pol, n] ^= mask
    found = bits.check_bits(rx, tx, bits.QPSK, start=2000)
    assert [a.tx_pol for a in found] == [1, 0]
    assert [a.delay for a in found] == [delay, delay + 1]
    assert [a.errors for a in found] == [3, 2]
    assert list(found[0].error_symbols) == [3000, 3001]
    assert bits.distinct(found)


def test_checker_reports_same_polarization():
    rng = np.random.default_rng(12)
    tx = rng.integers(0, 4, (2, 3000))
    rx = np.stack((tx[0], np.roll(tx[0], 2)))
    found = bits.check_bits(rx, tx, bits.QPSK)
    assert not bits.distinct(found)


def test_quadrant_checker_finds_rotation():
    rng = np.random.default_rng(13)
    values = rng.integers(0, 4, (2, 3000))
    symbols = np.stack([bits.encode(v, bits.QPSK)[0] for v in values])
    quads = bits.quadrant(symbols.real, symbols.imag)
    rx = np.zeros_like(symbols)
    rx[0, 4:] = symbols[0, :-4] * 1j
    rx[1, 4:] = symbols[1, :-4] * -1
    rx[1, 2000] *= 1j
    found = bits.check_quadrants(rx, quads, start=10)
    assert [(a.tx_pol, a.delay, a.rotation) for a in found] == [(0, 4, 1), (1, 4, 2)]
    assert [a.errors for a in found] == [0, 1]


def test_cycle_slip_costs_one_symbol_of_bits():
    rng = np.random.default_rng(14)
    values = rng.integers(0, 4, 2000)
    symbols, _ = bits.encode(values, bits.QPSK)
    slipped = symbols.copy()
    slipped[1000:] *= 1j
    decoded, _ = bits.decide(slipped, bits.QPSK)
    wrong = np.flatnonzero(decoded != values)
    assert list(wrong) == [1000]


# Output Y of the 16QAM gap case on seed 4, around the gap
GAP_CASE = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "qam_gap_s4.json"


def gap_case(output=1):
    case = json.loads(GAP_CASE.read_text())
    entry = case["outputs"][output]
    wrong = np.array(entry["wrong"], dtype=np.int64)
    turns = np.array(entry["turns"], dtype=np.int64)
    return wrong, turns, case["first"], entry["fill"], case["span"]


def test_gap_split_of_seed_4():
    wrong, turns, first, fill, span = gap_case()
    split = bits.split_gap_errors(wrong, turns, first, fill, span)
    assert list(split.fill - first) == [7, 8, 11, 12, 13, 14, 15]
    assert list(split.tail - first) == [16]
    assert split.other.size == 0
    assert (split.before, split.after) == (0, 0)

    wrong, turns, first, fill, span = gap_case(output=0)
    split = bits.split_gap_errors(wrong, turns, first, fill, span)
    assert split.fill.size + split.tail.size + split.other.size == 0


def test_gap_split_refuses_inner_bit_after_fill():
    wrong, turns, first, fill, span = gap_case()
    wrong[first + fill] |= 0b0100
    split = bits.split_gap_errors(wrong, turns, first, fill, span)
    assert split.tail.size == 0
    assert list(split.other - first) == [16]


def test_gap_split_refuses_error_past_tail():
    wrong, turns, first, fill, span = gap_case()
    wrong[first + fill + 1] ^= 0b0001
    split = bits.split_gap_errors(wrong, turns, first, fill, span)
    assert list(split.other - first) == [17]


def test_gap_split_refuses_tail_off_its_quadrant():
    wrong, turns, first, fill, span = gap_case()
    turns[first + fill] = (turns[first + fill] + 1) % 4
    split = bits.split_gap_errors(wrong, turns, first, fill, span)
    assert list(split.other - first) == [16]


def test_gap_split_takes_quadrant_jump_at_tail():
    # The unwrap can step a quarter turn between the fill and the next sub-block.
    wrong, turns, first, fill, span = gap_case()
    turns[first + fill:] = (turns[first + fill:] + 1) % 4
    split = bits.split_gap_errors(wrong, turns, first, fill, span)
    assert list(split.tail - first) == [16]
    assert (split.before, split.after) == (0, 1)


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------

def test_back_to_back_lanes():
    out = channel.generate(channel.ChannelConfig(symbols=6000, seed=2))
    assert out.lanes.dtype == np.int8
    assert out.lanes.shape == (4, 12000)
    rms = np.sqrt(np.mean(out.lanes.astype(float) ** 2, axis=1))
    assert np.all(np.abs(rms - 32.0) < 1.0)
    assert out.clipped == 0.0
    for pol in range(2):
        error = lane_symbols(out, pol) - out.tx_symbols[pol]
        assert np.sqrt(np.mean(np.abs(error) ** 2)) < 0.03
    assert out.tx_bits.shape == (2, 12000)
    assert np.array_equal(bits.pack_symbols(out.tx_bits[1], bits.QPSK), out.tx_values[1])


def test_beats_shape():
    out = channel.generate(channel.ChannelConfig(symbols=1000, seed=2))
    beats = channel.to_beats(out.lanes, 48)
    assert beats.shape == (4, 20, 96)
    assert np.array_equal(beats[2, 3], out.lanes[2, 3 * 96:4 * 96])


@pytest.mark.parametrize("snr", [8.0, 12.0, 16.0])
def test_snr_per_symbol(snr):
    out = channel.generate(channel.ChannelConfig(symbols=30000, seed=4, snr_db=snr))
    error = np.concatenate([lane_symbols(out, p) - out.tx_symbols[p] for p in range(2)])
    measured = -10.0 * np.log10(np.mean(np.abs(error) ** 2))
    assert abs(measured - snr) < 0.15


def test_sixteen_qam_levels():
    out = channel.generate(channel.ChannelConfig(symbols=8000, seed=5, fmt=bits.QAM16, rms_lsb=24.0))
    for pol in range(2):
        error = lane_symbols(out, pol) - out.tx_symbols[pol]
        assert np.sqrt(np.mean(np.abs(error) ** 2)) < 0.04
    assert set(np.unique(np.round(np.abs(out.tx_symbols.real) * np.sqrt(10)))) == {1.0, 3.0}


def test_lagrange_filter_delays():
    for delay in (1.7, 2.0, 2.3):
        h = channel.lagrange_taps(delay, 5)
        assert np.isclose(h.sum(), 1.0)
        assert np.isclose(np.sum(np.arange(5) * h), delay)
    assert np.allclose(channel.lagrange_taps(2.0, 5), [0, 0, 1, 0, 0])


def test_rotation_sections_are_unitary():
    angles = (0.3, -1.1, 2.0)
    out = channel.generate(channel.ChannelConfig(symbols=4000, seed=6, sections=3, angles=angles))
    total = np.sum(angles)
    x, y = channel.rotate(out.tx_symbols[0], out.tx_symbols[1], total)
    assert np.sqrt(np.mean(np.abs(lane_symbols(out, 0) - x) ** 2)) < 0.03
    assert np.sqrt(np.mean(np.abs(lane_symbols(out, 1) - y) ** 2)) < 0.03


def test_waveplate_differential_delay():
    rng = np.random.default_rng(8)
    h = channel.rrc_taps(0.1, 32)
    up = np.zeros(16384, dtype=complex)
    up[::2] = rng.choice([-1.0, 1.0], 8192) + 1j * rng.choice([-1.0, 1.0], 8192)
    signal = np.convolve(up, h)[:up.size]
    dgd = 0.4
    x, y = channel.waveplate(signal, signal, [0.0], dgd)
    spectrum = np.fft.fft(x[200:-200]) * np.conj(np.fft.fft(y[200:-200]))
    freq = np.fft.fftfreq(x.size - 400)
    band = np.abs(freq) < 0.08
    slope = np.polyfit(2 * np.pi * freq[band], np.unwrap(np.angle(spectrum[band])), 1)[0]
    assert abs(-slope - dgd) < 0.005


def test_rotation_step_of_center_section():
    step = 3000
    cfg = channel.ChannelConfig(symbols=6000, seed=9, sections=3, angles=(0.0, 0.0, 0.0),
                                step_symbol=step, step_deg=30.0)
    out = channel.generate(cfg)
    rx = lane_symbols(out, 0)
    x, _ = channel.rotate(out.tx_symbols[0], out.tx_symbols[1], np.deg2rad(30.0))
    assert np.sqrt(np.mean(np.abs(rx[:step - 20] - out.tx_symbols[0, :step - 20]) ** 2)) < 0.03
    assert np.sqrt(np.mean(np.abs(rx[step + 20:] - x[step + 20:]) ** 2)) < 0.03


def test_coupling_45_degrees_splits_power():
    out = channel.generate(channel.ChannelConfig(symbols=4000, seed=10, coupling_deg=45.0))
    expected = (out.tx_symbols[0] + out.tx_symbols[1]) / np.sqrt(2.0)
    assert np.sqrt(np.mean(np.abs(lane_symbols(out, 0) - expected) ** 2)) < 0.03


def test_dispersion_off_by_default():
    cfg = channel.ChannelConfig(symbols=3000, seed=12, snr_db=14.0, sections=4, dgd=0.1, clock_ppm=20.0)
    plain = channel.generate(cfg)
    explicit = channel.generate(dataclasses.replace(cfg, dispersion_ps_nm=0.0))
    assert np.array_equal(plain.lanes, explicit.lanes)
    assert np.array_equal(plain.tx_bits, explicit.tx_bits)


def test_dispersion_group_delay_sign():
    # A narrow pulse at +f0 arrives lambda^2 D f0 / c earlier, as the high
    # frequencies of standard fibre do
    rate = 50e9
    n = np.arange(8192)
    f0 = 8e9
    pulse = np.exp(-0.5 * ((n - 4096) / 60.0) ** 2) * np.exp(2j * np.pi * f0 * n / rate)
    d_ps_nm = 2000.0
    out = channel.disperse(pulse, d_ps_nm, rate)
    shift = (np.sum(n * np.abs(out) ** 2) - np.sum(n * np.abs(pulse) ** 2)) / np.sum(np.abs(pulse) ** 2)
    expected = -channel.WAVELENGTH_M ** 2 * d_ps_nm * 1e-3 * f0 / channel.LIGHT_SPEED * rate
    assert abs(shift - expected) < 0.05 * abs(expected)
    assert np.allclose(channel.disperse(out, -d_ps_nm, rate), pulse, atol=1e-9)


@pytest.mark.parametrize("d_ps_nm", [-2500.0, 1500.0])
def test_dispersion_undone_on_the_lanes(d_ps_nm):
    out = channel.generate(channel.ChannelConfig(symbols=8000, seed=13, dispersion_ps_nm=d_ps_nm))
    lanes = out.lanes.astype(float) / out.scale
    edge = 150
    for pol in range(2):
        z = lanes[2 * pol] + 1j * lanes[2 * pol + 1]
        tx = out.tx_symbols[pol, edge:-edge]
        assert np.sqrt(np.mean(np.abs(z[1::2][edge:-edge] - tx) ** 2)) > 0.3
        undone = channel.disperse(z, -d_ps_nm, 2.0 * out.config.baud)
        assert np.sqrt(np.mean(np.abs(undone[1::2][edge:-edge] - tx) ** 2)) < 0.05


def test_frequency_offset():
    offset = 300e6
    out = channel.generate(channel.ChannelConfig(symbols=20000, seed=11, freq_offset_hz=offset))
    rx = lane_symbols(out, 0)
    ratio = rx / out.tx_symbols[0]
    step = np.angle(np.sum(ratio[1:] * np.conj(ratio[:-1]))) / (2 * np.pi)
    assert abs(step * 25e9 - offset) < 0.005 * offset


def test_carrier_phase():
    phase = 0.4
    cfg = channel.ChannelConfig(symbols=4000, seed=13, sections=2, dgd=0.03)
    plain = channel.generate(cfg)
    turned = channel.generate(channel.ChannelConfig(**dict(vars(cfg), carrier_phase_rad=phase)))
    assert np.array_equal(plain.tx_symbols, turned.tx_symbols)
    ratio = lane_symbols(turned, 0) / lane_symbols(plain, 0)
    assert abs(np.angle(np.mean(ratio)) - phase) < 0.01


def test_format_switches():
    first, second = 1000, 2500
    cfg = channel.ChannelConfig(symbols=4000, seed=14,
                                format_switches=((first, bits.QAM16), (second, bits.QPSK)))
    out = channel.generate(cfg)
    qam = slice(first, second)
    assert out.tx_values[:, :first].max() < 4 and out.tx_values[:, second:].max() < 4
    assert out.tx_values[:, qam].max() == 15
    assert np.allclose(np.mean(np.abs(out.tx_symbols[:, qam]) ** 2), 1.0, atol=0.05)
    assert out.tx_bits.shape == (2, 2 * 4000 + 2 * (second - first))
    for pol in range(2):
        error = lane_symbols(out, pol) - out.tx_symbols[pol]
        assert np.sqrt(np.mean(np.abs(error) ** 2)) < 0.04

    # differential quadrants run on across both switches
    for pol in range(2):
        values, _ = bits.decide(out.tx_symbols[pol, :first], bits.QPSK, int(out.tx_quads[pol, 0]))
        assert np.array_equal(values[1:], out.tx_values[pol, 1:first])
        for start, stop, fmt in ((first, second, bits.QAM16), (second, 4000, bits.QPSK)):
            values, _ = bits.decide(out.tx_symbols[pol, start:stop], fmt, int(out.tx_quads[pol, start - 1]))
            assert np.array_equal(values, out.tx_values[pol, start:stop])


def test_phase_noise_variance():
    linewidth = 5e6
    out = channel.generate(channel.ChannelConfig(symbols=40000, seed=12, linewidth_hz=linewidth, rrc_span=16))
    ratio = lane_symbols(out, 0) / out.tx_symbols[0]
    increments = np.angle(ratio[1:] * np.conj(ratio[:-1]))
    expected = 2 * np.pi * linewidth / 25e9
    assert abs(np.var(increments) / expected - 1.0) < 0.2


def test_skew_equals_timing_offset_and_integer_shift():
    base = channel.ChannelConfig(symbols=3000, seed=13)
    skewed = channel.generate(channel.ChannelConfig(symbols=3000, seed=13, skew=(0.4,) * 4))
    early = channel.generate(channel.ChannelConfig(symbols=3000, seed=13, timing_offset=-0.4))
    assert np.array_equal(skewed.lanes, early.lanes)

    plain = channel.generate(base)
    shifted = channel.generate(channel.ChannelConfig(symbols=3000, seed=13, skew=(0.0, 2.0, 0.0, 0.0)))
    # The ADC scale is taken over all lanes, so allow one LSB of rounding
    assert np.max(np.abs(shifted.lanes[1, 2:].astype(int) - plain.lanes[1, :-2])) <= 1
    assert np.max(np.abs(shifted.lanes[0].astype(int) - plain.lanes[0])) <= 1


def test_fractional_skew_moves_lane():
    plain = channel.generate(channel.ChannelConfig(symbols=3000, seed=13, rms_lsb=100.0))
    skewed = channel.generate(channel.ChannelConfig(symbols=3000, seed=13, rms_lsb=100.0,
                                                    skew=(0.0, 0.0, 0.5, 0.0)))
    a = plain.lanes[2].astype(float)
    b = skewed.lanes[2].astype(float)
    # A half-sample delay puts the lane between its own neighbours
    midpoint = 0.5 * (a[100:-100] + a[99:-101])
    assert np.corrcoef(b[100:-100], midpoint)[0, 1] > 0.98


def test_sampling_clock_offset():
    ppm = 200.0
    out = channel.generate(channel.ChannelConfig(symbols=40000, seed=14, clock_ppm=ppm))
    lanes = out.lanes.astype(float)
    rx = lanes[0] + 1j * lanes[1]
    end = 39000
    drift = (2 * end + 1) * ppm * 1e-6
    best = max(range(-2, 40), key=lambda lag: abs(np.vdot(out.tx_symbols[0, end - 500:end],
                                                          rx[2 * (end - 500) + 1 + lag:2 * end + 1 + lag:2])))
    assert abs(best - drift) <= 1.0


def test_quantization_level_and_dc():
    out = channel.generate(channel.ChannelConfig(symbols=10000, seed=15, rms_lsb=20.0,
                                                 dc_lsb=(3.0, -2.0, 0.0, 5.0)))
    lanes = out.lanes.astype(float)
    assert np.allclose(lanes.mean(axis=1), [3.0, -2.0, 0.0, 5.0], atol=0.5)
    assert np.all(np.abs(lanes.std(axis=1) - 20.0) < 1.0)


def test_seed_reproducible():
    cfg = channel.ChannelConfig(symbols=2000, seed=21, snr_db=10.0, sections=4, dgd=0.1, linewidth_hz=1e6)
    a = channel.generate(cfg)
    b = channel.generate(cfg)
    assert np.array_equal(a.lanes, b.lanes)
    assert np.array_equal(a.angles, b.angles)


# -----------------------------------------------------------------------------
# Floating-point twin
# -----------------------------------------------------------------------------

def test_skew_coefficients_match_integer_recipe():
    assert list(spec_lagrange(0)) == [0, 0, 1024, 0, 0]
    for u in (0, 1, 37, 128, 200, 255):
        _, h = nnq_float.lagrange_skew(u)
        assert np.max(np.abs(h - spec_lagrange(u))) <= 2.0


def test_default_config_is_reset_state():
    writes = dict(nnq_float.register_writes(nnq_float.FloatConfig()))
    reg = nnq_float.REG
    assert writes[reg["CTRL"]] == 0x70
    assert writes[reg["INGEST"]] == (256 << 16) | (9 << 8) | 12
    assert writes[reg["AGC_TARGET"]] == 1024
    assert writes[reg["STEP"]] == (16 << 16) | (11 << 8) | 6
    assert writes[reg["R2_QPSK"]] == 8192
    assert writes[reg["GRAD_POS0"]] == 0 | 6 << 8 | 12 << 16 | 18 << 24
    assert writes[reg["GRAD_POS1"]] == 24 | 30 << 8 | 36 << 16 | 42 << 24
    assert writes[reg["CR"]] == (57 << 8) | 8
    assert writes[reg["CMD"]] == 1


def test_angle_of_zero_is_zero():
    assert nnq_float.ANGLE_OF_ZERO == 0
    assert nnq_float.angle(0j) == 0
    assert np.isclose(nnq_float.angle(-1j), -16384.0)


def test_center_spike_is_a_delay():
    out = channel.generate(channel.ChannelConfig(symbols=480, seed=16))
    cfg = nnq_float.FloatConfig(freeze=True, cr_bypass=True, dc_en=False, agc_en=False, freq_en=False)
    result = nnq_float.run(out.lanes, cfg)
    lanes = out.lanes.astype(float)
    x = np.concatenate((np.zeros(9), lanes[0] + 1j * lanes[1]))
    y = np.concatenate((np.zeros(9), lanes[2] + 1j * lanes[3]))
    m = 2 * np.arange(480)
    assert np.array_equal(result.y[0].reshape(-1), 2.0 * x[m])
    assert np.array_equal(result.y[1].reshape(-1), 2.0 * y[m])
    assert np.all(result.taps[:, 0, 7] == 256.0)


def test_sixteen_qam_back_to_back_is_error_free():
    out = channel.generate(channel.ChannelConfig(symbols=9600, seed=17, fmt=bits.QAM16, snr_db=25.0))
    cfg = nnq_float.FloatConfig(fmt=bits.QAM16, freeze=True, cr_bypass=True)
    result = nnq_float.run(out.lanes, cfg)
    found = bits.check_bits(result.bits.reshape(2, -1), out.tx_values, bits.QAM16, start=100)
    assert [a.delay for a in found] == [5, 5]
    assert [a.errors for a in found] == [0, 0]


def test_float_twin_acquires_pmd_channel():
    cfg = channel.ChannelConfig(symbols=60000, seed=3, snr_db=12.0, sections=10, dgd=0.03,
                                coupling_deg=45.0, freq_offset_hz=200e6, linewidth_hz=100e3)
    out = channel.generate(cfg)
    result = nnq_float.run(out.lanes, nnq_float.FloatConfig())
    found = bits.check_bits(result.bits.reshape(2, -1), out.tx_values, bits.QPSK, start=30000)
    assert bits.distinct(found)
    assert sum(a.errors for a in found) / sum(a.bits for a in found) < 1e-3
    assert nnq_float.evm_snr_db(result.soft[:, -200:]) > 11.0
    assert abs(np.mean(result.dphi[-200:]) - 200e6 / 25e9 * 65536) < 30.0


# -----------------------------------------------------------------------------
# Twin against the bit-exact model
# -----------------------------------------------------------------------------

def run_exact(lanes, cfg):
    import nnq_model
    model = nnq_model.NnqModel(cfg.P, cfg.G, cfg.B)
    model.log_enabled = False
    for addr, data in nnq_float.register_writes(cfg):
        model.apb_write(addr, data)
    beats = channel.to_beats(lanes, cfg.P)
    soft, hard = [], []
    for b in range(beats.shape[1] + nnq_model.LATENCY):
        out = model.step(True, *beats[:, b]) if b < beats.shape[1] else model.step(False)
        if out["valid"]:
            soft.append(out["soft"])
            hard.append(out["bits"])
    soft = np.asarray(soft)
    return np.transpose(soft[..., 0] + 1j * soft[..., 1], (1, 0, 2)), np.transpose(np.asarray(hard), (1, 0, 2))


@pytest.mark.parametrize("freeze,bound", [(True, 4.0), (False, 8.0)])
def test_twin_tracks_bit_exact_model(freeze, bound):
    out = channel.generate(channel.ChannelConfig(symbols=48 * 240, seed=2, snr_db=20.0, freq_offset_hz=300e6))
    cfg = nnq_float.FloatConfig(freeze=freeze)
    soft, hard = run_exact(out.lanes, cfg)
    result = nnq_float.run(out.lanes, cfg)
    twin = np.clip(result.soft.real, -128, 127) + 1j * np.clip(result.soft.imag, -128, 127)

    # Compare modulo a quarter turn, because the first beats run on the angle of
    # a zero frequency word and can leave the outputs in another quadrant.
    skip = 40
    distance = np.min(np.stack([np.abs(soft - twin * 1j ** k).max(axis=2) for k in range(4)]), axis=0)
    assert distance[:, skip:].max() <= bound
    assert np.array_equal(hard[:, skip:], result.bits[:, skip:])
