import itertools
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import commands as cm
from .formats import FINITE, INF, NAN, ZERO, decode
from .numerics import abs_max, epilogue as epilogue_word, fused_step, int32_to_fp32

# GEOMETRY
NUM_QUEUES = 3
QUEUE_DEPTH = 32
NUM_BARRIERS = 32
NUM_TENSOR_ENTRIES = 8
CHUNK_BYTES = 16
TMEM_BYTES = 262144
TMEM_CHUNKS = TMEM_BYTES // CHUNK_BYTES
TMEM_BANKS = 64
ACC_TILES = 2
ACC_ROWS = 64
ACC_COLS = 256
ERR_LOG_DEPTH = 16
WINDOW_BITS = 48
PAGE_BYTES = 4096
ADDRESS_SPACE = 1 << 40

SLICE = {cm.FMT_FP16: 16, cm.FMT_BF16: 16, cm.FMT_TF32: 8, cm.FMT_E4M3: 32,
         cm.FMT_E5M2: 32, cm.FMT_INT8: 32, cm.FMT_FP4: 64}
SCALE_BLOCK = 32
SCALE_NAN = 0xFF
MAX_BOX_BYTES = 1 << 32
ELEMENT_BITS = {cm.FMT_FP16: 16, cm.FMT_BF16: 16, cm.FMT_TF32: 32, cm.FMT_E4M3: 8,
                cm.FMT_E5M2: 8, cm.FMT_INT8: 8, cm.FMT_FP4: 4}
OUT_BYTES = {cm.OUT_RAW: 4, cm.OUT_FP32: 4, cm.OUT_FP16: 2, cm.OUT_BF16: 2,
             cm.OUT_E4M3: 1, cm.OUT_E5M2: 1}
# Faults found while younger commands may have started and written part of their results.
# A decode error or watchdog expiry is seen at the dispatch pointer, before any younger
# command starts, and after a 2:4 index error no younger MMA writes.
LATE_FAULTS = frozenset({cm.ERR_AXI_SLVERR, cm.ERR_AXI_DECERR, cm.ERR_BAR_UNINIT,
                         cm.ERR_BAR_COUNT, cm.ERR_BAR_BYTES})
OUT_NAMES = {cm.OUT_FP32: "fp32", cm.OUT_FP16: "fp16", cm.OUT_BF16: "bf16",
             cm.OUT_E4M3: "e4m3", cm.OUT_E5M2: "e5m2"}

# BUILT FEATURES
# Commands that need a path the hardware does not have yet fault with ERR_FEATURE. Widen
# these as the operand formats, sparsity and the epilogue arithmetic land.
BUILT_FORMATS = frozenset({cm.FMT_FP16, cm.FMT_BF16, cm.FMT_TF32, cm.FMT_E4M3, cm.FMT_E5M2,
                           cm.FMT_INT8, cm.FMT_FP4})
SPARSE_BUILT = True
EPILOGUE_RAW_ONLY = False


class ModelError(Exception):
    """The command stream reads state that the specification leaves undefined."""


# SWIZZLE
def swizzle_bank(chunk, mode):
    """Bank of a chunk address; mode m XORs the low m bits of the line index into it."""
    mask = (1 << mode) - 1 if 0 < mode <= cm.SWZ_64 else 0
    return (chunk & 63) ^ ((chunk >> 6) & 63 & mask)


def physical_chunk(chunk, mode):
    """Bank row * 64 + bank, the place a logical chunk occupies in tile memory."""
    return ((chunk >> 6) << 6) | swizzle_bank(chunk, mode)


# GLOBAL MEMORY
class GlobalMemory:
    """Sparse byte memory in 4 KiB pages, with bytes whose final value may be either of two."""

    def __init__(self):
        self.pages = {}
        self.alternate = {}  # page -> (values, mask) of bytes that may hold another value
        self.unknown = {}  # page -> mask of bytes with no defined value

    def _page(self, number, table=None, dtype=np.uint8):
        table = self.pages if table is None else table
        page = table.get(number)
        if page is None:
            page = np.zeros(PAGE_BYTES, dtype=dtype)
            table[number] = page
        return page

    def _spans(self, address, length):
        offset = 0
        while offset < length:
            number, start = divmod((address + offset) % ADDRESS_SPACE, PAGE_BYTES)
            count = min(PAGE_BYTES - start, length - offset)
            yield number, start, offset, count
            offset += count

    def read(self, address, length):
        out = np.zeros(length, dtype=np.uint8)
        for number, start, offset, count in self._spans(address, length):
            page = self.pages.get(number)
            if page is not None:
                out[offset:offset + count] = page[start:start + count]
        return out

    def write(self, address, data):
        """Bytes written exactly, which lose any other value a fault or cut left them.

        A store that completes after a fault entered its queue after HALT_CLEAR, and its AWs
        wait for the B response of every overlapping burst, so its data stands.
        """
        data = np.frombuffer(bytes(data), dtype=np.uint8) if not isinstance(
            data, np.ndarray) else data.astype(np.uint8, copy=False)
        for number, start, offset, count in self._spans(address, len(data)):
            self._page(number)[start:start + count] = data[offset:offset + count]
            if number in self.alternate:
                self.alternate[number][1][start:start + count] = False
            if number in self.unknown:
                self.unknown[number][start:start + count] = False

    def write_maybe(self, address, data):
        """Bytes that may or may not have been written (a cancelled or faulted store).

        A byte keeps one other value only, so a byte that already had a different one
        (two faulted stores over it) is left with no defined value.
        """
        data = np.asarray(data, dtype=np.uint8)
        for number, start, offset, count in self._spans(address, len(data)):
            values, mask = self.alternate.setdefault(
                number, (np.zeros(PAGE_BYTES, np.uint8), np.zeros(PAGE_BYTES, bool)))
            new = data[offset:offset + count]
            clash = mask[start:start + count] & (values[start:start + count] != new)
            if clash.any():
                unknown = self.unknown.setdefault(number, np.zeros(PAGE_BYTES, bool))
                unknown[start:start + count] |= clash
            values[start:start + count] = new
            mask[start:start + count] = True

    def mark_unknown(self, address, length):
        for number, start, _, count in self._spans(address, length):
            mask = self.unknown.setdefault(number, np.zeros(PAGE_BYTES, bool))
            mask[start:start + count] = True

    def copy(self):
        other = GlobalMemory()
        other.pages = {n: p.copy() for n, p in self.pages.items()}
        other.alternate = {n: (v.copy(), m.copy()) for n, (v, m) in self.alternate.items()}
        other.unknown = {n: m.copy() for n, m in self.unknown.items()}
        return other

    def compare(self, actual, limit=8):
        """Differences against another memory as (address, expected, actual), at most limit."""
        problems = []
        for number in sorted(set(self.pages) | set(actual.pages)):
            expected = self.pages.get(number, np.zeros(PAGE_BYTES, np.uint8))
            seen = actual.pages.get(number, np.zeros(PAGE_BYTES, np.uint8))
            bad = expected != seen
            if number in self.alternate:
                values, mask = self.alternate[number]
                bad &= ~(mask & (values == seen))
            if number in self.unknown:
                bad &= ~self.unknown[number]
            for offset in np.flatnonzero(bad)[:limit - len(problems)]:
                problems.append((number * PAGE_BYTES + int(offset), int(expected[offset]),
                                 int(seen[offset])))
            if len(problems) >= limit:
                break
        return problems


