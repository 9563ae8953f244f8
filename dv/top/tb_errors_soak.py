import os
from collections import Counter
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, SimTimeoutError, Timer, with_timeout

import stimulus as st
from command_agent import Sync
from env import (CLOCK_NS, CheckFailure, Env, MemoryTiming, REG_BAR_PHASES, REG_FREE,
                 REG_HALT_CLEAR, REG_ID, REG_IRQ_ENABLE, REG_POINTERS0, REG_QSTATUS,
                 REG_RETIRED0, REG_WDOG_LIMIT0, pause_pattern)
from model import commands as cm
from model.engine import NUM_BARRIERS, AxiFaults
from tb_errors import (FP16, IRQ_ALL, NEVER, WDOG_DEFAULT, PinApb, begin, check_barrier,
                       check_irq, check_log, clear_irq, halted, load_tensor_for, operand, read,
                       start, store_tensor_for, write)
from tb_errors_sparse import legal_positions, pack_meta, with_duplicates

# BARRIERS OF AN EPISODE
BAR_IN = 0  # A and B of the dense job
BAR_MMA = 1
BAR_COPY = 2
BAR_OUT = 3  # both stores
BAR_SPARE = 4
BAR_COUNT = 5  # runs out of arrivals with bytes still expected
BAR_SPARSE = 6
BAR_SPARSE_MMA = 7
EPISODE_BARRIERS = tuple(range(8))
UNINIT_FIRST = 20  # barriers 20 to 29 are never initialized

# TILE MEMORY PLACES (chunks)
TMEM_A = 0
TMEM_B = 512
TMEM_COPY = 1024
TMEM_SPARE = 2048
TMEM_SPARSE_A = 4096
TMEM_SPARSE_B = 5120
SPARSE_META = cm.TmemDesc(6144, 1, cm.SWZ_NONE)  # one chunk per row at K = 128

DENSE_K = 32
COPY_K = 64
SPARSE_K = 128
EPISODE_BYTES = 0x100_0000
FIRST_EPISODE = 0x6000_0000

FAULT_KINDS = ("read_error", "write_error", "decode", "watchdog", "bar_uninit", "bar_count",
               "bar_bytes", "sparse_dup", "reset")
FAULT_WEIGHTS = (3, 3, 3, 2, 2, 2, 2, 2, 1)


def pick(rng, items):
    return items[int(rng.integers(len(items)))]


def flagged(rng, command, chance=0.2):
    command.irq = bool(rng.random() < chance)
    return command


def insert(rng, items, command, low=0):
    position = int(rng.integers(low, len(items) + 1))
    items.insert(position, command)
    return position


# EPISODE PLAN
@dataclass
class Episode:
    number: int
    faults: list  # kinds injected
    setup: list = field(default_factory=list)
    queues: list = field(default_factory=lambda: [[], [], []])
    reads: list = field(default_factory=list)  # (low, high, resp) answered with an error
    writes: list = field(default_factory=list)
    readback: list = field(default_factory=list)  # (tile, col_block, n, address) after the halt
    reset_at: int = 0  # cycles of traffic before a reset, 0 for none
    flood: int = None  # queue filled with NOPs


def bad_command(rng, queue, job):
    """A command of the queue that breaks exactly one validation rule."""
    a, b = job["a"], job["b"]
    choices = [lambda: cm.RawCommand(raw_opcode=int(rng.integers(7, 16)), qsel=queue,
                                     payload=int(rng.integers(1 << 62))),
               lambda: cm.BarrierInit(bar=BAR_OUT, arrivals=0, qsel=queue)]
    if queue == cm.Q_LOAD:
        spare = job["spare"]
        rows, k = spare.codes.shape
        choices += [
            lambda: cm.Nop(qsel=cm.Q_RSVD),
            lambda: cm.Load(tensor=3, size=[k, 0, 1, 1], tmem=spare.desc),
            lambda: cm.Load(tensor=3, start=[1, 0, 0, 0], size=[k, rows, 1, 1],
                            tmem=spare.desc),
            lambda: cm.Load(tensor=3, size=[k, rows, 1, 1],
                            tmem=cm.TmemDesc(16380, 4, cm.SWZ_4)),
        ]
    elif queue == cm.Q_MMA:
        def changed(**fields):
            command = st.mma(a, b, FP16, 16, DENSE_K)
            for name, value in fields.items():
                setattr(command, name, value)
            return command
        choices += [
            lambda: cm.Tensor(index=0, qsel=cm.Q_MMA, base=0x100, extent=[8, 8, 1, 1],
                              stride=[16, 128, 128]),
            lambda: changed(k=24),
            lambda: changed(col_block=31),
            lambda: changed(b_fmt=cm.FMT_BF16),
            lambda: changed(a=cm.TmemDesc(a.tmem_base, 1, cm.SWZ_NONE)),
        ]
    else:
        choices += [
            lambda: cm.StoreAcc(tensor=2, n=16, out_fmt=6),
            lambda: cm.StoreAcc(tensor=3, n=16, out_fmt=cm.OUT_RAW),
            lambda: cm.StoreAcc(tensor=2, n=16, col_block=31, out_fmt=cm.OUT_RAW),
            lambda: cm.Store(tensor=3, size=[0, 1, 1, 1], tmem=job["copy"].desc),
        ]
    command = pick(rng, choices)()
    if rng.random() < 0.5:
        # an arrival that must never be applied
        command.arrive(BAR_OUT)
    return command


