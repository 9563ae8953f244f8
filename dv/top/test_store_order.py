from pathlib import Path

import pytest

from common.ywm_build import TOP_TOPLEVEL as TOPLEVEL, run
from test_errors import case

TOP_DIR = Path(__file__).resolve().parent
BUILD_NAME = "top"

STORE_ORDER_TESTS = [
    "store_order_top_row",
    "store_order_top_kib",
    "store_order_below_top",
    "store_order_top_store_acc_amax",
    "write_error_allocation_store_acc",
    "write_error_allocation_store",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
ENDS_AT_TOP = ("A write burst whose byte range ends at 2^40 is not held against a later "
               "overlapping AW")
ERROR_IN_ALLOCATION = ("A store handed to the store engine in the cycle of a write error response "
                       "issues AWs and strobed writes")
KNOWN_ISSUES = {
    "store_order_top_row": ENDS_AT_TOP,
    "store_order_top_kib": ENDS_AT_TOP,
    "store_order_top_store_acc_amax": ENDS_AT_TOP,
    "write_error_allocation_store_acc": ERROR_IN_ALLOCATION,
    "write_error_allocation_store": ERROR_IN_ALLOCATION,
}


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in STORE_ORDER_TESTS])
def test_store_order(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_store_order", TOP_DIR, testcase=testcase, seed=1)
