import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import stimulus as st
from env import (REG_IRQ_ENABLE, REG_IRQ_STATUS, CheckFailure, Env, MemoryTiming,
                 pause_pattern, watchdog)
from model import commands as cm
from model import engine
from model import stimulus as operands
from tb_epilogue import OUT_ESIZE, random_words
from tb_formats_staging import (FULL_BUILD, Staging, mma, random_operand, run_stream,
                                store_region)
from tb_sparse import random_sparse, sparse_mma

CHUNK = 16
LINE_CHUNKS = 64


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


class ChannelCount:
    """Beats handshaken on the AXI channels, the beats that AR and AW asked for, the cycle
    and address of every AR and AW, and how long W beats were held waiting."""

    def __init__(self, dut):
        self.dut = dut
        self.r = 0
        self.w = 0
        self.ar_beats = 0
        self.aw_beats = 0
        self.ar = []  # (cycle, address)
        self.aw = []
        self.longest_w_wait = 0
        self.w_after_refusal = 0  # beats taken in the cycle after WREADY refused them
        cocotb.start_soon(self._count())

    async def _count(self):
        dut = self.dut
        waiting = 0
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            cycle = Env.clock_cycle()
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.r += 1
            if int(dut.m_axi_wvalid.value):
                if int(dut.m_axi_wready.value):
                    self.w += 1
                    self.w_after_refusal += waiting > 0
                    waiting = 0
                else:
                    waiting += 1
                    self.longest_w_wait = max(self.longest_w_wait, waiting)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.ar_beats += int(dut.m_axi_arlen.value) + 1
                self.ar.append((cycle, int(dut.m_axi_araddr.value)))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw_beats += int(dut.m_axi_awlen.value) + 1
                self.aw.append((cycle, int(dut.m_axi_awaddr.value)))

    @staticmethod
    def cycles(bursts, low, high):
        return [cycle for cycle, address in bursts if low <= address < high]

    def check_balanced(self):
        """Every beat that an address asked for moved exactly once."""
        if self.r != self.ar_beats or self.w != self.aw_beats:
            raise CheckFailure(f"R beats {self.r} for {self.ar_beats} asked by AR, W beats "
                               f"{self.w} for {self.aw_beats} asked by AW")


def interleave(rng, *queues):
    """One stream from per-queue command lists, each list's order kept."""
    lists = [list(queue) for queue in queues]
    stream = []
    while any(lists):
        open_lists = [items for items in lists if items]
        stream.append(open_lists[rng.integers(len(open_lists))].pop(0))
    return stream


# OPERAND RATE UNDER A STREAMING LOAD
# MMAs in the short and the long chain of each measurement
RATE_CHAINS = (6, 30)
RATE_K = 32
RATE_N = 8
LOAD_ROWS = 96  # 512-byte rows, more beats than the long chain has cycles
LOAD_ROW_BYTES = 512
LOAD_FIRST_LINE = 16
# operand-port denials per consecutive cycles allowed by the tile memory stall rule
DENIAL_WINDOW = 5


async def timed_chain(env, count, chain, gate, load_stream):
    """Cycles from the store-queue NOP that opens gate to irq_o, with a LOAD streaming.

    The LOAD and the chain are accepted first. The gate opens once R beats flow, and the
    LOAD must still be receiving beats when the last MMA retires, or the figure would not
    be taken under load.
    """
    await env.registers.write(REG_IRQ_ENABLE, 1 << (1 + cm.Q_MMA))
    beats_before = count.r
    await env.send(load_stream + chain)
    while count.r < beats_before + 8:
        await RisingEdge(env.dut.clk)
    await env.send([cm.Nop(qsel=cm.Q_STORE).arrive(gate)])
    start = env.accept_cycles[-1]
    beats_at_start = count.r
    while not int(env.dut.irq.value):
        await RisingEdge(env.dut.clk)
    end = env.cycle
    beats_at_end = count.r
    await env.registers.write(REG_IRQ_STATUS, 0x7F)
    await env.registers.write(REG_IRQ_ENABLE, 0)
    await env.wait_retired(env.model.retired_counts())
    if count.r == beats_at_end:
        raise CheckFailure(f"the LOAD ended before the chain, after {beats_at_end - beats_before} "
                           f"of its beats")
    return end - start, beats_at_end - beats_at_start


