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

SWEEP_TESTS = [
    "store_order_random_sweep",
    "write_error_random_sweep",
]

ADDRESS_TESTS = [
    "top_boxes_to_2_40",
    "load_error_last_beat_below_2_40",
    "store_acc_row_before_0",
    "row_past_2_40_wraps",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in STORE_ORDER_TESTS])
def test_store_order(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_store_order", TOP_DIR, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in SWEEP_TESTS])
def test_store_sweep(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_store_sweep", TOP_DIR, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in ADDRESS_TESTS])
def test_address_top(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_address_top", TOP_DIR, testcase=testcase, seed=1)
