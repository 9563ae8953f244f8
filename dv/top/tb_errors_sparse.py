import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import stimulus as st
from env import MemoryTiming, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_WDOG_LIMIT0, watchdog
from model import commands as cm
from model.engine import Engine
from tb_errors import (FP16, IRQ_ALL, acc_out, begin, check_barrier, check_irq, check_log,
                       clear_halt, clear_irq, copy_out, drain, halted, operand, read, settle,
                       start, write)

K = 256
SLICE = 32  # sparse FP16 K-slice
GROUPS_PER_PASS = SLICE // 4
PASSES = K // SLICE
META_ROW_BYTES = K // 8
META = cm.TmemDesc(3072, 2, cm.SWZ_2)  # two chunks per row
STORE_WDOG_LIMIT = 8000


# METADATA
def legal_positions(rng, rows, k):
    """Two different positions per group, in either order, shape (rows, K/4, 2)."""
    first = rng.integers(0, 4, size=(rows, k // 4))
    second = (first + rng.integers(1, 4, size=first.shape)) % 4
    return np.stack([first, second], axis=-1)


def with_duplicates(positions, duplicates):
    planted = positions.copy()
    for row, group in duplicates:
        planted[row, group, 1] = planted[row, group, 0]
    return planted


def pack_meta(positions):
    """Metadata rows as bytes: group g in bits 4g+3:4g, little endian."""
    nibbles = positions[..., 0] | positions[..., 1] << 2
    return (nibbles[:, 0::2] | nibbles[:, 1::2] << 4).astype(np.uint8)


def first_duplicate(positions):
    """(pass, row, group) that the error log must name, or None."""
    duplicate = positions[..., 0] == positions[..., 1]
    if not duplicate.any():
        return None
    by_pass = duplicate.reshape(duplicate.shape[0], -1, GROUPS_PER_PASS)
    first_pass = int(np.flatnonzero(by_pass.any(axis=(0, 2)))[0])
    rows = np.flatnonzero(by_pass[:, first_pass].any(axis=1))
    row = int(rows[0])
    group = first_pass * GROUPS_PER_PASS + int(np.flatnonzero(by_pass[row, first_pass])[0])
    return first_pass, row, group


# COMMANDS
def sparse_mma(a, b, n, k, tile, c_zero, wait=None, arrive=None):
    command = st.mma(a, b, FP16, n, k, tile=tile, col_block=0, c_zero=c_zero, wait=wait,
                     arrive=arrive)
    command.sparse = True
    command.meta = META
    return command


def load_meta(builder, index, address, arrive=None):
    builder.load_tensor(index, cm.ESZ_1, address, [META_ROW_BYTES, 64, 1, 1],
                        [META_ROW_BYTES, META_ROW_BYTES * 64, META_ROW_BYTES * 64])
    load = cm.Load(tensor=index, size=[META_ROW_BYTES, 64, 1, 1], tmem=META)
    if arrive is not None:
        load.arrive(arrive)
    return builder.add(load)


class Scene:
    """Operands of one sparse MMA, the dense data that fills its regions first, and the
    traffic that runs beside it."""

    def __init__(self, env, rng, n, duplicates):
        self.n = n
        self.a = operand(env, rng, 64, K // 2, 0x1000_0000, 0)
        self.b = operand(env, rng, n, K, 0x1008_0000, 1024)
        self.fill_a = operand(env, rng, 64, 128, 0x1010_0000, 4096)
        self.fill_b = operand(env, rng, 64, 128, 0x1018_0000, 6144)
        self.extras = [operand(env, rng, 64, 128, 0x1100_0000 + 0x10_0000 * index,
                               8192 + 2048 * index) for index in range(3)]
        legal = legal_positions(rng, 64, K)
        self.positions = with_duplicates(legal, duplicates)
        self.meta_address = 0x1020_0000
        self.fixed_address = 0x1028_0000
        st.write_rows(env.initial, self.meta_address, pack_meta(self.positions),
                      META_ROW_BYTES)
        # The reference runs read a copy with every duplicate replaced, so they run to the
        # end. In pass p the copy differs only in rows at or below the faulting row block.
        fixed = self.positions.copy()
        duplicate = fixed[..., 0] == fixed[..., 1]
        fixed[duplicate, 1] = (fixed[duplicate, 0] + 1) % 4
        st.write_rows(env.initial, self.fixed_address, pack_meta(fixed), META_ROW_BYTES)

    def setup(self, builder, meta_address):
        """Loads and the two dense fills, which leave the engine idle."""
        inputs = (self.a, self.b, self.fill_a, self.fill_b)
        ready = builder.barrier(5, sum(item.box_bytes for item in inputs)
                                + META_ROW_BYTES * 64)
        self.mma_done = builder.barrier(1, qsel=cm.Q_MMA)
        self.extra_done = builder.barrier(3, sum(item.box_bytes for item in self.extras))
        builder.sync(idle=True)
        for index, item in enumerate(inputs):
            st.load_operand(builder, item, index, arrive=ready)
        load_meta(builder, 4, meta_address, arrive=ready)
        for index, item in enumerate(self.extras):
            rows, k = item.codes.shape
            builder.load_tensor(5 + index, cm.ESZ_2, item.address, [k, rows, 1, 1],
                                [item.row_stride, item.row_stride * rows,
                                 item.row_stride * rows])
        for tile in (0, 1):
            builder.add(st.mma(self.fill_a, self.fill_b, FP16, self.n, 128, tile=tile,
                               wait=(ready, 0)))
        builder.sync(idle=True)
        self.ready = ready

    def faulting_mma(self, c_zero):
        return sparse_mma(self.a, self.b, self.n, K, 0, c_zero, arrive=self.mma_done)


def reference_region(env, scene, passes, c_zero):
    """The model's tile 0 region after a sparse MMA over the first passes, run on metadata
    without duplicates, and tile 1 as the fills left it."""
    model = Engine(memory=env.initial.copy(), sparse_built=True, **env.features)
    builder = st.Builder()
    scene.setup(builder, scene.fixed_address)
    if passes:
        builder.add(sparse_mma(scene.a, scene.b, scene.n, passes * SLICE, 0, c_zero))
    model.submit_all([item for item in builder.stream if isinstance(item, cm.Command)])
    model.settle()
    assert model.error_history == [], f"reference run faulted: {model.error_history}"
    return model.acc[:, :, :scene.n].copy()


def expected_partial(env, scene, fault, c_zero):
    """Tile 0 after the fault: blocks of the first column block above row block b after
    passes 0..p, every other block after passes 0..p-1."""
    first_pass, row, _ = fault
    before = reference_region(env, scene, first_pass, c_zero)[0]
    after = reference_region(env, scene, first_pass + 1, c_zero)[0]
    region = before.copy()
    done_rows = 8 * (row // 8)
    region[:done_rows, :8] = after[:done_rows, :8]
    return region


def stored_region(env, address, n):
    return st.read_rows(env.memory, address, 64, n * 4, n * 4, np.uint32)


def log_fields(words):
    data0, seq, low, high = words
    return dict(queue=data0 & 3, opcode=data0 >> 4 & 0xF, err=data0 >> 8 & 0x1F, seq=seq,
                detail=high << 32 | low)


# DUPLICATE INDEX UNDER TRAFFIC
async def duplicate_under_traffic(dut, seed, n, duplicates, c_zero):
    """A sparse MMA meets duplicate indices while LOADs and STOREs run in the other queues.

    Younger MMAs are cancelled, the STORE_ACC that waits on the MMA ends through the store
    watchdog, and after HALT_CLEAR the region holds the partial update.
    """
    timing = MemoryTiming(read_latency=(10, 40), write_latency=(10, 40), r_stall=0.1,
                          w_stall=0.1)
    env = await start(dut, seed, timing)
    rng = np.random.default_rng(seed)
    scene = Scene(env, rng, n, duplicates)
    fault = first_duplicate(scene.positions)
    setup = st.Builder()
    scene.setup(setup, scene.meta_address)
    acc_address = 0x1900_0000
    model = begin(env)

    # the other queues are sent first, so that their bursts are out when the MMA faults
    traffic = st.Builder(next_bar=setup.next_bar)

    # load queue: three LOADs beside the MMA
    for index, item in enumerate(scene.extras):
        rows, k = item.codes.shape
        traffic.add(cm.Load(tensor=5 + index, size=[k, rows, 1, 1], tmem=item.desc)
                    .arrive(scene.extra_done))

    # store queue: STOREs of A and of the new rows, then a STORE_ACC of the MMA's region
    copy_out(traffic, 0, scene.a, 0x1800_0000)
    for index, item in enumerate(scene.extras):
        copy_out(traffic, 1 + index, item, 0x1810_0000 + 0x10_0000 * index,
                 wait=(scene.extra_done, 0) if index == 0 else None)
    acc_out(traffic, 4, acc_address, 0, 0, n, wait=(scene.mma_done, 0))

    # MMA queue: the faulting MMA and two younger ones on tile 1
    faulting = scene.faulting_mma(c_zero)
    traffic.add(faulting)
    younger = [st.mma(scene.fill_a, scene.fill_b, FP16, n, 64, tile=1),
               sparse_mma(scene.a, scene.b, n, K, 1, True)]
    for command in younger:
        command.irq = True
        traffic.add(command)

    at_fault = []

    async def note_fault():
        while not int(dut.irq.value):
            await RisingEdge(dut.clk)
        at_fault.append((int(dut.cmd_free_load.value), len(env.checker.reads_out),
                         len(env.checker.writes_out)))

    async def body():
        # irq follows the error bit alone, so its first rise marks the MMA's fault
        await write(env, REG_IRQ_ENABLE, 1)
        await drain(env, setup.stream)
        await clear_irq(env, IRQ_ALL)
        await write(env, REG_WDOG_LIMIT0 + 4 * cm.Q_STORE, STORE_WDOG_LIMIT)
        cocotb.start_soon(note_fault())
        await settle(env, traffic.stream)

        # the design against the model
        status = await read(env, REG_IRQ_STATUS)
        await check_irq(env, model.irq_status, enable=1)
        seen = await check_log(env)
        for bar in (scene.ready, scene.mma_done, scene.extra_done):
            await check_barrier(env, bar)
        await env.scoreboard((scene.ready, scene.mma_done, scene.extra_done))
        halts = [await halted(env, queue) for queue in range(3)]
        untouched = stored_region(env, acc_address, n)

        # the region after HALT_CLEAR, raw
        for queue in (cm.Q_MMA, cm.Q_STORE):
            await clear_halt(env, queue)
        after = st.Builder()
        acc_out(after, 5, 0x1A00_0000, 0, 0, n)
        acc_out(after, 6, 0x1A10_0000, 1, 0, n)
        await drain(env, after.stream)
        await env.scoreboard()

        # the outcome the specification gives
        assert fault is not None
        first_pass, row, group = fault
        records = {record.queue: record for record in model.error_history}
        record = records.get(cm.Q_MMA)
        assert record is not None and model.commands[(cm.Q_MMA, record.seq)] is faulting, (
            f"model faults {model.error_history}")
        assert (record.err, record.detail) == (cm.ERR_SPARSE_IDX, row << 16 | group), (
            f"model record {record}, expected row {row} group {group} (pass {first_pass})")
        statuses = [item.status for item in model.retirements[cm.Q_MMA][-3:]]
        assert statuses == ["fault", "cancel", "cancel"], f"MMA retirements {statuses}"
        assert halts == [False, True, True], f"halted queues {halts}"
        assert records[cm.Q_STORE].err == cm.ERR_WATCHDOG

        logged = [log_fields(words) for words in seen if words[0] & 3 == cm.Q_MMA]
        assert logged == [dict(queue=cm.Q_MMA, opcode=cm.OP_MMA, err=cm.ERR_SPARSE_IDX,
                               seq=record.seq, detail=row << 16 | group)], (
            f"MMA log {logged}")
        assert status & 1, f"IRQ_STATUS {status:#x} without the error bit"
        assert not status & 1 << (1 + cm.Q_MMA), (
            f"IRQ_STATUS {status:#x}: a younger MMA with the flag retired as done")
        assert not untouched.any(), "the waiting STORE_ACC wrote the faulting MMA's region"
        assert at_fault, "irq never rose for the MMA's fault"
        free_load, reads, writes = at_fault[0]
        assert free_load < 32 and reads + writes > 0, (
            f"at the fault {32 - free_load} LOADs queued, {reads} read and {writes} write "
            "bursts out")

        region = stored_region(env, 0x1A00_0000, n)
        want = expected_partial(env, scene, fault, c_zero)
        wrong = np.argwhere(region != want)
        assert wrong.size == 0, (
            f"{len(wrong)} words of the faulted region differ from the partial update, "
            f"first at (row, column) {tuple(wrong[0])}")
        fills = reference_region(env, scene, 0, c_zero)[1]
        assert (stored_region(env, 0x1A10_0000, n) == fills).all(), (
            "a cancelled younger MMA wrote tile 1")
    await watchdog(body(), 60000)


@cocotb.test()
async def sparse_duplicate_middle_pass(dut):
    """A duplicate in pass 4 of 8 at row block 3, with C from the accumulator."""
    await duplicate_under_traffic(dut, 401, 64, [(29, 4 * GROUPS_PER_PASS + 5)], c_zero=False)


@cocotb.test()
async def sparse_duplicate_first_step(dut):
    """A duplicate in the first step: the region keeps its old content despite c_zero."""
    await duplicate_under_traffic(dut, 402, 64, [(5, 2)], c_zero=True)


@cocotb.test()
async def sparse_duplicate_last_step(dut):
    """A duplicate in the last step of an N = 8 MMA (last pass, row block 7)."""
    await duplicate_under_traffic(dut, 403, 8, [(61, (PASSES - 1) * GROUPS_PER_PASS + 6)],
                                  c_zero=True)


@cocotb.test()
async def sparse_duplicate_first_reported(dut):
    """Several duplicates: the lowest pass wins over a lower row, then the lowest row, then
    that row's lowest group."""
    pass_two = 2 * GROUPS_PER_PASS
    duplicates = [(50, pass_two + 1), (12, pass_two + 6), (12, pass_two + 3),
                  (13, pass_two), (3, 3 * GROUPS_PER_PASS + 2), (0, 5 * GROUPS_PER_PASS),
                  (12, 4 * GROUPS_PER_PASS + 1)]
    await duplicate_under_traffic(dut, 404, 64, duplicates, c_zero=False)
