from pathlib import Path

import pytest

from common.ywm_build import TOP_TOPLEVEL as TOPLEVEL, run
from test_errors import case

TOP_DIR = Path(__file__).resolve().parent
BUILD_NAME = "top"

BANK_STRIDE_TESTS = [
    "bank_rows_16b_tmem_stride_64",
    "bank_rows_16b_tmem_stride_65_swz2",
    "bank_rows_32b_tmem_stride_64",
    "bank_rows_32b_tmem_stride_65_swz2",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in BANK_STRIDE_TESTS])
def test_bank_stride(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_bank_stride", TOP_DIR, testcase=testcase, seed=1)
