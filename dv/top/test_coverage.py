import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
REPO = TOP_DIR.parents[1]
# the cocotb runner hands its own sys.path to the simulator as PYTHONPATH
for path in (str(REPO / "dv"), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from common.ywm_build import TOP_TOPLEVEL as TOPLEVEL, run  # noqa: E402

BUILD_NAME = "top"

COVERAGE_TESTS = [
    "load_queue_full_at_port",
    "mma_queue_full_at_port",
    "store_queue_full_at_port",
    "store_error_last_beat",
    "version_and_unmapped_addresses",
    "barrier_count_load_and_store",
    "sparse_duplicate_lower_row_blocks",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=True))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name) for name in COVERAGE_TESTS])
def test_coverage_closure(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_coverage", TOP_DIR, testcase=testcase, seed=1)
