from pathlib import Path

import numpy as np
import cocotb

import stimulus as st
from env import Env, MemoryTiming, watchdog
from model import commands as cm
from tb_formats_staging import (CHAIN_PASSES, CHAIN_WIDTHS, FULL_BUILD, SLICES, Operand,
                                Staging, chain_rate_verdict, dependent_chain_rate,
                                dependent_chain_sweep, exact_operand, gated_retire_time, mma,
                                random_operand, read_region, run_stream, store_region)

OUT_BASE = 0x7000_0000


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


# END TO END
async def format_jobs(dut, a_fmt, b_fmt, seed):
    """LOAD, chained MMAs and raw STORE_ACC of one format pair, on both accumulator tiles.

    Job 1 (tile 0) has random codes with specials and three chained MMAs. Job 2 (tile 1)
    has exact values and two chained MMAs, and is also checked against NumPy. Job 3 runs
    job 1's operands again on job 1's region with C from the accumulator, after job 1's
    store has read it.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 40), r_stall=0.1, w_stall=0.1))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    k = 4 * SLICES[a_fmt]
    n_random, n_exact = 32, 16
    integer = a_fmt == "int8"

    staging = Staging(env.initial, 0x1000_0000)
    a_random = random_operand(rng, a_fmt, 64, k, specials=True).stage(staging)
    b_random = random_operand(rng, b_fmt, n_random, k, specials=True).stage(staging)
    a_exact = exact_operand(rng, a_fmt, 64, k).stage(staging)
    b_exact = exact_operand(rng, b_fmt, n_exact, k).stage(staging)
    loaded = staging.finish(builder)
    mma_bars = [builder.barrier(1, qsel=cm.Q_MMA) for _ in range(3)]
    first_stored = builder.barrier(1, qsel=cm.Q_STORE)

    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    for index in range(3):
        command = mma(a_random, b_random, n_random, tile=0, col_block=3, c_zero=index == 0)
        builder.add(command.arrive(mma_bars[0]) if index == 2 else command)
    for index in range(2):
        command = mma(a_exact, b_exact, n_exact, tile=1, col_block=32 - n_exact // 8,
                      c_zero=index == 0)
        builder.add(command.arrive(mma_bars[1]) if index == 1 else command)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(first_stored, 0))
    builder.add(mma(a_random, b_random, n_random, tile=0, col_block=3, c_zero=False)
                .arrive(mma_bars[2]))

    outputs = [OUT_BASE, OUT_BASE + 0x10_0000, OUT_BASE + 0x20_0000]
    store_region(builder, 0, outputs[0], 0, 3, n_random, integer, wait=(mma_bars[0], 0),
                 arrive=first_stored)
    store_region(builder, 1, outputs[1], 1, 32 - n_exact // 8, n_exact, integer,
                 wait=(mma_bars[1], 0))
    store_region(builder, 2, outputs[2], 0, 3, n_random, integer, wait=(mma_bars[2], 0))

    model = begin(env)
    await run_stream(env, builder.stream, 80000)
    assert model.error_history == []

    # independent check: exact inputs make every partial sum exact
    expected = 2 * (a_exact.values() @ b_exact.values().T)
    seen = read_region(env.memory, outputs[1], n_exact, np.int32 if integer else np.float32)
    assert np.array_equal(seen.astype(np.float64), expected), "float64 matmul disagrees"


@cocotb.test()
async def format_fp16(dut):
    await format_jobs(dut, "fp16", "fp16", 29)


@cocotb.test()
async def format_bf16(dut):
    await format_jobs(dut, "bf16", "bf16", 30)


@cocotb.test()
async def format_tf32(dut):
    await format_jobs(dut, "tf32", "tf32", 31)


@cocotb.test()
async def format_e4m3(dut):
    await format_jobs(dut, "e4m3", "e4m3", 32)


@cocotb.test()
async def format_e5m2(dut):
    await format_jobs(dut, "e5m2", "e5m2", 33)


@cocotb.test()
async def format_e4m3_e5m2(dut):
    await format_jobs(dut, "e4m3", "e5m2", 34)


@cocotb.test()
async def format_e5m2_e4m3(dut):
    await format_jobs(dut, "e5m2", "e4m3", 35)


@cocotb.test()
async def format_int8(dut):
    await format_jobs(dut, "int8", "int8", 36)


@cocotb.test()
async def format_fp4(dut):
    await format_jobs(dut, "fp4", "fp4", 37)


# ARRAY STEP RATE
RATE_ROW_BYTES = 320
RATE_N = 128
RATE_PASSES = (2, 10)


async def step_rate(dut, a_fmt, b_fmt, seed):
    """One array step per cycle over a long MMA, measured at the ports.

    MMAs of N = 128 over 2 and 10 K-slices each wait on a gate barrier. The time from the
    acceptance of the NOP that opens the gate to irq_o (the MMA retiring with its irq flag)
    is taken for both, and the difference must equal the 1,024 extra steps. Dispatch,
    operand fetch and pipeline latency are the same in both runs and cancel.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 20)))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    width = 4 if a_fmt == "fp4" else {"tf32": 32, "fp16": 16, "bf16": 16}.get(a_fmt, 8)
    k = RATE_ROW_BYTES * 8 // width
    staging = Staging(env.initial, 0x2000_0000)
    a = random_operand(rng, a_fmt, 64, k).stage(staging)
    b = random_operand(rng, b_fmt, RATE_N, k).stage(staging)
    loaded = staging.finish(builder)
    gates = [builder.barrier(1) for _ in RATE_PASSES]
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)
    model = begin(env)

    async def body():
        await env.send(builder.stream)
        await env.wait_retired(model.retired_counts())
        times = []
        for gate, passes in zip(gates, RATE_PASSES):
            command = mma(a, b, RATE_N, tile=passes % 2, k=passes * SLICES[a_fmt])
            command.wait(gate, 0).irq = True
            times.append(await gated_retire_time(env, gate, [command]))
            await env.wait_retired(model.retired_counts())
        store_builder = st.Builder(next_bar=len(gates) + 1)
        store_region(store_builder, 0, OUT_BASE, 0, 0, RATE_N, a_fmt == "int8")
        await env.send(store_builder.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
        return times
    times = await watchdog(body(), 60000)

    steps = (RATE_PASSES[1] - RATE_PASSES[0]) * RATE_N
    extra = times[1] - times[0]
    text = (f"{a_fmt} x {b_fmt}: MMA N = {RATE_N} over {RATE_PASSES[0]} and {RATE_PASSES[1]} "
            f"K-slices retires {times[0]} and {times[1]} cycles after its gate opens, "
            f"{extra} cycles for {steps} extra array steps")
    dut._log.info(text)
    report(f"step_rate_{a_fmt}_{b_fmt}", text)
    assert model.error_history == []
    assert extra <= steps, f"{extra - steps} idle array cycles in {steps} steps"


@cocotb.test()
async def step_rate_fp16(dut):
    await step_rate(dut, "fp16", "fp16", 41)


@cocotb.test()
async def step_rate_bf16(dut):
    await step_rate(dut, "bf16", "bf16", 42)


@cocotb.test()
async def step_rate_tf32(dut):
    await step_rate(dut, "tf32", "tf32", 43)


@cocotb.test()
async def step_rate_e4m3(dut):
    await step_rate(dut, "e4m3", "e4m3", 44)


@cocotb.test()
async def step_rate_e5m2(dut):
    await step_rate(dut, "e5m2", "e5m2", 45)


@cocotb.test()
async def step_rate_e4m3_e5m2(dut):
    await step_rate(dut, "e4m3", "e5m2", 46)


@cocotb.test()
async def step_rate_int8(dut):
    await step_rate(dut, "int8", "int8", 47)


@cocotb.test()
async def step_rate_fp4(dut):
    await step_rate(dut, "fp4", "fp4", 48)


# CHAINED K = 16 MMAS
CHAIN_LENGTHS = (8, 24)


@cocotb.test()
async def chained_k16_n8_fp16(dut):
    """Chains of 8 and 24 dependent K = 16, N = 8 FP16 MMAs on one accumulator block.

    Each chain waits on a gate with all its MMAs already queued. The 16 extra MMAs of the
    longer chain must take at most 16 * (8 + 1) cycles: 8 steps each and at most one idle
    array cycle between MMAs.
    """
    env = await start(dut, 49, MemoryTiming(read_latency=(4, 20)))
    rng = np.random.default_rng(49)
    builder = st.Builder()
    staging = Staging(env.initial, 0x3000_0000)
    a = Operand("fp16", st.float_codes(rng, cm.FMT_FP16, (64, 16))).stage(staging)
    b = Operand("fp16", st.float_codes(rng, cm.FMT_FP16, (8, 16))).stage(staging)
    loaded = staging.finish(builder)
    gates = [builder.barrier(1) for _ in CHAIN_LENGTHS]
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)
    model = begin(env)

    async def body():
        await env.send(builder.stream)
        await env.wait_retired(model.retired_counts())
        times = []
        for gate, length in zip(gates, CHAIN_LENGTHS):
            chain = [mma(a, b, 8, tile=1, col_block=17, c_zero=index == 0)
                     for index in range(length)]
            chain[0].wait(gate, 0)
            chain[-1].irq = True
            times.append(await gated_retire_time(env, gate, chain))
            await env.wait_retired(model.retired_counts())
        store_builder = st.Builder(next_bar=len(gates) + 1)
        store_region(store_builder, 0, OUT_BASE, 1, 17, 8)
        await env.send(store_builder.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
        return times
    times = await watchdog(body(), 20000)

    extra_mmas = CHAIN_LENGTHS[1] - CHAIN_LENGTHS[0]
    extra = times[1] - times[0]
    idle = extra - 8 * extra_mmas
    text = (f"chained K = 16, N = 8 FP16 MMAs: {CHAIN_LENGTHS[0]} retire {times[0]} and "
            f"{CHAIN_LENGTHS[1]} retire {times[1]} cycles after the gate opens, "
            f"{extra / extra_mmas:.2f} cycles per MMA, {idle} idle array cycles over "
            f"{extra_mmas} MMAs")
    dut._log.info(text)
    report("chained_k16_n8_fp16", text)
    assert idle <= extra_mmas, text


# DEPENDENT CHAINS
async def chain_start(dut, fmt, seed):
    """Operands of K up to four passes and B of 24 rows in tile memory, and a gate barrier."""
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 20)))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    k = CHAIN_PASSES[-1] * SLICES[fmt]
    staging = Staging(env.initial, 0x3000_0000)
    a = random_operand(rng, fmt, 64, k).stage(staging)
    b = random_operand(rng, fmt, max(CHAIN_WIDTHS), k).stage(staging)
    loaded = staging.finish(builder)
    gate = builder.barrier(1)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)
    begin(env)
    await env.send(builder.stream)
    await env.wait_retired(env.model.retired_counts())

    def make_mma(n, tile, col_block, c_zero, passes):
        return mma(a, b, n, tile, col_block, c_zero, k=passes * SLICES[fmt])
    return env, builder, gate, make_mma


