from pathlib import Path

import numpy as np
import cocotb

import stimulus as st
from env import Env, MemoryTiming, watchdog
from model import commands as cm
from model import stimulus as operands
from tb_formats_staging import (CHAIN_PASSES, CHAIN_WIDTHS, FORMAT_CODES, FULL_BUILD, SLICES,
                                Operand, Staging, chain_rate_verdict, dependent_chain_rate,
                                dependent_chain_sweep, exact_operand, gated_retire_time,
                                random_operand, read_region, run_stream, store_region)

OUT_BASE = 0x7000_0000
SPARSE_SLICES = {fmt: 2 * size for fmt, size in SLICES.items()}


async def start(dut, seed, timing=None):
    env = Env(dut, seed=seed, timing=timing, features=FULL_BUILD)
    await env.start()
    return env


def begin(env):
    env.memory.pages.clear()
    env.memory.pages.update(env.initial.copy().pages)
    return env.new_model()


def report(name, text):
    Path(f"{name}.txt").write_text(text + "\n")


# SPARSE OPERANDS
class SparseOperand(Operand):
    """A 2:4 sparse A: K/2 stored codes per row, their positions and FP4 scales of logical K."""

    def __init__(self, fmt, codes, positions, scales=None):
        super().__init__(fmt, codes, scales)
        self.positions = np.asarray(positions, dtype=np.int64)
        self.meta_desc = None

    def stage(self, staging):
        self.desc = staging.operand(self.fmt, self.codes)
        self.meta_desc = staging.place(operands.meta_bytes(self.positions), scales=True)
        if self.scales is not None:
            self.scale_desc = staging.scales(self.scales)
        return self

    def values(self):
        dense = operands.dense_from_sparse(self.codes, self.positions)
        values = operands.codes_to_values(self.fmt, dense)
        if self.scales is not None:
            values = values * np.exp2(np.repeat(np.asarray(self.scales), 32, axis=1) - 127.0)
        return values


