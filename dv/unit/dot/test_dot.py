from pathlib import Path

import pytest

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent
NAME = "dot"
TOP = "ywm_dot_tb"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/opc/ywm_opc.f", "rtl/dot/ywm_dot.f"]

NOT_BUILT = "TF32, FP8, INT8 and FP4 products are not in the dot unit yet"
TESTS = [
    "random_fp16_bf16",
    "directed_corners",
    "c_zero_flag",
    "accuracy_fp16",
    "accuracy_bf16",
    pytest.param("random_other_formats", marks=pytest.mark.xfail(strict=False, reason=NOT_BUILT)),
    pytest.param("directed_other_formats", marks=pytest.mark.xfail(strict=False, reason=NOT_BUILT)),
    pytest.param("fp4_block_masking", marks=pytest.mark.xfail(strict=False, reason=NOT_BUILT)),
]


@pytest.fixture(scope="module")
def runner():
    return build(NAME, TOP, FILELISTS, extra_sources=[HERE / "ywm_dot_tb.sv"], ports_only=True)


@pytest.mark.parametrize("testcase", TESTS)
def test_dot(runner, testcase):
    run(runner, NAME, TOP, "tb_dot", HERE, testcase=testcase, seed=1)

