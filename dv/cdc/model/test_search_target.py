# =============================================================================
# test_search_target.py : dispersion search across the range, long tier
# =============================================================================

import os
import time

import pytest

import study_search as ss


def test_peak_offsets_follow_the_expected_result():
    for number, offset in enumerate(ss.PEAK_OFFSETS_PS_NM):
        d = ss.OFFSET_STEP_PS_NM * number
        assert abs(ss.expected_peak_offset(d) - offset) <= 0.5, d


def test_search_settings_are_odd_and_monotonic():
    values = ss.sweep_settings()
    settings = [ss.search_setting(d) for d in values]
    assert all(a < b for a, b in zip(settings, settings[1:]))
    assert all(ss.search_setting(-d) == -ss.search_setting(d) for d in values)


@pytest.mark.long
def test_search_finds_the_channel_dispersion():
    seed = int(os.environ.get("CDC_SEARCH_SEED", "1"))
    started = time.time()
    searched, _ = ss.sweep(ss.CHANNELS_PS_NM, jobs=2, seed=seed)
    found = {d: ss.best_setting(rows) for d, rows in searched.items()}
    print(f"seed {seed}: largest results {found}, {time.time() - started:.0f} s")
    assert all(abs(best - d) <= ss.TOLERANCE_PS_NM for d, best in found.items()), found
