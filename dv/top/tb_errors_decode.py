import random

import cocotb

from env import REG_IRQ_ENABLE, REG_WDOG_LIMIT0, watchdog
from model import commands as cm
from model.engine import SLICE, SPARSE_BUILT
from tb_errors import (NEVER, begin, check_barrier, check_log, clear_halt, drain, finish,
                       start, write)

FP16 = cm.FMT_FP16
BF16 = cm.FMT_BF16
TF32 = cm.FMT_TF32
E4M3 = cm.FMT_E4M3
E5M2 = cm.FMT_E5M2
INT8 = cm.FMT_INT8
FP4 = cm.FMT_FP4
RSVD = cm.FMT_RSVD
WATCHDOG = cm.ERR_WATCHDOG  # the expected code of a legal command, which waits on NEVER
COUNTED = 30  # every faulting command arrives here, and none may be applied
WDOG_LIMIT = 120
# a legal sparse MMA faults with ERR_FEATURE until the model and the design have sparsity built
LEGAL_SPARSE = WATCHDOG if SPARSE_BUILT else cm.ERR_FEATURE


# COMMANDS
def desc(base, stride, swizzle=None):
    """A tile-memory descriptor, with the conflict-free mode of a power-of-two stride."""
    if swizzle is None:
        swizzle = stride.bit_length() - 1 if stride in (2, 4, 8, 16, 32, 64) else cm.SWZ_NONE
    return cm.TmemDesc(base, stride, swizzle)


def mma(**fields):
    """A legal FP16 MMA (K = 64, N = 8) with the given fields changed."""
    values = dict(a_fmt=FP16, b_fmt=FP16, k=64, n=8, col_block=0, tile=0, c_zero=True,
                  a=desc(0, 8), b=desc(512, 8))
    values.update(fields)
    return cm.Mma(**values)


def narrow_mma(fmt, k, **fields):
    """An MMA in a format of at most four chunks per row, with FP4 scales one chunk apart."""
    values = dict(a_fmt=fmt, b_fmt=fmt, k=k, a=desc(0, 4), b=desc(256, 4),
                  scale_a=desc(1024, 1), scale_b=desc(1088, 1))
    values.update(fields)
    return mma(**values)


def fp4_mma(k=64, **fields):
    values = dict(a=desc(0, 2), b=desc(128, 2))
    values.update(fields)
    return narrow_mma(FP4, k, **values)


def sparse_mma(k=64, **fields):
    """A legal sparse FP16 MMA: A rows of K/2 elements, one metadata chunk per row at S = 1."""
    values = dict(k=k, sparse=True, a=desc(0, 4), b=desc(512, 8), meta=desc(1024, 1))
    values.update(fields)
    return mma(**values)


def copy(opcode, tensor=0, start=(0, 0, 0, 0), size=(64, 64, 1, 1), tmem=None):
    kind = cm.Load if opcode == cm.OP_LOAD else cm.Store
    return kind(tensor=tensor, start=list(start), size=list(size),
                tmem=tmem or desc(0, 8, cm.SWZ_NONE))


def load(**fields):
    return copy(cm.OP_LOAD, **fields)


def store(**fields):
    return copy(cm.OP_STORE, **fields)


def store_acc(**fields):
    values = dict(tensor=1, n=64, col_block=0, tile=0, out_fmt=cm.OUT_RAW)
    values.update(fields)
    return cm.StoreAcc(**values)


def tensor(index, esize, extent0=64, qsel=cm.Q_LOAD, extent=None):
    """A table entry of extent0 x 64 elements (or the given extents), rows 8 KiB apart."""
    extent = extent or [extent0, 64, 1, 1]
    return cm.Tensor(index=index, esize=esize, base=0x6000_0000 + 0x10_0000 * index,
                     extent=list(extent), stride=[8192, 8192 * 64, 8192 * 64], qsel=qsel)


# Entries every case can use: 0 FP16 and 7 with the reserved element size in both tables,
# and for STORE_ACC 1 to 3 of 4, 2 and 1 bytes and 4 with the reserved size.
STANDARD_TABLES = [
    tensor(0, cm.ESZ_2), tensor(7, 3),
    tensor(0, cm.ESZ_2, qsel=cm.Q_STORE), tensor(7, 3, qsel=cm.Q_STORE),
    tensor(1, cm.ESZ_4, 256, cm.Q_STORE), tensor(2, cm.ESZ_2, 256, cm.Q_STORE),
    tensor(3, cm.ESZ_1, 256, cm.Q_STORE), tensor(4, 3, 256, cm.Q_STORE),
]


# RUNNER
class AsBuilt:
    """Lets the model judge a command as if every feature were built."""

    def __init__(self, model, on):
        self.model = model
        self.on = on

    def __enter__(self):
        model = self.model
        self.saved = (model.built_formats, model.sparse_built, model.epilogue_raw_only)
        if self.on:
            model.built_formats = frozenset(SLICE)
            model.sparse_built = True
            model.epilogue_raw_only = False

    def __exit__(self, *exc):
        model = self.model
        model.built_formats, model.sparse_built, model.epilogue_raw_only = self.saved


