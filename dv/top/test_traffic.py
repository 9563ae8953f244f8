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

RATE_TESTS = ["mma_rate_load_other_banks", "mma_rate_load_same_banks",
              "mma_rate_fp4_load_other_banks", "mma_rate_fp4_load_same_banks",
              "mma_rate_fp4_beat_same_banks"]
TRAFFIC_TESTS = ["store_acc_beside_traffic_seed_231", "store_acc_beside_traffic_seed_232",
                 "store_acc_beside_traffic_seed_233", "mixed_stream_w_ready_stretches_seed_241"]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name) for name in RATE_TESTS + TRAFFIC_TESTS])
def test_traffic(top_runner, testcase, capsys):
    out_dir = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_traffic", TOP_DIR, testcase=testcase,
                  seed=1)
    if testcase in RATE_TESTS:
        with capsys.disabled():
            for found in sorted(Path(out_dir).glob(f"{testcase}*.txt")):
                print("\n" + found.read_text().strip())
