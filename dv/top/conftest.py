import os


def pytest_configure(config):
    config.addinivalue_line("markers", "gemm: long GEMM utilization measurement")
    config.addinivalue_line("markers", "top_long: top-level test of over 100 s of simulation")


def pytest_collection_modifyitems(config, items):
    # The long runs are taken only when asked for, so the default run stays short.
    wanted = {"gemm": os.environ.get("YWM_GEMM") == "1",
              "top_long": os.environ.get("YWM_TOP_LONG") == "1"}
    dropped = [item for item in items
               if any(marker in item.keywords and not on for marker, on in wanted.items())]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]
