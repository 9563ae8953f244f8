"""Barrier unit tests in Verilator."""

from pathlib import Path

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent


def test_bar():
    runner = build("bar", "ywm_bar", ["rtl/pkg/ywm_pkg.f", "rtl/bar/ywm_bar.f"])
    run(runner, "bar", "ywm_bar", "tb_bar", HERE, seed=1)