async def run_cases(dut, seed, cases, tables=STANDARD_TABLES, features=None, then=None,
                    budget=0):
    """Send each case alone and compare its outcome with the model and with the rule.

    A case is (label, command, code) or (label, command, code, as_built). The command waits
    on a barrier nobody initializes, since validation comes ahead of the wait: a command
    that breaks a rule faults at once, and a legal one ends through the watchdog without
    doing anything. It also arrives on COUNTED and asks for an interrupt, and a NOP queued
    behind it must be cancelled.
    """
    env = await start(dut, seed, features=features)
    model = begin(env)
    rng = random.Random(seed)
    problems = []

    async def body():
        await write(env, REG_IRQ_ENABLE, 1)
        for queue in range(3):
            await write(env, REG_WDOG_LIMIT0 + 4 * queue, WDOG_LIMIT)
        await drain(env, list(tables) + [cm.BarrierInit(bar=COUNTED, arrivals=100,
                                                        qsel=cm.Q_STORE)])
        assert model.error_history == [], "a table entry or INIT faulted"

        for index, item in enumerate(cases):
            label, command, code = item[:3]
            as_built = item[3] if len(item) > 3 else False
            command.wait(NEVER, rng.getrandbits(1)).arrive(COUNTED)
            command.irq = True
            behind = cm.Nop(qsel=command.queue())
            behind.irq = True
            history = len(model.error_history)
            with AsBuilt(model, as_built):
                await env.send([command, behind])
                model.settle()
            await env.wait_retired(model.retired_counts(), poll=4)

            record = model.error_history[history]
            if record.err != code:
                problems.append(f"{label}: model gives {cm.ERR_NAMES[record.err]}, the rule "
                                f"{cm.ERR_NAMES[code]}")
            try:
                await check_log(env)
            except AssertionError as error:
                problems.append(f"{label}: {error}")
            await clear_halt(env, command.queue())
            env.log.info("%s: %s", label, cm.ERR_NAMES[record.err])

        if then is not None:
            await then(env)
        await check_barrier(env, COUNTED)
        await finish(env, barriers=(COUNTED,), irq_enable=1)
        assert not problems, "\n".join(problems)
    await watchdog(body(), 4000 + 600 * len(cases) + budget)


# OPCODE AND QUEUE
@cocotb.test()
async def reserved_opcode(dut):
    """Every reserved opcode, in each queue, faults with ERR_OPCODE."""
    cases = []
    for opcode in range(7, 16):
        queue = opcode % 3
        command = cm.RawCommand(raw_opcode=opcode, qsel=queue, payload=(opcode * 0x9E3779B1))
        cases.append((f"opcode {opcode} in queue {queue}", command, cm.ERR_OPCODE))
    await run_cases(dut, 201, cases)


@cocotb.test()
async def reserved_queue(dut):
    """NOP, TENSOR and BARRIER_INIT with qsel = 3 fault in the load queue with ERR_QUEUE."""
    cases = [("NOP qsel 3", cm.Nop(qsel=cm.Q_RSVD), cm.ERR_QUEUE),
             ("TENSOR qsel 3", tensor(5, cm.ESZ_2, qsel=cm.Q_RSVD), cm.ERR_QUEUE),
             ("BARRIER_INIT qsel 3", cm.BarrierInit(bar=5, arrivals=1, qsel=cm.Q_RSVD),
              cm.ERR_QUEUE)]
    await run_cases(dut, 202, cases)


@cocotb.test()
async def tensor_in_mma_queue(dut):
    """A TENSOR sent to the MMA queue faults there with ERR_QUEUE."""
    await run_cases(dut, 203, [("TENSOR qsel 1", tensor(2, cm.ESZ_2, qsel=cm.Q_MMA),
                                cm.ERR_QUEUE)])


# LOAD AND STORE
@cocotb.test()
async def copy_reserved_element_size(dut):
    """A LOAD or STORE naming an entry of element size code 3 faults with ERR_FORMAT."""
    await run_cases(dut, 211, [("LOAD", load(tensor=7), cm.ERR_FORMAT),
                               ("STORE", store(tensor=7), cm.ERR_FORMAT)])


ALIGN_TABLES = STANDARD_TABLES + [
    tensor(1, cm.ESZ_2, 20), tensor(2, cm.ESZ_1, 24), tensor(3, cm.ESZ_4, 6),
    tensor(1, cm.ESZ_2, 20, cm.Q_STORE), tensor(2, cm.ESZ_1, 24, cm.Q_STORE),
    tensor(5, cm.ESZ_4, 6, cm.Q_STORE), tensor(6, cm.ESZ_1, 64, cm.Q_STORE),
]


@cocotb.test()
async def copy_extent_not_aligned(dut):
    """extent[0]·e not a multiple of 16 bytes faults with ERR_ALIGN."""
    cases = [("LOAD FP16 extent 20", load(tensor=1, size=(16, 4, 1, 1)), cm.ERR_ALIGN),
             ("LOAD byte extent 24", load(tensor=2, size=(16, 4, 1, 1)), cm.ERR_ALIGN),
             ("LOAD word extent 6", load(tensor=3, size=(4, 4, 1, 1)), cm.ERR_ALIGN),
             ("STORE FP16 extent 20", store(tensor=1, size=(16, 4, 1, 1)), cm.ERR_ALIGN),
             ("STORE word extent 6", store(tensor=5, size=(4, 4, 1, 1)), cm.ERR_ALIGN),
             ("LOAD FP16 extent 64", load(tensor=0, size=(16, 4, 1, 1)), WATCHDOG)]
    await run_cases(dut, 212, cases, tables=ALIGN_TABLES)


