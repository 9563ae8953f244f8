import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
REPO = TOP_DIR.parents[1]
for path in (str(REPO / "dv"), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from common.ywm_build import BUILD, build, run  # noqa: E402

TOPLEVEL = "ywm_tb_top"
BUILD_NAME = "top"

# gemm_fp16_256 with raw FP32 stores is run from test_top.py
GEMM_TESTS = ["gemm_fp16_256_fp16_out", "gemm_fp8_256", "gemm_fp8_256_fp32_out"]

# reported beside the FP8 figure, without a target of its own
LONG_TESTS = {"gemm_fp8_256_fp32_out"}

NOT_BUILT = "not built yet"
KNOWN_ISSUES = {name: NOT_BUILT for name in GEMM_TESTS}


@pytest.fixture(scope="module")
def top_runner():
    return build(BUILD_NAME, TOPLEVEL, ["rtl/ywm_top.f"], ports_only=True,
                 extra_sources=[REPO / "dv" / "tb" / "ywm_tb_top.sv"])


def _case(name):
    marks = []
    if name in LONG_TESTS:
        marks.append(pytest.mark.top_long)
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name) for name in GEMM_TESTS])
def test_gemm(top_runner, testcase, capsys):
    (BUILD / BUILD_NAME / f"{testcase}.txt").unlink(missing_ok=True)
    out_dir = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_gemm", TOP_DIR, testcase=testcase,
                  seed=1) or BUILD / BUILD_NAME
    with capsys.disabled():
        print("\n" + (out_dir / f"{testcase}.txt").read_text())
