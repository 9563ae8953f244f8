import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import stimulus as st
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


# DEPENDENT CHAINS
CHAIN_PASSES = (1, 2, 3, 4)
CHAIN_WIDTHS = (8, 16, 24)
CHAIN_LENGTH = 4
# (N, first column block) of each MMA of a chain on three blocks. A block is read again 8, 16
# or 24 steps after the last write to it.
MIXED_CHAIN = [(24, 0), (8, 2), (16, 1), (8, 1), (8, 0), (24, 0), (16, 0), (8, 1)]
GAP_CHAIN_LENGTH = 3
CHAIN_GAPS = range(20)
LOOKALIKE_LENGTH = 8
# chains beside raw STORE_ACCs of a 64 x 192 region on their own tile
SHARED_STORES = 2
SHARED_FIRST_BLOCK = 8
SHARED_CHAINS = [(8, 1, 0), (8, 2, 1), (16, 1, 2), (16, 2, 4)]  # N, passes, column block
SHARED_LENGTH = 6
TIMED_LENGTHS = (2, 6)
CHAIN_OUT = 0x7800_0000


def gap_pattern(gaps):
    """Offer slots of the vector core: the given idle cycles before each command, then none."""
    for gap in gaps:
        yield from [True] * gap
        yield False
    while True:
        yield False


async def store_regions(env, regions, integer, first_output):
    """Raw STORE_ACC of every (tile, column block, N) region, once the MMAs have retired."""
    await env.wait_retired(env.model.retired_counts())
    builder = st.Builder()
    for number, (tile, col_block, n) in enumerate(regions):
        store_region(builder, 0, CHAIN_OUT + (first_output + number) * 0x1_0000, tile,
                     col_block, n, integer)
    await env.send(builder.stream)
    await env.wait_retired(env.model.retired_counts())
    await check_no_new_faults(env)
    env.check()
    return first_output + len(regions)


async def dependent_chain_sweep(env, make_mma, integer, builder, gate):
    """Chains of dependent MMAs, each into a region of its own, in five sets.

    make_mma(n, tile, col_block, c_zero, passes) gives one MMA. Each chain starts with C
    zero and every later MMA takes C from the one before. A set is stored raw once its MMAs
    have retired, and every byte is compared with the model at the end.
    """
    outputs = 0

    # every N and pass count
    stream, regions, col_block = [], [], 0
    for passes in CHAIN_PASSES:
        for n in CHAIN_WIDTHS:
            stream += [make_mma(n, 0, col_block, index == 0, passes)
                       for index in range(CHAIN_LENGTH)]
            regions.append((0, col_block, n))
            col_block += n // 8
    await env.send(stream)
    outputs = await store_regions(env, regions, integer, outputs)

    # N and offset changing within a chain
    stream, regions = [], []
    for passes in CHAIN_PASSES:
        base = 3 * (passes - 1)
        stream += [make_mma(n, 1, base + offset, index == 0, passes)
                   for index, (n, offset) in enumerate(MIXED_CHAIN)]
        regions.append((1, base, 24))
    await env.send(stream)
    outputs = await store_regions(env, regions, integer, outputs)

    # The vector core idles before each MMA of a one-pass N = 8 chain, so that each MMA is
    # handed over from well before the end of the one before to about a dozen cycles after
    # it. The span from the first acceptance to irq_o shows where idle cycles appear.
    regions, spans = [], []
    await env.registers.write(REG_IRQ_ENABLE, 1 << (1 + cm.Q_MMA))
    for col_block, gap in enumerate(CHAIN_GAPS):
        chain = [make_mma(8, 1, col_block, index == 0, 1) for index in range(GAP_CHAIN_LENGTH)]
        chain[-1].irq = True
        env.command_gaps = gap_pattern([gap] * GAP_CHAIN_LENGTH)
        await env.send(chain)
        while not int(env.dut.irq.value):
            await RisingEdge(env.dut.clk)
        env.command_gaps = None
        cycles = [env.accepted_at[id(command)] for command in chain]
        spans.append(env.cycle - cycles[0])
        spacing = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        assert spacing == [gap + 1] * (GAP_CHAIN_LENGTH - 1), \
            f"gap {gap}: MMAs accepted {spacing} cycles apart"
        await env.registers.write(REG_IRQ_STATUS, 0x7F)
        await env.wait_retired(env.model.retired_counts())
        regions.append((1, col_block, 8))
    await env.registers.write(REG_IRQ_ENABLE, 0)
    env.log.info("chains with MMAs accepted 1 to %d cycles apart: %s cycles to irq_o",
                 CHAIN_GAPS[-1] + 1, spans)
    assert spans[-1] - min(spans) >= 8 * (GAP_CHAIN_LENGTH - 1), \
        f"the widest spacing left fewer than 8 idle cycles before each MMA: {spans}"
    outputs = await store_regions(env, regions, integer, outputs)

    # Alternate tiles on one column block, and neighbouring column blocks on one tile. No
    # MMA depends on the one just before it, only on the one before that.
    stream, regions = [], []
    for passes in (1, 2):
        block = passes - 1
        stream += [make_mma(8, index % 2, block, index < 2, passes)
                   for index in range(LOOKALIKE_LENGTH)]
        regions += [(0, block, 8), (1, block, 8)]
        block = 4 + 2 * (passes - 1)
        stream += [make_mma(8, 0, block + index % 2, index < 2, passes)
                   for index in range(LOOKALIKE_LENGTH)]
        regions.append((0, block, 16))
    await env.send(stream)
    outputs = await store_regions(env, regions, integer, outputs)

    # STORE_ACCs of another region of the tile take turns with the C reads of the chains
    # (Interface, Accumulator read arbitration), which holds steps at random.
    shared_n = 256 - 8 * SHARED_FIRST_BLOCK
    await env.send([make_mma(24, 0, col_block, True, 1)
                    for col_block in range(SHARED_FIRST_BLOCK, 32, 3)])
    await env.wait_retired(env.model.retired_counts())
    stores = st.Builder()
    for number in range(SHARED_STORES):
        store_region(stores, 0, CHAIN_OUT + (outputs + number) * 0x1_0000, 0,
                     SHARED_FIRST_BLOCK, shared_n, integer)
    outputs += SHARED_STORES
    parity = builder.phase_wait(gate)
    next(item for item in stores.stream if isinstance(item, cm.StoreAcc)).wait(gate, parity)
    chains, regions = [], []
    for n, passes, col_block in SHARED_CHAINS:
        chains += [make_mma(n, 0, col_block, index == 0, passes) for index in range(SHARED_LENGTH)]
        regions.append((0, col_block, n))
    chains[0].wait(gate, parity)
    chains[-1].irq = True
    opened = len(env.checker.aw_cycles)
    span = await gated_retire_time(env, gate, stores.stream + chains)
    bursts = len(env.checker.aw_cycles) - opened
    env.log.info("chains beside STORE_ACCs of their tile: %d cycles from the gate, %d AW bursts "
                 "in them", span, bursts)
    assert bursts > 0, "no STORE_ACC burst while the chains ran"
    await store_regions(env, regions, integer, outputs)
    await env.scoreboard()
    assert env.model.error_history == []


