import re
import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
REPO = TOP_DIR.parents[1]
# the cocotb runner hands its own sys.path to the simulator as PYTHONPATH
for path in (str(REPO / "dv"), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from common.ywm_build import TOP_TOPLEVEL as TOPLEVEL, run  # noqa: E402

BUILD_NAME = "top"

TOP_TESTS = [
    "registers_after_reset",
    "mma_jobs_directed",
    "mma_full_size_and_exact",
    "box_loads_edge_fill_and_swizzle",
    "random_stream_seed_11",
    "random_stream_seed_12",
    "double_buffer_long_latency",
    "full_mma_queue_load_gets_in",
    "blocked_queue_ends_by_watchdog",
    "reset_in_mid_traffic",
    "two_stores_to_one_address",
    "slverr_on_younger_load",
    "store_acc_n8_unaligned_start",
    "barrier_init_behind_inflight_load",
    "axi_error_mid_load_other_queues_drain",
    "store_slverr_with_write_tags_full",
    "barrier_overshoot_and_extra_arrival",
    "halt_clear_then_immediate_command",
    "chained_k16_idle_cycles",
    "store_acc_one_burst_per_row",
    "bursts_rows_16b_tmem_stride_2",
    "bursts_rows_64b_tmem_stride_8",
    "bursts_row_16b_to_line_end",
    "bursts_row_976b_from_0x50",
    "bursts_clipped_rows_merge",
    "bursts_clipped_rows_apart",
    "bursts_run_limit",
    "bursts_sweep_seed_41",
    "bursts_sweep_seed_42",
    "bursts_sweep_seed_43",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


# Long random runs, taken by make test-top-long only
LONG_TESTS = {
    "random_stream_seed_11",
    "random_stream_seed_12",
}

GEMM_TARGETS = {"gemm_fp16_256": 85.0}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
    if name in LONG_TESTS:
        marks.append(pytest.mark.top_long)
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name) for name in TOP_TESTS])
def test_top(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_top", TOP_DIR, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", sorted(GEMM_TARGETS))
def test_gemm_utilization(top_runner, testcase, capsys):
    directory = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_gemm", TOP_DIR, testcase=testcase,
                    seed=1)
    text = (directory / f"{testcase}.txt").read_text()
    with capsys.disabled():
        print("\n" + text)
    figures = re.findall(r"= ([0-9.]+)%", text)
    assert len(figures) == 1, f"no utilization figure in {text!r}"
    assert float(figures[0]) >= GEMM_TARGETS[testcase], text