async def rate_under_load(dut, seed, same_banks):
    """Chained MMAs of K = 32, sparse and dense FP16, while a LOAD streams into tile memory.

    Every operand sits in lines 0 to 15. The A and metadata reads take one chunk of each of
    64 rows, so they cover every bank by the conflict-free rule, while each B (8 rows of
    4 chunks) takes banks 0 to 31 only. The LOAD writes 512-byte rows from line 16 on,
    either into banks 32 to 63 (its lanes never meet a B read) or into banks 0 to 31 (the
    same banks as B, other rows). Its four lanes name four banks, so no two lanes share one.

    Each chain waits on a gate with all its MMAs queued, and the last one carries the
    irq flag. The span from the NOP that opens the gate to irq_o is taken for a short and
    a long chain, each under its own LOAD, and the difference gives the array cycles per
    MMA. Every loaded row is stored back and every chain's region is stored raw, and all
    of it is compared with the model.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 12)))
    rng = np.random.default_rng(seed)
    count = ChannelCount(dut)
    builder = st.Builder()
    staging = Staging(env.initial, 0x2000_0000)
    b_sparse = random_operand(rng, "fp16", RATE_N, RATE_K).stage(staging)
    b_dense = random_operand(rng, "fp16", RATE_N, RATE_K).stage(staging)
    a_sparse = random_sparse(rng, "fp16", RATE_K).stage(staging)
    a_dense = random_operand(rng, "fp16", 64, RATE_K).stage(staging)
    assert staging.chunk <= LOAD_FIRST_LINE * LINE_CHUNKS
    for operand in (b_sparse, b_dense):
        assert operand.desc.base % LINE_CHUNKS == 0 and operand.desc.stride * RATE_N <= 32
    loaded = staging.finish(builder)
    kinds = [("sparse", 0, RATE_N * RATE_K // 32), ("dense", 1, RATE_N * RATE_K // 16)]
    gates = {(kind, length): builder.barrier(1, qsel=cm.Q_STORE)
             for kind, _, _ in kinds for length in RATE_CHAINS}
    load_bars = {key: builder.barrier(1, LOAD_ROWS * LOAD_ROW_BYTES) for key in gates}
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)

    first_chunk = LOAD_FIRST_LINE * LINE_CHUNKS + (0 if same_banks else 32)
    load_desc = cm.TmemDesc(first_chunk, LINE_CHUNKS, cm.SWZ_NONE)
    sources = {}
    for number, key in enumerate(gates):
        address = 0x3000_0000 + number * 0x10_0000
        st.fill_random(env.initial, rng, address, LOAD_ROWS * LOAD_ROW_BYTES)
        sources[key] = address
    model = begin(env)

    async def body():
        await env.send(builder.stream)
        await env.wait_retired(model.retired_counts())
        figures = {}
        for kind, tile, steps in kinds:
            spans, loads = [], []
            for length in RATE_CHAINS:
                key = (kind, length)
                measurement = list(gates).index(key)
                col_block = 3 if length == RATE_CHAINS[0] else 9
                if kind == "sparse":
                    chain = [sparse_mma(a_sparse, b_sparse, RATE_N, tile, col_block,
                                        c_zero=index == 0) for index in range(length)]
                else:
                    chain = [mma(a_dense, b_dense, RATE_N, tile, col_block, c_zero=index == 0)
                             for index in range(length)]
                chain[0].wait(gates[key], 0)
                chain[-1].irq = True
                load = [cm.Tensor(index=1, esize=cm.ESZ_1, base=sources[key],
                                  extent=[LOAD_ROW_BYTES, LOAD_ROWS, 1, 1],
                                  stride=[LOAD_ROW_BYTES, LOAD_ROW_BYTES * LOAD_ROWS,
                                          LOAD_ROW_BYTES * LOAD_ROWS], qsel=cm.Q_LOAD),
                        cm.Load(tensor=1, size=[LOAD_ROW_BYTES, LOAD_ROWS, 1, 1],
                                tmem=load_desc).arrive(load_bars[key])]
                span, beats = await timed_chain(env, count, chain, gates[key], load)
                spans.append(span)
                loads.append(beats)

                # the loaded rows go back out before the next LOAD overwrites them
                readback = st.Builder()
                readback.store_tensor(1, cm.ESZ_1, 0x5000_0000 + measurement * 0x10_0000,
                                      [LOAD_ROW_BYTES, LOAD_ROWS, 1, 1],
                                      [LOAD_ROW_BYTES, LOAD_ROW_BYTES * LOAD_ROWS,
                                       LOAD_ROW_BYTES * LOAD_ROWS])
                readback.add(cm.Store(tensor=1, size=[LOAD_ROW_BYTES, LOAD_ROWS, 1, 1],
                                      tmem=load_desc).wait(load_bars[key], 0))
                await env.send(readback.stream)
                await env.wait_retired(model.retired_counts())
            figures[kind] = (spans, loads, steps)

        regions = st.Builder()
        for number, (kind, tile, _) in enumerate(kinds):
            for index, col_block in enumerate((3, 9)):
                store_region(regions, 2 * number + index, 0x7000_0000 + (2 * number + index)
                             * 0x1_0000, tile, col_block, RATE_N)
        await env.send(regions.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
        return figures
    figures = await watchdog(body(), 40000)
    assert model.error_history == []

    place = "banks 0 to 31, as B" if same_banks else "banks 32 to 63, apart from B"
    lines = []
    failures = []
    extra_mmas = RATE_CHAINS[1] - RATE_CHAINS[0]
    for kind, (spans, loads, steps) in figures.items():
        per_mma = (spans[1] - spans[0]) / extra_mmas
        limit = steps if not same_banks else steps * DENIAL_WINDOW / (DENIAL_WINDOW - 1)
        lines.append(f"{kind} FP16 K = {RATE_K}, N = {RATE_N} chain beside a LOAD into {place}: "
                     f"chains of {RATE_CHAINS[0]} and {RATE_CHAINS[1]} take {spans[0]} and "
                     f"{spans[1]} cycles with {loads[0]} and {loads[1]} R beats in them, "
                     f"{per_mma:.2f} cycles per MMA of {steps} steps (limit {limit:.2f})")
        if per_mma > limit:
            failures.append(f"{kind} chain at {per_mma:.2f} cycles per MMA of {steps} steps")
    text = "\n".join(lines)
    dut._log.info(text)
    report("mma_rate_load_same_banks" if same_banks else "mma_rate_load_other_banks", text)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def mma_rate_load_other_banks(dut):
    """A LOAD whose lanes never meet a B read: one array step per cycle."""
    await rate_under_load(dut, 221, same_banks=False)


@cocotb.test()
async def mma_rate_load_same_banks(dut):
    """A LOAD into the B banks' other rows: at most one operand denial in 5 cycles."""
    await rate_under_load(dut, 222, same_banks=True)


