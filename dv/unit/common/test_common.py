"""Common wrapper tests: FIFO, reset synchronizer and RAM behavioural models."""

from pathlib import Path

import pytest

from common import ywm_build

HERE = Path(__file__).resolve().parent
FILELISTS = ["rtl/pkg/ywm_pkg.f", "rtl/common/ywm_common.f"]


@pytest.mark.parametrize("depth", [1, 3, 4])
def test_fifo(depth):
    name = f"common_fifo_{depth}"
    runner = ywm_build.build(name, "ywm_fifo", FILELISTS, parameters={"Depth": depth, "Width": 16})
    ywm_build.run(runner, name, "ywm_fifo", "tb_fifo", HERE)


@pytest.mark.parametrize("stages", [2, 3])
def test_rst_sync(stages):
    name = f"common_rst_sync_{stages}"
    runner = ywm_build.build(name, "ywm_rst_sync", FILELISTS, parameters={"Stages": stages})
    ywm_build.run(runner, name, "ywm_rst_sync", "tb_rst_sync", HERE)


@pytest.mark.parametrize("top,words,width", [
    ("ywm_ram_1p", 256, 128),
    ("ywm_ram_1p", 24, 32),
    ("ywm_ram_1r1w", 128, 64),
    ("ywm_ram_1r1w", 16, 8),
])
def test_ram(top, words, width):
    name = f"common_{top}_{words}x{width}"
    testcase = "single_port" if top == "ywm_ram_1p" else "one_read_one_write"
    runner = ywm_build.build(name, top, FILELISTS, parameters={"Words": words, "Width": width})
    ywm_build.run(runner, name, top, "tb_ram", HERE, testcase=testcase)
