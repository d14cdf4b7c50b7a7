# =============================================================================
# test_ber_penalty.py : theory of the BER penalty measurement
# =============================================================================

import numpy as np
import pytest

import ber_penalty
import bits

SYMBOLS = 400_000


def simulated_ber(fmt, snr_db, seed=3):
    rng = np.random.default_rng(seed)
    values = rng.integers(0, 1 << bits.BITS_PER_SYMBOL[fmt], SYMBOLS)
    sent, _ = bits.encode(values, fmt)
    sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    received = sent + rng.normal(0.0, sigma, SYMBOLS) + 1j * rng.normal(0.0, sigma, SYMBOLS)
    decided, _ = bits.decide(received, fmt, threshold=2.0 * bits.QAM16_SCALE)
    wrong = np.unpackbits((decided ^ values).astype(np.uint8)[:, None], axis=1).sum()
    return wrong / (SYMBOLS * bits.BITS_PER_SYMBOL[fmt])


@pytest.mark.parametrize("fmt, snr_db", [(bits.QPSK, 8.0), (bits.QAM16, 14.0), (bits.QAM16, 16.0)])
def test_theory_against_monte_carlo(fmt, snr_db):
    assert simulated_ber(fmt, snr_db) == pytest.approx(ber_penalty.theory_ber(snr_db, fmt), rel=0.05)


def test_qpsk_theory_is_the_differential_rate():
    for snr_db in (6.0, 10.0, 12.0):
        assert ber_penalty.theory_ber(snr_db, bits.QPSK) == pytest.approx(bits.differential_ber(snr_db))


def test_theory_crossings():
    assert ber_penalty.theory_snr(bits.QPSK) == pytest.approx(11.80, abs=0.01)
    assert ber_penalty.theory_snr(bits.QAM16) == pytest.approx(18.53, abs=0.01)


def test_crossing_interpolates_log_ber():
    low = ber_penalty.Point(bits.QPSK, 12.0, 1, 200, 1_000_000, 0, 0, 0, 0.0)
    high = ber_penalty.Point(bits.QPSK, 12.5, 1, 50, 1_000_000, 0, 0, 0, 0.0)
    snr, _, _ = ber_penalty.crossing([high, low])
    assert snr == pytest.approx(12.25)
