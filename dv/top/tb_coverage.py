import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import registers as regs
import stimulus as st
from env import MemoryTiming, watchdog
from model import commands as cm
from tb_errors import (FP16, IRQ_ALL, NEVER, acc_out, begin, clear_halt, clear_irq, copy_out,
                       drain, finish, halted, load_rows, load_tensor_for, operand, read, start,
                       store_error_mid_burst, store_rows, store_tensor_for, write)
from tb_formats_staging import Staging, random_operand, store_region
from tb_sparse import (SPARSE_SLICES, SparseOperand, begin as sparse_begin, random_sparse,
                       sparse_mma, start as sparse_start)

FREE_PORTS = ("cmd_free_load", "cmd_free_mma", "cmd_free_store")
QUEUE_DEPTH = 32


# QUEUES FULL AT THE PORT
async def fill_queue(dut, queue, seed):
    """A queue fills with NOPs waiting on a barrier that another queue arrives on later.

    The NOPs beyond the queue depth wait at the port, while the arriving NOP of the third
    queue still gets in and releases them all.
    """
    env = await start(dut, seed)
    others = [other for other in range(3) if other != queue]
    builder = st.Builder()
    gate = builder.barrier(1, qsel=others[0])
    builder.sync(idle=True)
    for _ in range(QUEUE_DEPTH + 4):
        builder.add(cm.Nop(qsel=queue).wait(gate, 0))
    builder.add(cm.Nop(qsel=others[1]).arrive(gate))
    begin(env)
    lowest = {"free": QUEUE_DEPTH}

    async def watch_free():
        port = getattr(dut, FREE_PORTS[queue])
        while True:
            await RisingEdge(dut.clk)
            lowest["free"] = min(lowest["free"], int(port.value))

    watcher = cocotb.start_soon(watch_free())
    await watchdog(env.run_stream(builder.stream, barriers=(gate,)), 20000)
    watcher.cancel()
    assert lowest["free"] == 0, f"{cm.QUEUE_NAMES[queue]} free count fell only to {lowest['free']}"


@cocotb.test()
async def load_queue_full_at_port(dut):
    await fill_queue(dut, cm.Q_LOAD, 301)


@cocotb.test()
async def mma_queue_full_at_port(dut):
    await fill_queue(dut, cm.Q_MMA, 302)


@cocotb.test()
async def store_queue_full_at_port(dut):
    await fill_queue(dut, cm.Q_STORE, 303)


# WRITE ERROR PLACES
@cocotb.test()
async def store_error_last_beat(dut):
    """SLVERR on the B response of a STORE burst whose failing bytes are in its last beat.

    The STORE's 8 KiB of output rows are contiguous, so they go out as 1 KiB bursts, and the
    failing 16 bytes end the third of them.
    """
    await store_error_mid_burst(dut, 311, from_acc=False, fault_offset=3 * 1024 - 16)


# REGISTER MAP EDGES
VERSION_VALUE = 0x0001_0000
# Holes of the map, and addresses that differ from a writable register only in bits the
# map never uses, which a decoder that drops them would alias.
UNMAPPED = (0x00C, 0x018, 0x02C, 0x03C, 0x04C, 0x05C, 0x078, 0x098, 0x100, 0x7FC, 0xFFC)
ALIASES = (0x840, 0x850, 0x854, 0x858, 0x874, 0x880, 0x444, 0x254)
SET_REGISTERS = {regs.WDOG_LIMIT0: 0x2345, regs.WDOG_LIMIT0 + 4: 0x1234, regs.IRQ_ENABLE: 0x15,
                 regs.BAR_SELECT: 5}


