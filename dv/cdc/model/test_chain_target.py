# =============================================================================
# test_chain_target.py : compensator and equalizer models in a chain, long tier
# =============================================================================

import pytest

import study_chain as sc


@pytest.mark.long
@pytest.mark.parametrize("d_ps_nm", sc.DISPERSIONS_PS_NM)
def test_chain_locks_with_dispersion(d_ps_nm):
    exact, twin, worst, failures = sc.compare(d_ps_nm, seed=1)
    print(f"{d_ps_nm:+} ps/nm: lock after {exact.lock_symbols} symbols (twin {twin.lock_symbols}), "
          f"bit error ratio {exact.ber:.2e} (twin {twin.ber:.2e}), largest SNR difference {worst}")
    assert not failures, failures