@cocotb.test()
async def copy_box_size_not_aligned(dut):
    """box_size[0]·e not a multiple of 16 bytes faults with ERR_ALIGN."""
    cases = [("LOAD 12 FP16", load(size=(12, 4, 1, 1)), cm.ERR_ALIGN),
             ("LOAD 100 FP16", load(size=(100, 1, 1, 1)), cm.ERR_ALIGN),
             ("STORE 36 FP16", store(size=(36, 2, 1, 1)), cm.ERR_ALIGN),
             ("STORE 24 bytes", store(tensor=6, size=(24, 2, 1, 1)), cm.ERR_ALIGN),
             ("STORE 48 bytes", store(tensor=6, size=(48, 2, 1, 1)), WATCHDOG)]
    await run_cases(dut, 213, cases, tables=ALIGN_TABLES)


@cocotb.test()
async def copy_box_start_not_aligned(dut):
    """box_start[0]·e not a multiple of 16 bytes faults with ERR_ALIGN, negative starts too."""
    cases = [("LOAD start 4", load(start=(4, 0, 0, 0), size=(16, 2, 1, 1)), cm.ERR_ALIGN),
             ("LOAD start -4", load(start=(-4, 0, 0, 0), size=(16, 2, 1, 1)), cm.ERR_ALIGN),
             ("LOAD start 1", load(start=(1, 0, 0, 0), size=(16, 2, 1, 1)), cm.ERR_ALIGN),
             ("STORE start -12", store(start=(-12, 0, 0, 0), size=(16, 2, 1, 1)),
              cm.ERR_ALIGN),
             ("STORE byte start 8", store(tensor=6, start=(8, 0, 0, 0), size=(16, 2, 1, 1)),
              cm.ERR_ALIGN),
             ("LOAD start -8", load(start=(-8, 0, 0, 0), size=(16, 2, 1, 1)), WATCHDOG)]
    await run_cases(dut, 214, cases, tables=ALIGN_TABLES)


@cocotb.test()
async def copy_zero_box_size(dut):
    """A box size of 0 in any dimension faults with ERR_BOX."""
    cases = []
    for dim in range(4):
        size = [16, 2, 2, 2]
        size[dim] = 0
        cases.append((f"LOAD size[{dim}] 0", load(size=size), cm.ERR_BOX))
        cases.append((f"STORE size[{dim}] 0", store(size=size), cm.ERR_BOX))
    await run_cases(dut, 215, cases)


BIG_TABLES = STANDARD_TABLES + [
    tensor(4, cm.ESZ_4, extent=[1024, 1024, 1024, 4]),
    tensor(5, cm.ESZ_1, extent=[4096, 4096, 4096, 64]),
    tensor(4, cm.ESZ_4, extent=[1024, 1024, 1024, 4], qsel=cm.Q_STORE),
]


@cocotb.test()
async def copy_box_of_4_gib(dut):
    """A box of 2^32 bytes or more faults with ERR_BOX, and one just below is legal."""
    rows = desc(0, 0, cm.SWZ_NONE)
    cases = [("LOAD 2^32 bytes", load(tensor=4, size=(1024, 1024, 1024, 1), tmem=rows),
              cm.ERR_BOX),
             ("STORE 2^32 bytes", store(tensor=4, size=(1024, 1024, 1024, 1), tmem=rows),
              cm.ERR_BOX),
             ("LOAD 4092 x 4092 x 65 words", load(tensor=4, size=(4092, 4092, 65, 1),
                                                  tmem=rows), cm.ERR_BOX),
             ("LOAD 2^42 bytes", load(tensor=5, size=(4080, 4095, 4095, 64), tmem=rows),
              cm.ERR_BOX),
             ("LOAD 2^32 - 2^22 bytes", load(tensor=4, size=(1024, 1024, 1023, 1), tmem=rows),
              WATCHDOG),
             ("STORE 2^32 - 2^22 bytes", store(tensor=4, size=(1024, 1023, 1024, 1),
                                               tmem=rows), WATCHDOG)]
    await run_cases(dut, 216, cases, tables=BIG_TABLES)


@cocotb.test()
async def copy_past_tile_memory(dut):
    """Box rows ending past chunk 16383 fault with ERR_TMEM_RANGE; ending at it is legal."""
    cases = [("LOAD ends at 16384", load(size=(16, 3, 1, 1), tmem=desc(16378, 2)), WATCHDOG),
             ("LOAD ends at 16385", load(size=(16, 3, 1, 1), tmem=desc(16379, 2)),
              cm.ERR_TMEM_RANGE),
             ("STORE 4-D ends at 16384", store(size=(16, 2, 2, 2), tmem=desc(16347, 5)),
              WATCHDOG),
             ("STORE 4-D ends at 16385", store(size=(16, 2, 2, 2), tmem=desc(16348, 5)),
              cm.ERR_TMEM_RANGE),
             ("LOAD rows times stride past 2^14", load(size=(8, 4095, 1, 1),
                                                       tmem=desc(0, 16383)),
              cm.ERR_TMEM_RANGE),
             ("STORE one row too long", store(size=(64, 1, 1, 1), tmem=desc(16377, 0)),
              cm.ERR_TMEM_RANGE)]
    await run_cases(dut, 217, cases)


