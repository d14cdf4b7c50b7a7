# =============================================================================
# test_cdc_math.py : self-tests of the compensator's bit-exact model
# =============================================================================

import math

import numpy as np
import pytest

import cdc_math as cm

SIZES = (32, 256)


def natural_spectrum(even, odd):
    """Bins 0 to N-1 from the two halves in lane order."""
    n_fft = 2 * even.shape[-2]
    spectrum = np.zeros(even.shape[:-2] + (n_fft,), dtype=complex)
    spectrum[..., cm.lane_bins(n_fft, 0)] = cm.to_complex(even)
    spectrum[..., cm.lane_bins(n_fft, 1)] = cm.to_complex(odd)
    return spectrum


def lane_halves(spectrum):
    n_fft = spectrum.shape[-1]
    pairs = cm.as_pairs(spectrum)
    return pairs[..., cm.lane_bins(n_fft, 0), :], pairs[..., cm.lane_bins(n_fft, 1), :]


def forward_error(points):
    n_fft = points.shape[-2]
    even, odd = cm.forward(points)
    exact = np.fft.fft(cm.to_complex(points) * 2 ** cm.IN_SHIFT, axis=-1) / n_fft
    return np.abs(natural_spectrum(even, odd) - exact)


# -----------------------------------------------------------------------------
# Table, twiddles and coefficients
# -----------------------------------------------------------------------------

def test_sine_table_quadrants():
    p = np.arange(cm.TABLE_SIZE)
    exact = 16384.0 * np.sin(2 * np.pi * p / cm.TABLE_SIZE)
    assert np.max(np.abs(cm.sin_q(p) - exact)) <= 0.5
    assert np.max(np.abs(cm.cos_q(p) - 16384.0 * np.cos(2 * np.pi * p / cm.TABLE_SIZE))) <= 0.5
    assert cm.sin_q(256) == 16384 and cm.sin_q(768) == -16384 and cm.sin_q(512) == 0
    assert np.array_equal(cm.sin_q(p), -cm.sin_q((cm.TABLE_SIZE - p) % cm.TABLE_SIZE))


@pytest.mark.parametrize("n_fft", SIZES)
def test_twiddles_are_rounded_exponentials(n_fft):
    p = np.arange(n_fft)
    re, im = cm.twiddle(n_fft, p)
    exact = 16384.0 * np.exp(-2j * np.pi * p / n_fft)
    assert np.max(np.abs(re - exact.real)) <= 0.5
    assert np.max(np.abs(im - exact.imag)) <= 0.5


@pytest.mark.parametrize("n_fft", SIZES)
@pytest.mark.parametrize("beta,gain", [(0, 1024), (0, 0), (1, 1), (-1, 2047), (2 ** 19 - 1, 2047),
                                       (-2 ** 19, 2047), (6411, 1024), (-6411, 700), (123457, 1500)])
def test_coefficients_follow_the_phase_recipe(n_fft, beta, gain):
    coefs = cm.coefficients(beta, gain, n_fft)
    assert coefs.shape == (n_fft, 2)
    assert np.all(np.abs(coefs) <= 2047)
    for k in range(n_fft):
        k_s = k if k < n_fft // 2 else k - n_fft
        phi = (beta * k_s * k_s - k_s * 2 ** 21) % 2 ** 24
        p = ((phi + 2 ** 13) >> 14) % 1024
        angle = 2 * math.pi * p / 1024
        assert abs(coefs[k, 0] - gain * math.cos(angle)) <= 0.5 + gain / 32768 + 1e-9
        assert abs(coefs[k, 1] - gain * math.sin(angle)) <= 0.5 + gain / 32768 + 1e-9
    # Table phase within half a step of the exact phase
    k_s = cm.signed_bins(n_fft)
    p = ((beta * k_s * k_s - k_s * 2 ** 21 + 2 ** 13) >> 14) % 1024
    exact = cm.float_coefficients(beta, 1024, n_fft)
    assert np.max(np.abs(np.angle(exact * np.exp(-2j * np.pi * p / 1024)))) <= np.pi / 1024 + 1e-12


