"""pytest plugin for make test: start the top-level build early and order the tests for xdist."""

import os
import threading

from common import ywm_build

# SLOW TESTS
# Top-level test files run after the unit tests, which cover the time the top-level
# build takes. Within them the longest cases are handed out first.
LATE = ("dv/top/",)
FIRST_OF_LATE = ("gemm", "utilization", "random", "full_size", "directed", "chained")

_builder = None


def _is_controller(config):
    return not hasattr(config, "workerinput")


def pytest_addoption(parser):
    parser.addoption("--prebuild-top", action="store_true",
                     help="build the default top-level simulator in the background at start")


def pytest_collection_modifyitems(session, config, items):
    def rank(item):
        path = item.nodeid
        late = any(path.startswith(prefix) for prefix in LATE)
        early_in_late = any(word in item.name for word in FIRST_OF_LATE)
        return (late, not early_in_late)
    items.sort(key=rank)


def pytest_sessionstart(session):
    global _builder
    config = session.config
    if not (_is_controller(config) and config.getoption("prebuild_top")):
        return
    # The build holds a lock that the top-level test files wait on, so they start the
    # moment it is ready. A build that fails here fails again, reported, in those tests.
    _builder = threading.Thread(target=_build_top, daemon=True)
    _builder.start()


def _build_top():
    try:
        ywm_build.top()
    except Exception as error:  # noqa: BLE001
        print(f"background top-level build failed: {error}", flush=True)


def pytest_sessionfinish(session):
    if _builder is not None:
        _builder.join()


def pytest_report_header(config):
    if config.getoption("prebuild_top"):
        return f"top-level build started in the background, {os.cpu_count()} cores"
    return None