# MMA
@cocotb.test()
async def mma_format(dut):
    """A reserved format, or formats that differ other than E4M3 with E5M2, give ERR_FORMAT."""
    cases = [("A reserved", mma(a_fmt=RSVD), cm.ERR_FORMAT),
             ("B reserved", mma(b_fmt=RSVD), cm.ERR_FORMAT),
             ("both reserved", mma(a_fmt=RSVD, b_fmt=RSVD), cm.ERR_FORMAT),
             ("FP16 with BF16", mma(b_fmt=BF16), cm.ERR_FORMAT),
             ("INT8 with E4M3", narrow_mma(INT8, 32, b_fmt=E4M3), cm.ERR_FORMAT),
             ("FP4 with FP16", fp4_mma(b_fmt=FP16), cm.ERR_FORMAT),
             ("TF32 with FP16", narrow_mma(TF32, 8, b_fmt=FP16), cm.ERR_FORMAT),
             ("E5M2 with INT8", narrow_mma(E5M2, 32, b_fmt=INT8), cm.ERR_FORMAT),
             ("FP16", mma(), WATCHDOG),
             ("BF16", mma(a_fmt=BF16, b_fmt=BF16), WATCHDOG)]
    await run_cases(dut, 221, cases)


@cocotb.test()
async def mma_k_not_a_multiple(dut):
    """K = 0, or K not a multiple of the format's K-slice (doubled when sparse): ERR_SHAPE."""
    cases = [("FP16 K 0", mma(k=0), cm.ERR_SHAPE),
             ("FP16 K 24", mma(k=24), cm.ERR_SHAPE),
             ("FP16 K 8", mma(k=8), cm.ERR_SHAPE),
             ("BF16 K 40", mma(a_fmt=BF16, b_fmt=BF16, k=40), cm.ERR_SHAPE),
             ("TF32 K 4", narrow_mma(TF32, 4), cm.ERR_SHAPE),
             ("TF32 K 12", narrow_mma(TF32, 12), cm.ERR_SHAPE),
             ("E4M3 K 16", narrow_mma(E4M3, 16), cm.ERR_SHAPE),
             ("E4M3 with E5M2 K 48", narrow_mma(E4M3, 48, b_fmt=E5M2), cm.ERR_SHAPE),
             ("INT8 K 48", narrow_mma(INT8, 48), cm.ERR_SHAPE),
             ("FP4 K 32", fp4_mma(k=32), cm.ERR_SHAPE),
             ("sparse FP16 K 16", mma(k=16, sparse=True), cm.ERR_SHAPE),
             ("sparse FP16 K 48", mma(k=48, sparse=True), cm.ERR_SHAPE),
             ("FP16 K 16", mma(k=16), WATCHDOG),
             ("FP16 K 65520, rows past tile memory", mma(k=65520, a=desc(0, 8192, cm.SWZ_64)),
              cm.ERR_TMEM_RANGE)]
    await run_cases(dut, 222, cases)


@cocotb.test()
async def mma_columns_past_tile(dut):
    """col_block·8 + N beyond 256 faults with ERR_SHAPE; ending at 256 is legal."""
    cases = [("col 31 N 16", mma(col_block=31, n=16), cm.ERR_SHAPE),
             ("col 1 N 256", mma(col_block=1, n=256), cm.ERR_SHAPE),
             ("col 16 N 136", mma(col_block=16, n=136), cm.ERR_SHAPE),
             ("col 31 N 8", mma(col_block=31, n=8, tile=1), WATCHDOG),
             ("col 0 N 256", mma(n=256), WATCHDOG)]
    await run_cases(dut, 223, cases)


@cocotb.test()
async def mma_sparse_not_built(dut):
    """Sparse MMAs of every format fault with ERR_FEATURE while sparsity is not built, and
    dense ones of every format pass validation."""
    cases = [("sparse FP16", sparse_mma(k=32, a=desc(0, 4), b=desc(256, 4)), LEGAL_SPARSE),
             ("sparse BF16", sparse_mma(a_fmt=BF16, b_fmt=BF16), LEGAL_SPARSE),
             ("sparse E4M3", narrow_mma(E4M3, 64, sparse=True, meta=desc(2048, 1)),
              LEGAL_SPARSE),
             ("sparse INT8", narrow_mma(INT8, 64, sparse=True, meta=desc(2048, 1)),
              LEGAL_SPARSE),
             ("sparse FP4", fp4_mma(k=128, sparse=True, a=desc(0, 4), b=desc(128, 4),
                                    meta=desc(2048, 1)), LEGAL_SPARSE),
             ("TF32", narrow_mma(TF32, 8), WATCHDOG),
             ("E4M3", narrow_mma(E4M3, 32), WATCHDOG),
             ("E5M2", narrow_mma(E5M2, 32), WATCHDOG),
             ("E4M3 with E5M2", narrow_mma(E4M3, 32, b_fmt=E5M2), WATCHDOG),
             ("E5M2 with E4M3", narrow_mma(E5M2, 32, b_fmt=E4M3), WATCHDOG),
             ("INT8", narrow_mma(INT8, 32), WATCHDOG),
             ("FP4", fp4_mma(), WATCHDOG)]
    await run_cases(dut, 224, cases)


