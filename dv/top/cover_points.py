import numpy as np
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

import registers as regs
from model import commands as cm
from model.engine import ACC_ROWS, PAGE_BYTES, SLICE, box_rows

FORMATS = [cm.FMT_FP16, cm.FMT_BF16, cm.FMT_TF32, cm.FMT_E4M3, cm.FMT_E5M2, cm.FMT_INT8,
           cm.FMT_FP4]
FORMAT_PAIRS = [cm.FMT_NAMES[fmt] for fmt in FORMATS] + ["e4m3 x e5m2", "e5m2 x e4m3"]
OUTPUT_FORMATS = ["fp32", "fp16", "bf16", "e4m3", "e5m2"]
OUTPUT_NAMES = {cm.OUT_RAW: "raw", cm.OUT_FP32: "fp32", cm.OUT_FP16: "fp16",
                cm.OUT_BF16: "bf16", cm.OUT_E4M3: "e4m3", cm.OUT_E5M2: "e5m2"}
N_RANGES = ["8", "16 to 248", "256"]
DISTANCES = ["8", "16", "24 or more"]
BEAT_PLACES = ["first", "middle", "last"]
BURST_KINDS = ["narrow", "merged rows", "4 KiB split"]

# Error codes of the default build and the queues each can reach. ERR_FEATURE needs a
# reduced build, and only a LOAD brings bytes to a barrier.
ALL_QUEUES = (cm.Q_LOAD, cm.Q_MMA, cm.Q_STORE)
FAULT_QUEUES = {
    cm.ERR_OPCODE: ALL_QUEUES,
    cm.ERR_QUEUE: (cm.Q_LOAD, cm.Q_MMA),
    cm.ERR_ALIGN: ALL_QUEUES,
    cm.ERR_TMEM_RANGE: ALL_QUEUES,
    cm.ERR_FORMAT: ALL_QUEUES,
    cm.ERR_SHAPE: (cm.Q_MMA, cm.Q_STORE),
    cm.ERR_BOX: (cm.Q_LOAD, cm.Q_STORE),
    cm.ERR_BAR_INIT: ALL_QUEUES,
    cm.ERR_AXI_SLVERR: (cm.Q_LOAD, cm.Q_STORE),
    cm.ERR_AXI_DECERR: (cm.Q_LOAD, cm.Q_STORE),
    cm.ERR_SPARSE_IDX: (cm.Q_MMA,),
    cm.ERR_BAR_UNINIT: ALL_QUEUES,
    cm.ERR_BAR_COUNT: ALL_QUEUES,
    cm.ERR_BAR_BYTES: (cm.Q_LOAD,),
    cm.ERR_WATCHDOG: ALL_QUEUES,
}
FAULTS = [(cm.ERR_NAMES[err], cm.QUEUE_NAMES[queue])
          for err, queues in FAULT_QUEUES.items() for queue in queues]

# 2:4 METADATA
META_ROWS = 64
META_GROUPS_PER_CHUNK = 32
LOGICAL_PER_GROUP = 4
# (position of stored element 2g, position of stored element 2g+1); equal is a duplicate
INDEX_PATTERNS = [(first, second) for first in range(4) for second in range(4)]


def _n_range(n):
    return "8" if n == 8 else "256" if n == 256 else "16 to 248"


def _distance(steps):
    return "8" if steps <= 8 else "16" if steps <= 16 else "24 or more"


def _pair(command):
    if command.a_fmt == command.b_fmt:
        return cm.FMT_NAMES.get(command.a_fmt, command.a_fmt)
    return f"{cm.FMT_NAMES.get(command.a_fmt)} x {cm.FMT_NAMES.get(command.b_fmt)}"


def _passes(command):
    return command.k // (SLICE[command.a_fmt] * (2 if command.sparse else 1))


# COMMANDS
@CoverPoint("top.command.opcode", xf=lambda command: cm.OPCODE_NAMES.get(command.opcode),
            bins=[cm.OPCODE_NAMES[opcode] for opcode in sorted(cm.OPCODE_NAMES)])
@CoverPoint("top.command.barriers", xf=lambda command: (command.wait_en, command.arrive_en),
            bins=[(False, False), (True, False), (False, True), (True, True)])
