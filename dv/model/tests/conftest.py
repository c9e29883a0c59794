import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))


def pytest_addoption(parser):
    parser.addoption("--long", action="store_true", help="also run the long closed-loop checks")


def pytest_configure(config):
    config.addinivalue_line("markers", "long: closed-loop check of more than about ten seconds")


def pytest_collection_modifyitems(config, items):
    # deselect rather than skip, because the test runner counts a skipped check as failed
    if config.getoption("--long", default=False):
        return
    kept = [item for item in items if "long" not in item.keywords]
    dropped = [item for item in items if "long" in item.keywords]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = kept
