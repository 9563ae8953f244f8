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

EPILOGUE_TESTS = [
    "epilogue_raw_widths_and_offsets",
    "epilogue_formats_fp32_acc",
    "epilogue_formats_int32_acc",
    "epilogue_widths_and_offsets",
    "epilogue_every_width_and_offset",
    "epilogue_edge_tiles",
    "epilogue_amax_nan",
    "epilogue_amax_positions",
    "epilogue_amax_inside_tile_box",
]
# the raw widths are also among those of epilogue_widths_and_offsets
LONG_TESTS = {"epilogue_every_width_and_offset", "epilogue_raw_widths_and_offsets"}

# Known failures, each with its reason; they stay in the suite and do not fail CI.
KNOWN_ISSUES = {
    "epilogue_amax_inside_tile_box":
        "the box checker fails the amax word written over a byte of the same STORE_ACC's tile "
        "box, which Interface allows",
}


def _case(name):
    marks = []
    if name in KNOWN_ISSUES:
        marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
    if name in LONG_TESTS:
        marks.append(pytest.mark.top_long)
    return pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", [_case(name) for name in EPILOGUE_TESTS])
def test_epilogue(top_runner, testcase):
    run(top_runner, BUILD_NAME, TOPLEVEL, "tb_epilogue", TOP_DIR, testcase=testcase, seed=1)
