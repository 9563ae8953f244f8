import pytest

from test_errors import TOP_DIR, TOPLEVEL, case, run

# Each reduced build is a Verilator build of its own, so its test is kept short.
REDUCED_BUILDS = {
    "no_sparse_build": "no_sparse",
    "no_fp4_build": "no_fp4",
    "no_fp8_out_build": "no_fp8_out",
}

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


@pytest.mark.parametrize("testcase", [case(name, KNOWN_ISSUES) for name in REDUCED_BUILDS])
def test_reduced_build(top_build, testcase):
    configuration = REDUCED_BUILDS[testcase]
    run(top_build(configuration), f"top_{configuration}", TOPLEVEL, "tb_builds", TOP_DIR,
        testcase=testcase, seed=1)