@pytest.mark.parametrize("n_fft", SIZES)
def test_reset_coefficients_are_the_pure_delay(n_fft):
    coefs = cm.reset_coefficients(n_fft)
    delay = 1024 * cm.float_coefficients(0, 1024, n_fft)
    assert np.max(np.abs(cm.to_complex(coefs) - delay)) <= 1.0
    assert coefs[0].tolist() == [1024, 0]


def test_coefficient_arguments_are_range_checked():
    with pytest.raises(ValueError):
        cm.coefficients(2 ** 19, 1024, 32)
    with pytest.raises(ValueError):
        cm.coefficients(0, 2048, 32)


# -----------------------------------------------------------------------------
# Forward transform
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("n_fft", SIZES)
def test_forward_random_full_scale(n_fft):
    rng = np.random.default_rng(n_fft)
    points = rng.integers(-128, 128, (400, n_fft, 2))
    assert np.max(forward_error(points)) < 2.2 * math.log2(n_fft)


@pytest.mark.parametrize("n_fft", SIZES)
def test_forward_corners(n_fft):
    corners = [np.full((n_fft, 2), -128), np.full((n_fft, 2), 127),
               np.tile([[-128, 127]], (n_fft, 1)), np.tile([[127, -128], [-128, 127]], (n_fft // 2, 1))]
    impulses = np.zeros((n_fft, n_fft, 2), dtype=np.int64)
    impulses[np.arange(n_fft), np.arange(n_fft)] = [-128, 127]
    n = np.arange(n_fft)
    tones = [np.round(127 * np.stack((np.cos(2 * np.pi * k * n / n_fft), np.sin(2 * np.pi * k * n / n_fft)),
                                     axis=-1)).astype(np.int64) for k in range(n_fft)]
    points = np.concatenate((np.stack(corners), impulses, np.stack(tones)))
    assert np.max(forward_error(points)) < 2.2 * math.log2(n_fft)


@pytest.mark.parametrize("n_fft", SIZES)
def test_forward_halves_hold_their_bins(n_fft):
    for k in range(n_fft):
        n = np.arange(n_fft)
        tone = np.round(100 * np.exp(2j * np.pi * k * n / n_fft))
        even, odd = cm.forward(cm.as_pairs(tone))
        half = odd if k % 2 else even
        lane = int(np.argmax(np.abs(cm.to_complex(half))))
        assert cm.lane_bins(n_fft, k % 2)[lane] == k


# -----------------------------------------------------------------------------
# Inverse transform
# -----------------------------------------------------------------------------

def inverse_error(even, odd):
    n_fft = 2 * even.shape[-2]
    exact = np.fft.ifft(natural_spectrum(even, odd), axis=-1) * n_fft
    return np.abs(cm.to_complex(cm.inverse(even, odd)) - exact)


@pytest.mark.parametrize("n_fft", SIZES)
def test_inverse_random_within_bound(n_fft):
    rng = np.random.default_rng(n_fft + 1)
    # Largest component that cannot saturate any stage
    limit = int(32767 / (n_fft * math.sqrt(2))) - 4
    even = rng.integers(-limit, limit + 1, (300, n_fft // 2, 2))
    odd = rng.integers(-limit, limit + 1, (300, n_fft // 2, 2))
    assert np.max(inverse_error(even, odd)) < 2.7 * n_fft


@pytest.mark.parametrize("n_fft", SIZES)
def test_inverse_of_filtered_spectra_within_bound(n_fft):
    rng = np.random.default_rng(n_fft + 2)
    # Half scale, so the dispersed block stays clear of saturation
    points = rng.integers(-64, 64, (200, n_fft, 2))
    even, odd = cm.forward(points)
    coefs = cm.coefficients(cm.beta_from_ps_nm(1500, n_fft), 1024, n_fft)
    even_y, odd_y = cm.multiply(even, coefs, 0), cm.multiply(odd, coefs, 1)
    assert np.max(inverse_error(even_y, odd_y)) < 2.7 * n_fft


@pytest.mark.parametrize("n_fft", SIZES)
def test_inverse_saturates_every_stage(n_fft):
    half = n_fft // 2
    full = np.full((half, 2), 32767)
    y = cm.inverse(full, full)
    assert np.max(y) == 32767 and np.min(y) >= -32768
    y = cm.inverse(-full - 1, -full - 1)
    assert np.min(y) == -32768 and np.max(y) <= 32767


# -----------------------------------------------------------------------------
# Multiply, output and monitor
# -----------------------------------------------------------------------------

def test_multiply_rounds_and_saturates():
    n_fft = 32
    coefs = np.zeros((n_fft, 2), dtype=np.int64)
    coefs[cm.lane_bins(n_fft, 1)[3]] = [2047, -2048]
    half = np.zeros((n_fft // 2, 2), dtype=np.int64)
    half[3] = [32767, 32767]
    half[4] = [513, -511]
    out = cm.multiply(half, coefs, 1)
    assert out[3].tolist() == [32767, -32]
    assert np.count_nonzero(out) == 2
    coefs[cm.lane_bins(n_fft, 1)[4]] = [1, 0]
    out = cm.multiply(half, coefs, 1)
    assert out[4].tolist() == [1, 0]


def test_output_drops_the_overlap_and_counts_saturation():
    n_fft = 32
    y = np.arange(n_fft * 2).reshape(n_fft, 2) * 128 - 64
    y[10] = [127 * 128 + 64, -128 * 128 - 65]
    beat0, beat1, count = cm.output(y)
    assert beat0.shape == (12, 2) and beat1.shape == (12, 2)
    assert beat0[0].tolist() == [16, 17]
    assert beat1[-1].tolist() == [62, 63]
    assert beat0[2].tolist() == [127, -128]
    assert count == 2


def test_monitor_energy_by_hand():
    n_fft = 32
    rng = np.random.default_rng(5)
    even = rng.integers(-32768, 32768, (16, 2))
    odd = rng.integers(-32768, 32768, (16, 2))
    sels = [(0, 0)] * 16
    sels[0] = (1, 3)
    sels[5] = (1, 8 + 1)
    sels[9] = (1, 7)
    sels[12] = (0, 2)
    total = 0
    for half, q in ((even, 3), (even, 1), (odd, 7)):
        a = complex(*half[2 * q])
        b = complex(*half[2 * q + 1])
        total += a * b.conjugate()
    re = max(-2 ** 19, min(2 ** 19 - 1, int(total.real) >> 10))
    im = max(-2 ** 19, min(2 ** 19 - 1, int(total.imag) >> 10))
    assert cm.monitor_energy(even, odd, sels) == re * re + im * im
    assert cm.monitor_accumulate(2 ** 48 - 5, 10) == 2 ** 48 - 1


def test_search_selects_match_the_pair_table():
    sels = cm.search_selects(256)
    assert [q for en, q in sels[:8] if en] == [46, 30, 62, 1, 33, 17, 49]
    assert [q for en, q in sels[8:] if en] == [46, 30, 62, 1, 33, 17]


# -----------------------------------------------------------------------------
# Filter response
# -----------------------------------------------------------------------------

def test_beta_scale():
    assert abs(cm.beta_per_ps_nm(256) - 2.5644) < 1e-4
    assert abs(cm.beta_per_ps_nm(32) - 164.12) < 1e-2
    assert cm.beta_from_ps_nm(1000, 256) == -2564
    assert cm.beta_from_ps_nm(-2500, 32) == 410311
    with pytest.raises(ValueError):
        cm.beta_from_ps_nm(3200, 32)


@pytest.mark.parametrize("n_fft", SIZES)
def test_unity_filter_is_a_delay(n_fft):
    rng = np.random.default_rng(n_fft + 3)
    stream = rng.integers(-100, 101, (20 * n_fft, 2))
    out, count = cm.overlap_save(stream, 0, 1024, n_fft)
    delay = n_fft // 8
    assert count == 0
    assert out.shape[0] == (stream.shape[0] // (3 * n_fft // 4)) * (3 * n_fft // 4)
    assert np.array_equal(out[:delay], np.zeros((delay, 2)))
    assert np.max(np.abs(out[delay:] - stream[:out.shape[0] - delay])) <= 1


@pytest.mark.parametrize("n_fft", SIZES)
def test_float_twin_is_the_same_delay(n_fft):
    rng = np.random.default_rng(n_fft + 4)
    stream = rng.normal(0, 30, 10 * n_fft) + 1j * rng.normal(0, 30, 10 * n_fft)
    out = cm.float_overlap_save(stream, 0, 1024, n_fft)
    delay = n_fft // 8
    assert np.max(np.abs(out[delay:] - stream[:out.size - delay])) < 1e-9


@pytest.mark.parametrize("n_fft,d_ps_nm", [(32, 100), (256, 800)])
def test_float_twin_undoes_its_conjugate(n_fft, d_ps_nm):
    rng = np.random.default_rng(n_fft + 5)
    stream = rng.normal(0, 30, 40 * n_fft) + 1j * rng.normal(0, 30, 40 * n_fft)
    beta = cm.beta_from_ps_nm(d_ps_nm, n_fft)
    forward_pass = cm.float_overlap_save(stream, beta, 1024, n_fft)
    back = cm.float_overlap_save(forward_pass, -beta, 1024, n_fft)
    # Two passes delay by M samples and lose the edges of the dispersed response
    delay = n_fft // 4
    error = back[4 * n_fft:] - stream[4 * n_fft - delay:back.size - delay]
    assert 10 * np.log10(np.mean(np.abs(stream) ** 2) / np.mean(np.abs(error) ** 2)) > 30


# -----------------------------------------------------------------------------
# Bit-exact chain against the twin
# -----------------------------------------------------------------------------

def chain_error_db(n_fft, d_ps_nm, seed, symbols=12000):
    import channel

    out = channel.generate(channel.ChannelConfig(symbols=symbols, seed=seed, dispersion_ps_nm=d_ps_nm))
    beta = cm.beta_from_ps_nm(d_ps_nm, n_fft) if d_ps_nm else 0
    worst = np.inf
    for pol in range(2):
        stream = out.lanes[2 * pol].astype(np.int64) + 1j * out.lanes[2 * pol + 1].astype(np.int64)
        exact, _ = cm.overlap_save(stream, beta, 1024, n_fft)
        twin = cm.float_overlap_save(stream, beta, 1024, n_fft)
        error = cm.to_complex(exact) - twin
        worst = min(worst, 10 * np.log10(np.mean(np.abs(twin) ** 2) / np.mean(np.abs(error) ** 2)))
    return worst


@pytest.mark.parametrize("n_fft,d_ps_nm", [(256, -2500), (256, -1300), (256, 0), (256, 700), (256, 2500),
                                           (32, -2500), (32, 2500)])
def test_chain_against_twin_on_dispersed_qpsk(n_fft, d_ps_nm):
    assert chain_error_db(n_fft, d_ps_nm, seed=20 + n_fft % 7) >= 30.0


def test_compensation_restores_the_symbols():
    import channel

    d_ps_nm = -1800
    n_fft = 256
    out = channel.generate(channel.ChannelConfig(symbols=12000, seed=21, dispersion_ps_nm=d_ps_nm))
    stream = out.lanes[0].astype(np.int64) + 1j * out.lanes[1].astype(np.int64)
    exact, _ = cm.overlap_save(stream, cm.beta_from_ps_nm(d_ps_nm, n_fft), 1024, n_fft)
    symbols = cm.to_complex(exact)[n_fft // 8 + 1::2] / out.scale
    tx = out.tx_symbols[0, :symbols.size]
    skip = 200
    assert np.sqrt(np.mean(np.abs(symbols[skip:] - tx[skip:]) ** 2)) < 0.1