async def chain_sweep(dut, fmt, seed):
    env, builder, gate, make_mma = await chain_start(dut, fmt, seed)
    await watchdog(dependent_chain_sweep(env, make_mma, fmt == "int8", builder, gate), 200000)


async def chain_rate(dut, fmt, seed, name):
    """Dependent chains of every N and pass count at one array step per cycle, and the
    one-pass N = 8 chain (K = 16 in FP16) within the target of one idle cycle per MMA."""
    env, builder, gate, make_mma = await chain_start(dut, fmt, seed)
    lines, misses = await watchdog(dependent_chain_rate(env, make_mma, fmt == "int8", builder,
                                                        gate), 200000)
    chain_rate_verdict(dut, name, fmt, lines, misses)


@cocotb.test()
async def chain_sweep_fp16(dut):
    await chain_sweep(dut, "fp16", 51)


@cocotb.test()
async def chain_sweep_e4m3(dut):
    await chain_sweep(dut, "e4m3", 52)


@cocotb.test()
async def chain_sweep_int8(dut):
    await chain_sweep(dut, "int8", 53)


@cocotb.test()
async def chain_rate_fp16(dut):
    await chain_rate(dut, "fp16", 54, "chain_rate_fp16")


@cocotb.test()
async def chain_rate_e4m3(dut):
    await chain_rate(dut, "e4m3", 55, "chain_rate_e4m3")


