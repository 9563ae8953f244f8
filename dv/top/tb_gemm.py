from pathlib import Path

import numpy as np
import cocotb
from cocotb.triggers import RisingEdge

import stimulus as st
from env import Env, MemoryTiming, watchdog
from model import commands as cm
from model import stimulus as operands
from tb_formats_staging import FULL_BUILD, check_no_new_faults

FP16 = cm.FMT_FP16
E4M3 = cm.FMT_E4M3
SIZE = 256
TILE_ROWS = 64
PEAK_MACS = {FP16: 1024, E4M3: 2048}
ELEMENT_BYTES = {FP16: 2, E4M3: 1}
ESIZE = {1: cm.ESZ_1, 2: cm.ESZ_2, 4: cm.ESZ_4}
OUT_BYTES = {cm.OUT_RAW: 4, cm.OUT_FP16: 2}
TARGETS = {FP16: 0.85, E4M3: 0.80}
LATENCY = 160


def input_codes(rng, fmt, shape, narrow=False):
    """Random inputs; narrow keeps every sum of 256 products inside the FP16 range."""
    if fmt == FP16:
        return st.float_codes(rng, FP16, shape, exp_high=3 if narrow else 6)
    values = rng.uniform(1, 2, shape) * np.exp2(rng.integers(-4, 3, shape))
    values *= np.where(rng.random(shape) < 0.5, -1, 1)
    return operands.values_to_codes("e4m3", values).astype(np.uint8)


def input_values(fmt, codes):
    if fmt == FP16:
        return st.codes_to_float(FP16, codes)
    return operands.codes_to_values("e4m3", codes)


def gemm_stream(builder, memory, rng, fmt=FP16, out_fmt=cm.OUT_RAW):
    """Plain row-major A (M x K) and B (N x K); B resident, A double-buffered.

    The first output tile runs as four N = 64 MMAs, so the array starts once A's tile and
    the first 64 rows of B are in. The last tile is split in column halves so that the
    store of the first half overlaps the second half's MMA.
    """
    a_address, b_address, d_address = 0x1_0000_0000, 0x1_0020_0000, 0x1_0040_0000
    narrow = out_fmt != cm.OUT_RAW
    a_codes = input_codes(rng, fmt, (SIZE, SIZE), narrow)
    b_codes = input_codes(rng, fmt, (SIZE, SIZE), narrow)
    element = ELEMENT_BYTES[fmt]
    row_bytes = SIZE * element
    st.write_rows(memory, a_address, a_codes, row_bytes)
    st.write_rows(memory, b_address, b_codes, row_bytes)
    stride, swizzle = st.operand_stride(SIZE, element)
    part_bytes = TILE_ROWS * row_bytes
    b_base = 0
    a_bases = [SIZE * stride, SIZE * stride + TILE_ROWS * stride]
    out_element = OUT_BYTES[out_fmt]

    b_bars = [builder.barrier(1, part_bytes) for _ in range(4)]
    a_full = [builder.barrier(1, part_bytes) for _ in range(2)]
    mma_done = [builder.barrier(1, qsel=cm.Q_MMA) for _ in range(2)]
    half_done = builder.barrier(1, qsel=cm.Q_MMA)
    stored = [builder.barrier(1, qsel=cm.Q_STORE) for _ in range(2)]
    builder.load_tensor(0, ESIZE[element], b_address, [SIZE, SIZE, 1, 1],
                        [row_bytes, row_bytes * SIZE, row_bytes * SIZE])
    builder.load_tensor(1, ESIZE[element], a_address, [SIZE, SIZE, 1, 1],
                        [row_bytes, row_bytes * SIZE, row_bytes * SIZE])
    out_row = SIZE * out_element
    builder.store_tensor(0, ESIZE[out_element], d_address, [SIZE, SIZE, 1, 1],
                         [out_row, out_row * SIZE, out_row * SIZE])
    builder.sync(idle=True)
    first = len(builder.stream)

    def a_load(tile):
        load = cm.Load(tensor=1, start=[0, tile * TILE_ROWS, 0, 0], size=[SIZE, TILE_ROWS, 1, 1],
                       tmem=cm.TmemDesc(a_bases[tile % 2], stride, swizzle))
        load.arrive(a_full[tile % 2])
        if tile >= 2:
            load.wait(mma_done[tile % 2], 0)
        return load

    # loads: A0, B in four parts, A1, then A2 and A3 once their buffer is free
    builder.add(a_load(0))
    for part in range(4):
        builder.add(cm.Load(tensor=0, start=[0, part * TILE_ROWS, 0, 0],
                            size=[SIZE, TILE_ROWS, 1, 1],
                            tmem=cm.TmemDesc(b_base + part * TILE_ROWS * stride, stride,
                                             swizzle)).arrive(b_bars[part]))
    builder.add(a_load(1), a_load(2), a_load(3))

    def gemm_mma(tile, n, col_block, b_row):
        return cm.Mma(a_fmt=fmt, b_fmt=fmt, k=SIZE, n=n, col_block=col_block, tile=tile % 2,
                      c_zero=True, a=cm.TmemDesc(a_bases[tile % 2], stride, swizzle),
                      b=cm.TmemDesc(b_base + b_row * stride, stride, swizzle))

    # MMAs
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(a_full[0], 0))
    for part in range(4):
        command = gemm_mma(0, 64, part * 8, part * 64).wait(b_bars[part], 0)
        if part == 3:
            command.arrive(mma_done[0])
        builder.add(command)
    builder.add(gemm_mma(1, SIZE, 0, 0).wait(a_full[1], 0).arrive(mma_done[1]))
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(stored[0], 0))
    builder.add(gemm_mma(2, SIZE, 0, 0).wait(a_full[0], 1).arrive(mma_done[0]))
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(stored[1], 0))
    builder.add(gemm_mma(3, 128, 0, 0).wait(a_full[1], 1).arrive(half_done))
    builder.add(gemm_mma(3, 128, 16, 128).arrive(mma_done[1]))

    # stores
    def store(tile, n, col_block, wait, arrive=None):
        command = cm.StoreAcc(tensor=0, start=[col_block * 8, tile * TILE_ROWS, 0, 0],
                              tile=tile % 2, col_block=col_block, n=n, out_fmt=out_fmt)
        command.wait(*wait)
        if arrive is not None:
            command.arrive(arrive)
        return command

    builder.add(store(0, SIZE, 0, (mma_done[0], 0), stored[0]))
    builder.add(store(1, SIZE, 0, (mma_done[1], 0), stored[1]))
    builder.add(store(2, SIZE, 0, (mma_done[0], 1)))
    builder.add(store(3, 128, 0, (half_done, 0)))
    builder.add(store(3, 128, 16, (mma_done[1], 1)))
    return first, (a_codes, b_codes, d_address)


