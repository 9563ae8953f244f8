import os

import pytest

from common import ywm_build


def pytest_configure(config):
    config.addinivalue_line("markers", "top_long: top-level test of over 100 s of simulation")


def pytest_collection_modifyitems(config, items):
    # The long runs are taken only when asked for, so the default run stays short.
    if os.environ.get("YWM_TOP_LONG") == "1":
        return
    dropped = [item for item in items if "top_long" in item.keywords]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]


@pytest.fixture(scope="session")
def top_runner():
    """The default top-level build, shared by every top-level test file."""
    return ywm_build.top()


@pytest.fixture(scope="session")
def top_build():
    """Any shipped top-level build by name (default, no_sparse, no_fp4, no_fp8_out)."""
    return ywm_build.top