class ApbWatch:
    """PSLVERR and PRDATA of every APB access phase, taken from the pins in mid-cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) \
                    and int(dut.s_apb_pready.value):
                data = dut.s_apb_prdata.value
                self.transfers.append((int(dut.s_apb_paddr.value), int(dut.s_apb_pwrite.value),
                                       int(data) if data.is_resolvable else None,
                                       int(dut.s_apb_pslverr.value)))


async def unmapped_access(env, watch, address, value=0xFFFF_FFFF):
    """A write and a read of an unmapped address, each answered by PSLVERR, the read with 0."""
    await env.registers.write(address, value, error_expected=True)
    data = await env.registers.read(address, error_expected=True)
    await RisingEdge(env.dut.clk)
    assert data == 0, f"read of unmapped {address:#05x} returned {data:#x}"
    seen = [(write, error) if write else (write, error, data)
            for place, write, data, error in watch.transfers if place == address][-2:]
    assert seen == [(1, 1), (0, 1, 0)], (
        f"access phases at {address:#05x} as (write, PSLVERR[, PRDATA]): {seen}")


@cocotb.test()
async def version_and_unmapped_addresses(dut):
    """VERSION holds its stated value, and unmapped addresses answer with PSLVERR and read
    data 0 while commands run, change no register, and leave the engine working."""
    env = await start(dut, 321, MemoryTiming(read_latency=(20, 60), write_latency=(20, 60)))
    watch = ApbWatch(dut)
    rng = np.random.default_rng(321)
    a = operand(env, rng, 64, 32, 0x3000_0000, 0)
    b = operand(env, rng, 32, 32, 0x3008_0000, 256)
    builder = st.Builder()
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    done = builder.barrier(1, qsel=cm.Q_MMA)
    builder.sync(idle=True)
    st.load_operand(builder, a, 0, arrive=ready)
    st.load_operand(builder, b, 1, arrive=ready)
    builder.add(st.mma(a, b, FP16, 32, 32, tile=0, col_block=3, wait=(ready, 0), arrive=done))
    acc_out(builder, 0, 0x3100_0000, 0, 3, 32, wait=(done, 0))
    # a record in the error log, so that an ERR_POP alias would show
    builder.add(cm.Nop(qsel=cm.Q_LOAD).arrive(NEVER))
    model = begin(env)

    async def body():
        version = await read(env, regs.VERSION)
        assert version == VERSION_VALUE, f"VERSION {version:#x}, stated {VERSION_VALUE:#x}"
        for address, value in SET_REGISTERS.items():
            await write(env, address, value)

        # unmapped accesses while the stream runs
        sender = cocotb.start_soon(env.send(builder.stream))
        for _ in range(2000):
            if env.checker.reads_out:
                break
            await RisingEdge(dut.clk)
        busy = 0
        for address in UNMAPPED:
            await unmapped_access(env, watch, address)
            busy += bool(env.checker.reads_out or env.checker.writes_out)
        await sender
        env.log.info("%d of %d unmapped accesses met bursts in flight", busy, len(UNMAPPED))
        assert busy, "no unmapped access met an AXI burst in flight"
        await env.wait_retired(model.retired_counts(), poll=8)

        # aliases of the writable registers once everything has retired
        assert await halted(env, cm.Q_LOAD), "the NOP's failed arrival did not halt its queue"
        for address in ALIASES:
            await unmapped_access(env, watch, address)
        for address, value in SET_REGISTERS.items():
            seen = await read(env, address)
            assert seen == value, f"register {address:#05x} reads {seen:#x}, written {value:#x}"
        version = await read(env, regs.VERSION)
        assert version == VERSION_VALUE, f"VERSION {version:#x} after the unmapped accesses"
        await finish(env, barriers=(ready, done), irq_enable=SET_REGISTERS[regs.IRQ_ENABLE])

        # the halt clears, and the load queue runs again
        await clear_halt(env, cm.Q_LOAD)
        again = st.Builder(next_bar=builder.next_bar)
        loaded = again.barrier(1, a.box_bytes)
        load_rows(again, a, 0, arrive=loaded)
        copy_out(again, 1, a, 0x3200_0000, wait=(loaded, 0))
        await drain(env, again.stream)
        await env.scoreboard(barriers=(loaded,))
    await watchdog(body(), 20000)


# BARRIER COUNT ERRORS
@cocotb.test()
async def barrier_count_load_and_store(dut):
    """A LOAD and a STORE each arrive on a barrier whose arrival count has run out while bytes
    are still expected. Each faults with its own writes landed, its queue halts and cancels
    the commands behind it and those sent while halted, and after HALT_CLEAR both run again."""
    env = await start(dut, 322, MemoryTiming(read_latency=(5, 30), write_latency=(5, 30)))
    rng = np.random.default_rng(322)
    a = operand(env, rng, 64, 32, 0x3000_0000, 0)
    b = operand(env, rng, 32, 32, 0x3008_0000, 256)
    first = operand(env, rng, 64, 32, 0x3010_0000, 1024)
    counted = operand(env, rng, 32, 32, 0x3018_0000, 2048)
    younger = operand(env, rng, 32, 32, 0x3020_0000, 3072)
    stray = operand(env, rng, 64, 32, 0x3028_0000, 4096)

    # operands and every table entry the faulting phase uses
    setup = st.Builder()
    ready = setup.barrier(2, a.box_bytes + b.box_bytes)
    st.load_operand(setup, a, 0, arrive=ready)
    st.load_operand(setup, b, 1, arrive=ready)
    for index, source in enumerate((first, counted, younger, stray)):
        load_tensor_for(setup, source, 2 + index)
    store_tensor_for(setup, a, 0, 0x3100_0000)
    store_tensor_for(setup, b, 1, 0x3110_0000)
    setup.store_tensor(2, cm.ESZ_4, 0x3120_0000, [32, 64, 1, 1], [128, 128 * 64, 128 * 64])
    store_tensor_for(setup, a, 3, 0x3130_0000)
    setup.sync(idle=True)

    # each queue's arrival count runs out with bytes left, so the next arrival fails
    faulting = st.Builder(next_bar=setup.next_bar)
    spent_load = faulting.barrier(1, first.box_bytes + 16)
    spent_store = faulting.barrier(1, 64, qsel=cm.Q_STORE)
    done = faulting.barrier(1, qsel=cm.Q_MMA)
    never_met = faulting.barrier(1, younger.box_bytes)
    faulting.sync(idle=True)
    load_rows(faulting, first, 2, arrive=spent_load)
    load_fault = load_rows(faulting, counted, 3, arrive=spent_load)
    load_fault.irq = True
    load_rows(faulting, younger, 4, arrive=never_met)
    faulting.add(st.mma(a, b, FP16, 32, 32, tile=0, col_block=0, wait=(ready, 0), arrive=done))
    faulting.add(cm.Nop(qsel=cm.Q_STORE).arrive(spent_store))
    store_fault = store_rows(faulting, a, 0, arrive=spent_store)
    store_rows(faulting, b, 1).irq = True
    faulting.add(cm.StoreAcc(tensor=2, tile=0, col_block=0, n=32, out_fmt=cm.OUT_RAW)
                 .wait(done, 0))
    model = begin(env)

    async def body():
        await drain(env, setup.stream)
        await drain(env, faulting.stream)
        for queue in (cm.Q_LOAD, cm.Q_STORE):
            assert await halted(env, queue), f"{cm.QUEUE_NAMES[queue]} queue not halted"
        assert not await halted(env, cm.Q_MMA), "MMA queue halted"
        found = sorted((r.queue, r.opcode, r.err, r.detail) for r in model.error_history)
        assert found == [(cm.Q_LOAD, cm.OP_LOAD, cm.ERR_BAR_COUNT, spent_load),
                         (cm.Q_STORE, cm.OP_STORE, cm.ERR_BAR_COUNT, spent_store)], found
        faulted = [model.commands[(r.queue, r.seq)] for r in model.error_history]
        assert load_fault in faulted and store_fault in faulted, model.error_history
        assert [r.status for r in model.retirements[cm.Q_LOAD][-3:]] == [
            "done", "fault", "cancel"]
        assert [r.status for r in model.retirements[cm.Q_STORE][-4:]] == [
            "done", "fault", "cancel", "cancel"]

        # sent while halted: a LOAD over the first LOAD's rows and a STORE, both cancelled
        while_halted = st.Builder()
        while_halted.add(cm.Load(tensor=5, size=[32, 64, 1, 1], tmem=first.desc))
        copy = store_rows(while_halted, a, 3)
        copy.irq = True
        await drain(env, while_halted.stream)
        assert [r.status for r in model.retirements[cm.Q_LOAD][-1:]
                + model.retirements[cm.Q_STORE][-1:]] == ["cancel", "cancel"]

        # error bit, and the retire bit of the faulting LOAD but not of the cancelled STOREs
        status = await read(env, regs.IRQ_STATUS)
        assert status & 0xF == 0b0011, f"IRQ_STATUS {status:#x}"
        await write(env, regs.IRQ_ENABLE, IRQ_ALL)
        await finish(env, barriers=(ready, spent_load, spent_store, done, never_met))

        # after HALT_CLEAR: the faulted LOAD's rows stand, the cancelled LOAD's rows load anew,
        # and the MMA region, which the cancelled STORE_ACC did not store, goes out
        for queue in (cm.Q_LOAD, cm.Q_STORE):
            await clear_halt(env, queue)
        after = st.Builder(next_bar=faulting.next_bar)
        reloaded = after.barrier(1, younger.box_bytes)
        load_rows(after, younger, 4, arrive=reloaded)
        copy_out(after, 4, first, 0x3200_0000)
        copy_out(after, 5, counted, 0x3210_0000)
        copy_out(after, 6, younger, 0x3220_0000, wait=(reloaded, 0))
        acc_out(after, 7, 0x3230_0000, 0, 0, 32)
        await drain(env, after.stream)
        await env.scoreboard(barriers=(reloaded, spent_load, spent_store))
        for source, address in ((first, 0x3200_0000), (counted, 0x3210_0000),
                                (younger, 0x3220_0000)):
            rows, k = source.codes.shape
            seen = st.read_rows(env.memory, address, rows, k * 2, k * 2, np.uint16)
            assert (seen == source.codes).all(), f"tile memory rows stored to {address:#x}"
    await watchdog(body(), 30000)


# DUPLICATE INDEX IN THE LOWER ROW BLOCKS
# (duplicates as (row, group), expected row, expected group, tile, column block, N, c_zero)
LOWER_ROW_BLOCKS = (
    ([(37, 9), (2, 20)], 37, 9, 0, 0, 16, False),
    ([(47, 2), (40, 3), (44, 1)], 40, 3, 1, 5, 24, True),
    ([(60, 30), (55, 31)], 55, 31, 0, 30, 16, False),
)


@cocotb.test()
async def sparse_duplicate_lower_row_blocks(dut):
    """Three sparse MMAs whose first duplicate lies in row blocks 4, 5 and 6. Each faults,
    cancels the MMA behind it and leaves its region partly updated, and after HALT_CLEAR the
    next one runs from a clean queue."""
    env = await sparse_start(dut, 331, MemoryTiming(read_latency=(4, 40)))
    rng = np.random.default_rng(331)
    k = 4 * SPARSE_SLICES["fp16"]
    staging = Staging(env.initial, 0x3000_0000)
    clean = random_sparse(rng, "fp16", k)
    faulty = []
    for duplicates, *_ in LOWER_ROW_BLOCKS:
        positions = clean.positions.copy()
        for row, group in duplicates:
            positions[row, 2 * group + 1] = positions[row, 2 * group]
        faulty.append(SparseOperand("fp16", clean.codes, positions))
    b = random_operand(rng, "fp16", 24, k)
    for item in (clean, *faulty, b):
        item.stage(staging)
    builder = st.Builder()
    loaded = staging.finish(builder)
    builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
    model = sparse_begin(env)

    async def body():
        await drain(env, builder.stream)
        for number, (case, faulty_a) in enumerate(zip(LOWER_ROW_BLOCKS, faulty)):
            _, row, group, tile, col_block, n, c_zero = case
            stream = [sparse_mma(clean, b, n, tile, col_block),
                      sparse_mma(faulty_a, b, n, tile, col_block, c_zero=c_zero),
                      sparse_mma(clean, b, n, tile, col_block, c_zero=False)]
            await env.send(stream)
            await env.wait_halted(cm.Q_MMA)
            out = st.Builder(next_bar=builder.next_bar)
            store_region(out, 0, 0x3800_0000 + 0x10_0000 * number, tile, col_block, n)
            await drain(env, out.stream)

            record = model.error_history[-1]
            assert (record.queue, record.err, record.detail) == (
                cm.Q_MMA, cm.ERR_SPARSE_IDX, row << 16 | group), record
            assert [item.status for item in model.retirements[cm.Q_MMA][-3:]] == [
                "done", "fault", "cancel"]
            await finish(env, irq_enable=0)
            await clear_halt(env, cm.Q_MMA)
            await clear_irq(env, IRQ_ALL)
    await watchdog(body(), 40000)
