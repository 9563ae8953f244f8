import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import stimulus as st
from env import REG_IRQ_ENABLE, REG_IRQ_STATUS, CheckFailure, MemoryTiming, watchdog
from model import commands as cm
from tb_top import begin, burst_problems, start

CHUNK = 16
LINE = 1024
LINE_CHUNKS = 64
BASELINE_CHUNK = 14336  # line 224, above the lines of every case
REGION = 0x100_0000
FIRST_REGION = 0x5000_0000
LATENCY = (16, 16)
IRQ_QUEUES = (1 << (1 + cm.Q_LOAD)) | (1 << (1 + cm.Q_STORE))
IRQ_ALL = 0x7F
CYCLE_LIMIT = 40000

# row bytes, box rows, tmem stride in chunks, swizzle, offset of the rows in memory
BANK_CASES = {
    "bank_rows_16b_tmem_stride_64": (16, 128, 64, cm.SWZ_NONE, 0x30),
    "bank_rows_16b_tmem_stride_65_swz2": (16, 128, 65, cm.SWZ_2, 0),
    "bank_rows_32b_tmem_stride_64": (32, 64, 64, cm.SWZ_NONE, 0x10),
    "bank_rows_32b_tmem_stride_65_swz2": (32, 64, 65, cm.SWZ_2, 0),
}


# TENSORS
def region(number, offset=0):
    return FIRST_REGION + number * REGION + offset


def tensor(builder, queue, index, address, row_bytes, rows):
    add = builder.load_tensor if queue == cm.Q_LOAD else builder.store_tensor
    return add(index, cm.ESZ_1, address, [row_bytes, rows, 1, 1],
               [row_bytes, row_bytes * rows, row_bytes * rows])


def copy(kind, index, row_bytes, rows, tmem):
    return kind(tensor=index, size=[row_bytes, rows, 1, 1], tmem=tmem)


# EXPECTED TILE MEMORY
class TileImage:
    """tmem as chunk addresses see it. Every command of a case uses one swizzle mode, so
    the bank placement does not show in the data."""

    def __init__(self, lines):
        self.data = np.zeros(lines * LINE, dtype=np.uint8)

    def rows(self, tmem, row_bytes, rows):
        return np.concatenate([self.data[(tmem.base + i * tmem.stride) * CHUNK:][:row_bytes]
                               for i in range(rows)])

    def put_rows(self, tmem, row_bytes, data):
        for i, row in enumerate(data.reshape(-1, row_bytes)):
            start = (tmem.base + i * tmem.stride) * CHUNK
            self.data[start:start + row_bytes] = row


# ONE COMMAND AT A TIME
async def run_alone(env, command):
    """Send one LOAD or STORE with its irq flag and wait for irq_o. Returns the cycles
    from its acceptance to irq_o and the bursts it issued."""
    channel = "AR" if command.opcode == cm.OP_LOAD else "AW"
    first = len(env.checker.bursts[channel])
    command.irq = True
    await env.send([command])
    accepted = env.accepted_at[id(command)]
    while not int(env.dut.irq.value):
        env.check()
        await RisingEdge(env.dut.clk)
    cycles = env.cycle - accepted
    await env.registers.write(REG_IRQ_STATUS, IRQ_ALL)
    return cycles, list(env.checker.bursts[channel][first:])


def beats(bursts):
    return sum(length + 1 for _, length, _ in bursts)


def compare(name, seen, want):
    wrong = np.flatnonzero(seen != want)
    if not len(wrong):
        return []
    first = int(wrong[0])
    return [f"{name}: {len(wrong)} of {len(want)} bytes differ, first at byte {first} "
            f"(expected {int(want[first]):#04x}, seen {int(seen[first]):#04x})"]