@cocotb.test()
async def mma_past_tile_memory(dut):
    """A or B rows ending past chunk 16383 fault with ERR_TMEM_RANGE."""
    cases = [("A ends at 16384", mma(k=16, a=desc(16256, 2), b=desc(0, 2)), WATCHDOG),
             ("A ends at 16386", mma(k=16, a=desc(16258, 2), b=desc(0, 2)),
              cm.ERR_TMEM_RANGE),
             ("B of 64 rows ends at 16384", mma(k=16, n=64, a=desc(0, 2), b=desc(16256, 2)),
              WATCHDOG),
             ("B of 64 rows ends at 16386", mma(k=16, n=64, a=desc(0, 2), b=desc(16258, 2)),
              cm.ERR_TMEM_RANGE),
             ("B of 256 rows", mma(k=16, n=256, a=desc(0, 2), b=desc(64, 64)),
              cm.ERR_TMEM_RANGE),
             ("A stride 192 fits", mma(k=16, a=desc(4096, 192, cm.SWZ_64), b=desc(0, 2)),
              WATCHDOG),
             ("A stride 320 does not", mma(k=16, a=desc(0, 320, cm.SWZ_64), b=desc(0, 2)),
              cm.ERR_TMEM_RANGE)]
    await run_cases(dut, 225, cases)


@cocotb.test()
async def mma_conflict_free_rule(dut):
    """A or B descriptors outside the conflict-free rule fault with ERR_ALIGN."""
    cases = [("A stride 8 SWZ_16", mma(a=desc(0, 8, cm.SWZ_16)), cm.ERR_ALIGN),
             ("A base 4 stride 8", mma(a=desc(4, 8)), cm.ERR_ALIGN),
             ("A 16 chunks stride 8", mma(k=128, a=desc(0, 8), b=desc(1024, 16)),
              cm.ERR_ALIGN),
             ("A stride 128 SWZ_64", mma(a=desc(0, 128, cm.SWZ_64)), cm.ERR_ALIGN),
             ("A stride 1", mma(k=16, a=desc(0, 1, cm.SWZ_NONE), b=desc(512, 2)),
              cm.ERR_ALIGN),
             ("A stride 24", mma(a=desc(0, 24, cm.SWZ_8)), cm.ERR_ALIGN),
             ("A stride 64 mode none", mma(a=desc(0, 64, cm.SWZ_NONE)), cm.ERR_ALIGN),
             ("A stride 192 SWZ_32", mma(a=desc(0, 192, cm.SWZ_32)), cm.ERR_ALIGN),
             ("A reserved mode", mma(a=desc(0, 8, 7)), cm.ERR_ALIGN),
             ("B stride 16 SWZ_8", mma(b=desc(512, 16, cm.SWZ_8)), cm.ERR_ALIGN),
             ("B base 520 stride 16", mma(b=desc(520, 16)), cm.ERR_ALIGN),
             ("A stride 192 SWZ_64", mma(a=desc(0, 192, cm.SWZ_64), b=desc(12288, 8)),
              WATCHDOG),
             ("A 32 chunks stride 64", mma(k=256, a=desc(128, 64), b=desc(8192, 32)),
              WATCHDOG),
             ("B 2 chunks stride 2", mma(k=16, b=desc(512, 2)), WATCHDOG)]
    await run_cases(dut, 226, cases)


# FP4 BLOCK SCALES
@cocotb.test()
async def fp4_scale_stride_zero(dut):
    """An FP4 MMA with no scales (scale stride 0) faults with ERR_FORMAT, ahead of the shape
    rules."""
    cases = [("scale_a stride 0", fp4_mma(scale_a=desc(1024, 0)), cm.ERR_FORMAT),
             ("scale_b stride 0", fp4_mma(scale_b=desc(1088, 0)), cm.ERR_FORMAT),
             ("both strides 0", fp4_mma(scale_a=desc(0, 0), scale_b=desc(0, 0)),
              cm.ERR_FORMAT),
             ("scale_a stride 0 and K 32", fp4_mma(k=32, scale_a=desc(1024, 0)), cm.ERR_FORMAT),
             ("scale_b stride 0 and columns past 256",
              fp4_mma(col_block=31, n=16, scale_b=desc(1088, 0)), cm.ERR_FORMAT)]
    await run_cases(dut, 231, cases)


@cocotb.test()
async def fp4_scale_past_tile_memory(dut):
    """Scale rows ending past chunk 16383 fault with ERR_TMEM_RANGE."""
    cases = [("scale_a ends at 16384", fp4_mma(scale_a=desc(16320, 1)), WATCHDOG, True),
             ("scale_a ends at 16385", fp4_mma(scale_a=desc(16321, 1)), cm.ERR_TMEM_RANGE,
              True),
             ("scale_b of 64 rows ends at 16385",
              fp4_mma(n=64, scale_b=desc(16321, 1)), cm.ERR_TMEM_RANGE, True),
             ("scale_b of 256 rows, K 1024",
              fp4_mma(k=1024, n=256, a=desc(0, 32), b=desc(2048, 32),
                      scale_a=desc(12288, 2), scale_b=desc(15874, 2)),
              cm.ERR_TMEM_RANGE, True)]
    await run_cases(dut, 232, cases)