def sample_command(command):
    pass


@CoverPoint("top.mma.format_pair", xf=_pair, bins=FORMAT_PAIRS)
@CoverPoint("top.mma.sparse", xf=lambda command: command.sparse, bins=[False, True])
@CoverPoint("top.mma.n", xf=lambda command: _n_range(command.n), bins=N_RANGES)
@CoverPoint("top.mma.passes", xf=lambda command: "one" if _passes(command) == 1 else "many",
            bins=["one", "many"])
@CoverPoint("top.mma.c_zero", xf=lambda command: command.c_zero, bins=[True, False])
@CoverPoint("top.mma.tile", xf=lambda command: command.tile, bins=[0, 1])
@CoverPoint("top.mma.offset", xf=lambda command: command.col_block > 0, bins=[False, True])
@CoverCross("top.mma.format_pair_x_sparse", items=["top.mma.format_pair", "top.mma.sparse"])
@CoverCross("top.mma.format_pair_x_c_zero", items=["top.mma.format_pair", "top.mma.c_zero"])
@CoverCross("top.mma.n_x_sparse", items=["top.mma.n", "top.mma.sparse"])
def sample_mma(command):
    pass


@CoverPoint("top.mma.recurrence", xf=lambda kind, steps: kind, bins=["pass", "chained"])
@CoverPoint("top.mma.recurrence_steps", xf=lambda kind, steps: _distance(steps), bins=DISTANCES)
@CoverCross("top.mma.recurrence_x_steps",
            items=["top.mma.recurrence", "top.mma.recurrence_steps"])
def sample_recurrence(kind, steps):
    pass


class _History:
    last_mma = None


