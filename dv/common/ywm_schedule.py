import os
import threading

from common import ywm_build

# SLOW TESTS
# Top-level test files run after the unit tests, which cover the time the top-level
# build takes. Within them the longest cases are handed out first.
LATE = ("dv/top/",)
FIRST_OF_LATE = ("gemm", "utilization", "random", "full_size", "directed", "chained")

_builders = []


def _is_controller(config):
    return not hasattr(config, "workerinput")


def pytest_addoption(parser):
    parser.addoption("--prebuild-top", action="store_true",
                     help="build the shipped top-level simulators in the background at start")


def pytest_collection_modifyitems(session, config, items):
    def rank(item):
        path = item.nodeid
        late = any(path.startswith(prefix) for prefix in LATE)
        early_in_late = any(word in item.name for word in FIRST_OF_LATE)
        return (late, not early_in_late)
    items.sort(key=rank)


def pytest_sessionstart(session):
    config = session.config
    if not (_is_controller(config) and config.getoption("prebuild_top")):
        return
    # Each build holds a lock that the top-level test files wait on, so they start the
    # moment it is ready. A build that fails here fails again, reported, in those tests.
    # The default build goes first, and the reduced ones follow in a second thread.
    reduced = [name for name in ywm_build.TOP_BUILDS if name != "default"]
    for names in (["default"], reduced):
        builder = threading.Thread(target=_build_top, args=(names,), daemon=True)
        builder.start()
        _builders.append(builder)


def _build_top(names):
    for name in names:
        try:
            ywm_build.top(name)
        except (Exception, SystemExit) as error:  # noqa: BLE001
            print(f"background build of top level {name} failed: {error}", flush=True)


def pytest_sessionfinish(session):
    for builder in _builders:
        builder.join()


def pytest_report_header(config):
    if config.getoption("prebuild_top"):
        return f"top-level builds started in the background, {os.cpu_count()} cores"
    return None
