import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
REPO = TOP_DIR.parents[1]
# the cocotb runner hands its own sys.path to the simulator as PYTHONPATH
for path in (str(REPO / "dv"), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from common.ywm_build import BUILD, build, run  # noqa: E402

TOPLEVEL = "ywm_tb_top"
BUILD_NAME = "top"  # the default build that test_top.py makes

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
    "watchdog_load_queue",
    "watchdog_mma_queue",
    "watchdog_store_queue",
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
    "mma_feature_not_built",
    "mma_past_tile_memory",
    "mma_conflict_free_rule",
    "fp4_scale_stride_zero",
    "fp4_scale_past_tile_memory",
    "fp4_scale_conflict_free_rule",
    "store_acc_reserved_format",
    "store_acc_element_size",
    "store_acc_columns_past_tile",
    "store_acc_feature_not_built",
    "store_acc_amax_element_size",
    "barrier_init_zero_arrivals",
    "mma_rule_order",
    "store_acc_rule_order",
]

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {
    "younger_tensor_after_read_error": "the model does not model the younger TENSOR choice "
                                       "yet",
    "copy_box_of_4_gib": "neither the design nor the model faults a box of 2^32 bytes or "
                         "more with ERR_BOX yet",
    "fp4_scale_stride_zero": "neither the design nor the model faults an FP4 MMA without "
                             "scales with ERR_FORMAT yet",
    "fp4_scale_past_tile_memory": "not built yet",
    "fp4_scale_conflict_free_rule": "not built yet",
    "store_acc_amax_element_size": "not built yet",
}


def cocotb_outcomes(xml_path):
    """Test name to failure text (None for a pass) from a cocotb results file."""
    outcomes = {}
    if not xml_path.exists():
        return outcomes
    for case in ElementTree.parse(xml_path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            outcomes[case.get("name")] = failure.get("message") or failure.text or "failed"
        elif case.find("skipped") is None:
            outcomes[case.get("name")] = None
    return outcomes


class ModuleRun:
    """Runs every test of a cocotb module in one simulator process, which saves a start-up
    per test, and answers for each test from the results file."""

    def __init__(self, runner, module, build_name=BUILD_NAME):
        self.runner = runner
        self.module = module
        self.build_name = build_name
        try:
            run(runner, build_name, TOPLEVEL, module, TOP_DIR, seed=1)
        except SystemExit:
            pass
        self.outcomes = cocotb_outcomes(BUILD / build_name / f"results_{module}_all.xml")

    def check(self, name):
        if name not in self.outcomes:
            # the simulator stopped before this test, so it runs alone
            run(self.runner, self.build_name, TOPLEVEL, self.module, TOP_DIR, testcase=name,
                seed=1)
            return
        failure = self.outcomes[name]
        assert failure is None, failure


def case(name, known=KNOWN_ISSUES):
    marks = []
    if name in known:
        marks.append(pytest.mark.xfail(reason=known[name], strict=False))
    return pytest.param(name, marks=marks)


@pytest.fixture(scope="module")
def top_runner():
    return build(BUILD_NAME, TOPLEVEL, ["rtl/ywm_top.f"], ports_only=True,
                 extra_sources=[REPO / "dv" / "tb" / "ywm_tb_top.sv"])


@pytest.fixture(scope="module")
def error_run(top_runner):
    return ModuleRun(top_runner, "tb_errors")


@pytest.mark.parametrize("testcase", [case(name) for name in ERROR_TESTS])
def test_errors(error_run, testcase):
    error_run.check(testcase)


@pytest.fixture(scope="module")
def decode_run(top_runner):
    return ModuleRun(top_runner, "tb_errors_decode")


@pytest.mark.parametrize("testcase", [case(name) for name in DECODE_TESTS])
def test_decode_errors(decode_run, testcase):
    decode_run.check(testcase)