@cocotb.test()
async def chain_rate_int8(dut):
    await chain_rate(dut, "int8", 56, "chain_rate_int8")


# RANDOM STREAMS
PAIRS = [("fp16", "fp16"), ("bf16", "bf16"), ("tf32", "tf32"), ("e4m3", "e4m3"),
         ("e5m2", "e5m2"), ("e4m3", "e5m2"), ("e5m2", "e4m3"), ("int8", "int8"), ("fp4", "fp4")]
OUT_FORMATS = [cm.OUT_RAW, cm.OUT_FP32, cm.OUT_FP16, cm.OUT_BF16, cm.OUT_E4M3, cm.OUT_E5M2]
OUT_ESIZE = {cm.OUT_RAW: cm.ESZ_4, cm.OUT_FP32: cm.ESZ_4, cm.OUT_FP16: cm.ESZ_2,
             cm.OUT_BF16: cm.ESZ_2, cm.OUT_E4M3: cm.ESZ_1, cm.OUT_E5M2: cm.ESZ_1}


async def random_stream(dut, seed, jobs=7, built_only=False):
    """Random jobs of every format pair, one after another under random latency and
    backpressure. A job loads its operands once the previous job's store has read the
    accumulator, runs one to three chained MMAs (the first taking C from the accumulator
    at times), and stores the region through a random epilogue with a random edge and the
    absolute maximum. With built_only, only FP16 and BF16 jobs with raw stores are drawn."""
    timing = MemoryTiming(read_latency=(4, 120), write_latency=(4, 80), r_stall=0.2,
                          w_stall=0.2, b_stall=0.2, ar_stall=0.1, aw_stall=0.1)
    env = await start(dut, seed, timing)
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    builder.store_tensor(7, cm.ESZ_4, OUT_BASE + 0x800_0000, [64, 1, 1, 1], [0, 0, 0])
    previous = None
    written = set()  # (tile, column block) holding words of an earlier job
    for number in range(jobs):
        a_fmt, b_fmt = PAIRS[rng.integers(2 if built_only else len(PAIRS))]
        k = int(rng.integers(1, 7)) * SLICES[a_fmt]
        n = 8 * int(rng.integers(1, 33))
        col_block = int(rng.integers(0, 33 - n // 8))
        tile = int(rng.integers(2))
        blocks = {(tile, block) for block in range(col_block, col_block + n // 8)}
        c_from_acc = blocks <= written and a_fmt != "int8" and rng.random() < 0.5
        written |= blocks

        staging = Staging(env.initial, 0x1000_0000 + number * 0x100_0000)
        a = random_operand(rng, a_fmt, 64, k, specials=rng.random() < 0.3).stage(staging)
        b = random_operand(rng, b_fmt, n, k, specials=rng.random() < 0.3).stage(staging)
        loaded = staging.finish(builder, wait=previous)
        done = builder.barrier(1, qsel=cm.Q_MMA)
        stored = builder.barrier(1, qsel=cm.Q_STORE)
        builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
        chain = int(rng.integers(1, 4))
        for index in range(chain):
            command = mma(a, b, n, tile, col_block, c_zero=index == 0 and not c_from_acc)
            builder.add(command.arrive(done) if index == chain - 1 else command)

        out_fmt = OUT_FORMATS[0 if built_only else rng.integers(len(OUT_FORMATS))]
        arithmetic = out_fmt != cm.OUT_RAW
        columns, rows = int(rng.integers(n // 2, n + 9)), int(rng.integers(40, 70))
        esize = OUT_ESIZE[out_fmt]
        row_stride = -(-columns * cm.ESIZE_BYTES[esize] // 16) * 16
        builder.store_tensor(number % 7, esize, OUT_BASE + number * 0x10_0000,
                             [columns, rows, 1, 1], [row_stride, row_stride * rows,
                                                     row_stride * rows])
        vectors = {}
        if arithmetic:
            vector_staging = Staging(env.initial, 0x2000_0000 + number * 0x10_0000,
                                     first_chunk=12288)
            for name in ("scale", "bias"):
                words = (rng.uniform(-2, 2, n) * np.exp2(rng.integers(-8, 8, n)))
                vectors[name] = vector_staging.vector(words.astype(np.float32).view(np.uint32))
            vector_staging.finish(builder, wait=previous)
            builder.add(cm.Nop(qsel=cm.Q_STORE).wait(builder.next_bar - 1, 0))
        command = cm.StoreAcc(tensor=number % 7, start=[int(rng.integers(-4, 5)),
                                                        int(rng.integers(-4, 5)), 0, 0],
                              tile=tile, col_block=col_block, n=n, out_fmt=out_fmt,
                              relu=arithmetic and rng.random() < 0.5,
                              scale_en=arithmetic and rng.random() < 0.7,
                              bias_en=arithmetic and rng.random() < 0.7,
                              scale_base=vectors.get("scale", 0), bias_base=vectors.get("bias", 0),
                              acc_int=a_fmt == "int8", amax_en=not built_only, amax_tensor=7,
                              amax_start=[number, 0, 0, 0])
        builder.add(command.wait(done, 0).arrive(stored))
        previous = (stored, 0)
        if a_fmt == "int8":
            # INT32 words would be read as FP32 by a later job's C
            written -= blocks
    begin(env)
    await run_stream(env, builder.stream, 400000)
    assert env.model.error_history == []


@cocotb.test()
async def formats_random_stream_built(dut):
    await random_stream(dut, 70, built_only=True)


@cocotb.test()
async def formats_random_stream_seed_71(dut):
    await random_stream(dut, 71)


@cocotb.test()
async def formats_random_stream_seed_72(dut):
    await random_stream(dut, 72)
