from pathlib import Path

import numpy as np
import cocotb

import stimulus as st
from env import Env, MemoryTiming, watchdog
from model import commands as cm

FP16 = cm.FMT_FP16
SIZE = 256
TILE_ROWS = 64
PEAK_MACS = 1024
LATENCY = 160


def gemm_stream(builder, memory, rng):
    """Plain row-major A (M x K) and B (N x K); B resident, A double-buffered.

    The first output tile runs as four N = 64 MMAs, so the array starts once A's tile and
    the first 64 rows of B are in. The last tile is split in column halves so that the
    store of the first half overlaps the second half's MMA.
    """
    a_address, b_address, d_address = 0x1_0000_0000, 0x1_0020_0000, 0x1_0040_0000
    a_codes = st.float_codes(rng, FP16, (SIZE, SIZE))
    b_codes = st.float_codes(rng, FP16, (SIZE, SIZE))
    row_bytes = SIZE * 2
    st.write_rows(memory, a_address, a_codes, row_bytes)
    st.write_rows(memory, b_address, b_codes, row_bytes)
    stride, swizzle = st.operand_stride(SIZE)
    part_bytes = TILE_ROWS * row_bytes
    b_base = 0
    a_bases = [SIZE * stride, SIZE * stride + TILE_ROWS * stride]

    b_bars = [builder.barrier(1, part_bytes) for _ in range(4)]
    a_full = [builder.barrier(1, part_bytes) for _ in range(2)]
    mma_done = [builder.barrier(1, qsel=cm.Q_MMA) for _ in range(2)]
    half_done = builder.barrier(1, qsel=cm.Q_MMA)
    stored = [builder.barrier(1, qsel=cm.Q_STORE) for _ in range(2)]
    builder.load_tensor(0, cm.ESZ_2, b_address, [SIZE, SIZE, 1, 1],
                        [row_bytes, row_bytes * SIZE, row_bytes * SIZE])
    builder.load_tensor(1, cm.ESZ_2, a_address, [SIZE, SIZE, 1, 1],
                        [row_bytes, row_bytes * SIZE, row_bytes * SIZE])
    builder.store_tensor(0, cm.ESZ_4, d_address, [SIZE, SIZE, 1, 1],
                         [SIZE * 4, SIZE * 4 * SIZE, SIZE * 4 * SIZE])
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
        return cm.Mma(a_fmt=FP16, b_fmt=FP16, k=SIZE, n=n, col_block=col_block, tile=tile % 2,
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
                              tile=tile % 2, col_block=col_block, n=n, out_fmt=cm.OUT_RAW)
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


@cocotb.test()
async def gemm_fp16_256(dut):
    """Utilization is MMA array-busy cycles at peak over cycles from the first LOAD accepted
    to the last B response of the last store."""
    timing = MemoryTiming(read_latency=(LATENCY, LATENCY), write_latency=(LATENCY, LATENCY),
                          interleave=False, reorder=False)
    env = Env(dut, seed=21, timing=timing)
    await env.start()
    rng = np.random.default_rng(21)
    builder = st.Builder()
    first, (a_codes, b_codes, d_address) = gemm_stream(builder, env.initial, rng)
    env.memory.pages.update(env.initial.copy().pages)
    env.new_model()

    async def body():
        await env.send(builder.stream[:first])
        setup_accepts = len(env.accept_cycles)
        await env.send(builder.stream[first:])
        await env.wait_retired(env.model.retired_counts(), poll=16)
        start = env.accept_cycles[setup_accepts]
        end = env.last_b_cycle
        await env.scoreboard()
        return start, end
    start, end = await watchdog(body(), 200000)

    busy = SIZE ** 3 // PEAK_MACS
    total = end - start
    utilization = busy / total
    text = (f"FP16 {SIZE}x{SIZE}x{SIZE} GEMM, {LATENCY}-cycle memory latency, raw FP32 stores: "
            f"{busy} busy cycles at peak over {total} cycles = {100 * utilization:.1f}% "
            f"(target 85%), measured by YWM_GEMM=1 python3 -m pytest -q dv/top -k gemm")
    dut._log.info(text)
    Path("gemm_fp16_256.txt").write_text(text + "\n")

    # independent sanity check: 16 chained steps stay within a few ulps of the float64 product
    expected = st.codes_to_float(FP16, a_codes) @ st.codes_to_float(FP16, b_codes).T
    seen = st.read_rows(env.memory, d_address, SIZE, SIZE * 4, SIZE * 4, np.float32)
    tolerance = 64 * float(np.spacing(np.float32(np.abs(expected).max())))
    assert np.abs(seen.astype(np.float64) - expected).max() <= tolerance
