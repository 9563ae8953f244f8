from pathlib import Path

import pytest

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent
NAME = "dot"
TOP = "ywm_dot_tb"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/opc/ywm_opc.f", "rtl/dot/ywm_dot.f"]

TESTS = [
    "random_fp16_bf16",
    "directed_corners",
    "c_zero_flag",
    "accuracy_fp16",
    "accuracy_bf16",
    "random_other_formats",
    "directed_other_formats",
    "directed_fp4",
    "fp4_block_masking",
    "accuracy_tf32",
    "accuracy_e4m3",
    "accuracy_e5m2",
    "accuracy_e4m3_e5m2",
    "accuracy_fp4",
]


@pytest.fixture(scope="module")
def runner():
    return build(NAME, TOP, FILELISTS, extra_sources=[HERE / "ywm_dot_tb.sv"], ports_only=True)


@pytest.mark.parametrize("testcase", TESTS)
def test_dot(runner, testcase):
    run(runner, NAME, TOP, "tb_dot", HERE, testcase=testcase, seed=1)