# TILE MEMORY
class TileMemory:
    """256 KiB as 64 banks of 256 rows of 16 bytes, addressed through the swizzle."""

    def __init__(self):
        self.data = np.zeros((TMEM_CHUNKS, CHUNK_BYTES), dtype=np.uint8)
        self.defined = np.zeros((TMEM_CHUNKS, CHUNK_BYTES), dtype=bool)

    def _places(self, first_chunk, count, mode):
        chunks = np.arange(first_chunk, first_chunk + count)
        return physical_chunk(chunks, mode)

    def write(self, first_chunk, data, mode):
        """Bytes contiguous in chunk order from first_chunk (a whole number of chunks)."""
        rows = np.asarray(data, dtype=np.uint8).reshape(-1, CHUNK_BYTES)
        places = self._places(first_chunk, len(rows), mode)
        self.data[places] = rows
        self.defined[places] = True

    def undefine(self, first_chunk, count, mode):
        self.defined[self._places(first_chunk, count, mode)] = False

    def read(self, first_chunk, count, mode):
        places = self._places(first_chunk, count, mode)
        if not self.defined[places].all():
            raise ModelError(f"tile memory chunks from {first_chunk:#x} read before written")
        return self.data[places].reshape(-1)


# RECORDS
@dataclass
class Retirement:
    queue: int
    seq: int
    opcode: int
    status: str  # done, fault or cancel
    err: int = cm.ERR_NONE
    detail: int = 0


@dataclass
class ErrorRecord:
    queue: int
    seq: int
    opcode: int
    err: int
    detail: int
    detail_choices: tuple = ()  # other acceptable details (AXI addresses of the failing burst)


@dataclass
class Barrier:
    phase: int = 0
    initialized: bool = False
    arrivals_left: int = 0
    bytes_left: int = 0
    arrivals_reload: int = 0
    bytes_reload: int = 0


@dataclass
class TensorEntry:
    esize: int = cm.ESZ_1
    base: int = 0
    extent: list = field(default_factory=lambda: [0, 0, 0, 0])
    stride: list = field(default_factory=lambda: [0, 0, 0])

    @property
    def esize_bytes(self):
        return cm.ESIZE_BYTES.get(self.esize, 0)


@dataclass
class AxiFaults:
    """Address ranges answered with an error response: (low, high, resp) with resp 2 or 3."""
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)

    @staticmethod
    def _hit(ranges, low, high):
        for piece_low, piece_high in address_ranges(low, high):
            for range_low, range_high, resp in ranges:
                if piece_low < range_high and range_low < piece_high:
                    return resp, max(piece_low, range_low)
        return None

    def read_error(self, low, high):
        return self._hit(self.reads, low, high)

    def write_error(self, low, high):
        return self._hit(self.writes, low, high)


def address_ranges(low, high):
    """Bytes [low, high) taken modulo 2^40: one range, or two where they pass 2^40."""
    length = high - low
    low %= ADDRESS_SPACE
    if low + length <= ADDRESS_SPACE:
        return [(low, low + length)]
    return [(low, ADDRESS_SPACE), (0, low + length - ADDRESS_SPACE)]


def merge_intervals(intervals):
    merged = []
    for low, high in sorted(intervals):
        if merged and low <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], high)
        else:
            merged.append([low, high])
    return [tuple(item) for item in merged]


# BOX WALKER
def box_rows(entry, start, size):
    """Rows of a box in tile-memory order: (row index, in-bounds element range, byte address).

    The range is (lo, hi) in box elements of the innermost dimension, empty when the row
    is out of bounds; the address is that of box element lo, modulo 2^40.
    """
    esize = entry.esize_bytes
    rows = []
    index = 0
    for i3 in range(size[3]):
        for i2 in range(size[2]):
            for i1 in range(size[1]):
                coords = (start[1] + i1, start[2] + i2, start[3] + i3)
                inside = all(0 <= c < entry.extent[d + 1] for d, c in enumerate(coords))
                lo = max(0, -start[0])
                hi = min(size[0], entry.extent[0] - start[0])
                if not inside or hi <= lo:
                    rows.append((index, (0, 0), None))
                else:
                    address = (entry.base + (start[0] + lo) * esize + sum(
                        c * entry.stride[d] for d, c in enumerate(coords))) % ADDRESS_SPACE
                    rows.append((index, (lo, hi), address))
                index += 1
    return rows


# VECTOR FUSED STEP
_DECODE_CACHE = {}


def _decode_arrays(fmt):
    """Per-code class, sign, significand, exponent and normalized exponent of a narrow format."""
    if fmt not in _DECODE_CACHE:
        size = 1 << (16 if fmt in ("fp16", "bf16") else 8)
        cls = np.zeros(size, np.int8)
        sign = np.zeros(size, np.int8)
        mant = np.zeros(size, np.int64)
        exp = np.zeros(size, np.int64)
        norm = np.zeros(size, np.int64)
        names = {ZERO: 0, FINITE: 1, INF: 2, NAN: 3}
        for code in range(size):
            item = decode(fmt, code)
            cls[code] = names[item.cls]
            sign[code] = item.sign
            if item.cls == FINITE:
                trailing = (item.mant & -item.mant).bit_length() - 1
                mant[code] = item.mant >> trailing
                exp[code] = item.exp + trailing
                norm[code] = item.norm_exp
        _DECODE_CACHE[fmt] = (cls, sign, mant, exp, norm)
    return _DECODE_CACHE[fmt]


def _bit_length(values):
    """Bit length of non-negative int64 values below 2^62."""
    _, exps = np.frexp(values.astype(np.float64))
    exps = exps.astype(np.int64)
    too_long = (exps > 0) & ((values >> np.maximum(exps - 1, 0)) == 0)
    return exps - too_long


def _tf32_round(bits):
    """Vector form of numerics.tf32_round on FP32 bit patterns."""
    bits = bits.astype(np.int64) & 0xFFFFFFFF
    special = (bits & 0x7F800000) == 0x7F800000
    rounded = (bits + 0x0FFF + ((bits >> 13) & 1)) & 0xFFFFE000
    return np.where(special, bits, rounded)


def _decode_operands(fmt, codes):
    if fmt == "tf32":
        cls, sign, mant, exp, norm = _decode_fp32(_tf32_round(codes))
        # rounded values have 13 trailing zero bits, dropped to keep products short
        return cls, sign, mant >> 13, np.where(cls == 1, exp + 13, exp), norm
    return tuple(t[codes] for t in _decode_arrays(fmt))


