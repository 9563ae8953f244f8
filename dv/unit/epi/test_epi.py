"""Epilogue unit tests: cocotb on Verilator against the model numerics."""

from pathlib import Path

import pytest

from common import ywm_build

HERE = Path(__file__).resolve().parent
TOP = "ywm_epi"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/epi/ywm_epi.f"]
TESTS = [
    "every_shape_raw",
    "every_shape_converted",
    "formats_and_options",
    "special_values",
    "amax_edges",
    "heavy_backpressure",
    "random_tiles",
    "beat_rate",
    "reset_mid_tile",
    "back_to_back",
]
# The build without FP8 output repeats the tests that do not depend on the format list.
NO_FP8_TESTS = ["formats_and_options", "random_tiles"]


@pytest.fixture(scope="module")
def runner():
    return ywm_build.build("epi", TOP, FILELISTS, ports_only=True)


@pytest.fixture(scope="module")
def runner_no_fp8():
    return ywm_build.build("epi_no_fp8", TOP, FILELISTS, parameters={"EnFp8Out": 0},
                           ports_only=True)


@pytest.mark.parametrize("testcase", TESTS)
def test_epi(runner, testcase):
    ywm_build.run(runner, "epi", TOP, "tb_epi", HERE, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", NO_FP8_TESTS)
def test_epi_no_fp8(runner_no_fp8, testcase):
    ywm_build.run(runner_no_fp8, "epi_no_fp8", TOP, "tb_epi", HERE, testcase=testcase, seed=1,
                  extra_env={"EPI_FP8_OUT": "0"})
