import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import stimulus as st
from axi_checker import burst_range
from env import REG_IRQ_ENABLE, MemoryTiming, watchdog
from model import commands as cm
from model.engine import AxiFaults
from tb_errors import FP16, IRQ_ALL, begin, check_barrier, clear_halt, finish, operand
from tb_errors import start as start_env

TOP = 1 << 40
ROW = 1024
B_LATENCY = 60


async def start(dut, seed, timing, faults=None):
    env = await start_env(dut, seed, timing, faults)
    await env.registers.write(REG_IRQ_ENABLE, IRQ_ALL)
    return env


# PORT RECORD
class PortLog:
    """Edges of AW and W presentations and of AW and B handshakes, as sampled at the ports."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.aw = []  # (edge, awid, awaddr, bytes (low, high) AXI gives the burst) handshakes
        self.aw_rises = []  # (edge, awaddr) first edge of each AW presentation
        self.w_beats = []  # (edge, wstrb) first edge of each W beat presentation
        self.b = []  # (edge, bid, bresp, awaddr of the burst)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        aw_waiting = False
        w_waiting = False
        addresses = {}
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                aw_waiting = w_waiting = False
                continue
            edge = self.env.cycle
            if int(dut.m_axi_awvalid.value):
                address = int(dut.m_axi_awaddr.value)
                if not aw_waiting:
                    self.aw_rises.append((edge, address))
                aw_waiting = not int(dut.m_axi_awready.value)
                if not aw_waiting:
                    ident = int(dut.m_axi_awid.value)
                    addresses[ident] = address
                    span = burst_range(address, int(dut.m_axi_awlen.value),
                                       int(dut.m_axi_awsize.value))
                    self.aw.append((edge, ident, address, span))
            else:
                aw_waiting = False
            if int(dut.m_axi_wvalid.value):
                if not w_waiting:
                    self.w_beats.append((edge, int(dut.m_axi_wstrb.value)))
                w_waiting = not int(dut.m_axi_wready.value)
            else:
                w_waiting = False
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                ident = int(dut.m_axi_bid.value)
                self.b.append((edge, ident, int(dut.m_axi_bresp.value), addresses.get(ident)))

    def b_edge(self, address, since=0):
        found = next((edge for edge, _, _, awaddr in self.b
                      if awaddr == address and edge >= since), None)
        assert found is not None, f"no B response to AW {address:#x} since edge {since}"
        return found


# WRITE RESPONSE TIMING
class Latencies:
    """B responses a fixed time after each burst's last W beat, slower for the first burst
    to each of the given addresses.

    A later burst answered sooner lets a subordinate that reorders IDs commit it first, so
    an overlapping AW let out before the slow burst's B leaves the older data in memory.
    """

    def __init__(self, slow, fast=B_LATENCY - 20):
        self.slow = set(slow)
        self.fast = fast

    def __call__(self, burst, cycle):
        if burst.address in self.slow:
            self.slow.discard(burst.address)
            return burst.last_w_cycle + B_LATENCY
        return burst.last_w_cycle + self.fast


class Offset:
    """B responses B_LATENCY after the last W beat, except that the follower's response
    is placed at a given offset from the anchor's."""

    def __init__(self):
        self.anchor = self.follower = None
        self.offset = 0
        self.anchor_commit = None

    def aim(self, anchor, follower, offset):
        self.anchor, self.follower, self.offset = anchor, follower, offset
        self.anchor_commit = None

    def __call__(self, burst, cycle):
        if burst.address == self.follower:
            if self.anchor_commit is None:
                return None
            return self.anchor_commit + self.offset
        commit = burst.last_w_cycle + B_LATENCY
        if burst.address == self.anchor:
            self.anchor_commit = commit
        return commit


