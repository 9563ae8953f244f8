import numpy as np
import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

import stimulus as st
from axi_checker import Intervals, burst_range
from bursts import (CHUNK, LINE, RUN_LIMIT, check_bursts, expected_bursts, row_ranges,
                    runs)
from env import (CheckFailure, Env, MemoryTiming, REG_BUILD, REG_FREE, REG_HALT_CLEAR,
                 REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_QSTATUS, REG_VERSION,
                 REG_WDOG_LIMIT0, Sync, watchdog)
from model import commands as cm
from model.engine import AxiFaults, merge_intervals

FP16 = cm.FMT_FP16
BF16 = cm.FMT_BF16


async def start(dut, seed, timing=None, faults=None):
    env = Env(dut, seed=seed, timing=timing)
    await env.start(faults)
    return env


def begin(env):
    """Give the AXI memory the initial image and start a fresh model on it."""
    env.memory.pages.clear()
    env.memory.pages.update(env.initial.copy().pages)
    return env.new_model()


# REGISTERS
@cocotb.test()
async def registers_after_reset(dut):
    env = await start(dut, 1)

    async def body():
        assert await env.registers.read(REG_ID) == 0x5957_4D41
        assert await env.registers.read(REG_VERSION) == 0x0001_0000
        build = await env.registers.read(REG_BUILD)
        assert build & 0xFF07 == 0x8807, f"BUILD {build:#x}"
        assert await env.registers.read(REG_FREE) == 0x20_2020
        for queue in range(3):
            assert await env.registers.read(REG_WDOG_LIMIT0 + 4 * queue) == 0x0010_0000
        await env.registers.write(REG_WDOG_LIMIT0, 0)
        assert await env.registers.read(REG_WDOG_LIMIT0) == 0x0010_0000, "zero limit taken"
        assert await env.registers.read(REG_QSTATUS) == 0x02_0202
        await env.registers.read(0xFFC, error_expected=True)
    await watchdog(body(), 2000)


# MMA DATA PATH
@cocotb.test()
async def mma_jobs_directed(dut):
    """FP16 and BF16 jobs over the N and K range, C zero and from acc, both tiles, offsets."""
    env = await start(dut, 2, MemoryTiming(read_latency=(4, 40), r_stall=0.1, w_stall=0.1))
    rng = np.random.default_rng(2)
    builder = st.Builder()
    jobs = [
        st.Job(FP16, n=8, k=16, tile=0, col_block=0),
        st.Job(BF16, n=16, k=32, tile=1, col_block=3),
        st.Job(FP16, n=64, k=128, tile=0, col_block=8, chain=3),
        st.Job(BF16, n=128, k=64, tile=1, col_block=16, chain=2),
        st.Job(FP16, n=8, k=16, tile=0, col_block=0, c_from_acc=True),
        st.Job(FP16, n=24, k=48, tile=0, col_block=29, chain=2),
        st.Job(BF16, n=192, k=16, tile=0, col_block=8),
        st.Job(FP16, n=40, k=256, tile=1, col_block=2),
    ]
    st.job_stream(builder, env.initial, rng, jobs)
    begin(env)
    await env.run_stream(builder.stream, timeout_cycles=60000)


@cocotb.test()
async def mma_full_size_and_exact(dut):
    """N = 256, K = 256 on each tile, checked against the model and against float64 matmul."""
    env = await start(dut, 3, MemoryTiming(read_latency=(20, 60)))
    rng = np.random.default_rng(3)
    builder = st.Builder()
    jobs = [st.Job(FP16, n=256, k=256, tile=0, col_block=0),
            st.Job(BF16, n=256, k=256, tile=1, col_block=0)]
    outputs, _ = st.job_stream(builder, env.initial, rng, jobs, slots=1, integer=True)
    model = begin(env)
    await env.run_stream(builder.stream, timeout_cycles=60000)

    # independent check: small integers make every FP32 result exact
    for job, a, b, address in outputs:
        expected = st.codes_to_float(job.fmt, a.codes) @ st.codes_to_float(job.fmt, b.codes).T
        seen = st.read_rows(env.memory, address, 64, job.n * 4, job.n * 4, np.float32)
        assert np.array_equal(seen.astype(np.float64), expected), "float64 matmul disagrees"
    assert model.error_history == []


BOX_CASES = [
    ([-16, -1, 0, 0], [64, 4, 2, 2], cm.SWZ_8, cm.SWZ_NONE),
    ([8, 2, 1, 1], [48, 4, 3, 1], cm.SWZ_NONE, cm.SWZ_NONE),
    ([24, 3, -1, -1], [32, 3, 3, 3], cm.SWZ_64, cm.SWZ_4),
    ([0, 0, 0, 0], [48, 5, 3, 2], cm.SWZ_32, cm.SWZ_32),
    ([56, 0, 0, 0], [16, 1, 1, 1], cm.SWZ_2, cm.SWZ_NONE),  # wholly outside, all fill
]


@cocotb.test()
async def box_loads_edge_fill_and_swizzle(dut):
    """4-D LOAD boxes with zero fill on every side, read back by STORE through other swizzles."""
    env = await start(dut, 4, MemoryTiming(read_latency=(2, 30), r_stall=0.2, w_stall=0.2,
                                           b_stall=0.2))
    rng = np.random.default_rng(4)
    builder = st.Builder()
    source = 0x20_0000_0000  # above 32 bits
    extent = [48, 5, 3, 2]  # FP16 elements
    strides = [112, 112 * 6, 112 * 6 * 4]
    st.fill_random(env.initial, rng, source, strides[2] * 2)
    builder.load_tensor(3, cm.ESZ_2, source, extent, strides)
    destination = 0x3000_0000
    out_extent = [64, 6, 4, 3]
    out_strides = [128, 128 * 6, 128 * 6 * 4]
    st.fill_random(env.initial, rng, destination, out_strides[2] * 3)
    builder.store_tensor(5, cm.ESZ_2, destination, out_extent, out_strides)
    # one barrier per case: re-arming a single one would let the next STORE see the old phase
    done = [builder.barrier(1, size[0] * size[1] * size[2] * size[3] * 2)
            for _, size, _, _ in BOX_CASES]
    stored = builder.barrier(1, qsel=cm.Q_STORE)
    builder.sync(idle=True)

    # defined data on every line the cases touch, since other swizzles read other chunks
    background = 0x3800_0000
    st.fill_random(env.initial, rng, background, 6 * 1024)
    builder.load_tensor(4, cm.ESZ_1, background, [1024, 6, 1, 1], [1024, 6144, 6144])
    builder.add(cm.Load(tensor=4, size=[1024, 6, 1, 1], tmem=cm.TmemDesc(960, 64, cm.SWZ_NONE)))
    builder.sync(idle=True)

    for case, (load_start, size, load_swizzle, store_swizzle) in enumerate(BOX_CASES):
        stride = size[0] * 2 // 16 + 1
        tmem = cm.TmemDesc(base=1000, stride=stride, swizzle=load_swizzle)
        load = cm.Load(tensor=3, start=load_start, size=size, tmem=tmem).arrive(done[case])
        builder.add(load)
        store = cm.Store(tensor=5, start=[0, 1, 0, 0], size=size,
                         tmem=cm.TmemDesc(1000, stride, store_swizzle))
        store.wait(done[case], 0).arrive(stored)
        builder.add(store)
        builder.add(cm.Nop(qsel=cm.Q_LOAD).wait(stored, builder.phase_wait(stored)))
    begin(env)
    await env.run_stream(builder.stream, barriers=(*done, stored), timeout_cycles=40000)


