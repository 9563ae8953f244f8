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

FORMAT_TESTS = ["format_fp16", "format_bf16", "format_tf32", "format_e4m3", "format_e5m2",
                "format_e4m3_e5m2", "format_e5m2_e4m3", "format_int8", "format_fp4"]
RATE_TESTS = ["step_rate_fp16", "step_rate_bf16", "step_rate_tf32", "step_rate_e4m3",
              "step_rate_e5m2", "step_rate_e4m3_e5m2", "step_rate_int8", "step_rate_fp4"]
CHAIN_RATE_TESTS = ["chain_rate_fp16", "chain_rate_e4m3", "chain_rate_int8"]
TIMING_TESTS = RATE_TESTS + ["chained_k16_n8_fp16"] + CHAIN_RATE_TESTS
CHAIN_TESTS = ["chain_sweep_fp16", "chain_sweep_e4m3", "chain_sweep_int8"]
RANDOM_TESTS = ["formats_random_stream_built", "formats_random_stream_seed_71",
                "formats_random_stream_seed_72"]
LONG_TESTS = {"formats_random_stream_seed_71", "formats_random_stream_seed_72"}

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
                                      for name in FORMAT_TESTS + TIMING_TESTS + CHAIN_TESTS
                                      + RANDOM_TESTS])
def test_formats(top_runner, testcase, capsys):
    out_dir = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_formats", TOP_DIR, testcase=testcase,
                  seed=1)
    if testcase in TIMING_TESTS:
        with capsys.disabled():
            for found in sorted(Path(out_dir).glob(f"{testcase}*.txt")):
                print("\n" + found.read_text().strip())
