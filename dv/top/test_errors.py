import os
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

ERROR_TESTS = [
    "load_slverr_first_beat",
    "load_slverr_middle_beat",
    "load_slverr_last_beat",
    "load_decerr_first_beat",
    "load_decerr_middle_beat",
    "load_decerr_last_beat",
    "younger_tensor_after_read_error",
    "store_error_mid_burst_store",
    "store_error_mid_burst_store_acc",
    "barrier_arrival_uninitialized",
    "barrier_count_and_byte_overshoot",
    "barrier_init_while_phase_open",
    "younger_mmas_after_decode_error",
    "younger_mmas_after_watchdog",
    "younger_mmas_after_barrier_error",
    "younger_mmas_after_nop_barrier_error",
    "halt_clear_steps_in_array",
    "halt_clear_steps_in_array_lead_8",
    "halt_clear_steps_in_array_lead_16",
    "watchdog_load_queue",
    "watchdog_mma_queue",
    "watchdog_store_queue",
    "watchdog_behind_nop_load_queue",
    "watchdog_behind_nop_mma_queue",
    "watchdog_behind_nop_store_queue",
    "watchdog_limit_lowered_while_waiting",
    "error_log_full",
    "interrupt_bits_enable_and_clear",
    "interrupt_event_in_clear_cycle",
    "reset_during_loads",
    "reset_during_stores",
    "reset_during_store_acc",
    "reset_during_mmas",
]

DECODE_TESTS = [
    "reserved_opcode",
    "reserved_queue",
    "tensor_in_mma_queue",
    "copy_reserved_element_size",
    "copy_extent_not_aligned",
    "copy_box_size_not_aligned",
    "copy_box_start_not_aligned",
    "copy_zero_box_size",
    "copy_box_of_4_gib",
    "copy_past_tile_memory",
    "mma_format",
    "mma_k_not_a_multiple",
    "mma_columns_past_tile",
    "mma_sparse_not_built",
    "mma_past_tile_memory",
    "mma_conflict_free_rule",
    "fp4_scale_stride_zero",
    "fp4_scale_past_tile_memory",
    "fp4_scale_conflict_free_rule",
    "store_acc_reserved_format",
    "store_acc_element_size",
    "store_acc_columns_past_tile",
    "store_acc_output_modes",
    "store_acc_amax_element_size",
    "store_acc_vectors_past_tile_memory",
    "barrier_init_zero_arrivals",
    "mma_rule_order",
    "store_acc_rule_order",
    "sparse_k_not_a_multiple",
    "sparse_meta_past_tile_memory",
    "sparse_meta_conflict_free_rule",
]

SPARSE_TESTS = [
    "sparse_duplicate_middle_pass",
    "sparse_duplicate_first_step",
    "sparse_duplicate_last_step",
    "sparse_duplicate_first_reported",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {}


def case(name, known=KNOWN_ISSUES):
    marks = []
    if name in known:
        marks.append(pytest.mark.xfail(reason=known[name], strict=False))
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [case(name) for name in ERROR_TESTS])
def test_errors(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_errors", TOP_DIR, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", [case(name) for name in DECODE_TESTS])
def test_decode_errors(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_errors_decode", TOP_DIR, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", [case(name) for name in SPARSE_TESTS])
def test_sparse_errors(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_errors_sparse", TOP_DIR, testcase=testcase, seed=1)


SOAK_TESTS = [
    "error_soak_seed_1",
    "error_soak_seed_2",
    "error_soak_seed_3",
    "read_error_ar_reaction",
]
# Seeds of the long soak (YWM_TOP_LONG=1) that fail, each with its reason.
SOAK_KNOWN_ISSUES = {}
SOAK_SEEDS = int(os.environ.get("YWM_SOAK_SEEDS", "100"))
SOAK_FIRST = int(os.environ.get("YWM_SOAK_FIRST", "1000"))


@pytest.mark.parametrize("testcase", [case(name) for name in SOAK_TESTS])
def test_error_soak(top_runner, testcase, capsys):
    directory = run(top_runner, BUILD_NAME, TOPLEVEL, "tb_errors_soak", TOP_DIR,
                    testcase=testcase, seed=1)
    found = directory / f"{testcase}.txt"
    if found.exists():
        with capsys.disabled():
            print("\n" + found.read_text().strip())


@pytest.mark.top_long
@pytest.mark.parametrize("soak_seed", [
    case(SOAK_FIRST + index, SOAK_KNOWN_ISSUES) for index in range(SOAK_SEEDS)])
def test_error_soak_long(top_runner, soak_seed):
    # each seed runs in a folder of its own, so workers never share one
    run(top_runner, f"{BUILD_NAME}_soak_{soak_seed}", TOPLEVEL, "tb_errors_soak", TOP_DIR,
        testcase="error_soak_seed_from_environment", seed=1,
        extra_env={"YWM_SOAK_SEED": str(soak_seed)})
