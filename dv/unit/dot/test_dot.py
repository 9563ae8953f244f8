from pathlib import Path

import pytest

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent
NAME = "dot"
TOP = "ywm_dot_tb"
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/opc/ywm_opc.f", "rtl/dot/ywm_dot.f"]

# Both test modules share one simulator build of the full array.
TESTS = [
    ("tb_dot", "random_fp16_bf16"),
    ("tb_dot", "directed_corners"),
    ("tb_dot", "c_zero_flag"),
    ("tb_dot", "accuracy_fp16"),
    ("tb_dot", "accuracy_bf16"),
    ("tb_dot", "random_other_formats"),
    ("tb_dot", "directed_other_formats"),
    ("tb_dot", "directed_fp4"),
    ("tb_dot", "fp4_block_masking"),
    ("tb_dot", "accuracy_tf32"),
    ("tb_dot", "accuracy_e4m3"),
    ("tb_dot", "accuracy_e5m2"),
    ("tb_dot", "accuracy_e4m3_e5m2"),
    ("tb_dot", "accuracy_fp4"),
    ("tb_dot_directed", "directed_back_to_back"),
    ("tb_dot_directed", "directed_with_bubbles"),
    ("tb_dot_sparse", "sparse_index_patterns"),
    ("tb_dot_sparse", "sparse_duplicate_places"),
    ("tb_dot_sparse", "sparse_ignored_metadata"),
    ("tb_dot_sparse", "random_sparse_formats"),
    ("tb_dot_sparse", "sparse_fp4_block_masking"),
    ("tb_dot_sparse", "sparse_err_with_tag"),
    ("tb_dot_sparse", "sparse_tf32_unselected_specials"),
    ("tb_dot_timing", "idle_noise_bubbles"),
    ("tb_dot_timing", "mode_change_back_to_back"),
    ("tb_dot_timing", "c_every_cycle"),
    ("tb_dot_timing", "reset_mid_stream"),
]

# A 2 x 2 array without sparsity keeps the dense results.
NO_SPARSE = {"Rows": 2, "Cols": 2, "EnSparse": 0}
NO_SPARSE_TESTS = [
    ("tb_dot", "random_fp16_bf16"),
    ("tb_dot", "random_other_formats"),
    ("tb_dot", "directed_fp4"),
    ("tb_dot_directed", "directed_back_to_back"),
    ("tb_dot", "directed_corners"),
    ("tb_dot", "directed_other_formats"),
    ("tb_dot", "c_zero_flag"),
    ("tb_dot", "fp4_block_masking"),
    ("tb_dot_directed", "directed_with_bubbles"),
    ("tb_dot_timing", "idle_noise_bubbles"),
    ("tb_dot_timing", "mode_change_back_to_back"),
    ("tb_dot_timing", "c_every_cycle"),
    ("tb_dot_timing", "reset_mid_stream"),
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


@pytest.fixture(scope="module")
def runner():
    return build(NAME, TOP, FILELISTS, extra_sources=[HERE / "ywm_dot_tb.sv"], ports_only=True)


@pytest.fixture(scope="module")
def no_sparse_runner():
    return build(f"{NAME}_no_sparse", TOP, FILELISTS, extra_sources=[HERE / "ywm_dot_tb.sv"],
                 parameters=NO_SPARSE, ports_only=True)


def _cases(tests, build_name):
    cases = []
    for module, testcase in tests:
        reason = KNOWN_ISSUES.get((build_name, testcase))
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        cases.append(pytest.param(module, testcase, marks=marks, id=testcase))
    return cases


@pytest.mark.parametrize("module,testcase", _cases(TESTS, NAME))
def test_dot(runner, module, testcase):
    run(runner, NAME, TOP, module, HERE, testcase=testcase, seed=1)


@pytest.mark.parametrize("module,testcase", _cases(NO_SPARSE_TESTS, f"{NAME}_no_sparse"))
def test_dot_no_sparse(no_sparse_runner, module, testcase):
    run(no_sparse_runner, f"{NAME}_no_sparse", TOP, module, HERE, testcase=testcase, seed=1)
