import pytest

from test_errors import REPO, TOPLEVEL, TOP_DIR, build, case, run

# One Verilator build per reduced configuration, each with its own short test.
REDUCED_BUILDS = {
    "no_sparse_build": ("top_no_sparse", {"EnSparse": 0}),
    "no_fp4_build": ("top_no_fp4", {"EnFp4": 0}),
    "no_fp8_out_build": ("top_no_fp8_out", {"EnFp8Out": 0}),
}

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in REDUCED_BUILDS])
def test_reduced_build(testcase):
    name, parameters = REDUCED_BUILDS[testcase]
    runner = build(name, TOPLEVEL, ["rtl/ywm_top.f"], ports_only=True, parameters=parameters,
                   extra_sources=[REPO / "dv" / "tb" / "ywm_tb_top.sv"])
    run(runner, name, TOPLEVEL, "tb_builds", TOP_DIR, testcase=testcase, seed=1)
