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

FORMAT_TESTS = ["sparse_fp16", "sparse_bf16", "sparse_tf32", "sparse_e4m3", "sparse_e5m2",
                "sparse_e4m3_e5m2", "sparse_e5m2_e4m3", "sparse_int8", "sparse_fp4"]
RATE_TESTS = ["sparse_step_rate_fp16_n8", "sparse_step_rate_fp16_n256",
              "sparse_step_rate_fp4_n8", "sparse_step_rate_fp4_n256"]
CHAIN_RATE_TESTS = ["sparse_chain_rate_fp16"]
CHAIN_TESTS = ["sparse_chain_sweep_fp16"]
ERROR_TESTS = ["sparse_duplicate_second_pass", "sparse_duplicate_first_pass_c_zero"]
RANDOM_TESTS = ["sparse_random_stream_seed_151", "sparse_random_stream_seed_152"]
LONG_TESTS = set(RANDOM_TESTS)

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
    if name in LONG_TESTS:
        marks.append(pytest.mark.top_long)
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name)
                                      for name in FORMAT_TESTS + RATE_TESTS + CHAIN_RATE_TESTS
                                      + CHAIN_TESTS + ERROR_TESTS + RANDOM_TESTS])
def test_sparse(top_runner, testcase, capsys):
    out_dir = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_sparse", TOP_DIR, testcase=testcase,
                  seed=1)
    if testcase in RATE_TESTS + CHAIN_RATE_TESTS:
        with capsys.disabled():
            for found in sorted(Path(out_dir).glob(f"{testcase}*.txt")):
                print("\n" + found.read_text().strip())