# CASE
async def bank_case(dut, name, seed):
    """Short rows contiguous in memory, loaded to and stored from tmem rows that share
    banks within a beat.

    The lines under the rows are loaded first, so the first STORE reads known data.
    Then the rows are stored, loaded over with new data and stored again, and every line
    is stored whole. The same rows are loaded and stored at the conflict-free stride
    for comparison. Each command runs alone, timed from its acceptance to irq_o, and
    every burst is checked against Interface, Bursts.
    """
    row_bytes, rows, stride, swizzle, offset = BANK_CASES[name]
    row_chunks = row_bytes // CHUNK
    lines = ((rows - 1) * stride + row_chunks - 1) // LINE_CHUNKS + 1
    box_bytes = rows * row_bytes
    env = await start(dut, seed, MemoryTiming(read_latency=LATENCY, write_latency=LATENCY))
    rng = np.random.default_rng(seed)

    # memory contents
    st.fill_random(env.initial, rng, region(0), lines * LINE)
    st.fill_random(env.initial, rng, region(1, offset), box_bytes)
    background = env.initial.read(region(0), lines * LINE)
    source = env.initial.read(region(1, offset), box_bytes)

    # tensors and barriers
    builder = st.Builder()
    tensors = {
        "lines in": tensor(builder, cm.Q_LOAD, 0, region(0), LINE, lines),
        "rows in": tensor(builder, cm.Q_LOAD, 1, region(1, offset), row_bytes, rows),
        "rows out": tensor(builder, cm.Q_STORE, 0, region(2, offset), row_bytes, rows),
        "rows out again": tensor(builder, cm.Q_STORE, 1, region(3, offset), row_bytes, rows),
        "lines out": tensor(builder, cm.Q_STORE, 2, region(4), LINE, lines),
        "baseline out": tensor(builder, cm.Q_STORE, 3, region(5, offset), row_bytes, rows),
    }
    tensors["baseline in"] = tensors["rows in"]
    staged = builder.barrier(1, lines * LINE)
    stored = builder.barrier(1, qsel=cm.Q_STORE)
    loaded = builder.barrier(1, box_bytes)
    based = builder.barrier(1, box_bytes)
    builder.sync(idle=True)

    # commands in order
    placed = cm.TmemDesc(0, stride, swizzle)
    whole = cm.TmemDesc(0, LINE_CHUNKS, swizzle)
    baseline = cm.TmemDesc(BASELINE_CHUNK, row_chunks, cm.SWZ_NONE)
    steps = [
        ("lines in", copy(cm.Load, 0, LINE, lines, whole).arrive(staged)),
        ("rows out", copy(cm.Store, 0, row_bytes, rows, placed).wait(staged, 0).arrive(stored)),
        ("rows in", copy(cm.Load, 1, row_bytes, rows, placed).wait(stored, 0).arrive(loaded)),
        ("rows out again", copy(cm.Store, 1, row_bytes, rows, placed).wait(loaded, 0)),
        ("lines out", copy(cm.Store, 2, LINE, lines, whole).wait(loaded, 0)),
        ("baseline in", copy(cm.Load, 1, row_bytes, rows, baseline).arrive(based)),
        ("baseline out", copy(cm.Store, 3, row_bytes, rows, baseline).wait(based, 0)),
    ]
    begin(env)

    # expected bytes, from the placement rule alone
    image = TileImage(lines)
    image.data[:] = background
    expected = {"rows out": image.rows(placed, row_bytes, rows)}
    image.put_rows(placed, row_bytes, source)
    expected["rows out again"] = source
    expected["lines out"] = image.data.copy()
    expected["baseline out"] = source

    problems = []
    timings = {}

    async def body():
        await env.send(builder.stream)
        await env.wait_retired()
        await env.registers.write(REG_IRQ_ENABLE, IRQ_QUEUES)
        for step, command in steps:
            cycles, bursts = await run_alone(env, command)
            timings[step] = (cycles, beats(bursts))
            kind = "LOAD" if command.opcode == cm.OP_LOAD else "STORE"
            problems.extend(burst_problems(f"{step} ({kind})", bursts, tensors[step], command))
        await env.wait_retired(env.model.retired_counts())
        try:
            await env.scoreboard((staged, stored, loaded, based))
        except CheckFailure as failure:
            problems.append(f"scoreboard: {failure}")

    await watchdog(body(), CYCLE_LIMIT)

    # rates
    summary = [f"{name}: {row_bytes}-byte rows, tmem stride {stride}, swizzle code {swizzle}"]
    for step, (cycles, count) in timings.items():
        summary.append(f"{step:15} {count:5d} beats in {cycles:5d} cycles, "
                       f"{count / cycles:.3f} beats per cycle")
    for line in summary:
        env.log.info(line)
    with open(f"{name}.txt", "w") as handle:
        handle.write("\n".join(summary) + "\n")

    # data against the expected bytes
    for step, want in expected.items():
        address = tensors[step].base
        problems += compare(step, env.memory.read(address, len(want)), want)
    if problems:
        raise CheckFailure("\n".join(problems))


# BANK-COLLIDING STRIDES
@cocotb.test()
async def bank_rows_16b_tmem_stride_64(dut):
    """128 contiguous 16-byte rows from 0x30 at tmem stride 64 without swizzle, every row in
    bank 0, so each full beat puts its four chunks in one bank."""
    await bank_case(dut, "bank_rows_16b_tmem_stride_64", 51)


@cocotb.test()
async def bank_rows_16b_tmem_stride_65_swz2(dut):
    """128 contiguous 16-byte rows at tmem stride 65 with SWZ_2, the chunks of the first
    beat in banks 0, 0, 2, 2 and two chunks in one bank in every beat."""
    await bank_case(dut, "bank_rows_16b_tmem_stride_65_swz2", 52)


@cocotb.test()
async def bank_rows_32b_tmem_stride_64(dut):
    """64 contiguous 32-byte rows from 0x10 at tmem stride 64 without swizzle, every row in
    banks 0 and 1, so each full beat needs two grants of each."""
    await bank_case(dut, "bank_rows_32b_tmem_stride_64", 53)


@cocotb.test()
async def bank_rows_32b_tmem_stride_65_swz2(dut):
    """64 contiguous 32-byte rows at tmem stride 65 with SWZ_2, the chunks of the first beat
    in banks 0, 1, 0, 3."""
    await bank_case(dut, "bank_rows_32b_tmem_stride_65_swz2", 54)