async def run_until_retired(env, target):
    """Poll RETIRED, ending at once on a fault that the model does not expect."""
    while any(seen < want for seen, want in zip(await env.retired(), target)):
        await check_no_new_faults(env)
        env.check()
        for _ in range(16):
            await RisingEdge(env.dut.clk)


async def gemm(dut, name, fmt, out_fmt, target, make_target="make test"):
    """Utilization is MMA array-busy cycles at peak over cycles from the first LOAD accepted
    to the last B response of the last store. A target of None reports the figure only."""
    timing = MemoryTiming(read_latency=(LATENCY, LATENCY), write_latency=(LATENCY, LATENCY),
                          interleave=False, reorder=False)
    full = fmt != FP16 or out_fmt != cm.OUT_RAW
    env = Env(dut, seed=21, timing=timing, features=FULL_BUILD if full else None)
    await env.start()
    rng = np.random.default_rng(21)
    builder = st.Builder()
    first, (a_codes, b_codes, d_address) = gemm_stream(builder, env.initial, rng, fmt, out_fmt)
    env.memory.pages.update(env.initial.copy().pages)
    env.new_model()

    async def body():
        await env.send(builder.stream[:first])
        setup_accepts = len(env.accept_cycles)
        await env.send(builder.stream[first:])
        await run_until_retired(env, env.model.retired_counts())
        start = env.accept_cycles[setup_accepts]
        end = env.last_b_cycle
        await env.scoreboard()
        return start, end
    start, end = await watchdog(body(), 200000)

    busy = SIZE ** 3 // PEAK_MACS[fmt]
    total = end - start
    utilization = busy / total
    in_name = "FP16" if fmt == FP16 else "E4M3"
    out_name = "raw FP32" if out_fmt == cm.OUT_RAW else "FP16 (epilogue)"
    goal = f"target {100 * target:.0f}%" if target else "no target"
    text = (f"{in_name} {SIZE}x{SIZE}x{SIZE} GEMM, {LATENCY}-cycle memory latency, {out_name} "
            f"stores: {busy} busy cycles at peak over {total} cycles = "
            f"{100 * utilization:.1f}% ({goal}), measured by {make_target} ({name})")
    dut._log.info(text)
    Path(f"{name}.txt").write_text(text + "\n")

    # independent sanity check: the chained steps stay close to the float64 product
    expected = input_values(fmt, a_codes) @ input_values(fmt, b_codes).T
    out_element = OUT_BYTES[out_fmt]
    dtype = np.float32 if out_element == 4 else np.float16
    seen = st.read_rows(env.memory, d_address, SIZE, SIZE * out_element, SIZE * out_element,
                        dtype).astype(np.float64)
    tolerance = 64 * float(np.spacing(np.float32(np.abs(expected).max())))
    if dtype is np.float16:
        tolerance += np.abs(np.spacing(expected.astype(np.float16)).astype(np.float64))
    assert (np.abs(seen - expected) <= tolerance).all()
    if target is not None:
        assert utilization >= target, text


@cocotb.test()
async def gemm_fp16_256(dut):
    await gemm(dut, "gemm_fp16_256", FP16, cm.OUT_RAW, TARGETS[FP16])


@cocotb.test()
async def gemm_fp16_256_fp16_out(dut):
    await gemm(dut, "gemm_fp16_256_fp16_out", FP16, cm.OUT_FP16, TARGETS[FP16])


@cocotb.test()
async def gemm_fp8_256(dut):
    await gemm(dut, "gemm_fp8_256", E4M3, cm.OUT_FP16, TARGETS[E4M3])


@cocotb.test()
async def gemm_fp8_256_fp32_out(dut):
    await gemm(dut, "gemm_fp8_256_fp32_out", E4M3, cm.OUT_RAW, None, "make test-top-long")