# RANDOM STREAMS
def random_jobs(rng, count):
    jobs = []
    written = set()
    for _ in range(count):
        fmt = int(rng.choice([FP16, BF16]))
        n = int(rng.integers(1, 17)) * 8
        k = int(rng.integers(1, 9)) * 16
        tile = int(rng.integers(0, 2))
        col_block = int(rng.integers(0, 32 - n // 8 + 1))
        key = (tile, col_block, n)
        jobs.append(st.Job(fmt, n, k, tile, col_block, chain=int(rng.integers(1, 3)),
                           c_from_acc=key in written and bool(rng.integers(0, 2))))
        written.add(key)
    return jobs


async def random_stream(dut, seed):
    rng = np.random.default_rng(seed)
    timing = MemoryTiming(read_latency=(1, int(rng.integers(20, 200))), write_latency=(1, 60),
                          ar_stall=0.2, r_stall=0.3, aw_stall=0.2, w_stall=0.3, b_stall=0.2)
    env = await start(dut, seed, timing)
    builder = st.Builder()
    st.job_stream(builder, env.initial, rng, random_jobs(rng, 6))
    begin(env)
    await env.run_stream(builder.stream, timeout_cycles=80000)


@cocotb.test()
async def random_stream_seed_11(dut):
    """Random jobs under random latency and backpressure."""
    await random_stream(dut, 11)


@cocotb.test()
async def random_stream_seed_12(dut):
    """Random jobs under random latency and backpressure."""
    await random_stream(dut, 12)


# REVIEW R1
@cocotb.test()
async def double_buffer_long_latency(dut):
    """A double-buffered in tile memory behind 160+ cycles of latency, accumulating on one tile.

    LOAD n+2 waits for the buffer-empty barrier arrived by MMA n. Reading a buffer early or
    overwriting it under its MMA changes the sum.
    """
    env = await start(dut, 5, MemoryTiming(read_latency=(160, 200), r_stall=0.1))
    rng = np.random.default_rng(5)
    builder = st.Builder()
    k, n, steps = 64, 64, 6
    stride, swizzle = st.operand_stride(k)
    b = st.place_operand(env.initial, st.float_codes(rng, FP16, (n, k)), 0x5000_0000, 0)
    a_tiles = [st.float_codes(rng, FP16, (64, k)) for _ in range(steps)]
    a_base = 0x5100_0000
    for index, codes in enumerate(a_tiles):
        st.write_rows(env.initial, a_base + index * 64 * k * 2, codes, k * 2)
    builder.load_tensor(1, cm.ESZ_2, a_base, [k, 64 * steps, 1, 1],
                        [k * 2, k * 2 * 64 * steps, k * 2 * 64 * steps])
    loaded = builder.barrier(1, b.box_bytes)
    full = [builder.barrier(1, 64 * k * 2) for _ in range(2)]
    empty = [builder.barrier(1, 0, qsel=cm.Q_MMA) for _ in range(2)]
    builder.sync(idle=True)
    st.load_operand(builder, b, 0, arrive=loaded)
    buffers = [n * stride, n * stride + 64 * stride]
    for step in range(steps):
        buffer = step % 2
        load = cm.Load(tensor=1, start=[0, 64 * step, 0, 0], size=[k, 64, 1, 1],
                       tmem=cm.TmemDesc(buffers[buffer], stride, swizzle)).arrive(full[buffer])
        if step >= 2:
            load.wait(empty[buffer], builder.phase_wait(empty[buffer]))
        builder.add(load)
    a_view = [st.Operand(None, 0, 0, base, stride, swizzle) for base in buffers]
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    for step in range(steps):
        buffer = step % 2
        command = st.mma(a_view[buffer], b, FP16, n, k, tile=1, col_block=4, c_zero=step == 0,
                         wait=(full[buffer], step // 2 % 2), arrive=empty[buffer])
        builder.add(command)
    # a fresh barrier for the store, since parity waits only tell adjacent phases apart
    final = builder.barrier(1, qsel=cm.Q_MMA)
    builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(final))
    st.store_acc_region(builder, 0, 0x5800_0000, 1, 4, n, wait=(final, 0))
    begin(env)
    await env.run_stream(builder.stream, timeout_cycles=60000)


# REVIEW R3
@cocotb.test()
async def full_mma_queue_load_gets_in(dut):
    """40 MMAs wait on a barrier that only a later LOAD arrives on; the LOAD must still enter."""
    env = await start(dut, 6, MemoryTiming(read_latency=(10, 30)))
    rng = np.random.default_rng(6)
    builder = st.Builder()
    b = st.place_operand(env.initial, st.float_codes(rng, FP16, (8, 16)), 0x6000_0000, 0)
    a = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 16)), 0x6100_0000, 64)
    ready = builder.barrier(1, b.box_bytes)
    gate = builder.barrier(1, a.box_bytes)
    builder.sync(idle=True)
    st.load_operand(builder, b, 0, arrive=ready)
    builder.sync(idle=True)
    for index in range(40):
        builder.add(st.mma(a, b, FP16, 8, 16, tile=0, col_block=index % 4, c_zero=index < 4,
                           wait=(gate, 0)))
    gate_load = st.load_operand(builder, a, 1, arrive=gate)
    done = builder.barrier(1, qsel=cm.Q_MMA)
    builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(done))
    st.store_acc_region(builder, 0, 0x6800_0000, 0, 0, 32, wait=(done, 0))
    begin(env)
    load_seen = {}
    position = next(i for i, item in enumerate(builder.stream) if item is gate_load)
    loads_before = sum(1 for item in builder.stream[:position + 1]
                       if not isinstance(item, Sync) and item.queue() == cm.Q_LOAD)

    async def note_load_acceptance():
        while env.accepted[cm.Q_LOAD] < loads_before:
            await RisingEdge(dut.clk)
        load_seen["mma_accepted"] = env.accepted[cm.Q_MMA]
    cocotb.start_soon(note_load_acceptance())
    await env.run_stream(builder.stream, timeout_cycles=40000)
    assert load_seen["mma_accepted"] < 40, "the LOAD entered only after every MMA"


