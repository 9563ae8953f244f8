"""Accumulator memory unit tests: cocotb on Verilator against a dictionary model."""

from pathlib import Path

import pytest

from common import ywm_build

HERE = Path(__file__).resolve().parent
TOP = "ywm_acc"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/acc/ywm_acc.f"]
TESTS = [
    "random_traffic",
    "same_tile_alternation",
    "held_segment_read",
    "reset_mid_traffic",
    "reset_holds_requests",
]


@pytest.fixture(scope="module")
def runner():
    return ywm_build.build("acc", TOP, FILELISTS)


@pytest.mark.parametrize("testcase", TESTS)
def test_acc(runner, testcase):
    ywm_build.run(runner, "acc", TOP, "tb_acc", HERE, testcase=testcase, seed=1)
