"""Builds the Store ordering harness with its random driver and runs it in Verilator."""

from pathlib import Path

from common.ywm_build import REPO, build, run

HERE = Path(__file__).resolve().parent
TOP = "ywm_tdma_write_tags_tb"
NAME = "tdma_write_tags"


def test_tdma_write_tags():
    runner = build(NAME, TOP, ["rtl/pkg/ywm_pkg.f", "rtl/tdma/ywm_tdma.f"],
                   extra_sources=[REPO / "dv/formal/burst/ywm_tdma_write_tags_formal.sv",
                                  HERE / "ywm_tdma_write_tags_tb.sv"])
    run(runner, NAME, TOP, "tb_tdma_write_tags", HERE, seed=1)
