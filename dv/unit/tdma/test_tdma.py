"""Builds the tile DMA unit test top and runs its cocotb tests."""

from pathlib import Path

import pytest

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent
TOP = "ywm_tdma_tb"
NAME = "tdma_unit"
TESTS = [
    "load_edges_fp16",
    "load_edges_all_sizes",
    "load_merged_rows",
    "load_overlapping_tmem",
    "load_unaligned_ends",
    "load_error_older_intact",
    "load_abort_in_flight",
    "load_abort_early",
    "store_from_tmem",
    "store_overlapping",
    "store_acc_raw",
    "store_acc_amax",
    "store_acc_amax_abort",
    "store_acc_amax_epilogue",
    "store_error_tags_full",
    "reset_mid_traffic",
    "axi_ram_round_trip",
    "store_acc_abort",
    "page_edges",
    "store_acc_decerr",
    "load_bandwidth",
    "load_done_after_landing",
    "load_abort_held_writes",
    "load_in_fault_cycle",
    "store_bandwidth",
    "store_acc_bandwidth",
    "store_acc_wready_toggle",
    "dim3_walk",
    "load_fill_both_sides",
    "load_abort_drops_overlap",
    "store_top_of_memory",
    "store_in_fault_cycle",
    "load_burst_shapes",
    "store_burst_shapes",
    "load_run_edges",
    "store_run_edges",
    "store_error_aw_held",
]


@pytest.fixture(scope="module")
def runner():
    return build(NAME, TOP, ["rtl/pkg/ywm_pkg.f", "rtl/tdma/ywm_tdma.f", "rtl/epi/ywm_epi.f"],
                 extra_sources=[HERE / "ywm_tdma_tb_tmem.sv", HERE / "ywm_tdma_tb_acc.sv",
                                HERE / "ywm_tdma_tb.sv"])


# Tests repeated against the tile memory of the design
REAL_TMEM_TESTS = [
    "load_edges_all_sizes",
    "load_unaligned_ends",
    "store_from_tmem",
    "store_acc_raw",
    "page_edges",
]


@pytest.fixture(scope="module")
def real_tmem_runner():
    return build(NAME + "_real_tmem", TOP,
                 ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/tmem/ywm_tmem.f",
                  "rtl/tdma/ywm_tdma.f", "rtl/epi/ywm_epi.f"],
                 extra_sources=[HERE / "ywm_tdma_tb_tmem.sv", HERE / "ywm_tdma_tb_acc.sv",
                                HERE / "ywm_tdma_tb.sv"],
                 parameters={"RealTmem": 1})


@pytest.mark.parametrize("testcase", TESTS)
def test_tdma(runner, testcase):
    run(runner, NAME, TOP, "tb_tdma", HERE, testcase=testcase, seed=1)


@pytest.mark.parametrize("testcase", REAL_TMEM_TESTS)
def test_tdma_real_tmem(real_tmem_runner, testcase):
    run(real_tmem_runner, NAME + "_real_tmem", TOP, "tb_tdma", HERE, testcase=testcase, seed=1)
