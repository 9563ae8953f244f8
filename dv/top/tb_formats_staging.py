import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from env import REG_ERR_STATUS, REG_IRQ_ENABLE, REG_IRQ_STATUS, CheckFailure, watchdog
from model import commands as cm
from model import stimulus as operands

# Commands of features not built yet run in the model as well, so a design that faults
# them with ERR_FEATURE fails the comparison.
FULL_BUILD = dict(built_formats=set(cm.FMT_NAMES), sparse_built=True, epilogue_raw_only=False)
FORMAT_CODES = {name: code for code, name in cm.FMT_NAMES.items()}
SLICES = {"fp16": 16, "bf16": 16, "tf32": 8, "e4m3": 32, "e5m2": 32, "int8": 32, "fp4": 64}
CHUNK = 16


def operand_stride(row_chunks, scales=False):
    """Stride and swizzle that make 64 rows of row_chunks chunks conflict-free."""
    if scales and row_chunks == 1:
        return 1, cm.SWZ_NONE
    stride = max(2, 1 << (row_chunks - 1).bit_length())
    if stride <= 64:
        return stride, stride.bit_length() - 1
    stride = -(-row_chunks // 64) * 64
    return stride + (64 if (stride // 64) % 2 == 0 else 0), cm.SWZ_64


# OPERAND STAGING
class Staging:
    """Byte rows placed in global memory, then moved to tile memory by one LOAD each.

    Every LOAD arrives on one barrier, created by finish() once the byte count is known.
    """

    def __init__(self, memory, address, first_chunk=0, table=0):
        self.memory = memory
        self.address = address
        self.chunk = first_chunk
        self.table = table
        self.pending = []  # (global address, rows, row bytes, tmem descriptor)

    def place(self, rows, scales=False, plain=False):
        rows = np.ascontiguousarray(rows, dtype=np.uint8)
        count, row_bytes = rows.shape
        for row in range(count):
            self.memory.write(self.address + row * row_bytes, rows[row])
        if plain:
            stride, swizzle = row_bytes // CHUNK, cm.SWZ_NONE
        else:
            stride, swizzle = operand_stride(row_bytes // CHUNK, scales)
        if self.chunk % stride:
            self.chunk += stride - self.chunk % stride
        desc = cm.TmemDesc(self.chunk, stride, swizzle)
        self.pending.append((self.address, count, row_bytes, desc))
        self.chunk += -(-count * stride // 64) * 64
        self.address += -(-count * row_bytes // 4096) * 4096
        return desc

    def operand(self, fmt, codes):
        return self.place(operands.operand_bytes(fmt, codes))

    def scales(self, scales):
        return self.place(operands.scale_bytes(scales), scales=True)

    def vector(self, words):
        """FP32 words contiguous and unswizzled, as the epilogue reads its scale and bias."""
        data = np.asarray(words, dtype="<u4").view(np.uint8).reshape(1, -1)
        return self.place(data, plain=True).base

    @property
    def total_bytes(self):
        return sum(count * row_bytes for _, count, row_bytes, _ in self.pending)

    def finish(self, builder, wait=None):
        """TENSOR and LOAD commands for every placed matrix; returns their barrier."""
        bar = builder.barrier(len(self.pending), self.total_bytes)
        for address, count, row_bytes, desc in self.pending:
            builder.load_tensor(self.table, cm.ESZ_1, address, [row_bytes, count, 1, 1],
                                [row_bytes, row_bytes * count, row_bytes * count])
            load = cm.Load(tensor=self.table, size=[row_bytes, count, 1, 1], tmem=desc)
            if wait is not None:
                load.wait(*wait)
            builder.add(load.arrive(bar))
        self.pending = []
        return bar


class Operand:
    """Codes of a K-major matrix, with E8M0 scales for FP4, and their tile-memory places."""

    def __init__(self, fmt, codes, scales=None):
        self.fmt = fmt
        self.codes = np.asarray(codes, dtype=np.int64)
        self.scales = scales
        self.desc = None
        self.scale_desc = cm.TmemDesc()

    def stage(self, staging):
        self.desc = staging.operand(self.fmt, self.codes)
        if self.scales is not None:
            self.scale_desc = staging.scales(self.scales)
        return self

    def values(self):
        """float64 values with the block scales applied, for NumPy checks."""
        values = operands.codes_to_values(self.fmt, self.codes)
        if self.scales is not None:
            values = values * np.exp2(np.repeat(np.asarray(self.scales), 32, axis=1) - 127.0)
        return values


def mma(a, b, n, tile=0, col_block=0, c_zero=True, k=None):
    return cm.Mma(a_fmt=FORMAT_CODES[a.fmt], b_fmt=FORMAT_CODES[b.fmt],
                  k=k or a.codes.shape[1], n=n, col_block=col_block, tile=tile, c_zero=c_zero,
                  a=a.desc, b=b.desc, scale_a=a.scale_desc, scale_b=b.scale_desc)


# RANDOM OPERANDS
def random_operand(rng, fmt, rows, k, specials=False, spread=12):
    """Rows of codes with exponents over a few binades; FP4 gets random block scales."""
    py_rng = random.Random(int(rng.integers(1 << 30)))
    scales = None
    if fmt == "int8":
        codes = rng.integers(0, 256, (rows, k))
    elif fmt == "fp4":
        codes = rng.integers(0, 16, (rows, k))
        scales = rng.integers(120, 134, (rows, k // 32))
    else:
        top = {"tf32": 4, "bf16": 4, "fp16": 4, "e4m3": 4, "e5m2": 4}[fmt]
        codes = np.array([operands.operand_row(py_rng, fmt, k, top, spread // 2)
                          for _ in range(rows)], dtype=np.int64)
    if specials:
        special = {"fp16": [0x7C00, 0xFC00, 0x7E00, 0x0001, 0x8000],
                   "bf16": [0x7F80, 0xFF80, 0x7FC0, 0x0001, 0x8000],
                   "tf32": [0x7F800000, 0xFF800000, 0x7FC00001, 0x00000001, 0x80000000],
                   "e4m3": [0x7F, 0xFF, 0x01, 0x80, 0x7E],
                   "e5m2": [0x7C, 0xFC, 0x7E, 0x01, 0x80],
                   "int8": [0x80, 0x7F, 0xFF, 0x01, 0x00],
                   "fp4": [0x7, 0xF, 0x8, 0x1, 0x9]}[fmt]
        for row in range(0, rows, 7):
            codes[row, rng.integers(k)] = special[row % len(special)]
        if scales is not None:
            scales[rows // 2, 0] = 0xFF
    return Operand(fmt, codes, scales)


def exact_operand(rng, fmt, rows, k):
    scales = rng.integers(126, 129, (rows, k // 32)) if fmt == "fp4" else None
    return Operand(fmt, operands.exact_codes(rng, fmt, (rows, k)), scales)


# RAW STORE OF A REGION
def store_region(builder, table, address, tile, col_block, n, acc_int=False, wait=None,
                 arrive=None):
    builder.store_tensor(table, cm.ESZ_4, address, [n, 64, 1, 1], [n * 4, n * 4 * 64, n * 4 * 64])
    command = cm.StoreAcc(tensor=table, tile=tile, col_block=col_block, n=n, out_fmt=cm.OUT_RAW,
                          acc_int=acc_int)
    if wait is not None:
        command.wait(*wait)
    if arrive is not None:
        command.arrive(arrive)
    return builder.add(command)


def read_region(memory, address, n, dtype):
    return memory.read(address, 64 * n * 4).view(dtype).reshape(64, n)


# TIMING FROM THE PORTS
async def gated_retire_time(env, gate, commands):
    """Cycles from the acceptance of the LOAD-queue NOP that arrives on gate to irq_o rising.

    The first command must wait on gate and the last must carry the irq flag. Only the
    command port and irq_o are observed, and IRQ_STATUS is cleared afterwards.
    """
    await env.registers.write(REG_IRQ_ENABLE, 1 << (1 + cm.Q_MMA))
    release = cm.Nop(qsel=cm.Q_LOAD).arrive(gate)
    await env.send(list(commands) + [release])
    start = env.accept_cycles[-1]
    while not int(env.dut.irq.value):
        await RisingEdge(env.dut.clk)
    end = env.cycle
    await check_no_new_faults(env)
    await env.registers.write(REG_IRQ_STATUS, 0x7F)
    await env.registers.write(REG_IRQ_ENABLE, 0)
    return end - start


# RUNNING A STREAM
async def check_no_new_faults(env):
    """Fail at once, with a case file, when the log holds more faults than the model."""
    logged = (await env.registers.read(REG_ERR_STATUS)) & 0x1F
    if logged > len(env.model.error_log):
        entries, _ = await env.read_error_log()
        problem = f"unexpected faults {entries}, model {env.model.error_log}"
        env.dump_case([problem])
        raise CheckFailure(problem)


async def run_stream(env, stream, timeout_cycles):
    """Send a stream, wait for its retirements and compare everything with the model.

    A fault that the model does not expect ends the test at once with its log entry,
    instead of leaving the other queues to wait for the cycle budget.
    """
    async def body():
        # a queue blocked behind the fault can stall the sender, so faults are watched
        # while it runs
        sender = cocotb.start_soon(env.send(stream))
        while not sender.done():
            await check_no_new_faults(env)
            env.check()
            for _ in range(64):
                await RisingEdge(env.dut.clk)
        await sender
        target = env.model.retired_counts()
        while any(seen < want for seen, want in zip(await env.retired(), target)):
            await check_no_new_faults(env)
            env.check()
            for _ in range(64):
                await RisingEdge(env.dut.clk)
        await env.scoreboard()
    await watchdog(body(), timeout_cycles)