@cocotb.test()
async def fp4_scale_conflict_free_rule(dut):
    """Scale descriptors follow the conflict-free rule, or S = 1 with mode none when a scale
    row is one chunk; others fault with ERR_ALIGN."""
    cases = [("scale_a stride 1 mode none", fp4_mma(), WATCHDOG, True),
             ("scale_a stride 1 SWZ_2", fp4_mma(scale_a=desc(1024, 1, cm.SWZ_2)),
              cm.ERR_ALIGN, True),
             ("scale_b stride 2 mode none", fp4_mma(scale_b=desc(1088, 2, cm.SWZ_NONE)),
              cm.ERR_ALIGN, True),
             ("scale_a stride 3", fp4_mma(scale_a=desc(1024, 3)), cm.ERR_ALIGN, True),
             ("scale_a stride 2 base odd", fp4_mma(scale_a=desc(1025, 2)), cm.ERR_ALIGN, True),
             ("scale_a stride 2 SWZ_2", fp4_mma(scale_a=desc(1024, 2)), WATCHDOG, True),
             ("K 1024 scale_b stride 1", fp4_mma(k=1024, a=desc(0, 32), b=desc(2048, 32),
                                                 scale_a=desc(4096, 2),
                                                 scale_b=desc(4224, 1)),
              cm.ERR_ALIGN, True),
             ("K 1024 scales stride 2", fp4_mma(k=1024, a=desc(0, 32), b=desc(2048, 32),
                                                scale_a=desc(4096, 2),
                                                scale_b=desc(4224, 2)), WATCHDOG, True),
             ("scale_b stride 64 SWZ_64", fp4_mma(scale_b=desc(4096, 64)), WATCHDOG, True)]
    await run_cases(dut, 233, cases)


# SPARSITY
@cocotb.test()
async def sparse_k_not_a_multiple(dut):
    """A sparse MMA whose K is not a multiple of the doubled K-slice faults with ERR_SHAPE,
    ahead of ERR_FEATURE, in every format."""
    meta = desc(2048, 1)
    cases = [("FP16 K 16", sparse_mma(k=16), cm.ERR_SHAPE),
             ("BF16 K 80", sparse_mma(k=80, a_fmt=BF16, b_fmt=BF16, a=desc(0, 8),
                                      b=desc(512, 16)), cm.ERR_SHAPE),
             ("TF32 K 8", narrow_mma(TF32, 8, sparse=True, meta=meta), cm.ERR_SHAPE),
             ("TF32 K 24", narrow_mma(TF32, 24, sparse=True, a=desc(0, 8), b=desc(512, 8),
                                      meta=meta), cm.ERR_SHAPE),
             ("E4M3 K 32", narrow_mma(E4M3, 32, sparse=True, meta=meta), cm.ERR_SHAPE),
             ("E4M3 with E5M2 K 96", narrow_mma(E4M3, 96, b_fmt=E5M2, sparse=True,
                                                a=desc(0, 4), b=desc(256, 8), meta=meta),
              cm.ERR_SHAPE),
             ("INT8 K 32", narrow_mma(INT8, 32, sparse=True, meta=meta), cm.ERR_SHAPE),
             ("FP4 K 64", fp4_mma(sparse=True, meta=meta), cm.ERR_SHAPE),
             ("FP4 K 192", fp4_mma(k=192, sparse=True, a=desc(0, 4), b=desc(128, 8),
                                   meta=desc(2048, 2)), cm.ERR_SHAPE),
             ("FP16 K 32", sparse_mma(k=32), LEGAL_SPARSE),
             ("TF32 K 16", narrow_mma(TF32, 16, sparse=True, meta=meta), LEGAL_SPARSE),
             ("INT8 K 64", narrow_mma(INT8, 64, sparse=True, meta=meta), LEGAL_SPARSE),
             ("FP4 K 128", fp4_mma(k=128, sparse=True, a=desc(0, 4), b=desc(128, 4),
                                   meta=meta), LEGAL_SPARSE)]
    await run_cases(dut, 241, cases)


@cocotb.test()
async def sparse_meta_past_tile_memory(dut):
    """Metadata rows ending past chunk 16383 fault with ERR_TMEM_RANGE, ahead of every
    conflict-free rule; a dense MMA ignores the metadata descriptor."""
    wide = dict(k=256, a=desc(0, 16), b=desc(1024, 32))
    cases = [("ends at 16384", sparse_mma(meta=desc(16320, 1)), WATCHDOG, True),
             ("ends at 16385", sparse_mma(meta=desc(16321, 1)), cm.ERR_TMEM_RANGE, True),
             ("K 256 ends at 16384", sparse_mma(meta=desc(16256, 2), **wide), WATCHDOG, True),
             ("K 256 ends at 16386", sparse_mma(meta=desc(16258, 2), **wide),
              cm.ERR_TMEM_RANGE, True),
             ("stride 261", sparse_mma(meta=desc(0, 261)), cm.ERR_TMEM_RANGE, True),
             ("FP4 K 128 ends at 16385", fp4_mma(k=128, sparse=True, a=desc(0, 4),
                                                 b=desc(128, 4), meta=desc(16321, 1)),
              cm.ERR_TMEM_RANGE, True),
             ("past tile memory, A outside the conflict-free rule",
              sparse_mma(a=desc(0, 4, cm.SWZ_NONE), meta=desc(16322, 1)),
              cm.ERR_TMEM_RANGE, True),
             ("dense, metadata past tile memory", mma(meta=desc(16383, 8)), WATCHDOG)]
    await run_cases(dut, 242, cases)


