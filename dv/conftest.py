import pytest


def pytest_collection_modifyitems(config, items):
    # Tests of one folder share simulator builds, so they run in one worker.
    for item in items:
        item.add_marker(pytest.mark.xdist_group(str(item.path.parent)))
