import cocotb
import numpy as np

import stimulus as st
from env import CheckFailure, MemoryTiming, watchdog
from model import commands as cm
from model.engine import AxiFaults
from tb_errors import FP16, begin, clear_halt, drain, finish, operand
from tb_store_order import TOP
from tb_store_order import start as start_env
from tb_top import burst_problems

ZONE = 8192  # bytes below 2^40 that the cases use
LOW_SOURCE = 0x4000_0000  # random rows stored into the top of the address space
LOW_COPY = 0x4800_0000  # copies of what the LOADs read there
SECOND = 4096  # tmem chunk of the rows from LOW_SOURCE

# BOXES ENDING AT 2^40
# (tensor base below 2^40, extent, row pitch, box start, box size, tmem stride), all with
# 4-byte elements and one tmem row per box row.
TOP_SHAPES = {
    # one 48-byte row whose 64-byte beat starts inside its line
    "row_off_line": (64, (16, 1), 64, (4, 0), (12, 1), 4),
    # 192 contiguous 16-byte rows, two 2 KiB runs, the second ending at 2^40
    "short_rows": (3072, (4, 192), 16, (0, 0), (4, 192), 1),
    # a box past the tensor end in dimensions 0 and 1, rows of 192 in-bounds bytes up to 2^40
    "overhang": (1024, (64, 4), 256, (16, 1), (64, 4), 16),
}


async def start(dut, seed, faults=None):
    timing = MemoryTiming(read_latency=(4, 40), r_stall=0.2, w_stall=0.2, b_stall=0.2)
    return await start_env(dut, seed, timing, faults)


def tensor_entry(builder, queue, index, base, extent, pitch):
    add = builder.load_tensor if queue == cm.Q_LOAD else builder.store_tensor
    extent4 = [extent[0], extent[1], 1, 1]
    return add(index, cm.ESZ_4, base, extent4, [pitch, pitch * extent[1], pitch * extent[1]])


def box(shape, tensor, tmem_base):
    _, _, _, start_at, size, tmem_stride = shape
    return dict(tensor=tensor, start=[start_at[0], start_at[1], 0, 0],
                size=[size[0], size[1], 1, 1],
                tmem=cm.TmemDesc(tmem_base, tmem_stride, cm.SWZ_NONE))


def box_bytes(shape):
    size = shape[4]
    return size[0] * size[1] * 4


# LOADS AND STORES UP TO 2^40
@cocotb.test()
async def top_boxes_to_2_40(dut):
    """LOADs of boxes ending at 2^40 into tmem, STOREs of other rows into the same boxes and
    copies of what was read, each checked against the burst rule and the model."""
    seed = 301
    env = await start(dut, seed)
    rng = np.random.default_rng(seed)
    st.fill_random(env.initial, rng, TOP - ZONE, ZONE)
    st.fill_random(env.initial, rng, LOW_SOURCE, ZONE)
    st.fill_random(env.initial, rng, LOW_COPY, ZONE)
    model = begin(env)
    problems = []
    loaded = []

    async def shape_run(number, name, shape):
        span, extent, pitch = shape[:3]
        top = TOP - span
        builder = st.Builder(next_bar=number)
        top_load = tensor_entry(builder, cm.Q_LOAD, 0, top, extent, pitch)
        low_load = tensor_entry(builder, cm.Q_LOAD, 1, LOW_SOURCE + ZONE - span, extent, pitch)
        top_store = tensor_entry(builder, cm.Q_STORE, 0, top, extent, pitch)
        low_store = tensor_entry(builder, cm.Q_STORE, 1, LOW_COPY + ZONE - span, extent, pitch)
        bar = builder.barrier(2, 2 * box_bytes(shape))
        loaded.append(bar)
        load = builder.add(cm.Load(**box(shape, 0, 0)).arrive(bar))
        source = builder.add(cm.Load(**box(shape, 1, SECOND)).arrive(bar))
        store = builder.add(cm.Store(**box(shape, 0, SECOND)).wait(bar, 0))
        copy = builder.add(cm.Store(**box(shape, 1, 0)).wait(bar, 0))

        reads = len(env.checker.bursts["AR"])
        writes = len(env.checker.bursts["AW"])
        await drain(env, builder.stream)
        ar = env.checker.bursts["AR"][reads:]
        aw = env.checker.bursts["AW"][writes:]
        env.log.info("%s: AR %s, AW %s", name, ar, aw)
        for kind, seen, tensor, command in (
                ("top LOAD", [b for b in ar if b[0] >= TOP - ZONE], top_load, load),
                ("low LOAD", [b for b in ar if b[0] < TOP - ZONE], low_load, source),
                ("top STORE", [b for b in aw if b[0] >= TOP - ZONE], top_store, store),
                ("low STORE", [b for b in aw if b[0] < TOP - ZONE], low_store, copy)):
            problems.extend(f"{name} {problem}"
                            for problem in burst_problems(kind, seen, tensor, command))

    async def body():
        for number, (name, shape) in enumerate(TOP_SHAPES.items()):
            await shape_run(number, name, shape)
        await finish(env, barriers=tuple(loaded))
    await watchdog(body(), 30000)
    assert model.error_history == [], model.error_history
    if problems:
        raise CheckFailure("\n".join(problems))