def random_sparse(rng, fmt, k, specials=False):
    base = random_operand(rng, fmt, 64, k // 2, specials=specials)
    scales = None
    if fmt == "fp4":
        scales = rng.integers(120, 134, (64, k // 32))
        if specials:
            scales[32, 0] = 0xFF
    return SparseOperand(fmt, base.codes, operands.sparse_positions(rng, 64, k), scales)


def exact_sparse(rng, fmt, k):
    base = exact_operand(rng, fmt, 64, k // 2)
    scales = rng.integers(126, 129, (64, k // 32)) if fmt == "fp4" else None
    return SparseOperand(fmt, base.codes, operands.sparse_positions(rng, 64, k), scales)


def sparse_mma(a, b, n, tile=0, col_block=0, c_zero=True, k=None):
    return cm.Mma(a_fmt=FORMAT_CODES[a.fmt], b_fmt=FORMAT_CODES[b.fmt],
                  k=k or b.codes.shape[1], n=n, col_block=col_block, tile=tile, c_zero=c_zero,
                  sparse=True, a=a.desc, b=b.desc, meta=a.meta_desc, scale_a=a.scale_desc,
                  scale_b=b.scale_desc)


# END TO END
# N and passes of the random job, spread over the legal range across the formats
SHAPES = {
    ("fp16", "fp16"): (256, 1),
    ("bf16", "bf16"): (8, 5),
    ("tf32", "tf32"): (64, 3),
    ("e4m3", "e4m3"): (128, 2),
    ("e5m2", "e5m2"): (40, 4),
    ("e4m3", "e5m2"): (200, 1),
    ("e5m2", "e4m3"): (16, 3),
    ("int8", "int8"): (96, 2),
    ("fp4", "fp4"): (248, 2),
}


async def sparse_jobs(dut, a_fmt, b_fmt, seed):
    """LOAD, chained sparse MMAs and raw STORE_ACC of one format pair, on both tiles.

    Job 1 (tile 0) has random codes with specials and three chained MMAs. Job 2 (tile 1)
    has exact values and two chained MMAs, and is also checked against NumPy with A expanded
    to dense. Job 3 runs job 1's operands again on its region with C from the accumulator,
    after job 1's store has read it.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 40), r_stall=0.1, w_stall=0.1))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    n_random, passes = SHAPES[(a_fmt, b_fmt)]
    k_random = passes * SPARSE_SLICES[a_fmt]
    k_exact, n_exact = 2 * SPARSE_SLICES[a_fmt], 16
    col_block = (256 - n_random) // 16
    integer = a_fmt == "int8"

    staging = Staging(env.initial, 0x1000_0000)
    a_random = random_sparse(rng, a_fmt, k_random, specials=True).stage(staging)
    b_random = random_operand(rng, b_fmt, n_random, k_random, specials=True).stage(staging)
    a_exact = exact_sparse(rng, a_fmt, k_exact).stage(staging)
    b_exact = exact_operand(rng, b_fmt, n_exact, k_exact).stage(staging)
    loaded = staging.finish(builder)
    mma_bars = [builder.barrier(1, qsel=cm.Q_MMA) for _ in range(3)]
    first_stored = builder.barrier(1, qsel=cm.Q_STORE)

    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    for index in range(3):
        command = sparse_mma(a_random, b_random, n_random, tile=0, col_block=col_block,
                             c_zero=index == 0)
        builder.add(command.arrive(mma_bars[0]) if index == 2 else command)
    for index in range(2):
        command = sparse_mma(a_exact, b_exact, n_exact, tile=1, col_block=32 - n_exact // 8,
                             c_zero=index == 0)
        builder.add(command.arrive(mma_bars[1]) if index == 1 else command)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(first_stored, 0))
    builder.add(sparse_mma(a_random, b_random, n_random, tile=0, col_block=col_block,
                           c_zero=False).arrive(mma_bars[2]))

    outputs = [OUT_BASE, OUT_BASE + 0x10_0000, OUT_BASE + 0x20_0000]
    store_region(builder, 0, outputs[0], 0, col_block, n_random, integer,
                 wait=(mma_bars[0], 0), arrive=first_stored)
    store_region(builder, 1, outputs[1], 1, 32 - n_exact // 8, n_exact, integer,
                 wait=(mma_bars[1], 0))
    store_region(builder, 2, outputs[2], 0, col_block, n_random, integer,
                 wait=(mma_bars[2], 0))

    model = begin(env)
    await run_stream(env, builder.stream, 120000)
    assert model.error_history == []

    # independent check: exact inputs make every partial sum exact
    expected = 2 * (a_exact.values() @ b_exact.values().T)
    seen = read_region(env.memory, outputs[1], n_exact, np.int32 if integer else np.float32)
    assert np.array_equal(seen.astype(np.float64), expected), "float64 matmul disagrees"


@cocotb.test()
async def sparse_fp16(dut):
    await sparse_jobs(dut, "fp16", "fp16", 129)


@cocotb.test()
async def sparse_bf16(dut):
    await sparse_jobs(dut, "bf16", "bf16", 130)


@cocotb.test()
async def sparse_tf32(dut):
    await sparse_jobs(dut, "tf32", "tf32", 131)


@cocotb.test()
async def sparse_e4m3(dut):
    await sparse_jobs(dut, "e4m3", "e4m3", 132)


@cocotb.test()
async def sparse_e5m2(dut):
    await sparse_jobs(dut, "e5m2", "e5m2", 133)


@cocotb.test()
async def sparse_e4m3_e5m2(dut):
    await sparse_jobs(dut, "e4m3", "e5m2", 134)


@cocotb.test()
async def sparse_e5m2_e4m3(dut):
    await sparse_jobs(dut, "e5m2", "e4m3", 135)


@cocotb.test()
async def sparse_int8(dut):
    await sparse_jobs(dut, "int8", "int8", 136)


@cocotb.test()
async def sparse_fp4(dut):
    await sparse_jobs(dut, "fp4", "fp4", 137)


# ARRAY STEP RATE
# passes of the short and the long MMA at each N
RATE_PASSES = {8: (2, 18), 256: (2, 6)}


async def sparse_step_rate(dut, fmt, n, seed):
    """One array step per cycle over a long sparse MMA, measured at the ports.

    Two MMAs over a few and many passes each wait on a gate barrier. The time from the
    acceptance of the NOP that opens the gate to irq_o is taken for both, and the
    difference must not exceed the extra steps (N per pass). Dispatch, operand fetch and
    pipeline latency are the same in both runs and cancel.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 20)))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    passes = RATE_PASSES[n]
    k = passes[1] * SPARSE_SLICES[fmt]
    staging = Staging(env.initial, 0x2000_0000)
    a = random_sparse(rng, fmt, k).stage(staging)
    b = random_operand(rng, fmt, n, k).stage(staging)
    loaded = staging.finish(builder)
    gates = [builder.barrier(1) for _ in passes]
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)
    model = begin(env)

    async def body():
        await env.send(builder.stream)
        await env.wait_retired(model.retired_counts())
        times = []
        for gate, count in zip(gates, passes):
            command = sparse_mma(a, b, n, tile=count % 2, k=count * SPARSE_SLICES[fmt])
            command.wait(gate, 0).irq = True
            times.append(await gated_retire_time(env, gate, [command]))
            await env.wait_retired(model.retired_counts())
        store_builder = st.Builder(next_bar=len(gates) + 1)
        store_region(store_builder, 0, OUT_BASE, 0, 0, n)
        await env.send(store_builder.stream)
        await env.wait_retired(model.retired_counts())
        return times
    times = await watchdog(body(), 60000)

    steps = (passes[1] - passes[0]) * n
    extra = times[1] - times[0]
    text = (f"sparse {fmt}: MMA N = {n} over {passes[0]} and {passes[1]} passes retires "
            f"{times[0]} and {times[1]} cycles after its gate opens, {extra} cycles for "
            f"{steps} extra array steps")
    dut._log.info(text)
    report(f"sparse_step_rate_{fmt}_n{n}", text)
    await env.scoreboard()
    assert model.error_history == []
    assert extra <= steps, f"{extra - steps} idle array cycles in {steps} steps"


@cocotb.test()
async def sparse_step_rate_fp16_n8(dut):
    await sparse_step_rate(dut, "fp16", 8, 141)


@cocotb.test()
async def sparse_step_rate_fp16_n256(dut):
    await sparse_step_rate(dut, "fp16", 256, 142)


@cocotb.test()
async def sparse_step_rate_fp4_n8(dut):
    await sparse_step_rate(dut, "fp4", 8, 143)


@cocotb.test()
async def sparse_step_rate_fp4_n256(dut):
    await sparse_step_rate(dut, "fp4", 256, 144)


# DEPENDENT CHAINS
async def sparse_chain_start(dut, fmt, seed):
    """Sparse A and B of K up to four passes, B of 24 rows, and a gate barrier."""
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 20)))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    k = CHAIN_PASSES[-1] * SPARSE_SLICES[fmt]
    staging = Staging(env.initial, 0x3000_0000)
    a = random_sparse(rng, fmt, k).stage(staging)
    b = random_operand(rng, fmt, max(CHAIN_WIDTHS), k).stage(staging)
    loaded = staging.finish(builder)
    gate = builder.barrier(1)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)
    begin(env)
    await env.send(builder.stream)
    await env.wait_retired(env.model.retired_counts())

    def make_mma(n, tile, col_block, c_zero, passes):
        return sparse_mma(a, b, n, tile, col_block, c_zero, k=passes * SPARSE_SLICES[fmt])
    return env, builder, gate, make_mma