def sample_dependences(command):
    """Array steps between a block's write and its next C read, with back-to-back issue.

    A block recurs one pass later, N steps after it was issued. The first pass of an MMA that
    takes C from the acc region of the MMA before it reads a block that MMA wrote in its last
    pass, N_before + 8 * (col_block_before - col_block) steps earlier.
    """
    if _passes(command) > 1:
        sample_recurrence("pass", command.n)
    before = _History.last_mma
    _History.last_mma = command
    if before is None or command.c_zero or before.tile != command.tile:
        return
    first = max(before.col_block, command.col_block)
    last = min(before.col_block + before.n // 8, command.col_block + command.n // 8)
    if first < last:
        sample_recurrence("chained", before.n + 8 * (before.col_block - command.col_block))


def sample(command):
    sample_command(command)


# MODEL EXECUTION
@CoverPoint("top.sparse.index_pattern", xf=lambda pattern: pattern, bins=INDEX_PATTERNS)
def sample_index_pattern(pattern):
    pass


@CoverPoint("top.sparse.duplicate_pass", xf=lambda first_pass, row_block: first_pass,
            bins=[True, False])
@CoverPoint("top.sparse.duplicate_row_block", xf=lambda first_pass, row_block: row_block,
            bins=list(range(8)))
def sample_duplicate(first_pass, row_block):
    pass


def index_patterns(command, tmem):
    """Every index pair in the metadata rows that a sparse MMA reads from tile memory."""
    groups = command.k // LOGICAL_PER_GROUP
    chunks = -(-groups // META_GROUPS_PER_CHUNK)
    meta = command.meta
    patterns = set()
    for row in range(META_ROWS):
        data = tmem.read(meta.base + row * meta.stride, chunks, meta.swizzle)
        nibbles = np.stack([data & 0xF, data >> 4], axis=1).reshape(-1)[:groups]
        patterns.update(zip((nibbles & 3).tolist(), (nibbles >> 2).tolist()))
    return patterns


def sample_sparse_execution(command, tmem, err, detail):
    """Index pairs of a sparse MMA as the model executes it, and its duplicate report."""
    for pattern in sorted(index_patterns(command, tmem)):
        sample_index_pattern(pattern)
    if err == cm.ERR_SPARSE_IDX:
        groups_per_pass = 2 * SLICE[command.a_fmt] // LOGICAL_PER_GROUP
        row, group = (detail >> 16) & 0x3F, detail & 0xFFFF
        sample_duplicate(group < groups_per_pass, row // 8)


@CoverPoint("top.load.zero_fill_dimension", xf=lambda dimension: dimension, bins=[0, 1, 2, 3])
def sample_zero_fill(dimension):
    pass


@CoverPoint("top.epilogue.converted_format", xf=lambda command: OUTPUT_NAMES[command.out_fmt],
            bins=OUTPUT_FORMATS)
@CoverPoint("top.epilogue.scale", xf=lambda command: command.scale_en, bins=[False, True])
@CoverPoint("top.epilogue.bias", xf=lambda command: command.bias_en, bins=[False, True])
@CoverPoint("top.epilogue.relu", xf=lambda command: command.relu, bins=[False, True])
@CoverCross("top.epilogue.format_x_scale",
            items=["top.epilogue.converted_format", "top.epilogue.scale"])
@CoverCross("top.epilogue.format_x_bias",
            items=["top.epilogue.converted_format", "top.epilogue.bias"])
@CoverCross("top.epilogue.format_x_relu",
            items=["top.epilogue.converted_format", "top.epilogue.relu"])
def sample_epilogue(command):
    pass


@CoverPoint("top.epilogue.raw", xf=lambda command: OUTPUT_NAMES[command.out_fmt],
            bins=["raw"])
def sample_raw_store(command):
    pass


@CoverPoint("top.amax.nan", xf=lambda nan, edge: nan, bins=[False, True])
@CoverPoint("top.amax.edge_box", xf=lambda nan, edge: edge, bins=[False, True])
@CoverCross("top.amax.nan_x_edge_box", items=["top.amax.nan", "top.amax.edge_box"])
def sample_amax(nan, edge):
    pass


def _is_nan(word):
    return (word >> 23) & 0xFF == 0xFF and word & 0x7FFFFF


def _sample_load(engine, command):
    entry = engine.tables[0][command.tensor]
    for dimension in range(cm.NUM_DIMS):
        start, size = command.start[dimension], command.size[dimension]
        if start < 0 or start + size > entry.extent[dimension]:
            sample_zero_fill(dimension)


def _sample_store_acc(engine, command):
    if command.out_fmt == cm.OUT_RAW:
        sample_raw_store(command)
    else:
        sample_epilogue(command)
    if not command.amax_en:
        return
    entry = engine.tables[1][command.tensor]
    rows = box_rows(entry, command.start, [command.n, ACC_ROWS, 1, 1])
    edge = any(address is None or (lo, hi) != (0, command.n) for _, (lo, hi), address in rows)
    amax_entry = engine.tables[1][command.amax_tensor]
    for _, _, address in box_rows(amax_entry, command.amax_start, [1, 1, 1, 1]):
        if address is not None:
            word = int.from_bytes(bytes(engine.memory.read(address, 4)), "little")
            sample_amax(bool(_is_nan(word)), edge)


def sample_execution(engine, command, result):
    """Points of a command that the model has just executed with the given result."""
    err, detail = result[0], result[1]
    # Only an MMA that passed decode counts, since a rejected one has no valid format or shape.
    if command.opcode == cm.OP_MMA:
        sample_mma(command)
        sample_dependences(command)
    if command.opcode == cm.OP_MMA and command.sparse:
        sample_sparse_execution(command, engine.tmem, err, detail)
    if err != cm.ERR_NONE:
        return
    if command.opcode == cm.OP_LOAD:
        _sample_load(engine, command)
    elif command.opcode == cm.OP_STORE_ACC:
        _sample_store_acc(engine, command)


# AXI PORT
@CoverPoint("top.axi.ar_size", xf=lambda size, beats: size, bins=[4, 6])
@CoverPoint("top.axi.ar_beats", xf=lambda size, beats: beats, bins=[1, 2, 4, 8, 16],
            rel=lambda value, edge: value <= edge and value * 2 > edge or value == edge)
def sample_read(size, beats):
    pass


@CoverPoint("top.axi.aw_size", xf=lambda size, beats: size, bins=[4, 6])
def sample_write(size, beats):
    pass


@CoverPoint("top.axi.burst_channel", xf=lambda channel, kind: channel, bins=["AR", "AW"])
@CoverPoint("top.axi.burst_kind", xf=lambda channel, kind: kind, bins=BURST_KINDS)
@CoverCross("top.axi.burst_channel_x_kind",
            items=["top.axi.burst_channel", "top.axi.burst_kind"])
def sample_burst_kind(channel, kind):
    pass


def sample_burst(channel, size, low, high, box, row_starts):
    """Narrow, merged and 4 KiB split bursts of one command's box.

    A burst is merged when a box row other than its first starts inside it, and split at a
    4 KiB page when it ends on the page edge while the in-bounds run of its box goes on.
    """
    if size == 4:
        sample_burst_kind(channel, "narrow")
    if any(low < start < high for start in row_starts):
        sample_burst_kind(channel, "merged rows")
    run = box.holding(high - 1)
    if high % PAGE_BYTES == 0 and run is not None and run[1] > high:
        sample_burst_kind(channel, "4 KiB split")


@CoverPoint("top.axi.completion_channel", xf=lambda channel, in_order: channel,
            bins=["R", "B"])
@CoverPoint("top.axi.completion_order", xf=lambda channel, in_order: in_order,
            bins=[True, False])
@CoverCross("top.axi.completion_channel_x_order",
            items=["top.axi.completion_channel", "top.axi.completion_order"])
def sample_completion(channel, in_order):
    pass


@CoverPoint("top.axi.error_channel", xf=lambda channel, place: channel, bins=["R", "B"])
@CoverPoint("top.axi.error_beat", xf=lambda channel, place: place, bins=BEAT_PLACES)
@CoverCross("top.axi.error_channel_x_beat", items=["top.axi.error_channel", "top.axi.error_beat"])
def sample_error_beat(channel, place):
    pass


def sample_error(channel, beat, beats):
    """The first beat with an error response in a burst of the given length."""
    if beat == 0:
        sample_error_beat(channel, "first")
    if beat == beats - 1:
        sample_error_beat(channel, "last")
    if 0 < beat < beats - 1:
        sample_error_beat(channel, "middle")


# COMMAND PORT AND RESET
@CoverPoint("top.port.queue_full", xf=lambda queue: cm.QUEUE_NAMES[queue],
            bins=list(cm.QUEUE_NAMES))
def sample_queue_full(queue):
    pass


@CoverPoint("top.reset.traffic", xf=lambda kind: kind, bins=["reads", "writes", "MMA queue only"])
def _sample_reset_kind(kind):
    pass


def sample_reset(reads, writes, mma_queued):
    """Traffic at a reset as the ports show it: AXI bursts outstanding, or else commands held
    in the MMA queue (its free count below the queue depth)."""
    if reads:
        _sample_reset_kind("reads")
    if writes:
        _sample_reset_kind("writes")
    if mma_queued and not (reads or writes):
        _sample_reset_kind("MMA queue only")


# REGISTERS AND FAULTS
PER_QUEUE = (regs.RETIRED0, regs.POINTERS0, regs.WDOG_LIMIT0)
# per-queue registers are named for queue 0 in the map
REGISTERS = {value + 4 * queue: name[:-1] + str(queue) if value in PER_QUEUE else name
             for name, value in vars(regs).items()
             if name.isupper() and name != "ID_VALUE" and isinstance(value, int)
             for queue in (range(3) if value in PER_QUEUE else [0])}


@CoverPoint("top.apb.register", xf=lambda access: REGISTERS.get(access.address, "unmapped"),
            bins=[REGISTERS[address] for address in sorted(REGISTERS)])
@CoverPoint("top.apb.write", xf=lambda access: access.write, bins=[False, True])
@CoverPoint("top.apb.slverr", xf=lambda access: access.error, bins=[False, True])
def sample_access(access):
    pass


@CoverPoint("top.fault.code_in_queue",
            xf=lambda queue, code: (cm.ERR_NAMES.get(code, code), cm.QUEUE_NAMES[queue]),
            bins=FAULTS)
def sample_fault(queue, code):
    pass


@CoverPoint("top.error_log.overflow", xf=lambda overflow: overflow > 0, bins=[False, True])
def sample_error_log(overflow):
    pass


def report(log, path=None):
    coverage_db.report_coverage(log.info, bins=False)
    if path is not None:
        coverage_db.export_to_yaml(filename=str(path))