# READ ERROR BELOW 2^40
@cocotb.test()
async def load_error_last_beat_below_2_40(dut):
    """SLVERR on the last beat of a 1 KiB LOAD burst ending at 2^40. The log names the beat
    at 2^40 - 64, and after HALT_CLEAR the LOAD runs again and its copy matches."""
    seed = 302
    faults = AxiFaults()
    env = await start(dut, seed, faults)
    rng = np.random.default_rng(seed)
    st.fill_random(env.initial, rng, TOP - 1024, 1024)
    shape = (1024, (256, 1), 1024, (0, 0), (256, 1), 64)
    builder = st.Builder()
    tensor_entry(builder, cm.Q_LOAD, 0, TOP - 1024, shape[1], shape[2])
    tensor_entry(builder, cm.Q_STORE, 0, LOW_COPY, shape[1], shape[2])
    faulted = builder.barrier(1, 1024)
    builder.add(cm.Load(**box(shape, 0, 0)).arrive(faulted))
    model = begin(env)

    async def body():
        faults.reads.append((TOP - 64, TOP - 48, 2))
        await drain(env, builder.stream)
        [record] = model.error_history
        assert (record.queue, record.opcode, record.err, record.detail) == (
            cm.Q_LOAD, cm.OP_LOAD, cm.ERR_AXI_SLVERR, TOP - 64), f"model record {record}"
        await finish(env, barriers=(faulted,))

        await clear_halt(env, cm.Q_LOAD)
        faults.reads.clear()
        again = st.Builder(next_bar=1)
        loaded = again.barrier(1, 1024)
        again.add(cm.Load(**box(shape, 0, 0)).arrive(loaded))
        again.add(cm.Store(**box(shape, 0, 0)).wait(loaded, 0))
        await drain(env, again.stream)
        await finish(env, barriers=(loaded,))
    await watchdog(body(), 20000)


# STORE_ACC ROW STARTING BELOW ADDRESS 0
@cocotb.test()
async def store_acc_row_before_0(dut):
    """A raw STORE_ACC into a tensor at address 0 whose box starts 3 columns and 2 rows
    before it. Box element 0 of the first in-bounds row then lies at 2^40 - 12, taken modulo
    2^40, and each row is written from its first in-bounds byte."""
    seed = 304
    columns = 16
    row_bytes = 4 * columns
    env = await start(dut, seed)
    rng = np.random.default_rng(seed)
    st.fill_random(env.initial, rng, 0, 64 * row_bytes + 4096)
    builder = st.Builder()
    a = operand(env, rng, 64, 16, 0x1000_0000, 0)
    b = operand(env, rng, columns, 16, 0x1008_0000, 256)
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    mma_done = builder.barrier(1, qsel=cm.Q_MMA)
    st.load_operand(builder, a, 0, arrive=ready)
    st.load_operand(builder, b, 1, arrive=ready)
    builder.add(st.mma(a, b, FP16, columns, 16, tile=0, wait=(ready, 0), arrive=mma_done))
    builder.store_tensor(0, cm.ESZ_4, 0, [columns, 64, 1, 1],
                         [row_bytes, 64 * row_bytes, 64 * row_bytes])
    builder.add(cm.StoreAcc(tensor=0, start=[-3, -2, 0, 0], tile=0, n=columns,
                            out_fmt=cm.OUT_RAW).wait(mma_done, 0))
    begin(env)

    async def body():
        await drain(env, builder.stream)
        aw = [burst for burst in env.checker.bursts["AW"] if burst[0] < 64 * row_bytes]
        assert aw and aw[0][0] == 0, f"STORE_ACC bursts {aw[:4]}"
        await finish(env, barriers=(ready, mma_done))
    await watchdog(body(), 20000)


# DESCRIPTOR PAST 2^40
@cocotb.test()
async def row_past_2_40_wraps(dut):
    """A LOAD and a STORE of one 128-byte row from 2^40 - 64, which Interface, Tensor
    descriptors takes modulo 2^40, so its upper 64 bytes are those at address 0. The LOAD's
    row is copied to low memory for the comparison, and the bursts of the row must follow
    the Interface rule with the part past 2^40 at address 0."""
    seed = 303
    env = await start(dut, seed)
    rng = np.random.default_rng(seed)
    for address in (TOP - 64, 0, LOW_SOURCE, LOW_COPY):
        st.fill_random(env.initial, rng, address, 128)
    shape = (64, (32, 1), 128, (0, 0), (32, 1), 8)
    builder = st.Builder()
    top_load = tensor_entry(builder, cm.Q_LOAD, 0, TOP - 64, shape[1], shape[2])
    tensor_entry(builder, cm.Q_LOAD, 1, LOW_SOURCE, shape[1], shape[2])
    top_store = tensor_entry(builder, cm.Q_STORE, 0, TOP - 64, shape[1], shape[2])
    tensor_entry(builder, cm.Q_STORE, 1, LOW_COPY, shape[1], shape[2])
    loaded = builder.barrier(2, 256)
    load = builder.add(cm.Load(**box(shape, 0, 0)).arrive(loaded))
    builder.add(cm.Load(**box(shape, 1, SECOND)).arrive(loaded))
    store = builder.add(cm.Store(**box(shape, 0, SECOND)).wait(loaded, 0))
    builder.add(cm.Store(**box(shape, 1, 0)).wait(loaded, 0))
    begin(env)

    async def body():
        await drain(env, builder.stream)
        await finish(env, barriers=(loaded,))
    await watchdog(body(), 20000)

    problems = []
    for kind, channel, tensor, command in (("top LOAD", "AR", top_load, load),
                                           ("top STORE", "AW", top_store, store)):
        seen = [burst for burst in env.checker.bursts[channel]
                if burst[0] >= TOP - ZONE or burst[0] < LOW_SOURCE]
        env.log.info("%s: %s", kind, seen)
        problems.extend(burst_problems(kind, seen, tensor, command))
    if problems:
        raise CheckFailure("\n".join(problems))
