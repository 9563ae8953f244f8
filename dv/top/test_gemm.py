import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
REPO = TOP_DIR.parents[1]
for path in (str(REPO / "dv"), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from common.ywm_build import TOP_TOPLEVEL as TOPLEVEL, run  # noqa: E402

BUILD_NAME = "top"

# gemm_fp16_256 with raw FP32 stores is run from test_top.py
GEMM_TESTS = ["gemm_fp16_256_fp16_out", "gemm_fp8_256", "gemm_fp8_256_fp32_out"]

# reported beside the FP8 figure, without a target of its own
LONG_TESTS = {"gemm_fp8_256_fp32_out"}

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


def _case(name):
    marks = []
    if name in LONG_TESTS:
        marks.append(pytest.mark.top_long)
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name) for name in GEMM_TESTS])
def test_gemm(top_runner, testcase, capsys):
    out_dir = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_gemm", TOP_DIR, testcase=testcase,
                  seed=1)
    with capsys.disabled():
        print("\n" + (out_dir / f"{testcase}.txt").read_text())
