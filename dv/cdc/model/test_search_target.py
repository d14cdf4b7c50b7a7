# =============================================================================
# test_search_target.py : dispersion search across the range, long tier
# =============================================================================

import time

import pytest

import study_search as ss


@pytest.mark.long
def test_search_finds_the_channel_dispersion():
    started = time.time()
    results = ss.sweep(ss.CHANNELS_PS_NM, jobs=2, seed=1)
    found = {d: ss.best_setting(rows) for d, rows in results.items()}
    print(f"largest results {found}, {time.time() - started:.0f} s")
    assert all(abs(best - d) <= ss.TOLERANCE_PS_NM for d, best in found.items()), found
