import numpy as np
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

import registers as regs
from model import commands as cm
from model.engine import SLICE

N_BINS = [8, 16, 64, 128, 192, 256]
K_BINS = [16, 32, 64, 128, 256]
FORMATS = [cm.FMT_FP16, cm.FMT_BF16, cm.FMT_TF32, cm.FMT_E4M3, cm.FMT_E5M2, cm.FMT_INT8,
           cm.FMT_FP4]

# 2:4 METADATA
META_ROWS = 64
META_GROUPS_PER_CHUNK = 32
LOGICAL_PER_GROUP = 4
# (position of stored element 2g, position of stored element 2g+1); equal is a duplicate
INDEX_PATTERNS = [(first, second) for first in range(4) for second in range(4)]


def _bucket(value, bins):
    return next((edge for edge in bins if value <= edge), bins[-1])


@CoverPoint("top.command.opcode", xf=lambda command: command.opcode,
            bins=sorted(cm.OPCODE_NAMES))
@CoverPoint("top.command.barriers", xf=lambda command: (command.wait_en, command.arrive_en),
            bins=[(False, False), (True, False), (False, True), (True, True)])
def sample_command(command):
    pass


@CoverPoint("top.mma.format", xf=lambda command: command.a_fmt, bins=FORMATS)
@CoverPoint("top.mma.sparse", xf=lambda command: command.sparse, bins=[False, True])
@CoverPoint("top.mma.n", xf=lambda command: _bucket(command.n, N_BINS), bins=N_BINS)
@CoverPoint("top.mma.k", xf=lambda command: _bucket(command.k, K_BINS), bins=K_BINS)
@CoverPoint("top.mma.c_zero", xf=lambda command: command.c_zero, bins=[True, False])
@CoverPoint("top.mma.tile", xf=lambda command: command.tile, bins=[0, 1])
@CoverPoint("top.mma.offset", xf=lambda command: command.col_block > 0, bins=[False, True])
@CoverCross("top.mma.format_x_c_zero", items=["top.mma.format", "top.mma.c_zero"])
def sample_mma(command):
    pass


@CoverPoint("top.sparse.format", xf=lambda command: command.a_fmt, bins=FORMATS)
@CoverPoint("top.sparse.n", xf=lambda command: _bucket(command.n, N_BINS), bins=N_BINS)
@CoverCross("top.sparse.format_x_n", items=["top.sparse.format", "top.sparse.n"])
def sample_sparse_mma(command):
    pass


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


@CoverPoint("top.axi.ar_size", xf=lambda size, beats: size, bins=[4, 6])
@CoverPoint("top.axi.ar_beats", xf=lambda size, beats: beats, bins=[1, 2, 4, 8, 16],
            rel=lambda value, edge: value <= edge and value * 2 > edge or value == edge)
def sample_read(size, beats):
    pass


@CoverPoint("top.axi.aw_size", xf=lambda size, beats: size, bins=[4, 6])
def sample_write(size, beats):
    pass


PER_QUEUE = (regs.RETIRED0, regs.POINTERS0, regs.WDOG_LIMIT0)
REGISTERS = sorted({value + 4 * queue * (value in PER_QUEUE)
                    for name, value in vars(regs).items()
                    if name.isupper() and name != "ID_VALUE" and isinstance(value, int)
                    for queue in range(3)})


@CoverPoint("top.apb.register", xf=lambda access: access.address, bins=REGISTERS)
@CoverPoint("top.apb.write", xf=lambda access: access.write, bins=[False, True])
@CoverPoint("top.apb.slverr", xf=lambda access: access.error, bins=[False, True])
def sample_access(access):
    pass


@CoverPoint("top.fault.code", xf=lambda code: code,
            bins=[cm.ERR_AXI_SLVERR, cm.ERR_AXI_DECERR, cm.ERR_WATCHDOG, cm.ERR_SPARSE_IDX])
def sample_fault(code):
    pass


def sample(command):
    sample_command(command)
    if command.opcode == cm.OP_MMA:
        sample_mma(command)
        if command.sparse:
            sample_sparse_mma(command)


def report(log, path=None):
    coverage_db.report_coverage(log.info, bins=False)
    if path is not None:
        coverage_db.export_to_yaml(filename=str(path))