@cocotb.test()
async def sparse_meta_conflict_free_rule(dut):
    """Metadata descriptors follow the rule of scale descriptors; others fault with
    ERR_ALIGN."""
    wide = dict(k=256, a=desc(0, 16), b=desc(1024, 32))
    cases = [("stride 1 mode none", sparse_mma(), WATCHDOG, True),
             ("stride 1 SWZ_2", sparse_mma(meta=desc(1024, 1, cm.SWZ_2)), cm.ERR_ALIGN, True),
             ("stride 2 mode none", sparse_mma(meta=desc(1024, 2, cm.SWZ_NONE)),
              cm.ERR_ALIGN, True),
             ("stride 2 base odd", sparse_mma(meta=desc(1025, 2)), cm.ERR_ALIGN, True),
             ("stride 3", sparse_mma(meta=desc(1024, 3)), cm.ERR_ALIGN, True),
             ("stride 2 SWZ_2", sparse_mma(meta=desc(1024, 2)), WATCHDOG, True),
             ("stride 64 SWZ_64", sparse_mma(meta=desc(4096, 64)), WATCHDOG, True),
             ("stride 192 SWZ_64", sparse_mma(meta=desc(4096, 192, cm.SWZ_64)), WATCHDOG,
              True),
             ("K 256 stride 1", sparse_mma(meta=desc(4096, 1), **wide), cm.ERR_ALIGN, True),
             ("K 256 stride 2 SWZ_2", sparse_mma(meta=desc(4096, 2), **wide), WATCHDOG, True),
             ("outside the rule, B past tile memory",
              sparse_mma(meta=desc(1024, 3), b=desc(16380, 8)), cm.ERR_TMEM_RANGE, True),
             ("dense, metadata stride 3", mma(meta=desc(1024, 3)), WATCHDOG)]
    await run_cases(dut, 243, cases)


# STORE_ACC
@cocotb.test()
async def store_acc_reserved_format(dut):
    """Output formats 6 and 7 fault with ERR_FORMAT."""
    await run_cases(dut, 241, [("out 6", store_acc(out_fmt=6), cm.ERR_FORMAT),
                               ("out 7", store_acc(out_fmt=7), cm.ERR_FORMAT),
                               ("raw", store_acc(), WATCHDOG)])


@cocotb.test()
async def store_acc_element_size(dut):
    """An entry whose element size differs from the output's faults with ERR_FORMAT, ahead of
    ERR_FEATURE."""
    cases = [("raw into 2 bytes", store_acc(tensor=2), cm.ERR_FORMAT),
             ("raw into 1 byte", store_acc(tensor=3), cm.ERR_FORMAT),
             ("raw into size code 3", store_acc(tensor=4), cm.ERR_FORMAT),
             ("FP32 into 2 bytes", store_acc(tensor=2, out_fmt=cm.OUT_FP32), cm.ERR_FORMAT),
             ("FP16 into 4 bytes", store_acc(tensor=1, out_fmt=cm.OUT_FP16), cm.ERR_FORMAT),
             ("BF16 into 1 byte", store_acc(tensor=3, out_fmt=cm.OUT_BF16), cm.ERR_FORMAT),
             ("E4M3 into 2 bytes", store_acc(tensor=2, out_fmt=cm.OUT_E4M3), cm.ERR_FORMAT),
             ("E5M2 into 4 bytes", store_acc(tensor=1, out_fmt=cm.OUT_E5M2), cm.ERR_FORMAT)]
    await run_cases(dut, 242, cases)


@cocotb.test()
async def store_acc_columns_past_tile(dut):
    """col_block·8 + N beyond 256 faults with ERR_SHAPE; ending at 256 is legal."""
    cases = [("col 30 N 24", store_acc(col_block=30, n=24), cm.ERR_SHAPE),
             ("col 31 N 16", store_acc(col_block=31, n=16), cm.ERR_SHAPE),
             ("col 1 N 256", store_acc(col_block=1, n=256), cm.ERR_SHAPE),
             ("col 31 N 8", store_acc(col_block=31, n=8), WATCHDOG),
             ("col 0 N 256", store_acc(n=256, tile=1), WATCHDOG)]
    await run_cases(dut, 243, cases)


@cocotb.test()
async def store_acc_output_modes(dut):
    """Every output format with its element size, and every option, passes validation."""
    cases = [("FP32", store_acc(out_fmt=cm.OUT_FP32, scale_en=True, bias_en=True,
                                scale_base=100, bias_base=200), WATCHDOG),
             ("FP16", store_acc(tensor=2, out_fmt=cm.OUT_FP16, relu=True), WATCHDOG),
             ("BF16", store_acc(tensor=2, out_fmt=cm.OUT_BF16), WATCHDOG),
             ("E4M3", store_acc(tensor=3, out_fmt=cm.OUT_E4M3), WATCHDOG),
             ("E5M2", store_acc(tensor=3, out_fmt=cm.OUT_E5M2, amax_en=True, amax_tensor=1),
              WATCHDOG),
             ("raw with ReLU, scale and bias", store_acc(relu=True, scale_en=True,
                                                         bias_en=True), WATCHDOG),
             ("raw with absolute maximum", store_acc(amax_en=True, amax_tensor=1), WATCHDOG),
             ("INT32 words", store_acc(acc_int=True), WATCHDOG)]
    await run_cases(dut, 244, cases)