# SPARSE FP4 RATE UNDER A STREAMING LOAD
FP4_K = 256  # two sparse passes
FP4_STEPS = 2 * (RATE_N // 8) * 8  # passes, column blocks, row blocks
FP4_LOAD_BYTES = LOAD_ROWS * LOAD_ROW_BYTES


def place_b_apart(staging, rows):
    """B rows at stride 16 with SWZ_16. In lines 0 to 7 of any 16 they take banks 0-7, 16-23,
    32-39 and 48-55."""
    rows = np.ascontiguousarray(rows, dtype=np.uint8)
    count, row_bytes = rows.shape
    assert row_bytes <= 8 * CHUNK
    for row in range(count):
        staging.memory.write(staging.address + row * row_bytes, rows[row])
    staging.chunk += -staging.chunk % LINE_CHUNKS
    desc = cm.TmemDesc(staging.chunk, 16, cm.SWZ_16)
    staging.pending.append((staging.address, count, row_bytes, desc))
    staging.chunk += -(-count * 16 // LINE_CHUNKS) * LINE_CHUNKS
    staging.address += -(-count * row_bytes // 4096) * 4096
    return desc


async def fp4_rate_under_load(dut, seed, same_banks):
    """Chained two-pass sparse FP4 MMAs with block scales while a LOAD streams into tmem.

    Each MMA (K = 256, N = 8) takes 16 steps and 16 operand reads: per pass two A chunk
    columns, the metadata and four B chunk columns, and in the first pass the A and the
    B scales as well. The A, metadata and A scale reads name all 64 banks, so the LOAD's
    heads meet them in both cases and can age while they run.

    With same_banks, B sits at stride 8 with SWZ_8 (every bank) and the LOAD writes
    512-byte rows into banks 0 to 31. Otherwise B sits in lines 0 and 1 at stride 16 with
    SWZ_16 and its scales in banks 0 to 7, and the LOAD writes 128-byte rows at stride 16
    into banks 8-15, 24-31, 40-47 and 56-63, which no B or B scale read names.

    Timing and checks are those of rate_under_load. The limit is the operand bound of
    Interface (Tile memory arbitration) in both cases, one denial in any 5 cycles. Full
    rate is promised there only for an MMA whose operand banks meet no head.
    """
    env = await start(dut, seed, MemoryTiming(read_latency=(4, 12)))
    rng = np.random.default_rng(seed)
    count = ChannelCount(dut)
    builder = st.Builder()
    staging = Staging(env.initial, 0x2000_0000)
    a_sparse = random_sparse(rng, "fp4", FP4_K)
    b_sparse = random_operand(rng, "fp4", RATE_N, FP4_K)
    if same_banks:
        a_sparse.stage(staging)
        b_sparse.stage(staging)
        assert b_sparse.desc.stride == 8 and b_sparse.desc.swizzle == cm.SWZ_8
    else:
        # B goes first, into lines 0 and 1. SWZ_16 XORs bit 3 of the bank with bit 3 of
        # the line, so B rows in lines 8 to 15 of any 16 would take the LOAD's banks.
        b_sparse.desc = place_b_apart(staging, operands.operand_bytes("fp4", b_sparse.codes))
        b_sparse.scale_desc = staging.scales(b_sparse.scales)
        assert b_sparse.scale_desc.base % LINE_CHUNKS == 0 and b_sparse.scale_desc.stride == 1
        a_sparse.stage(staging)
    assert staging.chunk <= LOAD_FIRST_LINE * LINE_CHUNKS
    loaded = staging.finish(builder)
    gates = {length: builder.barrier(1, qsel=cm.Q_STORE) for length in RATE_CHAINS}
    load_bars = {length: builder.barrier(1, FP4_LOAD_BYTES) for length in RATE_CHAINS}
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)

    if same_banks:
        row_bytes = LOAD_ROW_BYTES
        load_desc = cm.TmemDesc(LOAD_FIRST_LINE * LINE_CHUNKS, LINE_CHUNKS, cm.SWZ_NONE)
    else:
        row_bytes = 8 * CHUNK
        load_desc = cm.TmemDesc(LOAD_FIRST_LINE * LINE_CHUNKS + 8, 16, cm.SWZ_NONE)
    rows = FP4_LOAD_BYTES // row_bytes
    if not same_banks:
        def banks(desc, count, chunks):
            return {engine.swizzle_bank(desc.base + row * desc.stride + chunk, desc.swizzle)
                    for row in range(count) for chunk in range(chunks)}
        b_banks = (banks(b_sparse.desc, RATE_N, FP4_K * 4 // 8 // CHUNK)
                   | banks(b_sparse.scale_desc, RATE_N, 1))
        load_banks = banks(load_desc, rows, row_bytes // CHUNK)
        shared = sorted(b_banks & load_banks)
        assert not shared, f"B and the LOAD share banks {shared}"
    extent = [row_bytes, rows, 1, 1]
    stride = [row_bytes, row_bytes * rows, row_bytes * rows]
    sources = {}
    for number, length in enumerate(RATE_CHAINS):
        sources[length] = 0x3000_0000 + number * 0x10_0000
        st.fill_random(env.initial, rng, sources[length], FP4_LOAD_BYTES)
    model = begin(env)
    col_blocks = {RATE_CHAINS[0]: 3, RATE_CHAINS[1]: 9}

    async def body():
        await env.send(builder.stream)
        await env.wait_retired(model.retired_counts())
        spans, loads = [], []
        for number, length in enumerate(RATE_CHAINS):
            chain = [sparse_mma(a_sparse, b_sparse, RATE_N, 0, col_blocks[length],
                                c_zero=index == 0) for index in range(length)]
            chain[0].wait(gates[length], 0)
            chain[-1].irq = True
            load = [cm.Tensor(index=1, esize=cm.ESZ_1, base=sources[length], extent=extent,
                              stride=stride, qsel=cm.Q_LOAD),
                    cm.Load(tensor=1, size=extent, tmem=load_desc).arrive(load_bars[length])]
            span, beats = await timed_chain(env, count, chain, gates[length], load)
            spans.append(span)
            loads.append(beats)

            readback = st.Builder()
            readback.store_tensor(1, cm.ESZ_1, 0x5000_0000 + number * 0x10_0000, extent, stride)
            readback.add(cm.Store(tensor=1, size=extent, tmem=load_desc)
                         .wait(load_bars[length], 0))
            await env.send(readback.stream)
            await env.wait_retired(model.retired_counts())

        regions = st.Builder()
        for number, length in enumerate(RATE_CHAINS):
            store_region(regions, 2 + number, 0x7000_0000 + number * 0x1_0000, 0,
                         col_blocks[length], RATE_N)
        await env.send(regions.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
        return spans, loads
    spans, loads = await watchdog(body(), 40000)
    assert model.error_history == []

    name = "mma_rate_fp4_load_same_banks" if same_banks else "mma_rate_fp4_load_other_banks"
    place = ("banks 0 to 31, among those of B" if same_banks
             else "banks 8-15, 24-31, 40-47 and 56-63, apart from B")
    per_mma = (spans[1] - spans[0]) / (RATE_CHAINS[1] - RATE_CHAINS[0])
    limit = FP4_STEPS * DENIAL_WINDOW / (DENIAL_WINDOW - 1)
    text = (f"sparse FP4 K = {FP4_K}, N = {RATE_N} chain beside a LOAD into {place}: chains of "
            f"{RATE_CHAINS[0]} and {RATE_CHAINS[1]} take {spans[0]} and {spans[1]} cycles with "
            f"{loads[0]} and {loads[1]} R beats in them, {per_mma:.2f} cycles per MMA of "
            f"{FP4_STEPS} steps (limit {limit:.2f})")
    dut._log.info(text)
    report(name, text)
    # the array takes one step per cycle at most, so less means a broken measurement
    assert per_mma >= FP4_STEPS, f"{per_mma:.2f} cycles per MMA of {FP4_STEPS} steps"
    assert per_mma <= limit, (f"sparse FP4 chain at {per_mma:.2f} cycles per MMA of "
                              f"{FP4_STEPS} steps")


@cocotb.test()
async def mma_rate_fp4_load_other_banks(dut):
    """Sparse FP4 beside a LOAD that no B read meets: at most one denial in 5 cycles."""
    await fp4_rate_under_load(dut, 225, same_banks=False)


@cocotb.test()
async def mma_rate_fp4_load_same_banks(dut):
    """Sparse FP4 beside a LOAD into the B banks: at most one denial in 5 cycles."""
    await fp4_rate_under_load(dut, 226, same_banks=True)


# ONE WRITE BEAT BESIDE A LONG SPARSE FP4 MMA
BEAT_K = 1024  # eight sparse passes
BEAT_STEPS = 8 * (RATE_N // 8) * 8  # passes, column blocks, row blocks
BEAT_BYTES = 64  # one R beat, four chunks on four banks
BEAT_LATENCIES = range(20, 52)  # 32 consecutive cycles, four passes of the MMA


async def timed_mma(env, gate, commands):
    """Cycles from the store-queue NOP that opens gate to irq_o, with commands queued, and
    the cycles of the R beats in that span counted from the same NOP."""
    await env.registers.write(REG_IRQ_ENABLE, 1 << (1 + cm.Q_MMA))
    await env.send(commands)
    await env.send([cm.Nop(qsel=cm.Q_STORE).arrive(gate)])
    start = env.accept_cycles[-1]
    beats = []
    while not int(env.dut.irq.value):
        await RisingEdge(env.dut.clk)
        if int(env.dut.m_axi_rvalid.value) and int(env.dut.m_axi_rready.value):
            beats.append(env.cycle - start)
    end = env.cycle
    await env.registers.write(REG_IRQ_STATUS, 0x7F)
    await env.registers.write(REG_IRQ_ENABLE, 0)
    await env.wait_retired(env.model.retired_counts())
    return end - start, beats


async def beat_beside_sparse_fp4(dut, seed):
    """A one-beat LOAD into the banks of B beside a sparse FP4 MMA of 8 passes at N = 8.

    The LOAD and the MMA wait on one gate, and the read latency of the memory, fixed for each
    measurement, moves the beat one cycle later from one measurement to the next, so it lands
    in each of 32 consecutive cycles of the MMA, four passes with a four-read A unit among
    them. Its four writes are accepted in one cycle on four banks, which no other lane names.
    By the head bound of Interface (Tile memory arbitration) their heads are aged in at most
    4 cycles, so they deny the operand port at most once, and one denied read costs an MMA
    of eight or more passes no array cycle. Every span from the gate to irq_o must therefore
    equal the span without a LOAD. Whether a measurement produces a denial, and whether it
    falls on the B read ahead of the four-read A unit, is not seen at the ports.
    """
    timing = MemoryTiming(read_latency=(BEAT_LATENCIES[0], BEAT_LATENCIES[0]))
    env = await start(dut, seed, timing)
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    staging = Staging(env.initial, 0x2000_0000)
    a_sparse = random_sparse(rng, "fp4", BEAT_K).stage(staging)
    b_sparse = random_operand(rng, "fp4", RATE_N, BEAT_K).stage(staging)
    loaded = staging.finish(builder)
    gate = builder.barrier(1, qsel=cm.Q_STORE)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)

    first_chunk = -(-staging.chunk // LINE_CHUNKS) * LINE_CHUNKS
    load_desc = cm.TmemDesc(first_chunk, LINE_CHUNKS, cm.SWZ_NONE)
    desc = b_sparse.desc
    row_chunks = BEAT_K * 4 // 8 // CHUNK
    b_banks = {engine.swizzle_bank(desc.base + row * desc.stride + chunk, desc.swizzle)
               for row in range(RATE_N) for chunk in range(row_chunks)}
    beat_banks = {(first_chunk + chunk) % LINE_CHUNKS for chunk in range(BEAT_BYTES // CHUNK)}
    assert beat_banks <= b_banks, f"beat banks {sorted(beat_banks)} not all among those of B"
    source = 0x3000_0000
    st.fill_random(env.initial, rng, source, BEAT_BYTES)
    model = begin(env)
    arrivals = {}

    async def body():
        await env.send(builder.stream)
        await env.wait_retired(model.retired_counts())
        spans = {}
        for number, latency in enumerate([None, *BEAT_LATENCIES, None]):
            commands = []
            if latency is not None:
                env.timing.read_latency = (latency, latency)
                commands = [cm.Tensor(index=1, esize=cm.ESZ_1, base=source,
                                      extent=[BEAT_BYTES, 1, 1, 1],
                                      stride=[BEAT_BYTES, BEAT_BYTES, BEAT_BYTES],
                                      qsel=cm.Q_LOAD),
                            cm.Load(tensor=1, size=[BEAT_BYTES, 1, 1, 1], tmem=load_desc)
                            .wait(gate, number % 2)]
            command = sparse_mma(a_sparse, b_sparse, RATE_N, 0, 5).wait(gate, number % 2)
            command.irq = True
            span, beats = await timed_mma(env, gate, commands + [command])
            if len(beats) != (latency is not None):
                raise CheckFailure(f"{len(beats)} R beats before irq_o at latency {latency}")
            spans.setdefault(latency, []).append(span)
            arrivals[latency] = beats

        regions = st.Builder()
        store_region(regions, 2, 0x7000_0000, 0, 5, RATE_N)
        await env.send(regions.stream)
        await env.wait_retired(model.retired_counts())
        await env.scoreboard()
        return spans
    spans = await watchdog(body(), 60000)
    assert model.error_history == []

    baseline = spans.pop(None)
    if baseline[0] != baseline[1]:
        raise CheckFailure(f"spans without a LOAD differ: {baseline}")
    late = {latency: span[0] - baseline[0] for latency, span in spans.items()
            if span[0] != baseline[0]}
    text = (f"sparse FP4 K = {BEAT_K}, N = {RATE_N}, {BEAT_STEPS} steps, beside one 64-byte "
            f"LOAD into the banks of B at read latencies {BEAT_LATENCIES[0]} to "
            f"{BEAT_LATENCIES[-1]} (beat in cycles {arrivals[BEAT_LATENCIES[0]][0]} to "
            f"{arrivals[BEAT_LATENCIES[-1]][0]} after the gate): {baseline[0]} cycles from the "
            f"gate to irq_o without the LOAD, and {len(spans) - len(late)} of {len(spans)} "
            f"latencies the same")
    if late:
        text += ", longer at " + ", ".join(f"{latency} (+{extra})"
                                           for latency, extra in sorted(late.items()))
    dut._log.info(text)
    report("mma_rate_fp4_beat_same_banks", text)
    assert not late, text


@cocotb.test()
async def mma_rate_fp4_beat_same_banks(dut):
    """One write beat into the B banks, swept over four passes: no array cycle lost."""
    await beat_beside_sparse_fp4(dut, 227)


# STORE_ACC BESIDE MMAS, LOADS AND STORES
ARITHMETIC_OUT = [cm.OUT_FP32, cm.OUT_FP16, cm.OUT_BF16, cm.OUT_E4M3]


def store_acc(rng, vectors, table, address, tile, col_block, n, wait=None, arrive=None):
    """TENSOR and STORE_ACC of a 64 x N region in a random output format."""
    out_fmt = int(rng.choice([cm.OUT_RAW] + ARITHMETIC_OUT))
    esize = OUT_ESIZE[out_fmt]
    row_stride = -(-n * cm.ESIZE_BYTES[esize] // CHUNK) * CHUNK
    tensor = cm.Tensor(index=table, esize=esize, base=address, extent=[n, 64, 1, 1],
                       stride=[row_stride, row_stride * 64, row_stride * 64], qsel=cm.Q_STORE)
    arithmetic = out_fmt != cm.OUT_RAW
    command = cm.StoreAcc(tensor=table, tile=tile, col_block=col_block, n=n, out_fmt=out_fmt,
                          relu=arithmetic and bool(rng.integers(2)),
                          scale_en=arithmetic and bool(rng.integers(2)),
                          bias_en=arithmetic and bool(rng.integers(2)),
                          scale_base=vectors[0], bias_base=vectors[1])
    if wait is not None:
        command.wait(*wait)
    if arrive is not None:
        command.arrive(arrive)
    return [tensor, command]


def copy_box(table, queue, address, rows, row_bytes):
    return cm.Tensor(index=table, esize=cm.ESZ_1, base=address, extent=[row_bytes, rows, 1, 1],
                     stride=[row_bytes, row_bytes * rows, row_bytes * rows], qsel=queue)


async def store_acc_beside_traffic(dut, seed):
    """STORE_ACC of one tile while MMAs accumulate into the other and a LOAD and a STORE run.

    On the store tile, M1 writes region R1 and the STORE_ACC of R1 waits for it, and M3
    takes R1 as C and overwrites it only after that STORE_ACC has arrived, so both orders
    of Interface between an MMA and a STORE_ACC on one tile are used. The M2 chain takes C
    from a second region of the store tile while that STORE_ACC reads the tile, and then a
    long chain accumulates into the other tile. The memory adds random R, W and B gaps, the
    vector core random gaps between commands, and every stored byte is compared with the
    model. The first STORE_ACC, the STORE and the LOAD must each have issued bursts before
    the long chain's region is stored, so they ran beside it.
    """
    rng = np.random.default_rng(seed)
    timing = MemoryTiming(read_latency=(2, int(rng.integers(20, 120))), write_latency=(2, 80),
                          ar_stall=0.1, r_stall=0.3, aw_stall=0.1, w_stall=0.4, b_stall=0.4)
    env = await start(dut, seed, timing)
    env.command_gaps = pause_pattern(random.Random(seed), 0.4)
    count = ChannelCount(dut)
    builder = st.Builder()
    fmt = str(rng.choice(["fp16", "bf16"]))
    store_tile = int(rng.integers(2))
    mma_tile = 1 - store_tile
    k_chain, n_chain = 256, 8 * int(rng.integers(4, 13))
    chain_block = int(rng.integers(0, 33 - n_chain // 8))
    k_store = int(rng.choice([32, 64]))
    n_first, n_second = 8 * int(rng.integers(2, 9)), 8 * int(rng.integers(2, 9))
    first_block = int(rng.integers(0, 16 - n_first // 8 + 1))
    second_block = 16 + int(rng.integers(0, 16 - n_second // 8 + 1))

    staging = Staging(env.initial, 0x1000_0000)
    a_chain = random_operand(rng, fmt, 64, k_chain).stage(staging)
    b_chain = random_operand(rng, fmt, n_chain, k_chain).stage(staging)
    a_store = random_operand(rng, fmt, 64, k_store).stage(staging)
    b_store = random_operand(rng, fmt, max(n_first, n_second), k_store).stage(staging)
    vectors = (staging.vector(random_words(rng, 256)),
               staging.vector(random_words(rng, 256, -30, 12)))
    payload_rows, payload_bytes = 64, 256
    payload = staging.place(rng.integers(0, 256, (payload_rows, payload_bytes)), plain=True)
    loaded = staging.finish(builder)
    stream_rows, stream_bytes = 96, 512
    stream_desc = cm.TmemDesc(-(-staging.chunk // LINE_CHUNKS) * LINE_CHUNKS,
                              stream_bytes // CHUNK, cm.SWZ_NONE)
    stream_source = 0x3000_0000
    st.fill_random(env.initial, rng, stream_source, stream_rows * stream_bytes)
    chain_done, first_done, second_done, third_done = (
        builder.barrier(1, qsel=cm.Q_MMA) for _ in range(4))
    first_stored = builder.barrier(1, qsel=cm.Q_STORE)
    streamed = builder.barrier(1, stream_rows * stream_bytes)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    builder.sync(idle=True)

    # MMA QUEUE
    def store_mma(n, col_block, c_zero):
        return mma(a_store, b_store, n, store_tile, col_block, c_zero=c_zero)

    mmas = [store_mma(n_first, first_block, True).arrive(first_done)]
    mmas += [store_mma(n_second, second_block, index == 0) for index in range(3)]
    mmas[-1].arrive(second_done)
    chain_length = int(rng.integers(3, 5))
    for index in range(chain_length):
        command = mma(a_chain, b_chain, n_chain, mma_tile, chain_block, c_zero=index == 0)
        mmas.append(command.arrive(chain_done) if index == chain_length - 1 else command)
    mmas.append(store_mma(n_first, first_block, False).wait(first_stored, 0)
                .arrive(third_done))

    # STORE QUEUE
    out = 0x6000_0000
    stores = store_acc(rng, vectors, 0, out, store_tile, first_block, n_first,
                       wait=(first_done, 0), arrive=first_stored)
    stores += [copy_box(1, cm.Q_STORE, out + 0x10_0000, payload_rows, payload_bytes),
               cm.Store(tensor=1, size=[payload_bytes, payload_rows, 1, 1], tmem=payload)]
    stores += store_acc(rng, vectors, 2, out + 0x20_0000, store_tile, second_block, n_second,
                        wait=(second_done, 0))
    stores += store_acc(rng, vectors, 3, out + 0x30_0000, mma_tile, chain_block, n_chain,
                        wait=(chain_done, 0))
    stores += store_acc(rng, vectors, 4, out + 0x40_0000, store_tile, first_block, n_first,
                        wait=(third_done, 0))
    stores += [copy_box(5, cm.Q_STORE, out + 0x50_0000, stream_rows, stream_bytes),
               cm.Store(tensor=5, size=[stream_bytes, stream_rows, 1, 1],
                        tmem=stream_desc).wait(streamed, 0)]

    # LOAD QUEUE
    loads = [copy_box(1, cm.Q_LOAD, stream_source, stream_rows, stream_bytes),
             cm.Load(tensor=1, size=[stream_bytes, stream_rows, 1, 1],
                     tmem=stream_desc).arrive(streamed)]
    builder.stream += interleave(rng, mmas, stores, loads)
    model = begin(env)
    await run_stream(env, builder.stream, 60000)
    assert model.error_history == []
    count.check_balanced()

    # the traffic around the long chain
    chain_stored = min(count.cycles(count.aw, out + 0x30_0000, out + 0x40_0000))
    first_store = count.cycles(count.aw, out, out + 0x10_0000)
    copy_store = count.cycles(count.aw, out + 0x10_0000, out + 0x20_0000)
    stream_load = count.cycles(count.ar, stream_source, stream_source + 0x10_0000)
    env.log.info("first AW of the chain's region at cycle %d, first STORE_ACC AWs %d to %d, "
                 "STORE AWs from %d, LOAD ARs %d to %d", chain_stored, min(first_store),
                 max(first_store), min(copy_store), min(stream_load), max(stream_load))
    assert max(first_store) < chain_stored, "the first STORE_ACC did not run beside the chain"
    assert min(copy_store) < chain_stored, "the STORE did not run beside the chain"
    assert min(stream_load) < chain_stored, "the LOAD did not run beside the chain"


@cocotb.test()
async def store_acc_beside_traffic_seed_231(dut):
    await store_acc_beside_traffic(dut, 231)


@cocotb.test()
async def store_acc_beside_traffic_seed_232(dut):
    await store_acc_beside_traffic(dut, 232)


@cocotb.test()
async def store_acc_beside_traffic_seed_233(dut):
    await store_acc_beside_traffic(dut, 233)


# LONG MIXED STREAM UNDER WREADY STRETCHES
def w_ready_stretches(rng):
    """Pauses of the W sink: long stretches held low, stretches toggling every cycle, and
    stretches open or randomly paused."""
    while True:
        kind = rng.choice(("low", "toggle", "open", "random"))
        length = rng.randint(64, 400) if kind != "open" else rng.randint(16, 120)
        for cycle in range(length):
            if kind == "low":
                yield True
            elif kind == "toggle":
                yield cycle % 2 == 0
            elif kind == "random":
                yield rng.random() < 0.5
            else:
                yield False


MIXED_JOBS = 8


async def mixed_stream_w_ready_stretches(dut, seed):
    """Jobs of LOAD, chained MMAs, STORE and STORE_ACC, each with barriers initialized in
    mid-stream, while WREADY is held low for hundreds of cycles or toggles every cycle.

    Each job loads A and B into one of two slots, reads A back with a STORE, accumulates
    into a random region and stores it through the epilogue. Every beat that an address
    asked for must move exactly once, and the stream must complete within the cycle
    watchdog. A W beat must have waited through a whole low stretch, and many beats must
    have been taken right after a refusal, or the stretches missed the traffic.
    """
    rng = np.random.default_rng(seed)
    timing = MemoryTiming(read_latency=(4, 60), write_latency=(2, 40), r_stall=0.2,
                          b_stall=0.2)
    env = await start(dut, seed, timing)
    env.axi.w.set_pause_generator(w_ready_stretches(random.Random(seed)))
    count = ChannelCount(dut)
    builder = st.Builder()
    staging = Staging(env.initial, 0x1000_0000)
    vectors = (staging.vector(random_words(rng, 256)),
               staging.vector(random_words(rng, 256, -30, 12)))
    loaded = staging.finish(builder)
    builder.sync(idle=True)
    next_bar = builder.next_bar

    slot_chunks = (16384 - 128) // 2
    loads, mmas, stores = [], [], []
    slot_free = [None, None]
    stored = []  # (tile, first column, end column) since the last wait of the MMA queue
    latest_store = None
    for number in range(MIXED_JOBS):
        fmt = int(rng.choice([cm.FMT_FP16, cm.FMT_BF16]))
        n = 8 * int(rng.integers(1, 17))
        k = 16 * int(rng.integers(1, 9))
        tile = int(rng.integers(2))
        col_block = int(rng.integers(0, 33 - n // 8))
        chain = int(rng.integers(1, 4))
        slot = number % 2
        base = 128 + slot * slot_chunks
        in_address = 0x2000_0000 + number * 0x10_0000
        a = st.place_operand(env.initial, st.float_codes(rng, fmt, (64, k)), in_address, base)
        a_stride, _ = st.operand_stride(k)
        b = st.place_operand(env.initial, st.float_codes(rng, fmt, (n, k)),
                             in_address + 0x8_0000, base + 64 * a_stride)
        operands_in, mma_out, store_out = next_bar, next_bar + 1, next_bar + 2
        next_bar += 3

        job = st.Builder()
        job.add(cm.BarrierInit(bar=operands_in, arrivals=2, bytes=a.box_bytes + b.box_bytes),
                cm.BarrierInit(bar=mma_out, arrivals=1),
                cm.BarrierInit(bar=store_out, arrivals=1))
        st.load_operand(job, a, 2, wait=slot_free[slot], arrive=operands_in)
        st.load_operand(job, b, 3, arrive=operands_in)
        loads += job.stream
        slot_free[slot] = (store_out, 0)

        columns = (col_block * 8, col_block * 8 + n)
        if latest_store is not None and any(
                stored_tile == tile and low < columns[1] and columns[0] < high
                for stored_tile, low, high in stored):
            mmas.append(cm.Nop(qsel=cm.Q_MMA).wait(*latest_store))
            stored = []
        for index in range(chain):
            command = st.mma(a, b, fmt, n, k, tile, col_block, c_zero=index == 0)
            if index == 0:
                command.wait(operands_in, 0)
            if index == chain - 1:
                command.arrive(mma_out)
            mmas.append(command)

        out = 0x6000_0000 + number * 0x20_0000
        readback = st.Builder()
        readback.store_tensor(6, cm.ESZ_2, out + 0x10_0000, [k, 64, 1, 1],
                              [a.row_stride, a.row_stride * 64, a.row_stride * 64])
        readback.add(cm.Store(tensor=6, size=[k, 64, 1, 1], tmem=a.desc)
                     .wait(operands_in, 0))
        stores += readback.stream
        stores += store_acc(rng, vectors, number % 6, out, tile, col_block, n,
                            wait=(mma_out, 0), arrive=store_out)
        latest_store = (store_out, 0)
        stored.append((tile, columns[0], columns[1]))
    assert next_bar <= 32
    builder.stream += interleave(rng, loads, mmas, stores)
    model = begin(env)
    await run_stream(env, builder.stream, 120000)
    assert model.error_history == []
    assert all(item.status == "done" for queue in model.retirements for item in queue)
    count.check_balanced()
    env.log.info("%d W beats and %d R beats, each once; longest W wait %d cycles, %d beats "
                 "taken after a refusal", count.w, count.r, count.longest_w_wait,
                 count.w_after_refusal)
    assert count.longest_w_wait >= 64, "no W beat waited out a low stretch"
    assert count.w_after_refusal >= 100, f"{count.w_after_refusal} beats taken after a refusal"


@cocotb.test()
async def mixed_stream_w_ready_stretches_seed_241(dut):
    await mixed_stream_w_ready_stretches(dut, 241)
