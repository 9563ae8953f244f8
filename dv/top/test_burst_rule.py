import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
for path in (str(TOP_DIR.parent), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from bursts import check_bursts, expected_bursts, shape_problem  # noqa: E402
from model import commands as cm  # noqa: E402


def rows_of(esize, base, extent, row_stride, start=(0, 0), size=None):
    tensor = cm.Tensor(esize=esize, base=base, extent=[extent[0], extent[1], 1, 1],
                       stride=[row_stride, row_stride * extent[1], row_stride * extent[1]])
    size = size or extent
    load = cm.Load(start=[start[0], start[1], 0, 0], size=[size[0], size[1], 1, 1])
    return tensor, load


# EXACT LISTS
EXACT = {
    "rows_16b": (rows_of(cm.ESZ_1, 0x4000_0000, (16, 64), 16), [(0x4000_0000, 15, 6)]),
    "rows_64b": (rows_of(cm.ESZ_1, 0x4000_0000, (64, 16), 64), [(0x4000_0000, 15, 6)]),
    "row_0x30": (rows_of(cm.ESZ_1, 0x30, (16, 1), 16), [(0x30, 0, 6)]),
    "row_0x50": (rows_of(cm.ESZ_1, 0x50, (976, 1), 992), [(0x50, 14, 6), (0x400, 1, 4)]),
    "row_0x10": (rows_of(cm.ESZ_1, 0x10, (16, 1), 16), [(0x10, 0, 4)]),
    "rows_left_clipped": (rows_of(cm.ESZ_2, 0x1000, (32, 32), 64, (-8, -2), (48, 36)),
                          [(0x1000, 15, 6), (0x1400, 15, 6)]),
    "rows_right_clipped": (rows_of(cm.ESZ_2, 0x1000, (32, 4), 64, (8, 0), (32, 4)),
                           [(0x1010 + 64 * row, 0, 6) for row in range(4)]),
    "rows_4k_split": (rows_of(cm.ESZ_1, 0xF40, (64, 8), 64),
                      [(0xF40, 2, 6), (0x1000, 4, 6)]),
}


@pytest.mark.parametrize("name", sorted(EXACT))
def test_exact_list(name):
    (tensor, load), bursts = EXACT[name]
    assert expected_bursts(tensor, load) == bursts
    assert check_bursts(bursts, tensor, load) == []


# LISTS THAT BREAK THE RULE
BROKEN = {
    "row_0x30_narrow": ("row_0x30", [(0x30, 0, 4)]),
    "row_0x50_three": ("row_0x50", [(0x50, 2, 4), (0x80, 13, 6), (0x400, 1, 4)]),
    "rows_16b_per_row": ("rows_16b", [(0x4000_0000 + 16 * row, 0, 4) for row in range(64)]),
    "rows_64b_per_row": ("rows_64b", [(0x4000_0000 + 64 * row, 0, 6) for row in range(16)]),
    "rows_64b_split": ("rows_64b", [(0x4000_0000, 7, 6), (0x4000_0200, 7, 6)]),
    "row_0x50_missing_tail": ("row_0x50", [(0x50, 14, 6)]),
    "rows_right_clipped_full": ("rows_right_clipped",
                                [(0x1000 + 64 * row, 0, 6) for row in range(4)]),
}


@pytest.mark.parametrize("name", sorted(BROKEN))
def test_broken_list(name):
    case, bursts = BROKEN[name]
    (tensor, load), _ = EXACT[case]
    assert check_bursts(bursts, tensor, load)


def test_tail_shape():
    assert shape_problem((0x40, 2, 4)) is None
    assert shape_problem((0x50, 2, 4)) is not None
    assert shape_problem((0x40, 3, 4)) is not None
    assert shape_problem((0x50, 14, 6)) is None
    assert shape_problem((0xFC0, 1, 6)) is not None


# CHAINS OVER 2 KIB
def test_run_limit_open_cut():
    """Three KiB of 16-byte rows from 0x450: where the runs are cut is left open, but two
    neighbouring runs that fit in 2 KiB together are refused."""
    tensor, load = rows_of(cm.ESZ_1, 0x450, (16, 192), 16)
    assert expected_bursts(tensor, load) is None
    # runs cut 2 KiB after the start of the chain
    at_size = [(0x450, 15, 6), (0x840, 15, 6), (0xC40, 0, 4),
               (0xC50, 14, 6), (0x1000, 0, 6), (0x1040, 0, 4)]
    # runs cut on 2 KiB boundaries
    at_boundary = [(0x450, 14, 6), (0x800, 15, 6), (0xC00, 15, 6),
                   (0x1000, 0, 6), (0x1040, 0, 4)]
    for bursts in (at_size, at_boundary):
        assert check_bursts(bursts, tensor, load) == []
    too_many = [(0x450, 2, 6), (0x500, 11, 6), (0x800, 15, 6), (0xC00, 15, 6),
                (0x1000, 0, 6), (0x1040, 0, 4)]
    assert check_bursts(too_many, tensor, load)


def test_open_page_cut():
    """Sixteen 64-byte rows from 0x440 fill one burst, or two cut at 0x800."""
    tensor, load = rows_of(cm.ESZ_1, 0x440, (64, 16), 64)
    assert expected_bursts(tensor, load) is None
    assert check_bursts([(0x440, 15, 6)], tensor, load) == []
    assert check_bursts([(0x440, 14, 6), (0x800, 0, 6)], tensor, load) == []
    assert check_bursts([(0x440, 7, 6), (0x640, 7, 6)], tensor, load)