def stuck_command(rng, queue, job):
    """A legal command that waits on a barrier nothing initializes."""
    parity = int(rng.integers(2))
    if rng.random() < 0.5:
        return cm.Nop(qsel=queue).wait(NEVER, parity)
    if queue == cm.Q_LOAD:
        spare = job["spare"]
        rows, k = spare.codes.shape
        return cm.Load(tensor=3, size=[k, rows, 1, 1], tmem=spare.desc).wait(NEVER, parity)
    if queue == cm.Q_MMA:
        return st.mma(job["a"], job["b"], FP16, 8, DENSE_K, tile=1, col_block=30,
                      wait=(NEVER, parity))
    return cm.StoreAcc(tensor=2, n=8, out_fmt=cm.OUT_RAW).wait(NEVER, parity)


def plan_episode(env, rng, number, kinds):
    """Data in global memory and the commands of one episode, with its faults placed."""
    base = FIRST_EPISODE + number * EPISODE_BYTES
    n = int(pick(rng, (8, 16, 32, 64)))
    col_block = int(rng.integers(0, 32 - n // 8 + 1))
    copy_rows = int(pick(rng, (8, 16, 32)))
    spare_rows = int(pick(rng, (4, 8, 16)))
    chain = int(rng.integers(1, 3))
    job = dict(a=operand(env, rng, 64, DENSE_K, base, TMEM_A),
               b=operand(env, rng, n, DENSE_K, base + 0x10_0000, TMEM_B),
               copy=operand(env, rng, copy_rows, COPY_K, base + 0x20_0000, TMEM_COPY),
               spare=operand(env, rng, spare_rows, DENSE_K, base + 0x30_0000, TMEM_SPARE))
    a, b, source, spare = job["a"], job["b"], job["copy"], job["spare"]
    acc_out = base + 0x80_0000
    copy_out = base + 0x90_0000
    episode = Episode(number, list(kinds))
    loads, mmas, stores = episode.queues

    # barriers and tensor entries first, so no TENSOR sits behind a fault
    sparse = "sparse_dup" in kinds or rng.random() < 0.25
    spare_bytes = spare.box_bytes - (16 * int(rng.integers(1, 4)) if "bar_bytes" in kinds
                                     else 0)
    setup = st.Builder()
    setup.barrier(2, a.box_bytes + b.box_bytes, bar=BAR_IN)
    setup.barrier(1, qsel=cm.Q_MMA, bar=BAR_MMA)
    setup.barrier(1, source.box_bytes, bar=BAR_COPY)
    setup.barrier(2, qsel=cm.Q_STORE, bar=BAR_OUT)
    setup.barrier(1, spare_bytes, bar=BAR_SPARE)
    count_queue = int(rng.integers(3))
    setup.barrier(1, 64, qsel=count_queue, bar=BAR_COUNT)
    for index, item in enumerate((a, b, source, spare)):
        load_tensor_for(setup, item, index)
    setup.store_tensor(2, cm.ESZ_4, acc_out, [n, 64, 1, 1], [n * 4, n * 256, n * 256])
    store_tensor_for(setup, source, 3, copy_out)

    # dense job
    tile = int(rng.integers(2))
    loads.append(cm.Load(tensor=0, size=[DENSE_K, 64, 1, 1], tmem=a.desc).arrive(BAR_IN))
    loads.append(cm.Load(tensor=1, size=[DENSE_K, n, 1, 1], tmem=b.desc).arrive(BAR_IN))
    for index in range(chain):
        command = st.mma(a, b, FP16, n, DENSE_K, tile=tile, col_block=col_block,
                         c_zero=index == 0, wait=(BAR_IN, 0) if index == 0 else None,
                         arrive=BAR_MMA if index == chain - 1 else None)
        mmas.append(command)
    stores.append(cm.StoreAcc(tensor=2, tile=tile, col_block=col_block, n=n,
                              out_fmt=cm.OUT_RAW).wait(BAR_MMA, 0).arrive(BAR_OUT))

    # copy job and the spare LOAD that nothing reads
    copy_at = int(rng.integers(len(loads) + 1))
    loads.insert(copy_at, cm.Load(tensor=2, size=[COPY_K, copy_rows, 1, 1],
                                  tmem=source.desc).arrive(BAR_COPY))
    insert(rng, stores, cm.Store(tensor=3, size=[COPY_K, copy_rows, 1, 1],
                                 tmem=source.desc).wait(BAR_COPY, 0).arrive(BAR_OUT))
    insert(rng, loads, cm.Load(tensor=3, size=[DENSE_K, spare_rows, 1, 1],
                               tmem=spare.desc).arrive(BAR_SPARE))
    if rng.random() < 0.3:
        # the load queue waits on the store queue
        loads.append(cm.Nop(qsel=cm.Q_LOAD).wait(BAR_OUT, 0))

    if sparse:
        sparse_n = int(pick(rng, (8, 16, 32)))
        sparse_a = operand(env, rng, 64, SPARSE_K // 2, base + 0x40_0000, TMEM_SPARSE_A)
        sparse_b = operand(env, rng, sparse_n, SPARSE_K, base + 0x50_0000, TMEM_SPARSE_B)
        positions = legal_positions(rng, 64, SPARSE_K)
        if "sparse_dup" in kinds:
            duplicates = {(int(rng.integers(64)), int(rng.integers(SPARSE_K // 4)))
                          for _ in range(int(rng.integers(1, 4)))}
            positions = with_duplicates(positions, sorted(duplicates))
        meta_address = base + 0x60_0000
        st.write_rows(env.initial, meta_address, pack_meta(positions), SPARSE_K // 8)
        meta_bytes = 64 * SPARSE_K // 8
        setup.barrier(3, sparse_a.box_bytes + sparse_b.box_bytes + meta_bytes, bar=BAR_SPARSE)
        setup.barrier(1, qsel=cm.Q_MMA, bar=BAR_SPARSE_MMA)
        load_tensor_for(setup, sparse_a, 5)
        load_tensor_for(setup, sparse_b, 6)
        setup.load_tensor(7, cm.ESZ_1, meta_address, [SPARSE_K // 8, 64, 1, 1],
                          [SPARSE_K // 8, SPARSE_K * 8, SPARSE_K * 8])
        sparse_out = base + 0xA0_0000
        setup.store_tensor(4, cm.ESZ_4, sparse_out, [sparse_n, 64, 1, 1],
                           [sparse_n * 4, sparse_n * 256, sparse_n * 256])
        sparse_tile = 1 - tile
        sparse_block = int(rng.integers(0, 32 - sparse_n // 8 + 1))
        loads.append(cm.Load(tensor=5, size=[SPARSE_K // 2, 64, 1, 1],
                             tmem=sparse_a.desc).arrive(BAR_SPARSE))
        loads.append(cm.Load(tensor=6, size=[SPARSE_K, sparse_n, 1, 1],
                             tmem=sparse_b.desc).arrive(BAR_SPARSE))
        loads.append(cm.Load(tensor=7, size=[SPARSE_K // 8, 64, 1, 1],
                             tmem=SPARSE_META).arrive(BAR_SPARSE))
        command = st.mma(sparse_a, sparse_b, FP16, sparse_n, SPARSE_K, tile=sparse_tile,
                         col_block=sparse_block, wait=(BAR_SPARSE, 0), arrive=BAR_SPARSE_MMA)
        command.sparse = True
        command.meta = SPARSE_META
        mmas.insert(int(rng.integers(len(mmas) + 1)), command)
        stores.append(cm.StoreAcc(tensor=4, tile=sparse_tile, col_block=sparse_block,
                                  n=sparse_n, out_fmt=cm.OUT_RAW).wait(BAR_SPARSE_MMA, 0))
        if "sparse_dup" in kinds:
            episode.readback.append((sparse_tile, sparse_block, sparse_n, base + 0xB0_0000))

    # faults, those on AXI addresses first so that they land on the job's own commands
    for kind in sorted(kinds, key=lambda item: item not in ("read_error", "write_error")):
        queue = int(rng.integers(3))
        if kind == "read_error":
            target = pick(rng, [item for item in loads if item.opcode == cm.OP_LOAD])
            entry = setup_entry(setup.stream, cm.Q_LOAD, target.tensor)
            low = fault_address(rng, entry, target.size)
            episode.reads.append((low, low + 16, int(pick(rng, (2, 3)))))
        elif kind == "write_error":
            target = pick(rng, [item for item in stores if item.opcode in (
                cm.OP_STORE, cm.OP_STORE_ACC) and item.tensor in (2, 3)])
            entry = setup_entry(setup.stream, cm.Q_STORE, target.tensor)
            size = target.size if target.opcode == cm.OP_STORE else [target.n, 64, 1, 1]
            low = fault_address(rng, entry, size)
            episode.writes.append((low, low + 16, int(pick(rng, (2, 3)))))
        elif kind == "decode":
            insert(rng, episode.queues[queue], flagged(rng, bad_command(rng, queue, job)))
        elif kind == "watchdog":
            insert(rng, episode.queues[queue], flagged(rng, stuck_command(rng, queue, job)))
        elif kind == "bar_uninit":
            bar = UNINIT_FIRST + int(rng.integers(10))
            own = [item for item in episode.queues[queue] if item.opcode != cm.OP_NOP]
            if own and rng.random() < 0.5:
                pick(rng, own).arrive(bar)
            else:
                insert(rng, episode.queues[queue], flagged(rng, cm.Nop(qsel=queue).arrive(bar)))
        elif kind == "bar_count":
            items = episode.queues[count_queue]
            first = insert(rng, items, cm.Nop(qsel=count_queue).arrive(BAR_COUNT))
            insert(rng, items, flagged(rng, cm.Nop(qsel=count_queue).arrive(BAR_COUNT)),
                   low=first + 1)
        elif kind == "reset":
            episode.reset_at = int(rng.integers(20, 700))

    # NOPs behind the first waiting command of a queue, which can fill it
    if rng.random() < 0.25:
        queue = int(rng.integers(3))
        items = episode.queues[queue]
        first = next((index for index, item in enumerate(items) if item.wait_en), 0)
        for _ in range(int(rng.integers(28, 41))):
            insert(rng, items, cm.Nop(qsel=queue), low=first + 1)
        episode.flood = queue

    for items in episode.queues:
        for command in items:
            if not command.irq:
                flagged(rng, command, 0.1)
    episode.setup = setup.stream
    return episode


def setup_entry(stream, queue, index):
    return next(item for item in reversed(stream)
                if item.opcode == cm.OP_TENSOR and item.queue() == queue and item.index == index)


def fault_address(rng, tensor, size):
    """The first byte of a random in-bounds 16-byte chunk of a two-dimensional box at 0."""
    row_bytes = size[0] * cm.ESIZE_BYTES[tensor.esize]
    row = int(rng.integers(size[1]))
    return tensor.base + row * tensor.stride[0] + 16 * int(rng.integers(row_bytes // 16))


def interleave(rng, queues):
    lists = [list(items) for items in queues]
    stream = []
    while any(lists):
        open_lists = [items for items in lists if items]
        stream.append(open_lists[int(rng.integers(len(open_lists)))].pop(0))
    return stream


# PIN CHECKS AFTER AN AXI ERROR
AR_AFTER_ERROR = 2


class AxiFence:
    """After the first error response of a read (write) burst the engine issues no new AR
    (AW), and every W beat not yet presented when the error arrived carries WSTRB zero.

    An address presented after the error edge is counted by how many cycles later it
    appeared. An AR may rise up to AR_AFTER_ERROR cycles after the edge (Interface, AXI
    errors), and any address fails once the halt of its queue has been read from QSTATUS,
    because by then every command of the queue has retired. The fence lifts when the halt
    is cleared.
    """

    def __init__(self, env):
        self.env = env
        self.fenced = {"AR": None, "AW": None}  # edge of the first error response
        self.presented = {"AR": 0, "AW": 0}  # edge at which the current address appeared
        self.w_kept = False
        self.errors = Counter()
        self.late = Counter()  # (channel, cycles after the error edge) of each address
        self.halted = {"AR": False, "AW": False}  # halt of the queue read from QSTATUS
        self.task = cocotb.start_soon(self._run())

    def halt_seen(self, queue):
        if queue != cm.Q_MMA:
            self.halted["AR" if queue == cm.Q_LOAD else "AW"] = True

    def lift(self, queue):
        if queue == cm.Q_LOAD:
            self.fenced["AR"] = None
            self.halted["AR"] = False
        elif queue == cm.Q_STORE:
            self.fenced["AW"] = None
            self.halted["AW"] = False
            self.w_kept = False

    def _address(self, channel, address):
        if self.halted[channel]:
            self.env.fail(f"{channel} {address:#x} presented while its queue is halted and "
                          "drained")
        error = self.fenced[channel]
        if error is not None:
            late = self.presented[channel] - error
            if late > 0:
                self.late[(channel, late)] += 1
            if channel == "AR" and late > AR_AFTER_ERROR:
                self.env.fail(f"AR {address:#x} presented {late} cycles after the read error edge")

    async def _run(self):
        dut = self.env.dut
        edge = 0
        before = {"AR": (0, 0), "AW": (0, 0)}  # (valid, taken) at the edge before
        while True:
            await RisingEdge(dut.clk)
            edge += 1
            if not int(dut.rst_n.value):
                self.fenced = {"AR": None, "AW": None}
                self.halted = {"AR": False, "AW": False}
                self.w_kept = False
                before = {"AR": (0, 0), "AW": (0, 0)}
                continue
            wvalid = int(dut.m_axi_wvalid.value)
            w = wvalid and int(dut.m_axi_wready.value)
            for channel, prefix in (("AR", "m_axi_ar"), ("AW", "m_axi_aw")):
                valid = int(getattr(dut, prefix + "valid").value)
                taken = valid and int(getattr(dut, prefix + "ready").value)
                if valid and (not before[channel][0] or before[channel][1]):
                    self.presented[channel] = edge
                if taken:
                    self._address(channel, int(getattr(dut, prefix + "addr").value))
                before[channel] = (valid, taken)

            if w and self.fenced["AW"] is not None:
                strobe = int(dut.m_axi_wstrb.value)
                if self.w_kept:
                    self.w_kept = False
                elif strobe:
                    self.env.fail(f"W beat with WSTRB {strobe:#x} after a write error response")

            # error responses at this edge
            if (int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
                    and int(dut.m_axi_rresp.value)):
                self.errors["R"] += 1
                if self.fenced["AR"] is None:
                    self.fenced["AR"] = edge
            if (int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value)
                    and int(dut.m_axi_bresp.value)):
                self.errors["B"] += 1
                if self.fenced["AW"] is None:
                    self.fenced["AW"] = edge
                    self.w_kept = bool(wvalid and not w)


class IrqWatch:
    """The edge at which irq_o is first seen high since the last arm()."""

    def __init__(self, dut):
        self.dut = dut
        self.rise = None
        self.task = cocotb.start_soon(self._run())

    def arm(self):
        self.rise = None

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.rise is None and int(self.dut.irq.value):
                self.rise = Env.clock_cycle()


# SOAK
class Soak:
    def __init__(self, env, rng, limit, summary, seed):
        self.env = env
        self.rng = rng
        # the noise draws as many values as its timing allows, so it has a generator of its
        # own and the streams of a seed stay the same
        self.noise_rng = np.random.default_rng([seed, 1])
        self.limit = limit
        self.summary = summary
        self.fence = AxiFence(env)
        self.irq_watch = IrqWatch(env.dut)

    async def configure(self):
        for queue in range(3):
            await write(self.env, REG_WDOG_LIMIT0 + 4 * queue, self.limit)

    def submit(self, stream):
        model = self.env.model
        for item in stream:
            if not isinstance(item, Sync):
                model.submit(item)
        model.settle()

    async def run_setup(self, episode):
        env = self.env
        self.submit(episode.setup)
        await env.send(episode.setup + [Sync(idle=True)], model_ahead=False)
        await env.wait_retired(env.model.retired_counts(), poll=8)
        assert not env.model.error_history[self.history_mark:], (
            f"episode {episode.number} setup faulted: {env.model.error_history}")
        await clear_irq(env, IRQ_ALL)

    async def episode(self, episode):
        env, rng = self.env, self.rng
        model = env.model
        self.history_mark = len(model.error_history)
        env.faults.reads[:] = []
        env.faults.writes[:] = []
        env.axi.error_events.clear()
        await self.run_setup(episode)

        env.faults.reads[:] = episode.reads
        env.faults.writes[:] = episode.writes
        stream = interleave(rng, episode.queues)
        if episode.reset_at:
            await self.reset_in_traffic(episode, stream)
            return
        self.submit(stream)
        new_faults = model.error_history[self.history_mark:]
        faulting = sorted({record.queue for record in new_faults})
        for record in new_faults:
            self.summary["codes"][cm.ERR_NAMES[record.err]] += 1

        # interrupt enables, and HALT_CLEAR of a single faulting queue in mid-traffic
        early = len(faulting) == 1 and rng.random() < 0.4
        enable = 1 if early else int(rng.integers(0, IRQ_ALL + 1))
        await write(env, REG_IRQ_ENABLE, enable)
        self.irq_watch.arm()
        # no queue is halted now, so these writes must change nothing
        await write(env, REG_HALT_CLEAR, int(rng.integers(1, 8)))
        sender = cocotb.start_soon(env.send(stream, model_ahead=False))
        noise = cocotb.start_soon(self.halt_clear_noise(
            [queue for queue in range(3) if queue not in faulting]))
        await sender
        clear_cycle = None
        if early:
            for _ in range(int(rng.integers(0, 400))):
                await RisingEdge(env.dut.clk)
            await write(env, REG_HALT_CLEAR, 1 << faulting[0])
            clear_cycle = env.cycle
            self.summary["early_clear"] += 1
        await env.wait_retired(model.retired_counts(), poll=16)
        # a register access cut off in mid-sequence would leave the APB sequencer stuck
        self.noise_stop = True
        await noise
        await self.check_episode(episode, enable, faulting, clear_cycle)

    async def halt_clear_noise(self, queues):
        env = self.env
        self.noise_stop = False
        while queues and not self.noise_stop:
            for _ in range(int(self.noise_rng.integers(20, 300))):
                await RisingEdge(env.dut.clk)
                if self.noise_stop:
                    return
            mask = 0
            for queue in queues:
                mask |= int(self.noise_rng.integers(2)) << queue
            if mask:
                await write(env, REG_HALT_CLEAR, mask)
                self.summary["noise_clears"] += 1

    def axi_details(self):
        """Log details of the AXI faults, from the beats and bursts the memory answered."""
        env = self.env
        details = {}
        for record in env.model.error_log:
            if record.err not in (cm.ERR_AXI_SLVERR, cm.ERR_AXI_DECERR):
                continue
            kind = "read" if record.queue == cm.Q_LOAD else "write"
            footprint = env.model.footprints.get((record.queue, record.seq), [])
            events = [event for event in env.axi.error_events if event[0] == kind and any(
                low <= event[2] < high for low, high in footprint)]
            if len(events) != 1:
                raise CheckFailure(f"{kind} fault of {record} met {len(events)} error "
                                   f"responses in its box: {env.axi.error_events}")
            details[(record.queue, record.seq)] = events[0][2] if kind == "read" \
                else events[0][1]
        return details

    async def check_episode(self, episode, enable, faulting, clear_cycle):
        env = self.env
        model = env.model

        # halts, and the HALT_CLEAR written while the faulting queue drained
        status = await read(env, REG_QSTATUS)
        for queue in range(3):
            seen = bool(status >> (8 * queue) & 1)
            if model.halted[queue]:
                model.halt_seen(queue)
                if seen:
                    self.fence.halt_seen(queue)
            if clear_cycle is not None and queue == faulting[0]:
                halt = self.irq_watch.rise
                assert halt is not None, "no interrupt for the fault"
                # irq rises after the edge that ends the halt cycle
                halt -= 1
                if clear_cycle > halt + 2:
                    assert not seen, (f"HALT_CLEAR in cycle {clear_cycle}, after the halt in "
                                      f"cycle {halt}, left the queue halted")
                elif clear_cycle < halt - 1:
                    assert seen, (f"HALT_CLEAR in cycle {clear_cycle}, before the halt in "
                                  f"cycle {halt}, ended the halt")
                else:
                    self.summary["early_clear_close"] += 1
                if not seen:
                    model.clear_halt(queue)
                    self.fence.lift(queue)
            elif seen != model.halted[queue]:
                raise CheckFailure(f"queue {cm.QUEUE_NAMES[queue]} halted {seen}, model "
                                   f"{model.halted[queue]}")

        await check_irq(env, model.irq_status, enable)
        await check_log(env, self.axi_details())
        for bar in EPISODE_BARRIERS + (UNINIT_FIRST, NEVER):
            await check_barrier(env, bar)
        phases = await read(env, REG_BAR_PHASES)
        want = sum(model.barriers[bar].phase << bar for bar in range(NUM_BARRIERS))
        assert phases == want, f"BAR_PHASES {phases:#x}, model {want:#x}"
        await self.check_pointers()
        await env.scoreboard(EPISODE_BARRIERS)

        # clear the halts, then read back what a faulted MMA left
        for queue in range(3):
            if model.halted[queue]:
                await self.clear(queue)
        # a region never written before the faulting MMA has no defined old content
        readback = [item for item in episode.readback if (
            model.acc_defined | model.cut_pending)[item[0], :, 8 * item[1]:8 * item[1] + item[2]
                                                   ].all()]
        self.summary["readbacks"] += len(readback)
        if readback:
            after = st.Builder()
            for index, (tile, col_block, n, address) in enumerate(readback):
                after.store_tensor(5 + index, cm.ESZ_4, address, [n, 64, 1, 1],
                                   [n * 4, n * 256, n * 256])
                after.add(cm.StoreAcc(tensor=5 + index, tile=tile, col_block=col_block, n=n,
                                      out_fmt=cm.OUT_RAW))
            env.faults.reads[:] = []
            env.faults.writes[:] = []
            self.submit(after.stream)
            await env.send(after.stream, model_ahead=False)
            await env.wait_retired(model.retired_counts(), poll=8)
            await env.scoreboard()
        await clear_irq(env, IRQ_ALL)

    async def check_pointers(self):
        """Every queue drained: dispatch and retire pointers equal, nothing left."""
        env = self.env
        for queue in range(3):
            retired = await read(env, REG_RETIRED0 + 4 * queue)
            pointers = await read(env, REG_POINTERS0 + 4 * queue)
            want = (retired % 32) << 8 | retired % 32
            assert pointers == want, (f"POINTERS{queue} {pointers:#x} after {retired} "
                                      f"retirements, expected {want:#x}")
        status = await read(env, REG_QSTATUS)
        for queue in range(3):
            fields = status >> (8 * queue) & 0xFF
            assert fields & 0b110 == 0b010, f"QSTATUS {status:#x}, queue {queue} not empty"
        free = await read(env, REG_FREE)
        assert free == 0x20_2020, f"FREE {free:#x} with every queue empty"

    async def clear(self, queue):
        env = self.env
        await write(env, REG_HALT_CLEAR, 1 << queue)
        for _ in range(100):
            if not await halted(env, queue):
                break
        else:
            raise CheckFailure(f"queue {cm.QUEUE_NAMES[queue]} still halted after HALT_CLEAR")
        env.model.clear_halt(queue)
        self.fence.lift(queue)

    # RESET IN MID-TRAFFIC
    async def reset_in_traffic(self, episode, stream):
        """Reset after some cycles of traffic, a command and an APB write held through the
        release and taken at the fourth edge, the reset values, then a fresh model."""
        env, rng = self.env, self.rng
        dut = env.dut
        model = env.model
        self.submit(stream)
        sender = cocotb.start_soon(env.send(stream, model_ahead=False))
        for _ in range(episode.reset_at):
            await RisingEdge(dut.clk)
        sender.cancel()
        self.summary["reset_busy"] += bool(env.checker.reads_out or env.checker.writes_out)
        await env.reset(cycles=int(rng.integers(1, 6)))

        after = env.memory.copy()
        for (queue, _), intervals in model.footprints.items():
            if queue == cm.Q_STORE:
                for low, high in intervals:
                    after.mark_unknown(low, high - low)
        env.faults.reads[:] = []
        env.faults.writes[:] = []

        marker = cm.BarrierInit(bar=9, arrivals=int(rng.integers(1, 9)),
                                bytes=16 * int(rng.integers(0, 64)),
                                qsel=int(rng.integers(3)))
        queue = marker.queue()
        apb = PinApb(dut)
        dut.cmd_data.value = marker.encode()
        dut.cmd_valid.value = 1
        apb.setup(REG_WDOG_LIMIT0 + 4 * queue, self.limit)
        await RisingEdge(dut.clk)
        apb.enable()
        await Timer(1, "ns")
        dut.rst_n.value = 1
        readies = []
        for _ in range(4):
            await RisingEdge(dut.clk)
            readies.append((int(dut.cmd_ready.value), int(dut.s_apb_pready.value)))
        dut.cmd_valid.value = 0
        apb.idle()
        assert readies == [(0, 0)] * 3 + [(1, 1)], f"(cmd_ready, pready) at edges {readies}"

        fresh = env.new_model(memory=after)
        fresh.submit(marker)
        fresh.run()
        env.accepted = [int(q == queue) for q in range(3)]
        await env.wait_retired(env.accepted, poll=2)
        for other in range(3):
            limit = await read(env, REG_WDOG_LIMIT0 + 4 * other)
            assert limit == (self.limit if other == queue else WDOG_DEFAULT), (
                f"WDOG_LIMIT{other} {limit:#x} after reset")
            assert await read(env, REG_RETIRED0 + 4 * other) == int(other == queue)
        assert await read(env, REG_ID) == 0x5957_4D41
        assert await read(env, REG_FREE) == 0x20_2020
        assert await read(env, REG_QSTATUS) == 0x02_0202
        assert await read(env, REG_IRQ_ENABLE) == 0
        await check_log(env)
        for bar in EPISODE_BARRIERS + (9, NEVER):
            await check_barrier(env, bar)
        await self.configure()
        await env.scoreboard(barriers=(9,))
        await clear_irq(env, IRQ_ALL)


def pin_state(env):
    """What the ports show of a hung engine; the register port may be the part that hung."""
    dut = env.dut
    names = ("cmd_ready", "cmd_valid", "cmd_free_load", "cmd_free_mma", "cmd_free_store",
             "s_apb_psel", "s_apb_penable", "s_apb_pready", "s_apb_paddr", "irq",
             "m_axi_arvalid", "m_axi_rready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready")
    state = {name: int(getattr(dut, name).value) for name in names}
    state["reads out"] = sorted(env.checker.reads_out)
    state["writes out"] = sorted(env.checker.writes_out)
    state["memory busy"] = env.axi.busy()
    return state


def soak_kinds(rng):
    weights = np.asarray(FAULT_WEIGHTS, dtype=float)
    weights /= weights.sum()
    count = 2 if rng.random() < 0.3 else 1
    kinds = [str(kind) for kind in rng.choice(FAULT_KINDS, size=count, replace=False,
                                              p=weights)]
    if "reset" in kinds:
        kinds = ["reset"] + [kind for kind in kinds if kind != "reset"]
    return kinds


async def error_soak(dut, seed, episodes=4):
    """Random mixed streams over the three queues, each episode with one or two faults."""
    rng = np.random.default_rng(seed)
    low = int(rng.integers(4, 60))
    timing = MemoryTiming(read_latency=(2, low + int(rng.integers(1, 40))),
                          write_latency=(2, low + int(rng.integers(1, 40))),
                          ar_stall=float(rng.uniform(0, 0.2)), r_stall=float(rng.uniform(0, 0.3)),
                          aw_stall=float(rng.uniform(0, 0.2)), w_stall=float(rng.uniform(0, 0.3)),
                          b_stall=float(rng.uniform(0, 0.3)))
    env = await start(dut, seed, timing, AxiFaults())
    env.command_gaps = pause_pattern(rng, float(rng.uniform(0, 0.3)))
    limit = int(rng.integers(2000, 3000))
    summary = dict(kinds=Counter(), codes=Counter(), early_clear=0, early_clear_close=0,
                   noise_clears=0, reset_busy=0, readbacks=0, floods=0)
    plans = []
    for number in range(episodes):
        kinds = soak_kinds(rng)
        summary["kinds"].update(kinds)
        plans.append(plan_episode(env, rng, number, kinds))
    begin(env)
    soak = Soak(env, rng, limit, summary, seed)
    await soak.configure()
    start_cycle = env.cycle
    for episode in plans:
        env.log.info("episode %d: %s", episode.number, episode.faults)
        if episode.flood is not None:
            summary["floods"] += 1
        try:
            await with_timeout(soak.episode(episode), (8 * limit + 40000) * CLOCK_NS, "ns")
        except SimTimeoutError:
            state = pin_state(env)
            raise CheckFailure(f"episode {episode.number} ({episode.faults}) hung: model "
                               f"RETIRED {env.model.retired_counts()}, accepted "
                               f"{env.accepted}, engine {state}") from None
        env.check()
    summary["cycles"] = env.cycle - start_cycle
    summary["axi_errors"] = dict(soak.fence.errors)
    summary["late_addresses"] = {f"{channel} +{late}": count for (channel, late), count in
                                 sorted(soak.fence.late.items())}
    Path(f"soak_seed{seed}.txt").write_text(
        f"seed {seed} episodes {episodes} limit {limit} cycles {summary['cycles']}\n"
        f"kinds {dict(summary['kinds'])}\ncodes {dict(summary['codes'])}\n"
        f"early_clear {summary['early_clear']} close {summary['early_clear_close']} "
        f"noise_clears {summary['noise_clears']} reset_busy {summary['reset_busy']} "
        f"readbacks {summary['readbacks']} floods {summary['floods']} "
        f"axi_errors {summary['axi_errors']} late_addresses {summary['late_addresses']}\n")


def soak_test(seed):
    async def test(dut):
        await error_soak(dut, seed)
    test.__name__ = test.__qualname__ = f"error_soak_seed_{seed}"
    test.__doc__ = f"Random error soak, seed {seed}"
    return cocotb.test()(test)


error_soak_seed_1 = soak_test(1)
error_soak_seed_2 = soak_test(2)
error_soak_seed_3 = soak_test(3)


@cocotb.test()
async def error_soak_seed_from_environment(dut):
    """The soak with the seed and episode count of YWM_SOAK_SEED and YWM_SOAK_EPISODES."""
    await error_soak(dut, int(os.environ["YWM_SOAK_SEED"]),
                     int(os.environ.get("YWM_SOAK_EPISODES", "4")))


# ADDRESS CHANNEL AFTER A READ ERROR
@cocotb.test()
async def read_error_ar_reaction(dut):
    """SLVERR on an early beat of a 32 KiB LOAD with a younger LOAD behind it, at two or three
    cycles of read latency, so ARs are still being issued when the error returns. Each trial
    must match the model and present no AR later than Interface allows, and the cycles after
    the error edge at which ARs were presented are written to read_error_ar_reaction.txt."""
    env = await start(dut, 5, MemoryTiming(read_latency=(2, 3)), AxiFaults())
    rng = np.random.default_rng(5)
    older = operand(env, rng, 32, 512, 0x7000_0000, 0)
    younger = operand(env, rng, 32, 512, 0x7100_0000, 4096)
    begin(env)
    fence = AxiFence(env)
    lines = []

    async def body():
        for trial, row in enumerate((0, 1, 2, 3, 5, 8)):
            builder = st.Builder()
            load_tensor_for(builder, older, 0)
            load_tensor_for(builder, younger, 1)
            builder.sync(idle=True)
            st.load_operand(builder, older, 0)
            st.load_operand(builder, younger, 1)
            beat = older.address + row * older.row_stride + 64 * (trial % 3)
            env.faults.reads[:] = [(beat, beat + 16, 2)]
            env.axi.error_events.clear()
            fence.late.clear()
            await env.send(builder.stream)
            await env.wait_retired(env.model.retired_counts(), poll=8)
            assert await halted(env, cm.Q_LOAD)
            fence.halt_seen(cm.Q_LOAD)
            late = sorted(late for (_, late), count in fence.late.items() for _ in range(count))
            lines.append(f"error beat {beat:#x} (row {row}): AR presented {late} cycles after "
                         "the error edge")
            await check_irq(env, env.model.irq_status, 0)
            details = {(record.queue, record.seq): env.axi.error_events[0][2]
                       for record in env.model.error_log}
            await check_log(env, details)
            await env.scoreboard()
            await clear_irq(env, IRQ_ALL)
            await write(env, REG_HALT_CLEAR, 1 << cm.Q_LOAD)
            assert not await halted(env, cm.Q_LOAD)
            env.model.clear_halt(cm.Q_LOAD)
            fence.lift(cm.Q_LOAD)
        Path("read_error_ar_reaction.txt").write_text("\n".join(lines) + "\n")
    await with_timeout(body(), 100000 * CLOCK_NS, "ns")