# STORE ORDERING AT THE TOP OF THE ADDRESS SPACE
def source_rows(env, rng, builder, row_bytes, rows=2, address=0x1000_0000, table=7):
    """Random rows loaded to tile memory from chunk 0, one row_bytes apart."""
    chunks = row_bytes // 16
    st.fill_random(env.initial, rng, address, rows * row_bytes)
    loaded = builder.barrier(1, rows * row_bytes)
    builder.load_tensor(table, cm.ESZ_4, address, [row_bytes // 4, rows, 1, 1],
                        [row_bytes, rows * row_bytes, rows * row_bytes])
    builder.add(cm.Load(tensor=table, size=[row_bytes // 4, rows, 1, 1],
                        tmem=cm.TmemDesc(0, chunks, cm.SWZ_NONE)).arrive(loaded))
    return loaded


def store_pair(builder, table, end, row_bytes, loaded):
    """TENSOR of one row ending at end, and two STOREs into it from different tmem rows."""
    chunks = row_bytes // 16
    builder.store_tensor(table, cm.ESZ_4, end - row_bytes, [row_bytes // 4, 1, 1, 1],
                         [row_bytes, row_bytes, row_bytes])
    for row in range(2):
        store = cm.Store(tensor=table, size=[row_bytes // 4, 1, 1, 1],
                         tmem=cm.TmemDesc(row * chunks, chunks, cm.SWZ_NONE))
        builder.add(store.wait(loaded, 0))


def check_held(ports, low, high):
    """Every AW into [low, high) waits for the B of each earlier burst it overlaps. Returns
    the AW addresses and the number of overlapping pairs."""
    handshakes = [(edge, address, span) for edge, _, address, span in ports.aw
                  if low <= address < high]
    pairs = 0
    for edge, address, span in handshakes:
        ports.env.log.info("AW %#x..%#x accepted at edge %d, its B at edge %d", span[0],
                           span[1], edge, ports.b_edge(address, since=edge))
    for index, (edge, address, span) in enumerate(handshakes):
        for earlier_edge, earlier, earlier_span in handshakes[:index]:
            if span[0] < earlier_span[1] and earlier_span[0] < span[1]:
                pairs += 1
                b_edge = ports.b_edge(earlier, since=earlier_edge)
                assert edge > b_edge, (
                    f"AW {address:#x} accepted at edge {edge}, before the B of AW "
                    f"{earlier:#x} (accepted at edge {earlier_edge}) at edge {b_edge}")
    return [address for _, address, _ in handshakes], pairs


async def store_order(dut, seed, ends, row_bytes):
    timing = MemoryTiming(commit_rule=Latencies(end - row_bytes for end in ends))
    env = await start(dut, seed, timing)
    ports = PortLog(dut, env)
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    loaded = source_rows(env, rng, builder, row_bytes)
    for table, end in enumerate(ends):
        store_pair(builder, table, end, row_bytes, loaded)
    begin(env)

    async def body():
        await env.send(builder.stream)
        await finish(env, barriers=(loaded,))
        for end in ends:
            addresses, pairs = check_held(ports, end - row_bytes, end)
            assert pairs >= 1, f"no two overlapping AWs below {end:#x}: {addresses}"
    await watchdog(body(), 20000)


@cocotb.test()
async def store_order_top_row(dut):
    """Two STOREs of one 64-byte row ending at 2^40: the second AW waits for the first B."""
    await store_order(dut, 201, [TOP], 64)


@cocotb.test()
async def store_order_top_kib(dut):
    """Two STOREs of one 1 KiB row ending at 2^40."""
    await store_order(dut, 202, [TOP], ROW)


@cocotb.test()
async def store_order_below_top(dut):
    """The same pair of 64-byte STOREs into rows ending 16, 64 and 4,096 bytes below 2^40,
    and at 2^32, 2^36 and 2^39."""
    await store_order(dut, 203, [TOP - 16, TOP - 64, TOP - 4096, 1 << 32, 1 << 36, 1 << 39],
                      64)


@cocotb.test()
async def store_order_top_store_acc_amax(dut):
    """A STORE_ACC of 64 rows of 64 bytes whose last row ends at 2^40, with its absolute
    maximum in the last 4 bytes of that row, so the amax burst waits for that row's B."""
    seed = 204
    columns = 16
    row_bytes = 4 * columns
    env = await start(dut, seed, MemoryTiming(commit_rule=Latencies([TOP - row_bytes])))
    ports = PortLog(dut, env)
    rng = np.random.default_rng(seed)
    builder = st.Builder()
    a = operand(env, rng, 64, 16, 0x1000_0000, 0)
    b = operand(env, rng, columns, 16, 0x1008_0000, 256)
    ready = builder.barrier(2, a.box_bytes + b.box_bytes)
    mma_done = builder.barrier(1, qsel=cm.Q_MMA)
    st.load_operand(builder, a, 0, arrive=ready)
    st.load_operand(builder, b, 1, arrive=ready)
    builder.add(st.mma(a, b, FP16, columns, 16, tile=0, wait=(ready, 0), arrive=mma_done))
    builder.store_tensor(0, cm.ESZ_4, TOP - 64 * row_bytes, [columns, 64, 1, 1],
                         [row_bytes, 64 * row_bytes, 64 * row_bytes])
    builder.add(cm.StoreAcc(tensor=0, tile=0, n=columns, out_fmt=cm.OUT_RAW, amax_en=True,
                            amax_tensor=0, amax_start=[columns - 1, 63, 0, 0]).wait(mma_done, 0))
    model = begin(env)

    async def body():
        await env.send(builder.stream)
        await finish(env, barriers=(ready, mma_done))
        assert model.amax_addresses[(cm.Q_STORE, 1)] == TOP - 4
        addresses, pairs = check_held(ports, TOP - row_bytes, TOP)
        assert addresses == [TOP - row_bytes, TOP - 4] and pairs == 1, [
            hex(item) for item in addresses]
    await watchdog(body(), 20000)


# WRITE ERROR IN THE ALLOCATION CYCLE
# Offsets of S1's last B response from the error response, in cycles. The two share the B
# channel, so S1's response due in the error's cycle is taken on the next edge.
SWEEP = list(range(-6, 4))
SWEEP_WINDOW = set(range(-4, 3)) - {0}
POINT_STORE_COMMANDS = 12  # two BARRIER_INITs, five TENSORs and five stores
S2_INDEX = 8


def error_point(builder, base, fifth_acc, load_table):
    """S1 to S4 fill the store engine and a fifth command waits for room behind them, while
    a LOAD runs. Returns the (address, rows) of each store and the two barriers."""
    rows = [4, 2, 1, 1, 8]
    regions = [(base + 0x2_0000 * index, count) for index, count in enumerate(rows)]
    older = builder.barrier(1, qsel=cm.Q_STORE)
    younger = builder.barrier(3, qsel=cm.Q_STORE)
    columns = ROW // 4
    for table, (address, count) in enumerate(regions):
        builder.store_tensor(table, cm.ESZ_4, address, [columns, count, 1, 1],
                             [ROW, ROW * count, ROW * count])
    for table, (address, count) in enumerate(regions):
        if table == 4 and fifth_acc:
            command = cm.StoreAcc(tensor=table, tile=0, n=columns, out_fmt=cm.OUT_RAW)
        else:
            command = cm.Store(tensor=table, size=[columns, count, 1, 1],
                               tmem=cm.TmemDesc(0, ROW // 16, cm.SWZ_NONE))
        if table == 0:
            command.arrive(older)
        elif table >= 2:
            command.arrive(younger)
        builder.add(command)
    builder.add(cm.Load(tensor=load_table, size=[columns, 1, 1, 1],
                        tmem=cm.TmemDesc(8192, ROW // 16, cm.SWZ_NONE)))
    return regions, (older, younger)


async def write_error_in_allocation(dut, seed, fifth_acc):
    plan = Offset()
    faults = AxiFaults()
    env = await start(dut, seed, MemoryTiming(commit_rule=plan), faults)
    ports = PortLog(dut, env)
    rng = np.random.default_rng(seed)

    # tmem rows, the accumulator tile and a load-queue tensor, staged once
    staging = st.Builder()
    loaded = source_rows(env, rng, staging, ROW, rows=8)
    staged = [loaded]
    if fifth_acc:
        a = operand(env, rng, 64, 16, 0x1100_0000, 1024)
        b = operand(env, rng, ROW // 4, 16, 0x1108_0000, 1280)
        ready = staging.barrier(2, a.box_bytes + b.box_bytes)
        mma_done = staging.barrier(1, qsel=cm.Q_MMA)
        st.load_operand(staging, a, 0, arrive=ready)
        st.load_operand(staging, b, 1, arrive=ready)
        staging.add(st.mma(a, b, FP16, ROW // 4, 16, tile=0, wait=(ready, 0),
                           arrive=mma_done))
        staged += [ready, mma_done]
    st.fill_random(env.initial, rng, 0x1200_0000, ROW)
    staging.load_tensor(6, cm.ESZ_4, 0x1200_0000, [ROW // 4, 1, 1, 1], [ROW, ROW, ROW])
    staging.sync(idle=True)
    model = begin(env)

    async def point(number, offset):
        """One stream; offset None runs it without an error. Returns S1's last B edge less
        the error edge, or the edge of the fifth command's first AW less S1's last B edge."""
        builder = st.Builder(next_bar=len(staged) + 2 * number)
        regions, barriers = error_point(builder, 0x3000_0000 + 0x10_0000 * number, fifth_acc, 6)
        (s1, _), (s2, _), _, _, (fifth, fifth_rows) = regions
        s1_last = s1 + 3 * ROW
        failing = s2 + ROW
        faults.writes.clear()
        if offset is None:
            plan.aim(None, None, 0)
        else:
            plan.aim(failing, s1_last, offset)
            faults.writes.append((failing + 512, failing + 528, 2))
        since = env.cycle
        await env.send(builder.stream)
        if offset is None:
            await finish(env, barriers=barriers)
            s1_edge = ports.b_edge(s1_last, since)
            fifth_aw = [edge for edge, address in ports.aw_rises
                        if edge > since and fifth <= address < fifth + fifth_rows * ROW]
            assert fifth_aw, "the fifth command issued no AW"
            return fifth_aw[0] - s1_edge

        # S2 is the faulting command, S3, S4 and the fifth are cancelled
        record = model.error_history[-1]
        assert (record.queue, record.opcode, record.seq) == (
            cm.Q_STORE, cm.OP_STORE, POINT_STORE_COMMANDS * number + S2_INDEX), record
        await finish(env, barriers=barriers, details={(cm.Q_STORE, record.seq): failing})
        errors = [(edge, awaddr) for edge, _, resp, awaddr in ports.b if edge > since and resp]
        assert [awaddr for _, awaddr in errors] == [failing], f"error responses {errors}"
        error_edge = errors[0][0]
        s1_edge = ports.b_edge(s1_last, since)
        late_aw = [(edge, address) for edge, address in ports.aw_rises if edge > error_edge]
        late_strobes = [(edge, strobe) for edge, strobe in ports.w_beats
                        if edge > error_edge and strobe]
        env.log.info("offset %d: S1's last B at %+d from the error B at edge %d", offset,
                     s1_edge - error_edge, error_edge)
        problems = []
        if late_aw:
            problems.append(f"AW rises after the error response at edge {error_edge}: "
                            f"{[(edge, hex(address)) for edge, address in late_aw[:4]]}")
        if late_strobes:
            problems.append(f"W beats presented after the error response at edge "
                            f"{error_edge} carry strobes: "
                            f"{[(edge, hex(strobe)) for edge, strobe in late_strobes[:4]]}")
        await clear_halt(env, cm.Q_STORE)
        return s1_edge - error_edge, problems

    async def body():
        await env.send(staging.stream)
        await env.wait_retired(model.retired_counts())
        for bar in staged:
            await check_barrier(env, bar)
        # the fifth command's first AW after S1's last B, without an error
        env.log.info("fifth AW %d cycles after S1's last B", await point(0, None))
        seen = set()
        failures = []
        for number, offset in enumerate(SWEEP, start=1):
            got, problems = await point(number, offset)
            seen.add(got)
            failures += [f"S1's last B at {got:+d}: {problem}" for problem in problems]
        assert not failures, "; ".join(failures)
        assert SWEEP_WINDOW <= seen, (f"S1's last B came at offsets {sorted(seen)} from the "
                                      f"error response, which miss {sorted(SWEEP_WINDOW - seen)}")
    await watchdog(body(), 60000)


@cocotb.test()
async def write_error_allocation_store_acc(dut):
    """SLVERR on S2's second burst while S1 completes and hands a STORE_ACC to the engine,
    swept over S1's last B response around the error response."""
    await write_error_in_allocation(dut, 211, fifth_acc=True)


@cocotb.test()
async def write_error_allocation_store(dut):
    """As above with a plain STORE of 8 rows of 1 KiB waiting for engine room."""
    await write_error_in_allocation(dut, 212, fifth_acc=False)