async def dependent_chain_rate(env, make_mma, integer, builder, gate):
    """Array cycles per MMA of dependent chains of every N and pass count, at the ports.

    For every shape a chain of 2 and a chain of 6 MMAs wait on the gate with all their MMAs
    queued, and each is timed from the NOP that opens the gate to irq_o. The 4 extra MMAs
    must add exactly their steps (Interface, MMA issue). The chains write regions of their
    own, which are stored raw and compared with the model. Returns the report lines and the
    shapes that missed.
    """
    lines, misses, regions = [], [], []
    col_blocks = [0, 0]
    for passes in CHAIN_PASSES:
        for n in CHAIN_WIDTHS:
            times = []
            for tile, length in enumerate(TIMED_LENGTHS):
                chain = [make_mma(n, tile, col_blocks[tile], index == 0, passes)
                         for index in range(length)]
                chain[0].wait(gate, builder.phase_wait(gate))
                chain[-1].irq = True
                times.append(await gated_retire_time(env, gate, chain))
                await env.wait_retired(env.model.retired_counts())
                regions.append((tile, col_blocks[tile], n))
                col_blocks[tile] += n // 8
            extra_mmas = TIMED_LENGTHS[1] - TIMED_LENGTHS[0]
            steps = n * passes
            extra = times[1] - times[0]
            idle = extra - steps * extra_mmas
            lines.append(f"N = {n}, {passes} pass{'es' if passes > 1 else ''}: chains of "
                         f"{TIMED_LENGTHS[0]} and {TIMED_LENGTHS[1]} retire {times[0]} and "
                         f"{times[1]} cycles after the gate opens, {extra / extra_mmas:.2f} "
                         f"cycles per MMA of {steps} steps, {idle} idle array cycles over "
                         f"{extra_mmas} MMAs")
            if idle > 0:
                misses.append((n, passes, idle))
    await store_regions(env, regions, integer, 0)
    await env.scoreboard()
    assert env.model.error_history == []
    return lines, misses


def chain_rate_verdict(dut, name, label, lines, misses):
    """Write the report of dependent_chain_rate and fail on a shape that lost array cycles,
    first on the one-pass N = 8 shape if it is above one idle cycle per MMA."""
    text = "\n".join(f"{label} chains, {line}" for line in lines)
    dut._log.info(text)
    Path(f"{name}.txt").write_text(text + "\n")
    extra_mmas = TIMED_LENGTHS[1] - TIMED_LENGTHS[0]
    one_pass = [idle for n, passes, idle in misses if (n, passes) == (8, 1)]
    assert not one_pass or one_pass[0] <= extra_mmas, f"above one idle cycle per MMA: {text}"
    assert not misses, f"idle array cycles (N, passes, idle) {misses}"