@cocotb.test()
async def blocked_queue_ends_by_watchdog(dut):
    """MMAs wait on a barrier that nothing arrives on: the watchdog faults the head only."""
    env = await start(dut, 7)
    rng = np.random.default_rng(7)
    builder = st.Builder()
    b = st.place_operand(env.initial, st.float_codes(rng, FP16, (8, 16)), 0x6000_0000, 0)
    a = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 16)), 0x6100_0000, 64)
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    never = builder.barrier(1, 0)
    builder.sync(idle=True)
    st.load_operand(builder, a, 1, arrive=ready)
    st.load_operand(builder, b, 0, arrive=ready)
    for _ in range(36):
        builder.add(st.mma(a, b, FP16, 8, 16, wait=(never, 0)))
    builder.add(cm.Nop(qsel=cm.Q_STORE))
    model = begin(env)

    async def body():
        await env.registers.write(REG_WDOG_LIMIT0 + 4 * cm.Q_MMA, 3000)
        await env.send(builder.stream)
        model.settle()
        await env.wait_retired(model.retired_counts())
        await env.scoreboard(barriers=(ready, never))
        assert [r.err for r in model.error_history] == [cm.ERR_WATCHDOG]

        # the halted queue recovers after HALT_CLEAR
        await env.registers.write(REG_HALT_CLEAR, 1 << cm.Q_MMA)
        while (await env.registers.read(REG_QSTATUS) >> (8 * cm.Q_MMA)) & 1:
            pass
        model.clear_halt(cm.Q_MMA)
        follow = st.Builder(next_bar=3)
        follow.uses = dict(builder.uses)
        follow.add(st.mma(a, b, FP16, 8, 16, wait=(ready, 0)))
        st.store_acc_region(follow, 0, 0x6900_0000, 0, 0, 8)
        follow.stream.insert(1, Sync(idle=True))
        await env.send(follow.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
    await watchdog(body(), 30000)


# REVIEW R5 AND L2
@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset with reads and writes outstanding, then a command and an APB access at the first
    accepting edge, then a clean job."""
    timing = MemoryTiming(read_latency=(40, 120), write_latency=(20, 80), r_stall=0.2,
                          w_stall=0.2)
    env = await start(dut, 8, timing)
    rng = np.random.default_rng(8)
    builder = st.Builder()
    st.job_stream(builder, env.initial, rng, [st.Job(FP16, 128, 128, 0, 0),
                                              st.Job(FP16, 128, 128, 1, 0),
                                              st.Job(BF16, 64, 64, 0, 16)])
    model = begin(env)

    async def traffic():
        await env.send(builder.stream)

    async def body():
        sender = cocotb.start_soon(traffic())
        while not (env.checker.reads_out and env.checker.writes_out):
            await RisingEdge(dut.clk)
        sender.cancel()
        await env.reset()

        # memory after reset: every store of the old stream may or may not have landed
        after = env.memory.copy()
        for (queue, seq), intervals in model.footprints.items():
            if queue == cm.Q_STORE:
                for low, high in intervals:
                    after.mark_unknown(low, high - low)

        # command and APB read offered while rst_n is low
        marker = cm.BarrierInit(bar=9, arrivals=3, bytes=48, qsel=cm.Q_STORE)
        dut.cmd_data.value = marker.encode()
        dut.cmd_valid.value = 1
        read_task = cocotb.start_soon(env.registers.read(REG_ID))
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(1, "ns")
        dut.rst_n.value = 1
        readies = []
        for _ in range(4):
            await RisingEdge(dut.clk)
            readies.append(int(dut.cmd_ready.value))
        fourth_edge = get_sim_time("ns")
        dut.cmd_valid.value = 0
        assert readies == [0, 0, 0, 1], f"cmd_ready at the first four edges {readies}"
        value = await read_task
        done_time = get_sim_time("ns")
        assert value == 0x5957_4D41
        assert done_time == fourth_edge, \
            f"APB read ended at {done_time} ns, edge 4 at {fourth_edge}"

        fresh = env.new_model(memory=after)
        fresh.submit(marker)
        fresh.run()
        env.accepted = [0, 0, 1]
        job = st.Builder(next_bar=10)
        st.job_stream(job, env.initial, rng, [st.Job(FP16, 32, 32, 1, 4)],
                      in_base=0x7000_0000, out_base=0x7800_0000)
        # the new operands were written to the initial image only
        for number, page in env.initial.pages.items():
            if number not in env.memory.pages:
                env.memory.pages[number] = page.copy()
                fresh.memory.pages[number] = page.copy()
        await env.send(job.stream)
        await env.wait_retired(fresh.retired_counts())
        await env.scoreboard(barriers=(9,))
    await watchdog(body(), 60000)


# SECOND-REVIEW CASES
@cocotb.test()
async def two_stores_to_one_address(dut):
    """Two STOREs of different data to one box: the later data must stand."""
    timing = MemoryTiming(write_latency=(1, 80), aw_stall=0.1, b_stall=0.3, reorder=True)
    env = await start(dut, 9, timing)
    rng = np.random.default_rng(9)
    builder = st.Builder()
    first = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 64)), 0x8000_0000, 0)
    second = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 64)), 0x8100_0000,
                              2048)
    loaded = builder.barrier(2, first.box_bytes * 2)
    builder.sync(idle=True)
    st.load_operand(builder, first, 0, arrive=loaded)
    st.load_operand(builder, second, 1, arrive=loaded)
    target = 0x8800_0000
    builder.store_tensor(0, cm.ESZ_2, target, [64, 64, 1, 1], [128, 128 * 64, 128 * 64])
    for repeat in range(3):
        for operand in (first, second):
            store = cm.Store(tensor=0, size=[64, 64, 1, 1], tmem=operand.desc)
            if repeat == 0 and operand is first:
                store.wait(loaded, 0)
            builder.add(store)
    begin(env)
    await env.run_stream(builder.stream, timeout_cycles=40000)


@cocotb.test()
async def slverr_on_younger_load(dut):
    """SLVERR on a beat of a younger LOAD while an older LOAD still receives under backpressure."""
    faults = AxiFaults()
    timing = MemoryTiming(read_latency=(30, 90), r_stall=0.3, interleave=True)
    env = await start(dut, 10, timing, faults)
    rng = np.random.default_rng(10)
    builder = st.Builder()
    older = st.place_operand(env.initial, st.float_codes(rng, FP16, (256, 64)), 0x9000_0000, 0)
    younger = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 64)), 0x9100_0000,
                               8192)
    bad_beat = younger.address + 40 * younger.row_stride + 64
    faults.reads.append((bad_beat, bad_beat + 16, 2))
    old_done = builder.barrier(1, older.box_bytes)
    young_done = builder.barrier(1, younger.box_bytes)
    builder.sync(idle=True)
    st.load_operand(builder, older, 0, arrive=old_done)
    st.load_operand(builder, younger, 1, arrive=young_done)
    copy = 0x9800_0000
    builder.store_tensor(0, cm.ESZ_2, copy, [64, 256, 1, 1], [128, 128 * 256, 128 * 256])
    builder.add(cm.Store(tensor=0, size=[64, 256, 1, 1], tmem=older.desc).wait(old_done, 0))
    model = begin(env)
    await env.run_stream(builder.stream, barriers=(old_done, young_done), timeout_cycles=40000)
    assert [(r.queue, r.err) for r in model.error_history] == [(cm.Q_LOAD, cm.ERR_AXI_SLVERR)]


@cocotb.test()
async def store_acc_n8_unaligned_start(dut):
    """STORE_ACC of an N = 8 FP32 region at a start 12 bytes into a chunk, rows clipped."""
    env = await start(dut, 11, MemoryTiming(w_stall=0.3))
    rng = np.random.default_rng(11)
    builder = st.Builder()
    st.job_stream(builder, env.initial, rng, [st.Job(FP16, 8, 32, 0, 5)])
    done = builder.barrier(1, qsel=cm.Q_MMA)
    builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(done))
    out = 0xA000_0000
    st.fill_random(env.initial, rng, out, 96 * 64)
    st.store_acc_region(builder, 3, out, 0, 5, 8, rows_extent=60, cols_extent=20,
                        start=(3, -2), wait=(done, 0), row_stride=96)
    model = begin(env)
    await env.run_stream(builder.stream, timeout_cycles=20000)
    assert model.error_history == []


@cocotb.test()
async def barrier_init_behind_inflight_load(dut):
    """BARRIER_INIT queued behind a LOAD that arrives on the same barrier waits for it."""
    env = await start(dut, 12, MemoryTiming(read_latency=(150, 180)))
    rng = np.random.default_rng(12)
    builder = st.Builder()
    operand = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 64)), 0xB000_0000, 0)
    bar = builder.barrier(1, operand.box_bytes)
    builder.sync(idle=True)
    st.load_operand(builder, operand, 0, arrive=bar)
    builder.add(cm.BarrierInit(bar=bar, arrivals=2, bytes=2 * operand.box_bytes, qsel=cm.Q_LOAD))
    second = st.Operand(operand.codes, operand.address, operand.row_stride, 4096,
                        operand.tmem_stride, operand.swizzle)
    builder.add(cm.Load(tensor=0, size=[64, 64, 1, 1], tmem=second.desc).arrive(bar))
    model = begin(env)
    await env.run_stream(builder.stream, barriers=(bar,), timeout_cycles=20000)
    state = model.barriers[bar]
    assert (state.phase, state.arrivals_left, state.bytes_left) == (0, 1, operand.box_bytes)


@cocotb.test()
async def axi_error_mid_load_other_queues_drain(dut):
    """A LOAD faults on a read error while MMAs and stores of earlier data keep running."""
    faults = AxiFaults()
    env = await start(dut, 13, MemoryTiming(read_latency=(20, 80), r_stall=0.2), faults)
    rng = np.random.default_rng(13)
    builder = st.Builder()
    a = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 64)), 0xC000_0000, 0)
    b = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 64)), 0xC100_0000, 1024)
    bad = st.place_operand(env.initial, st.float_codes(rng, FP16, (128, 64)), 0xC200_0000, 4096)
    faults.reads.append((bad.address + 70 * bad.row_stride, bad.address + 70 * bad.row_stride + 16,
                         3))
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    broken = builder.barrier(1, bad.box_bytes)
    mma_done = builder.barrier(1, qsel=cm.Q_MMA)
    builder.sync(idle=True)
    st.load_operand(builder, a, 0, arrive=ready)
    st.load_operand(builder, b, 1, arrive=ready)
    builder.sync(idle=True)
    st.load_operand(builder, bad, 2, arrive=broken)
    later = st.Operand(a.codes, a.address, a.row_stride, 8192, a.tmem_stride, a.swizzle)
    st.load_operand(builder, later, 3)
    for index in range(4):
        builder.add(st.mma(a, b, FP16, 64, 64, tile=index % 2, col_block=8 * index,
                           arrive=mma_done if index == 3 else None))
    st.store_acc_region(builder, 0, 0xC800_0000, 0, 0, 64, wait=(mma_done, 0))
    st.store_acc_region(builder, 1, 0xC900_0000, 1, 8, 64, wait=(mma_done, 0))
    model = begin(env)
    await env.run_stream(builder.stream, barriers=(ready, broken, mma_done),
                         timeout_cycles=40000)
    assert [(r.queue, r.opcode, r.err) for r in model.error_history] == [
        (cm.Q_LOAD, cm.OP_LOAD, cm.ERR_AXI_DECERR)]
    assert model.halted == [True, False, False]


# REVIEW R2 AND R4
@cocotb.test()
async def store_slverr_with_write_tags_full(dut):
    """SLVERR on a B response while the write tags are full; the queue halts without hanging."""
    faults = AxiFaults()
    timing = MemoryTiming(write_latency=(60, 120), b_stall=0.5, w_stall=0.1)
    env = await start(dut, 14, timing, faults)
    rng = np.random.default_rng(14)
    builder = st.Builder()
    outputs, _ = st.job_stream(builder, env.initial, rng, [st.Job(FP16, 256, 16, 0, 0)], slots=1)
    job, a, b, address = outputs[0]
    faults.writes.append((address + 20 * 1024 + 512, address + 20 * 1024 + 528, 2))
    builder.add(cm.Nop(qsel=cm.Q_STORE))
    model = begin(env)
    await env.run_stream(builder.stream, timeout_cycles=40000)
    assert [(r.queue, r.err) for r in model.error_history] == [(cm.Q_STORE, cm.ERR_AXI_SLVERR)]
    env.log.info("write bursts in flight at most %d", env.checker.max_writes)


@cocotb.test()
async def barrier_overshoot_and_extra_arrival(dut):
    """A LOAD whose bytes overshoot its barrier and a NOP arriving once too often both fault."""
    env = await start(dut, 15)
    rng = np.random.default_rng(15)
    builder = st.Builder()
    operand = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 32)), 0xD000_0000, 0)
    short = builder.barrier(1, operand.box_bytes - 16)
    single = builder.barrier(1, 0, qsel=cm.Q_MMA)
    builder.sync(idle=True)
    st.load_operand(builder, operand, 0, arrive=short)
    builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(single))
    builder.add(cm.BarrierInit(bar=single, arrivals=1, bytes=64, qsel=cm.Q_MMA))
    builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(single))
    builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(single))
    model = begin(env)
    await env.registers.write(REG_IRQ_ENABLE, 1)
    assert int(dut.irq.value) == 0
    await env.run_stream(builder.stream, barriers=(short, single), timeout_cycles=20000)
    assert sorted((r.queue, r.err) for r in model.error_history) == [
        (cm.Q_LOAD, cm.ERR_BAR_BYTES), (cm.Q_MMA, cm.ERR_BAR_COUNT)]

    # the logged errors raise the interrupt until IRQ_STATUS bit 0 is written with one
    assert int(dut.irq.value) == 1
    assert await env.registers.read(REG_IRQ_STATUS) & 1
    await env.registers.write(REG_IRQ_STATUS, 1)
    for _ in range(3):
        await RisingEdge(dut.clk)
    status = await env.registers.read(REG_IRQ_STATUS)
    assert int(dut.irq.value) == 0, f"irq still high after clearing, IRQ_STATUS {status:#x}"


@cocotb.test()
async def halt_clear_then_immediate_command(dut):
    """A command sent right after HALT_CLEAR, once every command of the queue has retired,
    must run (the halt ends with the write)."""
    env = await start(dut, 16)
    rng = np.random.default_rng(16)
    builder = st.Builder()
    b = st.place_operand(env.initial, st.float_codes(rng, FP16, (8, 16)), 0x6000_0000, 0)
    a = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 16)), 0x6100_0000, 64)
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    never = builder.barrier(1, 0)
    builder.sync(idle=True)
    st.load_operand(builder, a, 1, arrive=ready)
    st.load_operand(builder, b, 0, arrive=ready)
    builder.add(st.mma(a, b, FP16, 8, 16, wait=(never, 0)))
    model = begin(env)

    async def body():
        await env.registers.write(REG_WDOG_LIMIT0 + 4 * cm.Q_MMA, 500)
        await env.send(builder.stream)
        model.settle()
        await env.wait_retired(model.retired_counts())
        await env.scoreboard(barriers=(ready, never))
        await env.registers.write(REG_HALT_CLEAR, 1 << cm.Q_MMA)
        model.clear_halt(cm.Q_MMA)
        follow = st.Builder()
        follow.add(st.mma(a, b, FP16, 8, 16, wait=(ready, 0)))
        follow.sync(idle=True)
        st.store_acc_region(follow, 0, 0x6900_0000, 0, 0, 8)
        await env.send(follow.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
    await watchdog(body(), 20000)


# TARGETS
CHAIN_LENGTHS = (8, 40)
CHAIN_STEP_CYCLES = 8  # 64 x 8 outputs of 16 products on 64 dot units
CHAIN_IDLE_LIMIT = 1


@cocotb.test()
async def chained_k16_idle_cycles(dut):
    """Dependent K = 16, N = 8 MMAs into one accumulator tile: at most one idle array cycle
    between them.

    The array is not visible at the ports, so two chains of different lengths are timed
    from the acceptance of the NOP that opens them to the first AW of the STORE_ACC that
    follows them. The fixed latencies cancel in the difference, which leaves the array
    cycles per MMA.
    """
    env = await start(dut, 17, MemoryTiming(read_latency=(4, 8)))
    rng = np.random.default_rng(17)
    builder = st.Builder()
    b = st.place_operand(env.initial, st.float_codes(rng, FP16, (8, 16)), 0x6000_0000, 0)
    a = st.place_operand(env.initial, st.float_codes(rng, FP16, (64, 16)), 0x6100_0000, 64)
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    gates = [builder.barrier(1, 0) for _ in CHAIN_LENGTHS]
    ends = [builder.barrier(1, qsel=cm.Q_MMA) for _ in CHAIN_LENGTHS]
    builder.sync(idle=True)
    st.load_operand(builder, a, 1, arrive=ready)
    st.load_operand(builder, b, 0, arrive=ready)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(ready, 0))
    builder.sync(idle=True)

    openers = []
    for chain, length in enumerate(CHAIN_LENGTHS):
        for index in range(length):
            command = st.mma(a, b, FP16, 8, 16, tile=1, col_block=7, c_zero=index == 0)
            if index == 0:
                command.wait(gates[chain], 0)
            if index == length - 1:
                command.arrive(ends[chain])
            builder.add(command)
        st.store_acc_region(builder, chain, 0x6800_0000 + chain * 0x1_0000, 1, 7, 8,
                            wait=(ends[chain], 0))
        # the NOP comes last, so the MMA queue is full or holds the whole chain when it opens
        openers.append(builder.add(cm.Nop(qsel=cm.Q_LOAD).arrive(gates[chain])))
        builder.sync(idle=True)
    begin(env)
    await env.run_stream(builder.stream, timeout_cycles=20000)

    spans = []
    for opener in openers:
        opened = env.accepted_at[id(opener)]
        first_aw = next(cycle for cycle in env.checker.aw_cycles if cycle > opened)
        spans.append(first_aw - opened)
    per_mma = (spans[1] - spans[0]) / (CHAIN_LENGTHS[1] - CHAIN_LENGTHS[0])
    idle = per_mma - CHAIN_STEP_CYCLES
    env.log.info("chained K = 16, N = 8 MMAs: spans %s cycles, %.2f cycles per MMA, %.2f idle",
                 spans, per_mma, idle)
    assert idle <= CHAIN_IDLE_LIMIT, f"{idle:.2f} idle array cycles per chained MMA"


# BURST SHAPE
@cocotb.test()
async def store_acc_one_burst_per_row(dut):
    """A STORE_ACC writes every box row in bursts of its own, also where its 64 rows of 32
    bytes are contiguous in memory."""
    env = await start(dut, 18)
    rng = np.random.default_rng(18)
    builder = st.Builder()
    st.job_stream(builder, env.initial, rng, [st.Job(FP16, 8, 16, 0, 0)], out_base=0x7000_0000)
    begin(env)
    await env.run_stream(builder.stream, timeout_cycles=20000)
    writes = env.checker.aw_count
    assert writes == 64, f"{writes} write bursts for 64 rows of 32 bytes"


# LOAD AND STORE BURSTS
# esize, tensor base, extent[0:2], row stride in bytes, box start[0:2], box size[0:2] (the
# whole tensor where None), tmem stride
BURST_CASES = {
    "bursts_rows_16b_tmem_stride_2": (cm.ESZ_1, 0x6000_0000, (16, 64), 16, (0, 0), None, 2),
    "bursts_rows_64b_tmem_stride_8": (cm.ESZ_1, 0x6000_0000, (64, 16), 64, (0, 0), None, 8),
    "bursts_row_16b_to_line_end": (cm.ESZ_1, 0x6000_0030, (16, 1), 16, (0, 0), None, 1),
    "bursts_row_976b_from_0x50": (cm.ESZ_1, 0x6000_0050, (976, 1), 976, (0, 0), None, 64),
    "bursts_clipped_rows_merge": (cm.ESZ_2, 0x6000_0000, (32, 32), 64, (-8, -2), (48, 36), 6),
    "bursts_clipped_rows_apart": (cm.ESZ_2, 0x6000_0000, (32, 8), 64, (8, 0), (32, 8), 4),
    "bursts_run_limit": (cm.ESZ_1, 0x6000_0450, (16, 192), 16, (0, 0), None, 2),
}
BURST_COPY = 0x100_0000  # destination of the STORE, above the source


def burst_problems(kind, seen, tensor, copy):
    """Problems of one command's bursts against the list that Interface, Bursts gives."""
    seen = sorted(seen)
    problems = [f"{kind}: {problem}" for problem in check_bursts(seen, tensor, copy)]
    if problems:
        expected = expected_bursts(tensor, copy)
        shown = ", ".join(f"{address:#x}/{length}/{size}" for address, length, size in seen[:8])
        more = f" and {len(seen) - 8} more" if len(seen) > 8 else ""
        wanted = ", ".join(f"{address:#x}/{length}/{size}" for address, length, size in expected)
        problems.append(f"{kind} seen (address/len/size) {shown}{more}; expected {wanted}")
    return problems


async def burst_case(dut, name, seed):
    """A LOAD of a box, then a STORE of the same box from the same tmem rows into a copy of
    the tensor. The AR bursts of the LOAD and the AW bursts of the STORE are checked against
    Interface, Bursts, and the copy in memory against the model."""
    esize, base, extent, row_stride, start_at, size, tmem_stride = BURST_CASES[name]
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 40), r_stall=0.2, w_stall=0.2,
                                              b_stall=0.2))
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    size = size or extent
    extent4 = [extent[0], extent[1], 1, 1]
    strides = [row_stride, row_stride * extent[1], row_stride * extent[1]]
    page = base - base % 4096
    span = -(-(base + row_stride * extent[1] - page) // 4096) * 4096 + 4096
    for address in (page, page + BURST_COPY):
        st.fill_random(env.initial, rng, address, span)
    source = builder.load_tensor(0, esize, base, extent4, strides)
    target = builder.store_tensor(1, esize, base + BURST_COPY, extent4, strides)
    box_bytes = size[0] * size[1] * cm.ESIZE_BYTES[esize]
    loaded = builder.barrier(1, box_bytes)
    builder.sync(idle=True)
    tmem = cm.TmemDesc(128, tmem_stride, cm.SWZ_NONE)
    box = dict(start=[start_at[0], start_at[1], 0, 0], size=[size[0], size[1], 1, 1], tmem=tmem)
    load = builder.add(cm.Load(tensor=0, **box).arrive(loaded))
    store = builder.add(cm.Store(tensor=1, **box).wait(loaded, 0))
    begin(env)

    problems = []
    try:
        await env.run_stream(builder.stream, barriers=(loaded,), timeout_cycles=20000)
    except CheckFailure as failure:
        # The traffic is finished and the data compared after a burst failure too, so the
        # report tells a wrong shape from wrong data.
        problems.append(str(failure))
        await env.wait_axi_quiet(400)
        env.errors.clear()
        try:
            await env.scoreboard((loaded,))
        except CheckFailure as data:
            problems.append(f"data: {data}")
        else:
            problems.append("data: retirements, barrier and memory agree with the model")
    problems += burst_problems("LOAD", env.checker.bursts["AR"], source, load)
    problems += burst_problems("STORE", env.checker.bursts["AW"], target, store)
    if problems:
        raise CheckFailure("\n".join(problems))


@cocotb.test()
async def bursts_rows_16b_tmem_stride_2(dut):
    """64 contiguous 16-byte rows into tmem at stride 2 chunks take one burst of 16 beats."""
    await burst_case(dut, "bursts_rows_16b_tmem_stride_2", 19)


@cocotb.test()
async def bursts_rows_64b_tmem_stride_8(dut):
    """16 contiguous 64-byte rows into tmem at stride 8 chunks take one burst of 16 beats."""
    await burst_case(dut, "bursts_rows_64b_tmem_stride_8", 20)


@cocotb.test()
async def bursts_row_16b_to_line_end(dut):
    """One 16-byte row from 0x30 ends on a 64-byte boundary, so it takes one 64-byte beat."""
    await burst_case(dut, "bursts_row_16b_to_line_end", 21)


@cocotb.test()
async def bursts_row_976b_from_0x50(dut):
    """A 976-byte row from 0x50 takes 15 64-byte beats to 0x400 and two 16-byte beats."""
    await burst_case(dut, "bursts_row_976b_from_0x50", 22)


@cocotb.test()
async def bursts_clipped_rows_merge(dut):
    """Rows clipped at the left edge of a tensor of contiguous rows, and rows out of bounds
    above and below, leave one contiguous 2 KiB run of two full bursts."""
    await burst_case(dut, "bursts_clipped_rows_merge", 23)


@cocotb.test()
async def bursts_clipped_rows_apart(dut):
    """Rows clipped 16 bytes into each tensor row are not contiguous, so each of them takes
    one 64-byte-beat burst from its first in-bounds byte."""
    await burst_case(dut, "bursts_clipped_rows_apart", 24)


@cocotb.test()
async def bursts_run_limit(dut):
    """3 KiB of contiguous 16-byte rows from 0x450, over a 4 KiB boundary, split into runs of
    up to 2 KiB."""
    await burst_case(dut, "bursts_run_limit", 25)


# RANDOM BURST SHAPES
SWEEP_SOURCE = 0x80_0000_0000
SWEEP_TARGET = 0xC0_0000_0000
SWEEP_REGION = 0x100_0000  # one tensor per region, so each burst names its command
SWEEP_BOX_BYTES = 12 * 1024
SWEEP_PAIRS = 16
SWEEP_ROW_CHUNKS = ((1, 1), (2, 4), (5, 16), (17, 64), (65, 128), (129, 192))
SWEEP_ROW_WEIGHTS = (0.15, 0.25, 0.2, 0.2, 0.1, 0.1)
LINE_CHUNKS = 64
TMEM_CHUNKS = 16384


def sweep_columns(rng, row_chunks, whole=False):
    """Tensor row length and box start of dimension 0 in chunks: the box covers the tensor
    row, lies inside it, hangs over its start, its end or both, or misses it."""
    shape = "whole" if whole else str(rng.choice(
        ["whole", "inside", "left", "right", "both", "outside"],
        p=[0.35, 0.15, 0.15, 0.15, 0.12, 0.08]))
    if row_chunks < 3 and shape == "both" or row_chunks < 2 and shape in ("left", "right"):
        shape = "whole"
    if shape == "whole":
        return row_chunks, 0
    if shape == "inside":
        start = int(rng.integers(1, 5))
        return start + row_chunks + int(rng.integers(0, 5)), start
    if shape == "left":
        # ending at the end of the tensor row keeps the row in bounds to its end
        start = -int(rng.integers(1, row_chunks))
        return row_chunks + start + int(rng.integers(0, 3)), start
    if shape == "right":
        start = int(rng.integers(0, 3))
        return start + int(rng.integers(1, row_chunks)), start
    if shape == "both":
        inside = int(rng.integers(1, row_chunks - 1))
        return inside, -int(rng.integers(1, row_chunks - inside))
    extent = int(rng.integers(1, 5))
    if rng.random() < 0.5:
        return extent, extent + int(rng.integers(0, 3))
    return extent, -row_chunks - int(rng.integers(0, 3))


def sweep_dimension(rng, size, whole=False):
    """Extent and box start of an outer dimension: covered exactly, inside, or hanging over
    either end (possibly with no row in bounds)."""
    draw = rng.random()
    if whole or draw < 0.5:
        return size, 0
    if draw < 0.65:
        start = int(rng.integers(1, 3))
        return start + size + int(rng.integers(0, 2)), start
    while True:
        below, above = int(rng.integers(0, 3)), int(rng.integers(0, 3))
        # a box with no row in bounds is kept rare
        if size > below + above or rng.random() < 0.1:
            return max(1, size - below - above), -below


def sweep_gap(rng, contiguous):
    if contiguous or rng.random() < 0.5:
        return 0
    return 4096 if rng.random() < 0.1 else CHUNK * int(rng.integers(1, 5))


def sweep_tensor(rng, region, row_chunks, sizes, trait):
    """A tensor in its own region and the box start of a box of row_chunks chunks per row
    and sizes[0:3] rows in dimensions 1 to 3."""
    esize = int(rng.integers(0, 3))
    per_chunk = CHUNK // cm.ESIZE_BYTES[esize]
    contiguous = trait is not None
    extent0, start0 = sweep_columns(rng, row_chunks, whole=contiguous)
    outer = [sweep_dimension(rng, size, whole=trait == "chain") for size in sizes]
    if trait == "gaps":
        # rows over the end of dimension 1 between rows that meet in memory
        outer[0] = (sizes[0] - int(rng.integers(1, sizes[0])), 0)
    strides = [extent0 * CHUNK + sweep_gap(rng, contiguous)]
    for extent, _ in outer[:2]:
        strides.append(strides[-1] * extent + sweep_gap(rng, contiguous))
    span = strides[-1] * outer[2][0]
    base = region + CHUNK * int(rng.integers(0, 512))
    assert base + span <= region + SWEEP_REGION, "tensor outgrows its region"
    tensor = cm.Tensor(esize=esize, base=base,
                       extent=[extent0 * per_chunk] + [extent for extent, _ in outer],
                       stride=strides)
    return tensor, [start0 * per_chunk] + [start for _, start in outer]


def factor_rows(rng, rows):
    """Box sizes of dimensions 1 to 3 whose product is rows."""
    sizes = []
    for _ in range(2):
        divisors = [d for d in range(1, rows + 1) if rows % d == 0]
        sizes.append(int(rng.choice(divisors)))
        rows //= sizes[-1]
    return sizes + [rows]


def sweep_pairs(rng, count):
    """Random LOAD boxes, each stored again from the same tmem rows through a tensor of its
    own shape. The first three pairs take a row over 2 KiB, a chain of contiguous rows over
    2 KiB, and contiguous rows with out-of-bounds rows between them."""
    pairs = []
    line = 0
    for number in range(count):
        trait = ("long", "chain", "gaps")[number] if number < 3 else None
        if trait == "long":
            row_chunks = int(rng.integers(129, 193))
        elif trait == "chain":
            row_chunks = int(rng.integers(1, 9))
        else:
            low, high = SWEEP_ROW_CHUNKS[rng.choice(len(SWEEP_ROW_CHUNKS), p=SWEEP_ROW_WEIGHTS)]
            row_chunks = int(rng.integers(low, high + 1))
        budget = max(1, SWEEP_BOX_BYTES // (row_chunks * CHUNK))
        if trait == "chain":
            rows = int(rng.integers(RUN_LIMIT // (row_chunks * CHUNK) + 1, budget + 1))
            sizes = [rows, 1, 1]
        elif trait == "gaps":
            sizes = [int(rng.integers(2, 5)), int(rng.integers(2, 4)), 1]
        else:
            while True:
                sizes = [int(rng.integers(1, 13)), int(rng.integers(1, 4)),
                         int(rng.integers(1, 3))]
                if sizes[0] * sizes[1] * sizes[2] <= budget:
                    break
        rows = sizes[0] * sizes[1] * sizes[2]

        stride = row_chunks + (0 if rng.random() < 0.5 else int(rng.integers(1, 4)))
        base = line * LINE_CHUNKS + int(rng.integers(0, 16))
        end = base + (rows - 1) * stride + row_chunks
        if end > TMEM_CHUNKS:
            break
        line = -(-end // LINE_CHUNKS)
        tmem = cm.TmemDesc(base, stride, int(rng.integers(cm.SWZ_NONE, cm.SWZ_64 + 1)))

        source, load_start = sweep_tensor(rng, SWEEP_SOURCE + number * SWEEP_REGION,
                                          row_chunks, sizes, trait)
        store_sizes = sizes if trait else factor_rows(rng, rows)
        target, store_start = sweep_tensor(rng, SWEEP_TARGET + number * SWEEP_REGION,
                                           row_chunks, store_sizes, trait)
        load = cm.Load(start=load_start, size=[row_chunks * CHUNK // cm.ESIZE_BYTES[
            source.esize]] + sizes, tmem=tmem)
        store = cm.Store(start=store_start, size=[row_chunks * CHUNK // cm.ESIZE_BYTES[
            target.esize]] + store_sizes, tmem=tmem)
        pairs.append((source, load, target, store))
    return pairs


def sweep_fill(memory, rng, tensor, copy, margin):
    """Random bytes on the in-bounds part of every box row and margin bytes on either side."""
    for rows in row_ranges(tensor, copy):
        if rows is not None:
            st.fill_random(memory, rng, rows[0] - margin, rows[1] - rows[0] + 2 * margin)


def sweep_features(pairs):
    """Shapes the draw gives, read from the rule: runs of more than one row, rows over
    2 KiB, runs cut at 2 KiB, runs ended by a row without in-bounds bytes, runs ending in
    16-byte beats, and runs that start off a 64-byte line."""
    seen = dict.fromkeys(("merged", "long row", "run limit", "empty row", "tail", "off line"), 0)
    for source, load, target, store in pairs:
        for tensor, copy in ((source, load), (target, store)):
            run_list = runs(tensor, copy)
            unlimited = runs(tensor, copy, limit=1 << 40)
            rows = [rows for rows in row_ranges(tensor, copy) if rows is not None]
            seen["merged"] += len(run_list) < len(rows)
            seen["long row"] += any(high - low > RUN_LIMIT for low, high in run_list)
            seen["run limit"] += len(run_list) > len(unlimited)
            seen["empty row"] += len(unlimited) > len(merge_intervals(rows))
            seen["tail"] += any(high % LINE for _, high in run_list)
            seen["off line"] += any(low % LINE for low, _ in run_list)
    return seen


async def bursts_sweep(dut, seed):
    """Random LOAD and STORE boxes queued back to back. The AR bursts of every LOAD and the
    AW bursts and strobes of every STORE are checked against Interface, Bursts, and memory
    against the model."""
    rng = np.random.default_rng(seed)
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 60), write_latency=(2, 40),
                                              ar_stall=0.1, r_stall=0.2, aw_stall=0.1,
                                              w_stall=0.2, b_stall=0.2))
    env.checker.write_bursts = []
    pairs = sweep_pairs(rng, SWEEP_PAIRS)
    features = sweep_features(pairs)
    env.log.info("%d LOAD and STORE pairs, commands with %s", len(pairs), features)
    missing = [name for name, count in features.items() if not count]
    assert not missing, f"the draw gives no {', '.join(missing)}"

    builder = st.Builder()
    loaded = [builder.barrier(1, int(np.prod(load.size)) * cm.ESIZE_BYTES[source.esize])
              for source, load, _, _ in pairs]
    builder.sync(idle=True)
    for number, (source, load, target, store) in enumerate(pairs):
        sweep_fill(env.initial, rng, source, load, 0)
        sweep_fill(env.initial, rng, target, store, 64)
        index = number % 8
        source.index, source.qsel = index, cm.Q_LOAD
        target.index, target.qsel = index, cm.Q_STORE
        load.tensor, store.tensor = index, index
        builder.add(source, load.arrive(loaded[number]), target,
                    store.wait(loaded[number], 0))
    begin(env)

    problems = []
    try:
        await env.run_stream(builder.stream, barriers=tuple(loaded), timeout_cycles=60000)
    except CheckFailure as failure:
        problems.append(str(failure))
        await env.wait_axi_quiet(400)

    def owner(address, first):
        number = (address - first) // SWEEP_REGION
        return number if 0 <= number < len(pairs) else None

    for kind, channel, first, place in (("LOAD", "AR", SWEEP_SOURCE, 0),
                                        ("STORE", "AW", SWEEP_TARGET, 2)):
        stray = [burst for burst in env.checker.bursts[channel]
                 if owner(burst[0], first) is None]
        if stray:
            problems.append(f"{channel} {stray[0][0]:#x} outside every tensor")
        for number, pair in enumerate(pairs):
            seen = [burst for burst in env.checker.bursts[channel]
                    if owner(burst[0], first) == number]
            problems += burst_problems(f"{kind} {number}", seen, pair[place], pair[place + 1])

    # every AW strobes exactly the bytes that AXI assigns to it
    for burst in env.checker.write_bursts:
        low, high = burst_range(burst.address, burst.beats - 1, burst.size)
        if Intervals(burst.strobed) != Intervals([(low, high)]):
            problems.append(f"AW {burst.address:#x} len {burst.beats - 1} size {burst.size} "
                            f"strobes {[(hex(a), hex(b)) for a, b in burst.strobed][:4]}, "
                            f"not {low:#x}..{high:#x}")
    env.log.info("%d AR and %d AW bursts checked", len(env.checker.bursts["AR"]),
                 len(env.checker.bursts["AW"]))
    if problems:
        raise CheckFailure("\n".join(problems))


@cocotb.test()
async def bursts_sweep_seed_41(dut):
    """Random LOAD and STORE burst shapes, seed 41."""
    await bursts_sweep(dut, 41)


@cocotb.test()
async def bursts_sweep_seed_42(dut):
    """Random LOAD and STORE burst shapes, seed 42."""
    await bursts_sweep(dut, 42)


@cocotb.test()
async def bursts_sweep_seed_43(dut):
    """Random LOAD and STORE burst shapes, seed 43."""
    await bursts_sweep(dut, 43)
