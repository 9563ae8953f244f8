from pathlib import Path

import pytest

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent
NAME = "dot_directed"
TOP = "ywm_dot_tb"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/opc/ywm_opc.f", "rtl/dot/ywm_dot.f"]


@pytest.fixture(scope="module")
def runner():
    return build(NAME, TOP, FILELISTS, extra_sources=[HERE / "ywm_dot_tb.sv"], ports_only=True)


@pytest.mark.parametrize("testcase", ["directed_back_to_back", "directed_with_bubbles"])
def test_dot_directed(runner, testcase):
    run(runner, NAME, TOP, "tb_dot_directed", HERE, testcase=testcase, seed=1)
