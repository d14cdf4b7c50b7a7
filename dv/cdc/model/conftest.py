# =============================================================================
# conftest.py : import path of the equalizer's channel model
# =============================================================================

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))


def pytest_configure(config):
    config.addinivalue_line("markers", "long: long-tier run, selected with -m long")
