import sys
from pathlib import Path

import pytest

TOP_DIR = Path(__file__).resolve().parent
for path in (str(TOP_DIR.parent), str(TOP_DIR)):
    if path not in sys.path:
        sys.path.insert(0, path)

from bursts import check_bursts, expected_bursts, runs, shape_problem  # noqa: E402
from model import commands as cm  # noqa: E402


TOP = 1 << 40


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
    "row_past_2_40": (rows_of(cm.ESZ_1, TOP - 0x40, (128, 1), 128),
                      [(0x0, 0, 6), (TOP - 0x40, 0, 6)]),
    "row_past_2_40_off_line": (rows_of(cm.ESZ_1, TOP - 0x30, (256, 1), 256),
                               [(0x0, 2, 6), (0xC0, 0, 4), (TOP - 0x30, 0, 6)]),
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
    "row_past_2_40_unreduced": ("row_past_2_40", [(TOP - 0x40, 0, 6), (TOP, 0, 6)]),
    "row_past_2_40_one_half": ("row_past_2_40", [(TOP - 0x40, 0, 6)]),
    "row_past_2_40_off_line_unreduced": ("row_past_2_40_off_line",
                                         [(TOP - 0x30, 0, 6), (TOP, 2, 6), (TOP + 0xC0, 0, 4)]),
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


# RUN LIMIT AND EMPTY ROWS
def test_run_limit_cut():
    """Three KiB of 16-byte rows from 0x450: a row that would take a run past 2 KiB starts
    the next one, so the runs are cut 2 KiB after the start and not on a 2 KiB boundary.
    Each burst is as long as the 16-beat and 4 KiB rules allow."""
    tensor, load = rows_of(cm.ESZ_1, 0x450, (16, 192), 16)
    longest = [(0x450, 15, 6), (0x840, 15, 6), (0xC40, 0, 4),
               (0xC50, 14, 6), (0x1000, 0, 6), (0x1040, 0, 4)]
    assert expected_bursts(tensor, load) == longest
    assert check_bursts(longest, tensor, load) == []
    at_block = [(0x450, 14, 6), (0x800, 15, 6), (0xC00, 0, 6), (0xC40, 0, 4),
                (0xC50, 14, 6), (0x1000, 0, 6), (0x1040, 0, 4)]
    assert check_bursts(at_block, tensor, load)
    at_boundary = [(0x450, 14, 6), (0x800, 15, 6), (0xC00, 15, 6),
                   (0x1000, 0, 6), (0x1040, 0, 4)]
    assert check_bursts(at_boundary, tensor, load)
    too_many = [(0x450, 2, 6), (0x500, 11, 6), (0x800, 15, 6), (0xC00, 0, 6), (0xC40, 0, 4),
                (0xC50, 14, 6), (0x1000, 0, 6), (0x1040, 0, 4)]
    assert check_bursts(too_many, tensor, load)


def test_long_rows_alone():
    """Two contiguous rows of 1.5 KiB do not fit one run, so each is a run of its own."""
    tensor, load = rows_of(cm.ESZ_1, 0x2000, (1536, 2), 1536)
    assert runs(tensor, load) == [(0x2000, 0x2600), (0x2600, 0x2C00)]
    longest = [(0x2000, 15, 6), (0x2400, 7, 6), (0x2600, 15, 6), (0x2A00, 7, 6)]
    assert expected_bursts(tensor, load) == longest
    assert check_bursts(longest, tensor, load) == []
    assert check_bursts([(0x2000, 15, 6), (0x2400, 7, 6), (0x2600, 7, 6), (0x2800, 15, 6)],
                        tensor, load)
    assert check_bursts([(0x2000, 15, 6), (0x2400, 15, 6), (0x2800, 15, 6)], tensor, load)
    tensor, load = rows_of(cm.ESZ_1, 0x2000, (3072, 1), 3072)
    assert runs(tensor, load) == [(0x2000, 0x2C00)]


def test_empty_row_ends_run():
    """Rows that meet in memory but have an out-of-bounds row between them in walk order
    are separate runs."""
    tensor = cm.Tensor(esize=cm.ESZ_1, base=0x2000, extent=[64, 1, 2, 1], stride=[64, 64, 128])
    load = cm.Load(start=[0, 0, 0, 0], size=[64, 2, 2, 1])
    assert expected_bursts(tensor, load) == [(0x2000, 0, 6), (0x2040, 0, 6)]
    assert check_bursts([(0x2000, 1, 6)], tensor, load)
    tensor = cm.Tensor(esize=cm.ESZ_1, base=0x15E0, extent=[16, 3, 3, 1], stride=[16, 48, 144])
    load = cm.Load(start=[0, 0, 0, 0], size=[16, 4, 3, 1])
    assert expected_bursts(tensor, load) == [(0x15E0, 0, 6), (0x1600, 0, 4), (0x1610, 0, 6),
                                             (0x1640, 2, 4)]
    assert check_bursts([(0x15E0, 1, 6), (0x1640, 2, 4)], tensor, load)


def test_page_cut():
    """Sixteen 64-byte rows from 0x440 fill one burst, since a burst is cut only by the
    16-beat and 4 KiB rules."""
    tensor, load = rows_of(cm.ESZ_1, 0x440, (64, 16), 64)
    assert expected_bursts(tensor, load) == [(0x440, 15, 6)]
    assert check_bursts([(0x440, 15, 6)], tensor, load) == []
    assert check_bursts([(0x440, 14, 6), (0x800, 0, 6)], tensor, load)
    assert check_bursts([(0x440, 7, 6), (0x640, 7, 6)], tensor, load)


def test_rows_across_2_40():
    """Rows of 1 KiB from 2^40 - 2 KiB fill a run that ends at 2^40, and the next run starts
    at address 0. Rows of 512 bytes from 2^40 - 768 give a run that passes 2^40, and the row
    after it, at 0x100, starts a new run."""
    tensor, load = rows_of(cm.ESZ_1, TOP - 0x800, (1024, 4), 1024)
    assert runs(tensor, load) == [(TOP - 0x800, TOP), (0x0, 0x800)]
    bursts = [(0x0, 15, 6), (0x400, 15, 6), (TOP - 0x800, 15, 6), (TOP - 0x400, 15, 6)]
    assert expected_bursts(tensor, load) == bursts
    assert check_bursts(bursts, tensor, load) == []

    tensor, load = rows_of(cm.ESZ_1, TOP - 0x300, (512, 4), 512)
    assert runs(tensor, load) == [(TOP - 0x300, TOP + 0x100), (0x100, 0x500)]
    apart = [(0x0, 3, 6), (0x100, 15, 6), (TOP - 0x300, 11, 6)]
    joined = [(0x0, 15, 6), (0x400, 3, 6), (TOP - 0x300, 11, 6)]
    assert expected_bursts(tensor, load) == apart
    assert check_bursts(apart, tensor, load) == []
    assert check_bursts(joined, tensor, load)
    assert check_bursts([(0x0, 3, 6), (0x100, 11, 6), (0x400, 3, 6), (TOP - 0x300, 11, 6)],
                        tensor, load)
    assert check_bursts([(0x0, 15, 6), (0x400, 3, 6), (TOP - 0x300, 7, 6), (TOP - 0x100, 3, 6)],
                        tensor, load)