@cocotb.test()
async def store_acc_amax_element_size(dut):
    """An absolute-maximum entry whose element size is not 4 faults with ERR_FORMAT."""
    cases = [("amax into 2 bytes", store_acc(amax_en=True, amax_tensor=2), cm.ERR_FORMAT,
              True),
             ("amax into 1 byte", store_acc(amax_en=True, amax_tensor=3), cm.ERR_FORMAT, True),
             ("amax into 4 bytes", store_acc(amax_en=True, amax_tensor=1), WATCHDOG, True)]
    await run_cases(dut, 245, cases)


@cocotb.test()
async def store_acc_vectors_past_tile_memory(dut):
    """Scale or bias vectors of an arithmetic STORE_ACC that end past chunk 16383 fault with
    ERR_TMEM_RANGE, after the absolute-maximum element size rule."""
    fp32 = cm.OUT_FP32
    cases = [("scale ends at 16384", store_acc(out_fmt=fp32, scale_en=True, scale_base=16368),
              WATCHDOG, True),
             ("scale ends at 16385", store_acc(out_fmt=fp32, scale_en=True, scale_base=16369),
              cm.ERR_TMEM_RANGE, True),
             ("bias ends at 16385", store_acc(out_fmt=fp32, bias_en=True, bias_base=16369),
              cm.ERR_TMEM_RANGE, True),
             ("N 8 bias ends at 16385", store_acc(out_fmt=fp32, n=8, bias_en=True,
                                                  bias_base=16383), cm.ERR_TMEM_RANGE, True),
             ("scale off, base past the end", store_acc(out_fmt=fp32, scale_base=16383),
              WATCHDOG, True),
             ("raw ignores the scale", store_acc(scale_en=True, scale_base=16383), WATCHDOG,
              True),
             ("amax entry of 2 bytes first", store_acc(out_fmt=fp32, scale_en=True,
                                                       scale_base=16383, amax_en=True,
                                                       amax_tensor=2), cm.ERR_FORMAT, True)]
    await run_cases(dut, 246, cases)


# BARRIER_INIT
@cocotb.test()
async def barrier_init_zero_arrivals(dut):
    """BARRIER_INIT with no arrivals faults with ERR_BAR_INIT in each queue, detail 0."""
    cases = [(f"queue {queue}", cm.BarrierInit(bar=3 + queue, arrivals=0, bytes=64,
                                               qsel=queue), cm.ERR_BAR_INIT)
             for queue in range(3)]
    cases.append(("one arrival, no bytes", cm.BarrierInit(bar=6, arrivals=1, qsel=cm.Q_MMA),
                  WATCHDOG))
    await run_cases(dut, 251, cases)


# RULE ORDER
@cocotb.test()
async def mma_rule_order(dut):
    """An MMA that breaks several rules is logged with the first in table order."""
    cases = [("reserved format, K 24", mma(a_fmt=RSVD, k=24), cm.ERR_FORMAT),
             ("FP16 with BF16, columns past 256", mma(b_fmt=BF16, col_block=31, n=16),
              cm.ERR_FORMAT),
             ("K 24, columns past 256", mma(k=24, col_block=31, n=16), cm.ERR_SHAPE),
             ("sparse K 16, A past tile memory", mma(k=16, sparse=True, a=desc(16320, 2)),
              cm.ERR_SHAPE),
             ("TF32, columns past 256", narrow_mma(TF32, 8, col_block=31, n=16),
              cm.ERR_SHAPE),
             ("TF32, A past tile memory", narrow_mma(TF32, 8, a=desc(16200, 4)),
              cm.ERR_TMEM_RANGE),
             ("sparse, A past tile memory", sparse_mma(k=32, a=desc(16200, 4)),
              cm.ERR_TMEM_RANGE if SPARSE_BUILT else cm.ERR_FEATURE),
             ("sparse, A outside the conflict-free rule", sparse_mma(k=32, a=desc(0, 3)),
              cm.ERR_ALIGN if SPARSE_BUILT else cm.ERR_FEATURE),
             ("A past tile memory, B outside the conflict-free rule",
              mma(a=desc(16000, 8), b=desc(512, 8, cm.SWZ_NONE)), cm.ERR_TMEM_RANGE),
             ("A outside the conflict-free rule, B past tile memory",
              mma(a=desc(0, 8, cm.SWZ_NONE), b=desc(16380, 8)), cm.ERR_TMEM_RANGE)]
    await run_cases(dut, 261, cases)


@cocotb.test()
async def store_acc_rule_order(dut):
    """A STORE_ACC that breaks several rules is logged with the first in table order."""
    cases = [("reserved format, columns past 256", store_acc(out_fmt=7, col_block=31, n=16),
              cm.ERR_FORMAT),
             ("element size, columns past 256", store_acc(tensor=2, col_block=31, n=16),
              cm.ERR_FORMAT),
             ("columns past 256, FP16 output", store_acc(tensor=2, out_fmt=cm.OUT_FP16,
                                                         col_block=31, n=16), cm.ERR_SHAPE),
             ("columns past 256, amax entry of 2 bytes",
              store_acc(col_block=31, n=16, amax_en=True, amax_tensor=2), cm.ERR_SHAPE),
             ("amax entry of 2 bytes, scale past tile memory",
              store_acc(out_fmt=cm.OUT_FP32, scale_en=True, scale_base=16383, amax_en=True,
                        amax_tensor=2), cm.ERR_FORMAT)]
    await run_cases(dut, 262, cases)
