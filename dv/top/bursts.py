from model import commands as cm
from model.engine import ADDRESS_SPACE, address_ranges

LINE = 64
CHUNK = 16
PAGE = 4096
RUN_LIMIT = 2048
MAX_BEATS = 16


# BOX GEOMETRY
def row_ranges(tensor, copy):
    """In-bounds byte range (low, high) of every box row of a LOAD or STORE, in row order,
    None for a row with no in-bounds byte. Low is taken modulo 2^40 and high is low plus the
    row length, so a row that passes 2^40 keeps one range."""
    esize = cm.ESIZE_BYTES[tensor.esize]
    low_element = max(copy.start[0], 0)
    high_element = min(copy.start[0] + copy.size[0], tensor.extent[0])
    ranges = []
    for i3 in range(copy.size[3]):
        for i2 in range(copy.size[2]):
            for i1 in range(copy.size[1]):
                coords = (copy.start[1] + i1, copy.start[2] + i2, copy.start[3] + i3)
                inside = all(0 <= c < tensor.extent[d + 1] for d, c in enumerate(coords))
                if not inside or high_element <= low_element:
                    ranges.append(None)
                    continue
                row = tensor.base + sum(c * tensor.stride[d] for d, c in enumerate(coords))
                low = (row + low_element * esize) % ADDRESS_SPACE
                ranges.append((low, low + (high_element - low_element) * esize))
    return ranges


def runs(tensor, copy, limit=RUN_LIMIT):
    """(low, high) of every run of a LOAD or STORE, in walk order.

    A row joins the run before it where it starts at the byte after the run ends. A row with
    no in-bounds byte ends the run, and a row that would take the run past limit bytes starts
    the next one, so a single longer row is a run of its own. A run that reaches 2^40 keeps
    its unreduced end, so a row at address 0 never joins it.
    """
    ranges = row_ranges(tensor, copy)
    inside = sorted(piece for rows in ranges if rows is not None
                    for piece in address_ranges(*rows))
    for before, after in zip(inside, inside[1:]):
        if after[0] < before[1]:
            raise ValueError(f"box rows overlap in memory at {after[0]:#x}")
    found = []
    joined = False
    for rows in ranges:
        if rows is None:
            joined = False
            continue
        low, high = rows
        if joined:
            first, end = found[-1]
            if end == low and end + high - low - first <= limit:
                found[-1] = (first, end + high - low)
                continue
        found.append((low, high))
        joined = True
    return found


# RUN TO BURSTS
def wide_slots(low, high):
    """64-byte beats from the line of low to high, per 4 KiB page."""
    slots = []
    line = low - low % LINE
    while line < high:
        page_end = min(high, line - line % PAGE + PAGE)
        slots.append((line, (page_end - line) // LINE))
        line = page_end
    return slots


def run_bursts(low, high):
    """Bursts of one run, in address order.

    The run is read in 64-byte beats up to the last 64-byte boundary in it, each burst as
    long as the 16-beat and 4 KiB rules allow, and a run whose end is off that boundary ends
    with one burst of 16-byte beats from there. 2^40 is a 4 KiB boundary, so the bursts of a
    run that passes it are cut there and those above it start again from address 0.
    """
    wide_end = high - high % LINE
    bursts = []
    for line, beats in wide_slots(low, wide_end):
        for first in range(0, beats, MAX_BEATS):
            address = max(low, line + first * LINE)
            bursts.append((address % ADDRESS_SPACE, min(MAX_BEATS, beats - first) - 1, 6))
    if high % LINE:
        tail = max(low, wide_end)
        bursts.append((tail % ADDRESS_SPACE, (high - tail) // CHUNK - 1, 4))
    return bursts


def expected_bursts(tensor, copy):
    """The AR (LOAD) or AW (STORE) bursts by Interface, Bursts, sorted by address."""
    bursts = []
    for low, high in runs(tensor, copy):
        bursts += run_bursts(low, high)
    return sorted(bursts)


# SHAPE OF ONE BURST
def addressed(burst):
    address, length, size = burst
    step = 1 << size
    return address, address - address % step + (length + 1) * step


def shape_problem(burst):
    """What breaks the rules of a single LOAD or STORE burst, or None."""
    address, length, size = burst
    low, high = addressed(burst)
    if size not in (4, 6):
        return f"size {size}"
    if length >= MAX_BEATS:
        return f"{length + 1} beats"
    if address % CHUNK:
        return "address off a 16-byte chunk"
    if low // PAGE != (high - 1) // PAGE:
        return "crosses a 4 KiB boundary"
    if size == 4 and high - high % LINE != low - low % LINE:
        return "16-byte beats reaching the end of a 64-byte line"
    return None


# CHECK OF A COMMAND'S BURSTS
def check_bursts(observed, tensor, copy):
    """Problems of the bursts of one LOAD or STORE against Interface, Bursts.

    Each burst's shape and the bytes the bursts address are checked first, so that a
    failure names its cause, and then the whole list against the rule's own list.
    """
    bursts = sorted(observed)
    misshapen = [(burst, shape_problem(burst)) for burst in bursts if shape_problem(burst)]
    if misshapen:
        problems = [f"burst {address:#x} len {length} size {size}: {problem}"
                    for (address, length, size), problem in misshapen[:4]]
        if len(misshapen) > 4:
            problems.append(f"and {len(misshapen) - 4} more bursts of a wrong shape")
        return problems

    return _run_problems(bursts, runs(tensor, copy))


def _run_problems(bursts, run_list):
    run_bytes = [piece for run in run_list for piece in address_ranges(*run)]
    if not _same_bytes([addressed(burst) for burst in bursts], run_bytes):
        return [f"bursts address {_show([addressed(b) for b in bursts])}, in-bounds runs "
                f"{_show(run_list)}"]
    problems = []
    for low, high in run_list:
        mine = [burst for burst in bursts
                if any(piece_low <= burst[0] < piece_high
                       for piece_low, piece_high in address_ranges(low, high))]
        if mine != sorted(run_bursts(low, high)):
            problems.append(f"bursts {_describe(mine)} of the run {low:#x}..{high:#x}, "
                            f"expected {_describe(run_bursts(low, high))}")
    return problems


def _same_bytes(ranges, rows):
    """Whether the ranges cover exactly the bytes of the rows, none twice."""
    def merged(items):
        out = []
        for low, high in sorted(items):
            if out and out[-1][1] == low:
                out[-1][1] = high
            else:
                out.append([low, high])
        return out

    ordered = sorted(ranges)
    if any(after[0] < before[1] for before, after in zip(ordered, ordered[1:])):
        return False
    return merged(ordered) == merged(rows)


def _show(ranges):
    shown = ", ".join(f"{low:#x}..{high:#x}" for low, high in ranges[:8])
    return shown + (f" and {len(ranges) - 8} more" if len(ranges) > 8 else "")


def _describe(bursts):
    shown = ", ".join(f"{a:#x}/{n}/{s}" for a, n, s in bursts[:6])
    return shown + (f" and {len(bursts) - 6} more" if len(bursts) > 6 else "")