@cocotb.test()
async def sparse_chain_sweep_fp16(dut):
    env, builder, gate, make_mma = await sparse_chain_start(dut, "fp16", 145)
    await watchdog(dependent_chain_sweep(env, make_mma, False, builder, gate), 200000)


@cocotb.test()
async def sparse_chain_rate_fp16(dut):
    """Sparse FP16 chains of every N and pass count at one array step per cycle, and the
    one-pass N = 8 chain within the target of one idle cycle per MMA."""
    env, builder, gate, make_mma = await sparse_chain_start(dut, "fp16", 146)
    lines, misses = await watchdog(dependent_chain_rate(env, make_mma, False, builder, gate),
                                   200000)
    chain_rate_verdict(dut, "sparse_chain_rate_fp16", "sparse fp16", lines, misses)


# DUPLICATE INDEX
async def duplicate_index(dut, seed, duplicates, c_zero, detail):
    """A sparse MMA with duplicate indices on a region that an earlier MMA wrote.

    The faulting MMA leaves the blocks issued before its first faulting step written and
    the rest as they were after the earlier passes, and the MMA queued behind it writes
    nothing. The region is stored once the MMA queue has halted.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 40)))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    k, n, tile, col_block = 4 * SPARSE_SLICES["fp16"], 24, 1, 5
    staging = Staging(env.initial, 0x3000_0000)
    clean = random_sparse(rng, "fp16", k)
    positions = clean.positions.copy()
    for row, group in duplicates:
        positions[row, 2 * group + 1] = positions[row, 2 * group]
    faulty = SparseOperand("fp16", clean.codes, positions)
    clean.stage(staging)
    faulty.stage(staging)
    b = random_operand(rng, "fp16", n, k).stage(staging)
    loaded = staging.finish(builder)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.add(sparse_mma(clean, b, n, tile, col_block))
    builder.add(sparse_mma(faulty, b, n, tile, col_block, c_zero=c_zero))
    builder.add(sparse_mma(clean, b, n, tile, col_block, c_zero=False))
    model = begin(env)

    async def body():
        await env.send(builder.stream)
        await env.wait_halted(cm.Q_MMA)
        store_builder = st.Builder(next_bar=builder.next_bar)
        store_region(store_builder, 0, OUT_BASE, tile, col_block, n)
        await env.send(store_builder.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
    await watchdog(body(), 60000)

    assert [(record.err, record.detail) for record in model.error_history] == [
        (cm.ERR_SPARSE_IDX, detail)]
    assert [item.status for item in model.retirements[cm.Q_MMA]] == [
        "done", "done", "fault", "cancel"]


@cocotb.test()
async def sparse_duplicate_second_pass(dut):
    # pass 1 holds the first duplicates, row 20 is the lowest and group 11 its lowest there
    await duplicate_index(dut, 161, [(40, 8), (20, 12), (20, 11), (3, 17)], False,
                          (20 << 16) | 11)


@cocotb.test()
async def sparse_duplicate_first_pass_c_zero(dut):
    await duplicate_index(dut, 162, [(17, 5), (60, 2)], True, (17 << 16) | 5)


# RANDOM STREAMS
PAIRS = list(SHAPES)


async def sparse_random_stream(dut, seed, jobs=8):
    """Random sparse jobs of every format pair under random latency and backpressure.

    A job loads its operands once the previous job's store has read the accumulator, runs
    one to three chained sparse MMAs (the first taking C from the accumulator at times),
    and stores the region raw.
    """
    timing = MemoryTiming(read_latency=(4, 120), write_latency=(4, 80), r_stall=0.2,
                          w_stall=0.2, b_stall=0.2, ar_stall=0.1, aw_stall=0.1)
    env = await start(dut, seed, timing)
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    previous = None
    written = set()  # (tile, column block) holding FP32 words of an earlier job
    for number in range(jobs):
        a_fmt, b_fmt = PAIRS[rng.integers(len(PAIRS))]
        k = int(rng.integers(1, 5)) * SPARSE_SLICES[a_fmt]
        n = 8 * int(rng.integers(1, 33))
        col_block = int(rng.integers(0, 33 - n // 8))
        tile = int(rng.integers(2))
        blocks = {(tile, block) for block in range(col_block, col_block + n // 8)}
        c_from_acc = blocks <= written and a_fmt != "int8" and rng.random() < 0.5
        written |= blocks

        staging = Staging(env.initial, 0x1000_0000 + number * 0x100_0000)
        a = random_sparse(rng, a_fmt, k, specials=rng.random() < 0.3).stage(staging)
        b = random_operand(rng, b_fmt, n, k, specials=rng.random() < 0.3).stage(staging)
        loaded = staging.finish(builder, wait=previous)
        done = builder.barrier(1, qsel=cm.Q_MMA)
        stored = builder.barrier(1, qsel=cm.Q_STORE)
        builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
        chain = int(rng.integers(1, 4))
        for index in range(chain):
            command = sparse_mma(a, b, n, tile, col_block,
                                 c_zero=index == 0 and not c_from_acc)
            builder.add(command.arrive(done) if index == chain - 1 else command)
        address = OUT_BASE + number * 0x10_0000
        store_region(builder, number % 8, address, tile, col_block, n, a_fmt == "int8",
                     wait=(done, 0), arrive=stored)
        previous = (stored, 0)
        if a_fmt == "int8":
            # INT32 words would be read as FP32 by a later job's C
            written -= blocks
    begin(env)
    await run_stream(env, builder.stream, 400000)
    assert env.model.error_history == []


@cocotb.test()
async def sparse_random_stream_seed_151(dut):
    await sparse_random_stream(dut, 151)


@cocotb.test()
async def sparse_random_stream_seed_152(dut):
    await sparse_random_stream(dut, 152)
