"""Tile memory unit tests: cocotb on Verilator against the Python model."""

from pathlib import Path

import pytest

from common import ywm_build

HERE = Path(__file__).resolve().parent
TOP = "ywm_tmem"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/tmem/ywm_tmem.f"]
TESTS = [
    "random_bounded",
    "random_shared_lanes",
    "full_sweep",
    "reset_mid_traffic",
    "operand_starvation",
    "stall_bounds_reached",
    "dma_read_stall_to_bound",
    "b_read_beside_aged_lane",
    "shared_stall_to_bound",
    "ready_stall_to_bound",
]


@pytest.fixture(scope="module")
def runner():
    return ywm_build.build("tmem", TOP, FILELISTS)


@pytest.mark.parametrize("testcase", TESTS)
def test_tmem(runner, testcase):
    ywm_build.run(runner, "tmem", TOP, "tb_tmem", HERE, testcase=testcase, seed=1)