def _scale_exponents(scales, products):
    """Per-element scale exponents and NaN flags of E8M0 scale rows, shape (rows, blocks)."""
    scales = np.asarray(scales, dtype=np.int64)
    per_element = np.repeat(scales, products // scales.shape[1], axis=1)
    return per_element - 127, (scales == SCALE_NAN).any(axis=1)


def _decode_fp32(bits):
    bits = bits.astype(np.int64)
    sign = (bits >> 31) & 1
    exp_field = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    cls = np.where(exp_field == 0xFF, np.where(frac != 0, 3, 2),
                   np.where((exp_field == 0) & (frac == 0), 0, 1)).astype(np.int8)
    mant = np.where(exp_field == 0, frac, frac | (1 << 23))
    exp = np.where(exp_field == 0, -149, exp_field - 150)
    mant = np.where(cls == 1, mant, 0)
    norm = np.where(cls == 1, exp + _bit_length(mant) - 1, 0)
    return cls, sign, mant, exp, norm


def _round_fp32(total, lsb):
    """FP32 bits of total * 2^lsb (int64 arrays, total != 0) with RNE and overflow to infinity."""
    sign = (total < 0).astype(np.uint32)
    magnitude = np.abs(total)
    lead = lsb + _bit_length(magnitude) - 1
    quantum = np.maximum(lead, -126) - 23
    shift = quantum - lsb
    right = np.clip(shift, 0, 63)
    kept = magnitude >> right
    remainder = magnitude - (kept << right)
    half = np.where(right > 0, np.int64(1) << np.maximum(right - 1, 0), 0)
    up = (right > 0) & ((remainder > half) | ((remainder == half) & ((kept & 1) == 1)))
    kept = kept + up
    kept = np.where(shift < 0, magnitude, kept)
    quantum = np.where(shift < 0, lsb, quantum)
    with np.errstate(over="ignore"):
        value = np.ldexp(kept.astype(np.float64), quantum.astype(np.int32)).astype(np.float32)
    return value.view(np.uint32) | (sign << 31)


def fused_block(a_fmt, b_fmt, a_codes, b_codes, c_bits, a_scales=None, b_scales=None):
    """Fused steps of a whole block: a (rows, P), b (cols, P) codes, c (rows, cols) FP32 bits.

    A sparse step passes b as (rows, cols, P), the B elements each row selects. FP4 takes
    E8M0 scales of shape (rows, blocks) and (cols, blocks), each block covering an equal run
    of the P products. Follows the same contract as numerics.fused_step, element for element.
    """
    rows, products = a_codes.shape
    per_row = b_codes.ndim == 3
    cols = b_codes.shape[-2]
    if a_fmt == "int8":
        a_values = a_codes.astype(np.int64)
        a_values = np.where(a_values >= 128, a_values - 256, a_values)
        b_values = b_codes.astype(np.int64)
        b_values = np.where(b_values >= 128, b_values - 256, b_values)
        if per_row:
            products_sum = np.einsum("rp,rcp->rc", a_values, b_values)
        else:
            products_sum = a_values @ b_values.T
        total = products_sum + c_bits.astype(np.int64)
        return (total & 0xFFFFFFFF).astype(np.uint32)

    a_cls, a_sign, a_mant, a_exp, a_norm = _decode_operands(a_fmt, a_codes)
    b_cls, b_sign, b_mant, b_exp, b_norm = _decode_operands(b_fmt, b_codes)
    a_nan_scale = np.zeros(rows, bool)
    b_nan_scale = np.zeros(cols, bool)
    if a_fmt == "fp4":
        shift, a_nan_scale = _scale_exponents(a_scales, products)
        a_exp, a_norm = a_exp + shift, a_norm + shift
    if b_fmt == "fp4":
        shift, b_nan_scale = _scale_exponents(b_scales, products)
        b_exp, b_norm = b_exp + shift, b_norm + shift
    a_cls, a_sign, a_mant, a_exp, a_norm = (t[:, None, :] for t in (a_cls, a_sign, a_mant,
                                                                     a_exp, a_norm))
    if not per_row:
        b_cls, b_sign, b_mant, b_exp, b_norm = (t[None, :, :] for t in (b_cls, b_sign, b_mant,
                                                                         b_exp, b_norm))
    c_cls, c_sign, c_mant, c_exp, c_norm = _decode_fp32(c_bits)

    # specials
    p_sign = a_sign ^ b_sign
    p_nan = (a_cls == 3) | (b_cls == 3) | ((a_cls == 2) & (b_cls == 0)) | (
        (a_cls == 0) & (b_cls == 2))
    p_inf = ((a_cls == 2) | (b_cls == 2)) & ~p_nan
    nan = p_nan.any(axis=2) | (c_cls == 3) | a_nan_scale[:, None] | b_nan_scale[None, :]
    inf_pos = (p_inf & (p_sign == 0)).any(axis=2) | ((c_cls == 2) & (c_sign == 0))
    inf_neg = (p_inf & (p_sign == 1)).any(axis=2) | ((c_cls == 2) & (c_sign == 1))

    # finite non-zero terms and their emax
    p_finite = (a_cls == 1) & (b_cls == 1)
    c_finite = c_cls == 1
    very_low = np.int64(-1 << 20)
    p_norm = np.where(p_finite, a_norm + b_norm, very_low)
    emax = np.maximum(p_norm.max(axis=2), np.where(c_finite, c_norm, very_low))
    any_finite = p_finite.any(axis=2) | c_finite
    lsb = np.where(any_finite, emax - WINDOW_BITS, 0)

    # alignment with truncation toward zero
    p_mant = np.where(p_finite, a_mant * b_mant, 0)
    p_shift = (a_exp + b_exp) - lsb[:, :, None]
    p_mag = np.where(p_shift >= 0, p_mant << np.clip(p_shift, 0, 62),
                     p_mant >> np.clip(-p_shift, 0, 63))
    p_mag = np.where(p_finite, p_mag, 0)
    c_shift = c_exp - lsb
    c_mag = np.where(c_shift >= 0, c_mant << np.clip(c_shift, 0, 62),
                     c_mant >> np.clip(-c_shift, 0, 63))
    c_mag = np.where(c_finite, c_mag, 0)
    total = np.where(p_sign == 1, -p_mag, p_mag).sum(axis=2) + np.where(c_sign == 1, -c_mag,
                                                                        c_mag)

    # round and pack
    nonzero = total != 0
    rounded = _round_fp32(np.where(nonzero, total, 1), lsb)
    all_negative_zero = ((p_sign == 1).all(axis=2)) & (c_sign == 1)
    zero_result = np.where(all_negative_zero, np.uint32(0x80000000), np.uint32(0))
    result = np.where(any_finite, np.where(nonzero, rounded, np.uint32(0)), zero_result)
    result = np.where(inf_pos, np.uint32(0x7F800000), result)
    result = np.where(inf_neg, np.uint32(0xFF800000), result)
    result = np.where(nan | (inf_pos & inf_neg), np.uint32(0x7FC00000), result)
    return result.astype(np.uint32)


# ENGINE
class Engine:
    """Command-level behaviour of the engine for a command stream.

    Cross-queue order comes only from barriers, so the stream's result is fixed whenever
    every access that two queues share is ordered by one; the model runs the heads of the
    queues in turn and does not model time.
    """

    def __init__(self, memory=None, en_sparse=True, en_fp4=True, en_fp8_out=True,
                 faults=None, fast=True, built_formats=BUILT_FORMATS, sparse_built=SPARSE_BUILT,
                 epilogue_raw_only=EPILOGUE_RAW_ONLY):
        self.memory = memory if memory is not None else GlobalMemory()
        self.features = dict(sparse=en_sparse, fp4=en_fp4, fp8_out=en_fp8_out)
        self.built_formats = frozenset(built_formats)
        self.sparse_built = sparse_built
        self.epilogue_raw_only = epilogue_raw_only
        self.faults = faults if faults is not None else AxiFaults()
        self.fast = fast
        self.tmem = TileMemory()
        self.acc = np.zeros((ACC_TILES, ACC_ROWS, ACC_COLS), dtype=np.uint32)
        self.acc_defined = np.zeros((ACC_TILES, ACC_ROWS, ACC_COLS), dtype=bool)
        self.reset()

    def reset(self):
        """Block reset: queues, barriers, tables and logs clear; memories keep no defined data."""
        self.queues = [deque() for _ in range(NUM_QUEUES)]
        self.barriers = [Barrier() for _ in range(NUM_BARRIERS)]
        self.tables = [[TensorEntry() for _ in range(NUM_TENSOR_ENTRIES)] for _ in range(2)]
        self.halted = [False] * NUM_QUEUES
        self.halt_unplaced = [False] * NUM_QUEUES  # late fault, halt not yet reported
        self.younger_may_start = [False] * NUM_QUEUES  # no younger command has waited yet
        self.accepted = [0] * NUM_QUEUES
        self.retirements = [[] for _ in range(NUM_QUEUES)]
        self.error_log = []  # as the block's log holds it, popped by the reader
        self.error_history = []
        self.error_overflow = 0
        self.footprints = {}  # (queue, seq) -> merged global byte intervals
        self.irq_status = 0  # IRQ_STATUS bits 6:0
        self.entry_choices = {}  # (table, index) -> values a late-cancelled TENSOR may leave
        self.commands = {}  # (queue, seq) -> command
        self.tmem.defined[:] = False
        self.acc_defined[:] = False
        self._clear_cut()

    # SUBMISSION
    def submit(self, command):
        """Accept a command into its queue; returns (queue, sequence number)."""
        queue = command.queue()
        seq = self.accepted[queue]
        self.accepted[queue] += 1
        self.commands[(queue, seq)] = command
        if self.halted[queue]:
            self._cancel_younger(queue, seq, command)
        else:
            self.queues[queue].append((seq, command))
        return queue, seq

    def submit_all(self, stream):
        return [self.submit(command) for command in stream]

    # SCHEDULING
    def run(self):
        """Dispatch and retire until every queue head waits or every queue is empty."""
        progress = True
        while progress:
            progress = False
            for queue in range(NUM_QUEUES):
                while self.queues[queue] and self._step(queue):
                    progress = True

    def blocked(self):
        """Queues whose head waits on a barrier."""
        return [q for q in range(NUM_QUEUES) if self.queues[q]]

    def expire_watchdogs(self):
        """Fault every waiting head, as its queue watchdog will."""
        for queue in self.blocked():
            seq, command = self.queues[queue].popleft()
            self._fault(queue, seq, command, cm.ERR_WATCHDOG, command.wait_bar)

    def settle(self):
        """Run to the end, letting watchdogs end waits that can never be met."""
        self.run()
        while self.blocked():
            self.expire_watchdogs()
            self.run()

    def halt_seen(self, queue):
        """The halted bit of the queue has been read, so commands submitted from now on reach
        it after the halt and are cancelled without effect."""
        self.halt_unplaced[queue] = False

    def clear_halt(self, queue):
        self.halted[queue] = False
        self.halt_unplaced[queue] = False

    # INTERRUPT STATUS
    def _irq_retired(self, queue, command):
        """Retire bit of a completed or faulted command with irq set, and the empty bit.

        The empty bit is set whenever every accepted command of the queue has retired.
        The engine may drain less often while commands overlap, so the bit is exact only
        for a queue that has drained since the last clear.
        """
        if command is not None and command.irq:
            self.irq_status |= 1 << (1 + queue)
        if len(self.retirements[queue]) == self.accepted[queue]:
            self.irq_status |= 1 << (4 + queue)

    def clear_irq(self, mask):
        """A write of mask to IRQ_STATUS (write one to clear)."""
        self.irq_status &= ~mask & 0x7F

    def wait_met(self, command):
        if not command.wait_en:
            return True
        barrier = self.barriers[command.wait_bar]
        return barrier.initialized and barrier.phase != command.wait_parity

    def _step(self, queue):
        seq, command = self.queues[queue][0]
        if self._uncertain_entries(command):
            raise ModelError(f"{command.name()} uses a tensor entry that holds either of two "
                             f"values after a fault")
        err, detail = self._validate(queue, command)
        if err == cm.ERR_NONE and not self.wait_met(command):
            return False
        self.queues[queue].popleft()
        if err != cm.ERR_NONE:
            self._fault(queue, seq, command, err, detail)
            return True

        err, detail, nbytes, choices = self._execute(queue, seq, command)
        if err != cm.ERR_NONE:
            self._fault(queue, seq, command, err, detail, choices)
            return True

        if command.arrive_en:
            err = self._arrive(command.arrive_bar, nbytes)
            if err != cm.ERR_NONE:
                self._fault(queue, seq, command, err, command.arrive_bar)
                return True
        self.retirements[queue].append(Retirement(queue, seq, command.opcode, "done"))
        self._irq_retired(queue, command)
        return True

    # FAULTS
    def _fault(self, queue, seq, command, err, detail, choices=()):
        self.retirements[queue].append(Retirement(queue, seq, command.opcode, "fault", err,
                                                  detail))
        record = ErrorRecord(queue, seq, command.opcode, err, detail, tuple(choices))
        self.irq_status |= 1
        self._irq_retired(queue, command)
        self.error_history.append(record)
        if len(self.error_log) < ERR_LOG_DEPTH:
            self.error_log.append(record)
        else:
            self.error_overflow += 1
        self.halted[queue] = True
        if err in LATE_FAULTS and queue == cm.Q_MMA:
            self._clear_cut()
        # The model runs a fault as soon as it can, but the engine finds a late one long after
        # the command started. A command submitted before halt_seen or clear_halt may have been
        # accepted and started before the engine halted, so it counts as queued behind the fault.
        self.halt_unplaced[queue] = err in LATE_FAULTS
        self.younger_may_start[queue] = err in LATE_FAULTS
        while self.queues[queue]:
            later_seq, later = self.queues[queue].popleft()
            self._cancel_younger(queue, later_seq, later)

    def _cancel_younger(self, queue, seq, command):
        """Retire a command younger than its queue's fault as cancelled, with no effect unless
        the fault was late."""
        may_have_started = self.halt_unplaced[queue]
        if may_have_started:
            # up to the first command that waits, a TENSOR may have written its entry
            if command.opcode == cm.OP_BARRIER_INIT or not self.wait_met(command) or (
                    self._validate(queue, command)[0] != cm.ERR_NONE):
                self.younger_may_start[queue] = False
            if self.younger_may_start[queue] and command.opcode == cm.OP_TENSOR:
                key = (0 if queue == cm.Q_LOAD else 1, command.index)
                old = self.entry_choices.get(key, [self.tables[key[0]][key[1]]])
                self.entry_choices[key] = old + [self._tensor_entry(command)]
        self.retirements[queue].append(Retirement(queue, seq, command.opcode, "cancel",
                                                  cm.ERR_CANCELLED))
        self._irq_retired(queue, None)
        if may_have_started:
            self._undefine_effects(queue, seq, command)

    def _undefine_effects(self, queue, seq, command):
        """A cancelled command may have started, so its destination may be partly written.

        With a tensor entry left uncertain by a fault, every choice counts.
        """
        if command.opcode == cm.OP_MMA:
            if self._validate(queue, command)[0] == cm.ERR_NONE:
                self._cut_mma(command)
            return
        if command.opcode not in (cm.OP_LOAD, cm.OP_STORE, cm.OP_STORE_ACC):
            return
        union = []
        for _ in self._entry_variants(command):
            if self._validate(queue, command)[0] != cm.ERR_NONE:
                continue
            if command.opcode == cm.OP_LOAD:
                entry = self.tables[0][command.tensor]
                union += self._footprint(queue, seq, entry, command.start, command.size)
                rows = int(np.prod(command.size[1:]))
                row_chunks = command.size[0] * entry.esize_bytes // CHUNK_BYTES
                for row in range(rows):
                    self.tmem.undefine(command.tmem.base + row * command.tmem.stride,
                                       row_chunks, command.tmem.swizzle)
            else:
                footprint = self._store_footprint(queue, seq, command)
                union += footprint
                for low, high in footprint:
                    self.memory.mark_unknown(low, high - low)
        if union:
            self.footprints[(queue, seq)] = merge_intervals(union)

    # UNCERTAIN TENSOR ENTRIES
    @staticmethod
    def _tensor_entry(command):
        return TensorEntry(command.esize, command.base, list(command.extent),
                           list(command.stride))

    def _entry_keys(self, command):
        if command.opcode not in (cm.OP_LOAD, cm.OP_STORE, cm.OP_STORE_ACC):
            return []
        table = 0 if command.opcode == cm.OP_LOAD else 1
        keys = [(table, command.tensor)]
        if command.opcode == cm.OP_STORE_ACC and command.amax_en:
            keys.append((table, command.amax_tensor))
        return keys

    def _uncertain_entries(self, command):
        return [key for key in self._entry_keys(command) if key in self.entry_choices]

    def _entry_variants(self, command):
        """Yield once per combination of the choices of the command's entries, with the
        tables holding that combination."""
        keys = self._entry_keys(command)
        options = [self.entry_choices.get(key, [self.tables[key[0]][key[1]]]) for key in keys]
        saved = [self.tables[table][index] for table, index in keys]
        try:
            for combination in itertools.product(*options):
                for (table, index), entry in zip(keys, combination):
                    self.tables[table][index] = entry
                yield combination
        finally:
            for (table, index), entry in zip(keys, saved):
                self.tables[table][index] = entry

    # BARRIERS
    def _arrive(self, bar, nbytes):
        barrier = self.barriers[bar]
        if not barrier.initialized:
            return cm.ERR_BAR_UNINIT
        if barrier.arrivals_left == 0:
            return cm.ERR_BAR_COUNT
        if nbytes > barrier.bytes_left:
            return cm.ERR_BAR_BYTES
        barrier.arrivals_left -= 1
        barrier.bytes_left -= nbytes
        if barrier.arrivals_left == 0 and barrier.bytes_left == 0:
            barrier.phase ^= 1
            barrier.arrivals_left = barrier.arrivals_reload
            barrier.bytes_left = barrier.bytes_reload
        return cm.ERR_NONE

    # VALIDATION
    def _validate(self, queue, command):
        opcode = command.opcode
        if opcode not in cm.COMMAND_CLASSES:
            return cm.ERR_OPCODE, 0
        if command.qsel == cm.Q_RSVD and opcode in (cm.OP_NOP, cm.OP_TENSOR,
                                                     cm.OP_BARRIER_INIT):
            return cm.ERR_QUEUE, 0
        if opcode == cm.OP_TENSOR and queue == cm.Q_MMA:
            return cm.ERR_QUEUE, 0
        if opcode in (cm.OP_LOAD, cm.OP_STORE):
            return self._validate_copy(command, self.tables[0 if opcode == cm.OP_LOAD else 1])
        if opcode == cm.OP_MMA:
            return self._validate_mma(command)
        if opcode == cm.OP_STORE_ACC:
            return self._validate_store_acc(command)
        if opcode == cm.OP_BARRIER_INIT and command.arrivals == 0:
            return cm.ERR_BAR_INIT, 0
        return cm.ERR_NONE, 0

    def _validate_copy(self, command, table):
        entry = table[command.tensor]
        if entry.esize not in cm.ESIZE_BYTES:
            return cm.ERR_FORMAT, 0
        esize = entry.esize_bytes
        if any((value * esize) % CHUNK_BYTES for value in (entry.extent[0], command.size[0],
                                                            command.start[0])):
            return cm.ERR_ALIGN, 0
        if any(size == 0 for size in command.size):
            return cm.ERR_BOX, 0
        if int(np.prod(command.size, dtype=object)) * esize >= MAX_BOX_BYTES:
            return cm.ERR_BOX, 0
        rows = int(np.prod(command.size[1:]))
        row_chunks = command.size[0] * esize // CHUNK_BYTES
        if command.tmem.base + (rows - 1) * command.tmem.stride + row_chunks > TMEM_CHUNKS:
            return cm.ERR_TMEM_RANGE, 0
        return cm.ERR_NONE, 0

    def _row_chunks(self, fmt, elements):
        return -(-elements * ELEMENT_BITS[fmt] // (8 * CHUNK_BYTES))

    def _validate_mma(self, command):
        formats = (command.a_fmt, command.b_fmt)
        fp8 = (cm.FMT_E4M3, cm.FMT_E5M2)
        if cm.FMT_RSVD in formats or not (command.a_fmt == command.b_fmt or (
                command.a_fmt in fp8 and command.b_fmt in fp8)):
            return cm.ERR_FORMAT, 0
        fp4 = command.a_fmt == cm.FMT_FP4
        if fp4 and (command.scale_a.stride == 0 or command.scale_b.stride == 0):
            return cm.ERR_FORMAT, 0
        step = SLICE[command.a_fmt] * (2 if command.sparse else 1)
        if command.k == 0 or command.k % step:
            return cm.ERR_SHAPE, 0
        if command.col_block * 8 + command.n > ACC_COLS:
            return cm.ERR_SHAPE, 0
        if (command.sparse and not self.features["sparse"]) or (
                cm.FMT_FP4 in formats and not self.features["fp4"]):
            return cm.ERR_FEATURE, 0
        if (command.sparse and not self.sparse_built) or not set(formats) <= self.built_formats:
            return cm.ERR_FEATURE, 0
        a_elements = command.k // 2 if command.sparse else command.k
        checks = [(command.a, ACC_ROWS, self._row_chunks(command.a_fmt, a_elements), False),
                  (command.b, command.n, self._row_chunks(command.b_fmt, command.k), False)]
        if fp4:
            scale_chunks = scale_row_chunks(command.k)
            checks += [(command.scale_a, ACC_ROWS, scale_chunks, True),
                       (command.scale_b, command.n, scale_chunks, True)]
        if command.sparse:
            checks.append((command.meta, ACC_ROWS, meta_row_chunks(command.k), True))
        for desc, rows, row_chunks, _ in checks:
            if desc.base + (rows - 1) * desc.stride + row_chunks > TMEM_CHUNKS:
                return cm.ERR_TMEM_RANGE, 0
        for desc, rows, row_chunks, scales in checks:
            if not conflict_free(desc, row_chunks, scales):
                return cm.ERR_ALIGN, 0
        return cm.ERR_NONE, 0

    def _validate_store_acc(self, command):
        table = self.tables[1]
        entry = table[command.tensor]
        if command.out_fmt not in OUT_BYTES:
            return cm.ERR_FORMAT, 0
        if entry.esize_bytes != OUT_BYTES[command.out_fmt]:
            return cm.ERR_FORMAT, 0
        if command.col_block * 8 + command.n > ACC_COLS:
            return cm.ERR_SHAPE, 0
        if command.out_fmt in (cm.OUT_E4M3, cm.OUT_E5M2) and not self.features["fp8_out"]:
            return cm.ERR_FEATURE, 0
        if self.epilogue_raw_only and (command.out_fmt != cm.OUT_RAW or command.relu or
                                       command.scale_en or command.bias_en or command.amax_en):
            return cm.ERR_FEATURE, 0
        if command.amax_en and table[command.amax_tensor].esize_bytes != 4:
            return cm.ERR_FORMAT, 0
        if command.out_fmt != cm.OUT_RAW:
            chunks = command.n * 4 // CHUNK_BYTES
            for enabled, base in ((command.scale_en, command.scale_base),
                                  (command.bias_en, command.bias_base)):
                if enabled and base + chunks > TMEM_CHUNKS:
                    return cm.ERR_TMEM_RANGE, 0
        return cm.ERR_NONE, 0

    # EXECUTION
    def _execute(self, queue, seq, command):
        """Returns (error, detail, arrival bytes, other acceptable details)."""
        opcode = command.opcode
        if opcode == cm.OP_TENSOR:
            table = 0 if queue == cm.Q_LOAD else 1
            self.tables[table][command.index] = self._tensor_entry(command)
            self.entry_choices.pop((table, command.index), None)
            return cm.ERR_NONE, 0, 0, ()
        if opcode == cm.OP_BARRIER_INIT:
            self.barriers[command.bar] = Barrier(0, True, command.arrivals, command.bytes,
                                                 command.arrivals, command.bytes)
            return cm.ERR_NONE, 0, 0, ()
        if opcode == cm.OP_LOAD:
            return self._load(queue, seq, command)
        if opcode == cm.OP_STORE:
            return self._store(queue, seq, command)
        if opcode == cm.OP_STORE_ACC:
            return self._store_acc(queue, seq, command)
        if opcode == cm.OP_MMA:
            return self._mma(command)
        return cm.ERR_NONE, 0, 0, ()

    def _footprint(self, queue, seq, entry, start, size):
        esize = entry.esize_bytes
        intervals = [piece for _, (lo, hi), address in box_rows(entry, start, size)
                     if address is not None
                     for piece in address_ranges(address, address + (hi - lo) * esize)]
        merged = merge_intervals(intervals)
        self.footprints[(queue, seq)] = merged
        return merged

    def _load(self, queue, seq, command):
        entry = self.tables[0][command.tensor]
        esize = entry.esize_bytes
        row_bytes = command.size[0] * esize
        desc = command.tmem
        footprint = self._footprint(queue, seq, entry, command.start, command.size)
        total = int(np.prod(command.size)) * esize

        for low, high in footprint:
            hit = self.faults.read_error(low, high)
            if hit is not None:
                resp, address = hit
                rows = int(np.prod(command.size[1:]))
                for row in range(rows):
                    self.tmem.undefine(desc.base + row * desc.stride, row_bytes // CHUNK_BYTES,
                                       desc.swizzle)
                err = cm.ERR_AXI_SLVERR if resp == 2 else cm.ERR_AXI_DECERR
                return err, address, 0, ()

        for index, (lo, hi), address in box_rows(entry, command.start, command.size):
            data = np.zeros(row_bytes, dtype=np.uint8)
            if address is not None:
                data[lo * esize:hi * esize] = self.memory.read(address, (hi - lo) * esize)
            self.tmem.write(desc.base + index * desc.stride, data, desc.swizzle)
        return cm.ERR_NONE, 0, total, ()

    def _store_footprint(self, queue, seq, command):
        if command.opcode == cm.OP_STORE:
            entry = self.tables[1][command.tensor]
            return self._footprint(queue, seq, entry, command.start, command.size)
        entry = self.tables[1][command.tensor]
        footprint = self._footprint(queue, seq, entry, command.start, [command.n, ACC_ROWS, 1, 1])
        if command.amax_en:
            amax_entry = self.tables[1][command.amax_tensor]
            extra = [interval for _, (lo, hi), address in box_rows(
                amax_entry, command.amax_start, [1, 1, 1, 1]) if address is not None
                for interval in [(address, address + 4)]]
            footprint = merge_intervals(footprint + extra)
            self.footprints[(queue, seq)] = footprint
        return footprint

    def _write_global(self, queue, seq, writes):
        """Apply a store's writes, or on an AXI error keep them as possible values only."""
        for address, data in writes:
            hit = self.faults.write_error(address, address + len(data))
            if hit is not None:
                resp, failing = hit
                for other_address, other_data in writes:
                    self.memory.write_maybe(other_address, other_data)
                err = cm.ERR_AXI_SLVERR if resp == 2 else cm.ERR_AXI_DECERR
                return err, failing
        for address, data in writes:
            self.memory.write(address, data)
        return cm.ERR_NONE, 0

    def _store(self, queue, seq, command):
        entry = self.tables[1][command.tensor]
        esize = entry.esize_bytes
        row_chunks = command.size[0] * esize // CHUNK_BYTES
        desc = command.tmem
        self._store_footprint(queue, seq, command)
        writes = []
        for index, (lo, hi), address in box_rows(entry, command.start, command.size):
            if address is None:
                continue
            data = self.tmem.read(desc.base + index * desc.stride, row_chunks, desc.swizzle)
            writes.append((address, data[lo * esize:hi * esize].copy()))
        err, detail = self._write_global(queue, seq, writes)
        return err, detail, 0, ()

    def _epilogue_vector(self, base, n):
        """N FP32 words of a scale or bias vector, contiguous and unswizzled from chunk base."""
        chunks = n * 4 // CHUNK_BYTES
        return [int(word) for word in self.tmem.read(base, chunks, cm.SWZ_NONE).view("<u4")]

    def _store_acc(self, queue, seq, command):
        entry = self.tables[1][command.tensor]
        columns = slice(command.col_block * 8, command.col_block * 8 + command.n)
        pending = self.cut_pending[command.tile, :, columns]
        if not (self.acc_defined[command.tile, :, columns] | pending).all():
            raise ModelError("STORE_ACC reads an accumulator region never written")
        words = self.acc[command.tile, :, columns]
        raw = command.out_fmt == cm.OUT_RAW
        scales = biases = None
        if not raw and command.scale_en:
            scales = self._epilogue_vector(command.scale_base, command.n)
        if not raw and command.bias_en:
            biases = self._epilogue_vector(command.bias_base, command.n)
        out_bytes = OUT_BYTES[command.out_fmt]
        dtype = {4: "<u4", 2: "<u2", 1: "u1"}[out_bytes]
        self._store_footprint(queue, seq, command)

        writes = []
        seen = []  # values entering the absolute maximum
        unknown = []  # (address, bytes) of words a cut MMA may have written
        for row, (lo, hi), address in box_rows(entry, command.start, [command.n, ACC_ROWS, 1, 1]):
            if address is None:
                continue
            for column in np.flatnonzero(pending[row, lo:hi]):
                unknown.append((address + int(column) * out_bytes, out_bytes))
            if raw:
                values = [int(word) for word in words[row, lo:hi]]
                outputs = values
                if command.acc_int:
                    values = [int32_to_fp32(word) for word in values]
            else:
                outputs, values = [], []
                for column in range(lo, hi):
                    out, value = epilogue_word(
                        int(words[row, column]),
                        None if scales is None else scales[column],
                        None if biases is None else biases[column],
                        command.relu, OUT_NAMES[command.out_fmt], command.acc_int)
                    outputs.append(out)
                    values.append(value)
            seen += values
            writes.append((address, np.asarray(outputs, dtype=dtype).view(np.uint8).copy()))

        if command.amax_en:
            amax_entry = self.tables[1][command.amax_tensor]
            for _, _, address in box_rows(amax_entry, command.amax_start, [1, 1, 1, 1]):
                if address is not None:
                    amax = np.asarray([abs_max(seen)], dtype="<u4").view(np.uint8).copy()
                    writes.append((address, amax))
                    if unknown:
                        unknown.append((address, 4))
        err, detail = self._write_global(queue, seq, writes)
        for address, length in unknown:
            self.memory.mark_unknown(address, length)
        return err, detail, 0, ()

    # MMA
    def operand_codes(self, desc, rows, fmt, elements):
        """Element codes of K-major operand rows, shape (rows, elements)."""
        bits = ELEMENT_BITS[fmt]
        row_chunks = self._row_chunks(fmt, elements)
        out = np.zeros((rows, elements), dtype=np.int64)
        for row in range(rows):
            data = self.tmem.read(desc.base + row * desc.stride, row_chunks, desc.swizzle)
            if bits == 4:
                nibbles = np.stack([data & 0xF, data >> 4], axis=1).reshape(-1)
                out[row] = nibbles[:elements]
            else:
                out[row] = data[:elements * bits // 8].view(f"<u{bits // 8}")
        return out

    def scale_rows(self, desc, rows, k):
        """E8M0 scale bytes of rows, shape (rows, K/32): byte i scales elements 32i to 32i+31."""
        chunks = scale_row_chunks(k)
        out = np.zeros((rows, k // SCALE_BLOCK), dtype=np.int64)
        for row in range(rows):
            data = self.tmem.read(desc.base + row * desc.stride, chunks, desc.swizzle)
            out[row] = data[:k // SCALE_BLOCK]
        return out

    def meta_rows(self, desc, k):
        """2:4 positions of the metadata rows, shape (64, K/2): entry 2g+j is bits 4g+2j+1:4g+2j."""
        data = np.zeros((ACC_ROWS, k // 8), dtype=np.int64)
        for row in range(ACC_ROWS):
            data[row] = self.tmem.read(desc.base + row * desc.stride, meta_row_chunks(k),
                                       desc.swizzle)[:k // 8]
        pairs = np.stack([(data >> shift) & 3 for shift in (0, 2, 4, 6)], axis=2)
        return pairs.reshape(ACC_ROWS, k // 2)

    def _mma_plan(self, command):
        """Format names, the operands of each pass, the pass count and the first duplicate."""
        a_name = cm.FMT_NAMES[command.a_fmt]
        b_name = cm.FMT_NAMES[command.b_fmt]
        sparse = command.sparse
        a_codes = self.operand_codes(command.a, ACC_ROWS, command.a_fmt,
                                     command.k // 2 if sparse else command.k)
        b_codes = self.operand_codes(command.b, command.n, command.b_fmt, command.k)
        a_scales = b_scales = None
        if command.a_fmt == cm.FMT_FP4:
            a_scales = self.scale_rows(command.scale_a, ACC_ROWS, command.k)
            b_scales = self.scale_rows(command.scale_b, command.n, command.k)
        positions = self.meta_rows(command.meta, command.k) if sparse else None

        step = SLICE[command.a_fmt] * (2 if sparse else 1)
        stored = step // 2 if sparse else step
        blocks = step // SCALE_BLOCK

        def pass_operands(index):
            a_slice = a_codes[:, index * stored:(index + 1) * stored]
            b_slice = b_codes[:, index * step:(index + 1) * step]
            if sparse:
                b_slice = select_b(b_slice, positions[:, index * stored:(index + 1) * stored])
            if a_scales is None:
                return a_slice, b_slice, None, None
            block = index * step // SCALE_BLOCK
            return (a_slice, b_slice, a_scales[:, block:block + blocks],
                    b_scales[:, block:block + blocks])

        fault = first_duplicate(positions, stored) if sparse else None
        return a_name, b_name, pass_operands, command.k // step, fault

    def _mma(self, command):
        a_name, b_name, pass_operands, passes, fault = self._mma_plan(command)
        columns = slice(command.col_block * 8, command.col_block * 8 + command.n)
        if command.c_zero:
            acc = np.zeros((ACC_ROWS, command.n), dtype=np.uint32)
        else:
            if not self.acc_defined[command.tile, :, columns].all():
                raise ModelError("MMA reads an accumulator region never written")
            acc = self.acc[command.tile, :, columns].copy()
        self.cut_pending[command.tile, :, columns] = False

        # passes before any fault
        full_passes = passes if fault is None else fault[0]
        for index in range(full_passes):
            acc = self._step_block(a_name, b_name, *pass_operands(index), acc)
        if fault is None:
            self.acc[command.tile, :, columns] = acc
            self.acc_defined[command.tile, :, columns] = True
            return cm.ERR_NONE, 0, 0, ()

        # faulting pass
        # Steps run row block innermost, so of the faulting pass only the blocks of the first
        # column block above the failing row block were issued, and they write their result.
        pass_number, row, group = fault
        done_rows = 8 * (row // 8)
        first_column = command.col_block * 8
        if pass_number > 0 or not command.c_zero:
            self.acc[command.tile, :, columns] = acc
            self.acc_defined[command.tile, :, columns] = True
        if done_rows:
            a_slice, b_slice, a_block, b_block = pass_operands(pass_number)
            done = self._step_block(a_name, b_name, a_slice[:done_rows], b_slice[:done_rows, :8],
                                    None if a_block is None else a_block[:done_rows],
                                    None if b_block is None else b_block[:8],
                                    acc[:done_rows, :8])
            self.acc[command.tile, :done_rows, first_column:first_column + 8] = done
            self.acc_defined[command.tile, :done_rows, first_column:first_column + 8] = True
        return cm.ERR_SPARSE_IDX, sparse_detail(row, group), 0, ()

    def mma_steps(self, command, acc):
        """The blocks an MMA writes, in issue order, as (row, region column, 8 x 8 words) with
        C taken from acc (64 x N), up to the step that holds a duplicate index."""
        a_name, b_name, pass_operands, passes, fault = self._mma_plan(command)
        steps = []
        for index in range(passes if fault is None else fault[0] + 1):
            acc = self._step_block(a_name, b_name, *pass_operands(index), acc)
            for column in range(0, command.n, 8):
                for row in range(0, ACC_ROWS, 8):
                    if fault is not None and index == fault[0] and row >= 8 * (fault[1] // 8):
                        return steps
                    steps.append((row, column, acc[row:row + 8, column:column + 8].copy()))
        return steps

    # YOUNGER MMAS CUT BY A LATE FAULT
    def _cut_mma(self, command):
        """Add the steps of a younger MMA that may have started before a late fault.

        Interface allows any prefix of the younger MMAs' steps, taken together in issue order,
        to have been written. The words they may write stay undefined until read back through
        resolve_cut.
        """
        tile = command.tile
        first = command.col_block * 8
        columns = slice(first, first + command.n)
        pending = self.cut_pending[tile, :, columns]
        try:
            if command.c_zero:
                acc = np.zeros((ACC_ROWS, command.n), dtype=np.uint32)
            elif (pending | self.acc_defined[tile, :, columns]).all():
                acc = np.where(pending, self.cut_full[tile, :, columns],
                               self.acc[tile, :, columns])
            else:
                raise ModelError("MMA reads an accumulator region never written")
            steps = self.mma_steps(command, acc)
        except ModelError:
            # no prediction is possible, so the region stays undefined
            self.acc_defined[tile, :, columns] = False
            self.cut_pending[tile, :, columns] = False
            return
        for row, column, words in steps:
            rows = slice(row, row + 8)
            block = slice(first + column, first + column + 8)
            fresh = ~self.cut_pending[tile, rows, block]
            self.cut_base_defined[tile, rows, block] = np.where(
                fresh, self.acc_defined[tile, rows, block],
                self.cut_base_defined[tile, rows, block])
            self.cut_pending[tile, rows, block] = True
            self.acc_defined[tile, rows, block] = False
            self.cut_full[tile, rows, block] = words
            self.cut_steps.append((tile, row, first + column, words))

    def _clear_cut(self):
        """Start a new sequence. Words still pending from the last one stay undefined."""
        self.cut_steps = []  # (tile, row, column, 8 x 8 words) in issue order
        self.cut_allowed = None  # cut positions that every read-back so far allows
        self.cut_full = np.zeros(self.acc.shape, dtype=np.uint32)  # pending words, all written
        self.cut_pending = np.zeros(self.acc.shape, dtype=bool)
        self.cut_base_defined = np.zeros(self.acc.shape, dtype=bool)

    def resolve_cut(self, regions):
        """Check words read back from regions that cut MMAs may have written.

        regions holds (tile, first column, 64 x N words). Every pending word among them must
        equal the state after one common prefix of the cut steps, which Interface requires.
        Returns the prefix lengths that fit everything read back so far (empty when the
        design broke the rule), and defines the words read.
        """
        count = len(self.cut_steps)
        cuts = np.arange(count + 1)
        allowed = np.ones(count + 1, dtype=bool) if self.cut_allowed is None else (
            self.cut_allowed.copy())
        history = {}
        for index, (tile, row, column, words) in enumerate(self.cut_steps):
            history.setdefault((tile, row, column), []).append((index, words))
        observed = np.zeros(self.acc.shape, dtype=bool)
        seen = np.zeros(self.acc.shape, dtype=np.uint32)
        for tile, first, words in regions:
            words = np.asarray(words, dtype=np.uint32)
            observed[tile, :, first:first + words.shape[1]] = True
            seen[tile, :, first:first + words.shape[1]] = words
        for (tile, row, column), writes in history.items():
            rows = slice(row, row + 8)
            block = slice(column, column + 8)
            mask = self.cut_pending[tile, rows, block] & observed[tile, rows, block]
            if not mask.any():
                continue
            got = seen[tile, rows, block]
            base_known = mask & self.cut_base_defined[tile, rows, block]
            fits = [bool((got == self.acc[tile, rows, block])[base_known].all())]
            fits += [bool((got == words)[mask].all()) for _, words in writes]
            written = np.searchsorted([index for index, _ in writes], cuts, side="left")
            allowed &= np.asarray(fits)[written]
        self.cut_allowed = allowed
        resolved = self.cut_pending & observed
        self.acc[resolved] = seen[resolved]
        self.acc_defined[resolved] = True
        self.cut_pending[resolved] = False
        if not self.cut_pending.any():
            self._clear_cut()
        return [int(cut) for cut in np.flatnonzero(allowed)]

    def _step_block(self, a_name, b_name, a_slice, b_slice, a_scales, b_scales, acc):
        if self.fast:
            return fused_block(a_name, b_name, a_slice, b_slice, acc, a_scales, b_scales)
        return self.scalar_block(a_name, b_name, a_slice, b_slice, acc, a_scales, b_scales)

    @staticmethod
    def scalar_block(a_name, b_name, a_slice, b_slice, acc, a_scales=None, b_scales=None):
        out = np.zeros_like(acc)
        for row in range(a_slice.shape[0]):
            a_row = [int(x) for x in a_slice[row]]
            row_scales = None if a_scales is None else [int(x) for x in a_scales[row]]
            b_rows = b_slice[row] if b_slice.ndim == 3 else b_slice
            for col in range(b_rows.shape[0]):
                col_scales = None if b_scales is None else [int(x) for x in b_scales[col]]
                out[row, col] = fused_step(a_name, b_name, a_row, [int(x) for x in b_rows[col]],
                                           int(acc[row, col]), row_scales, col_scales)
        return out

    # RESULTS
    def retired_counts(self):
        return [len(items) for items in self.retirements]

    def barrier_state(self, bar):
        return self.barriers[bar]


def scale_row_chunks(k):
    """Chunks of one E8M0 scale row: K/32 bytes, one per 32 logical K positions."""
    return -(-k // (SCALE_BLOCK * CHUNK_BYTES))


def meta_row_chunks(k):
    """Chunks of one metadata row: K/4 groups of 4 bits."""
    return -(-k // 128)


def select_b(b_slice, positions):
    """B elements that each A row selects, shape (rows, cols, stored).

    b_slice is (cols, slice) in logical K; positions (rows, stored) holds the 2:4 position of
    every stored A element, so stored element 2g+j meets B element 4g + positions[2g+j].
    """
    stored = positions.shape[1]
    logical = 4 * (np.arange(stored) // 2) + positions
    return np.transpose(b_slice[:, logical], (1, 0, 2))


def first_duplicate(positions, stored):
    """(pass, row, group) of the first duplicate index, or None.

    The pass is the first with a duplicate in any row, the row the lowest with one in that
    pass and the group its lowest duplicate group there, counted over the whole of K.
    """
    rows, count = positions.shape
    pairs = positions.reshape(rows, count // 2, 2)
    duplicate = (pairs[:, :, 0] == pairs[:, :, 1]).reshape(rows, count // stored, stored // 2)
    hit_passes = np.flatnonzero(duplicate.any(axis=(0, 2)))
    if not len(hit_passes):
        return None
    pass_number = int(hit_passes[0])
    row = int(np.flatnonzero(duplicate[:, pass_number].any(axis=1))[0])
    group = int(np.flatnonzero(duplicate[row, pass_number])[0])
    return pass_number, row, pass_number * (stored // 2) + group


def sparse_detail(row, group):
    """Error log detail of ERR_SPARSE_IDX: the A row in bits 21:16, the group in bits 15:0."""
    return (row << 16) | group


def conflict_free(desc, row_chunks, scales=False):
    """Operand descriptor rule: power-of-two stride with its own swizzle, or odd multiple of 64.

    A scale row of one chunk may also sit at stride 1 without swizzle, since 64
    consecutive chunks fall in 64 banks.
    """
    stride = desc.stride
    if scales and stride == 1 and row_chunks == 1 and desc.swizzle == cm.SWZ_NONE:
        return True
    if stride in (2, 4, 8, 16, 32, 64) and desc.base % stride == 0 and (
            desc.swizzle == stride.bit_length() - 1):
        return row_chunks <= stride
    if stride and stride % 64 == 0 and (stride // 64) % 2 == 1 and desc.swizzle == cm.SWZ_64:
        return row_chunks <= stride
    return False


__all__ = ["Engine", "GlobalMemory", "TileMemory", "AxiFaults", "ModelError", "fused_block",
           "swizzle_bank", "physical_chunk", "box_rows", "address_ranges", "conflict_free",
           "select_b", "first_duplicate", "sparse_detail"]
