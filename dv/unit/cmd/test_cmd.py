"""Command unit tests in Verilator: the default build and one build without the options."""

from pathlib import Path

import pytest

from common.ywm_build import build, run

HERE = Path(__file__).resolve().parent
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f", "rtl/cmd/ywm_cmd.f",
             "rtl/bar/ywm_bar.f"]
TB = [HERE / "ywm_cmd_tb.sv"]

# Verilator 5.052 evaluates the clocked assertions once at time zero when the
# randomized clock input starts high, before any reset can reach the design.
# Zero initial values avoid that false failure; every test resets first.
PLUSARGS = ["+verilator+rand+reset+0"]


def test_cmd():
    runner = build("cmd", "ywm_cmd_tb", FILELISTS, extra_sources=TB)
    run(runner, "cmd", "ywm_cmd_tb", "tb_cmd", HERE, seed=1, plusargs=PLUSARGS)


@pytest.mark.parametrize("testcase", ["validation_rules", "kinds_by_queue_select", "register_map"])
def test_cmd_reduced(testcase):
    params = {"EnSparse": 0, "EnFp4": 0, "EnFp8Out": 0}
    runner = build("cmd_reduced", "ywm_cmd_tb", FILELISTS, extra_sources=TB, parameters=params)
    run(runner, "cmd_reduced", "ywm_cmd_tb", "tb_cmd", HERE, testcase=testcase, seed=1,
        extra_env={f"YWM_{k.upper()}": str(v) for k, v in params.items()}, plusargs=PLUSARGS)
