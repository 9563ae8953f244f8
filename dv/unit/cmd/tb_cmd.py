"""Command unit with its barriers, against behavioural engines and the interface rules."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from cmd_fields import (ARRIVE, BARRIER_INIT, BF16, DONE, E4M3, E5M2, ERR, FP4, FP16, INT8, LOAD,
                        LOAD_REQ, MMA, MMA_REQ, NOP, OUT_E4M3, OUT_E5M2, OUT_FP16, OUT_FP32, OUT_RAW, Q_LOAD,
                        Q_MMA, Q_RSVD, Q_STORE, STORE, STORE_ACC, STORE_REQ, SWZ_8, SWZ_64,
                        TENSOR, TF32, command, header, pack, payload, unpack)
from cmd_spec import empty_tables, expected_request, load_bytes, route, tensor_entry, validate

BUILD = {name: int(os.environ.get(f"YWM_{name.upper()}", "1"))
         for name in ("EnSparse", "EnFp4", "EnFp8Out")}

# REGISTER MAP
ID, VERSION, BUILD_REG, QSTATUS, FREE = 0x000, 0x004, 0x008, 0x010, 0x014
RETIRED, POINTERS, WDOG_LIMIT = 0x020, 0x030, 0x040
HALT_CLEAR, IRQ_ENABLE, IRQ_STATUS = 0x050, 0x054, 0x058
ERR_STATUS, ERR_DATA0, ERR_DATA1, ERR_DATA2, ERR_DATA3, ERR_POP = (0x060, 0x064, 0x068,
                                                                  0x06C, 0x070, 0x074)
BAR_SELECT, BAR_STATUS, BAR_BYTES, BAR_PHASES, BAR_RELOAD, BAR_RELOAD_BYTES = (
    0x080, 0x084, 0x088, 0x08C, 0x090, 0x094)

PERIOD_NS = 10
QUEUE_DEPTH = 32


# COMMAND BUILDERS
def tensor_cmd(index, esize=1, base=0x1000, extents=(64, 64, 1, 1), strides=(8, 512, 512),
               qsel=Q_LOAD, **hdr):
    fields = {"index": index, "esize": esize, "base": base,
              **{f"extent{d}": extents[d] for d in range(4)},
              **{f"stride{d + 1}": strides[d] for d in range(3)}}
    return command(TENSOR, fields, qsel=qsel, **hdr)


def copy_cmd(opcode, tensor=0, sizes=(64, 4, 1, 1), starts=(0, 0, 0, 0), base=0, stride=8,
             swizzle=0, **hdr):
    fields = {"tensor": tensor, "tmem": {"base": base, "stride": stride, "swizzle": swizzle},
              **{f"box_size{d}": sizes[d] for d in range(4)},
              **{f"box_start{d}": starts[d] & ((1 << 21) - 1) for d in range(4)}}
    return command(opcode, fields, **hdr)


def mma_cmd(a_fmt=FP16, b_fmt=FP16, k=64, n_blocks_m1=7, col_block=0, sparse=0, a=None, b=None,
            meta=None, scale_a=None, scale_b=None, **hdr):
    a = a or {"base": 0, "stride": 8, "swizzle": SWZ_8}
    b = b or {"base": 1024, "stride": 8, "swizzle": SWZ_8}
    fields = {"a_fmt": a_fmt, "b_fmt": b_fmt, "k": k, "n_blocks_m1": n_blocks_m1,
              "col_block": col_block, "sparse": sparse, "tile": 1, "c_zero": 1, "a": a, "b": b,
              "meta": meta or {"base": 5, "stride": 1, "swizzle": 0},
              "scale_a": scale_a or {"base": 6, "stride": 2, "swizzle": 1},
              "scale_b": scale_b or {"base": 7, "stride": 3, "swizzle": 2}}
    return command(MMA, fields, **hdr)


def fp4_cmd(k=128, n_blocks_m1=7, scale_a=None, scale_b=None, b=None, **kwargs):
    """FP4 MMA with rows of K/2 bytes and one-chunk scale rows that meet every rule."""
    stride = max(k // 32, 2)
    mode = stride.bit_length() - 1
    return mma_cmd(a_fmt=FP4, b_fmt=FP4, k=k, n_blocks_m1=n_blocks_m1,
                   a={"base": 0, "stride": stride, "swizzle": mode},
                   b=b or {"base": 4096, "stride": stride, "swizzle": mode},
                   scale_a=scale_a or {"base": 12288, "stride": 1, "swizzle": 0},
                   scale_b=scale_b or {"base": 12352, "stride": 1, "swizzle": 0}, **kwargs)


def acc_cmd(tensor=1, out_fmt=OUT_RAW, n_blocks_m1=3, col_block=0, amax_en=0, amax_tensor=0,
            relu=0, scale_en=0, bias_en=0, acc_int=0, scale_base=100, bias_base=200, **hdr):
    fields = {"tensor": tensor, "out_fmt": out_fmt, "n_blocks_m1": n_blocks_m1,
              "col_block": col_block, "tile": 1, "relu": relu, "scale_en": scale_en,
              "bias_en": bias_en, "acc_int": acc_int,
              "scale_base": scale_base, "bias_base": bias_base, "amax_en": amax_en,
              "amax_tensor": amax_tensor,
              "box_start0": 8, "box_start1": 3, "box_start2": 2, "box_start3": 1,
              "amax_start0": 4, "amax_start1": 5, "amax_start2": 6, "amax_start3": 7}
    return command(STORE_ACC, fields, **hdr)


def init_cmd(bar, arrivals=1, nbytes=0, qsel=Q_LOAD, **hdr):
    return command(BARRIER_INIT, {"bar": bar, "arrivals": arrivals, "bytes": nbytes}, qsel=qsel,
                   **hdr)


def nop_cmd(qsel=Q_LOAD, **hdr):
    return command(NOP, qsel=qsel, **hdr)


# ENGINE STAND-INS
class Engine:
    """Takes requests with random ready and reports done once per request."""

    def __init__(self, env, queue, name, layout, in_order):
        self.env, self.queue, self.layout, self.in_order = env, queue, layout, in_order
        dut = env.dut
        self.valid = getattr(dut, f"{name}_req_valid_o")
        self.ready = getattr(dut, f"{name}_req_ready_i")
        self.request = getattr(dut, f"{name}_req_o")
        self.done = getattr(dut, f"{name}_done_i")
        self.ready_prob = 1.0
        self.latency = (1, 6)
        self.hold = False
        self.hold_abort = False  # keep aborted requests in flight, as bursts still draining
        self.inject = None  # callable(request, index) -> (err, addr) or None
        self.clear()

    def clear(self):
        self.accepted = []  # (cycle, request)
        self.first_seen = {}  # slot -> cycle the request was first valid
        self.inflight = []  # [due, slot, err, addr, bytes]
        self.reports = []  # (cycle, slot, err)

    async def run(self):
        rng = self.env.rng
        while True:
            await FallingEdge(self.env.dut.clk_i)
            dut = self.env.dut
            if not int(dut.rst_sync_no.value):
                self.inflight = []
                self.ready.value = 0
                self.done.value = 0
                continue
            cycle = self.env.cycle
            aborted = bool((int(dut.abort_o.value) >> self.queue) & 1)
            ready = aborted or rng.random() < self.ready_prob
            self.ready.value = int(ready)
            if int(self.valid.value):
                request = unpack(self.layout, int(self.request.value))
                self.first_seen.setdefault((request["slot"], len(self.accepted)), cycle)
                if ready:
                    self.accepted.append((cycle, request))
                    err, addr = ERR["NONE"], 0
                    if self.inject is not None:
                        fault = self.inject(request, len(self.accepted) - 1)
                        if fault is not None:
                            err, addr = fault
                    due = cycle + rng.randint(*self.latency)
                    self.inflight.append([due, request["slot"], err, addr, self.bytes(request)])

            report = None
            if aborted and self.inflight and not self.hold_abort:
                report = self.inflight.pop(0)
                report[2] = ERR["CANCELLED"]
            elif not self.hold:
                due = [item for item in self.inflight if item[0] <= cycle]
                if self.in_order:
                    due = [self.inflight[0]] if self.inflight and self.inflight[0][0] <= cycle else []
                if due:
                    report = rng.choice(due)
                    self.inflight.remove(report)
            if report is None:
                self.done.value = 0
            else:
                _, slot, err, addr, nbytes = report
                self.reports.append((cycle, slot, err))
                self.done.value = pack(DONE, {"valid": 1, "slot": slot, "err": err,
                                              "addr": addr, "bytes": nbytes})

    def bytes(self, request):
        if self.queue != Q_LOAD:
            return 0
        size = {0: 1, 1: 2, 2: 4}.get(request["tensor"]["esize"], 0)
        for d in range(4):
            size *= request["box"][f"size{d}"]
        return size


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.accepted = {q: [] for q in range(3)}  # (cycle, beat) per queue
        self.arrivals = []  # (cycle, queue, bar, bytes, err)
        self.phases = {}  # cycle -> phase vector seen in that cycle
        self.free_seen = {}  # cycle -> free counts seen in that cycle
        self.engines = {
            Q_LOAD: Engine(self, Q_LOAD, "load", LOAD_REQ, in_order=False),
            Q_MMA: Engine(self, Q_MMA, "mma", MMA_REQ, in_order=True),
            Q_STORE: Engine(self, Q_STORE, "store", STORE_REQ, in_order=False),
        }
        self.apb = None

    async def start(self, max_cycles):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_data_i.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"apb_{name}").value = 0
        for name in ("load", "mma", "store"):
            getattr(dut, f"{name}_req_ready_i").value = 0
            getattr(dut, f"{name}_done_i").value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.count(max_cycles))
        cocotb.start_soon(self.monitor())
        for engine in self.engines.values():
            cocotb.start_soon(engine.run())
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk_i)
        await self.reset()

    async def count(self, max_cycles):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            assert self.cycle < max_cycles, f"cycle watchdog expired at {self.cycle}"

    async def monitor(self):
        """Record each arrival with the answer the barriers give in the next cycle."""
        pending = []
        while True:
            await FallingEdge(self.dut.clk_i)
            if not int(self.dut.rst_sync_no.value):
                pending = []
                continue
            self.phases[self.cycle] = int(self.dut.bar_phase_o.value)
            self.free_seen[self.cycle] = self.free()
            errors = int(self.dut.bar_arrive_err_o.value)
            answered = set()
            for cycle, q, bar, nbytes in pending:
                self.arrivals.append((cycle, q, bar, nbytes, (errors >> (5 * q)) & 0x1F))
                answered.add(q)
            for q in set(range(3)) - answered:
                assert (errors >> (5 * q)) & 0x1F == 0, f"queue {q} answered without an arrival"
            pending = []
            arrive = int(self.dut.bar_arrive_o.value)
            for q in range(3):
                fields = unpack(ARRIVE, (arrive >> (38 * q)) & ((1 << 38) - 1))
                if fields["valid"]:
                    pending.append((self.cycle, q, fields["bar"], fields["bytes"]))

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        while not int(self.dut.rst_sync_no.value):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)

    async def send(self, beat, timeout=5000):
        """Offer one beat until accepted, return the acceptance cycle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cmd_data_i.value = beat
        dut.cmd_valid_i.value = 1
        waited = 0
        while True:
            await Timer(1, unit="ns")
            if int(dut.cmd_ready_o.value):
                break
            waited += 1
            assert waited < timeout, f"command {beat & 0xFFFFFFFF:#x} never accepted"
            await FallingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        dut.cmd_valid_i.value = 0
        self.accepted[route(beat)].append((self.cycle, beat))
        return self.cycle

    async def read(self, addr):
        value = await self.apb.read(addr)
        return int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)

    async def write(self, addr, value):
        await self.apb.write(addr, value)
        await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ns")

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_until(self, predicate, limit=2000, what="condition"):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk_i)
        assert predicate(), f"timed out waiting for {what}"

    async def wait_retired(self, queue, count, limit=3000):
        for _ in range(limit // 4):
            if await self.read(RETIRED + 4 * queue) >= count:
                return
            await self.wait_cycles(2)
        raise AssertionError(f"queue {queue} did not retire {count} commands")

    async def log_entries(self):
        """Pop the whole error log: (queue, seq, opcode, err, detail) oldest first."""
        entries = []
        status = await self.read(ERR_STATUS)
        for _ in range(status & 0x1F):
            data0 = await self.read(ERR_DATA0)
            seq = await self.read(ERR_DATA1)
            detail = await self.read(ERR_DATA2) | (await self.read(ERR_DATA3)) << 32
            entries.append((data0 & 3, seq, (data0 >> 4) & 0xF, (data0 >> 8) & 0x1F, detail))
            await self.write(ERR_POP, 1)
        return entries

    async def clear_halt(self, queue):
        await self.write(HALT_CLEAR, 1 << queue)
        for _ in range(200):
            if not (await self.read(QSTATUS) >> (8 * queue)) & 1:
                return
        raise AssertionError(f"queue {queue} stays halted")

    def free(self):
        value = int(self.dut.cmd_free_o.value)
        return [(value >> (6 * q)) & 0x3F for q in range(3)]

    def requests(self, queue):
        return [request for _, request in self.engines[queue].accepted]


def check_requests(env, queue, beats, tables_by_beat):
    """Engine requests of a queue equal the model's, in queue order."""
    got = env.requests(queue)
    assert len(got) == len(beats), f"queue {queue}: {len(got)} requests, expected {len(beats)}"
    for request, (slot, beat) in zip(got, beats):
        expected = expected_request(beat, tables_by_beat[beat], slot)
        assert request == expected, f"queue {queue} request\n got {request}\n exp {expected}"


def apb_outputs(dut):
    return (int(dut.apb_pready.value), int(dut.apb_pslverr.value), int(dut.apb_prdata.value))


async def drive_apb(env, transfers):
    """Drive (write, addr, data) transfers back to back from the next falling edge, holding each
    access phase until PREADY, and return (cycle, phase, pready, pslverr, prdata) for every
    cycle up to one idle cycle after the last."""
    dut = env.dut
    samples = []
    for write, addr, data in transfers:
        await FallingEdge(dut.clk_i)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = write
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        await Timer(1, unit="ns")
        samples.append((env.cycle, "setup", *apb_outputs(dut)))
        while True:
            await FallingEdge(dut.clk_i)
            dut.apb_penable.value = 1
            await Timer(1, unit="ns")
            samples.append((env.cycle, "access", *apb_outputs(dut)))
            if samples[-1][2]:
                break
    await FallingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_pwdata.value = 0
    await Timer(1, unit="ns")
    samples.append((env.cycle, "idle", *apb_outputs(dut)))
    return samples


# TESTS
@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_first_access(dut):
    """First command and APB access at the fourth edge that samples rst_ni high, also mid-traffic."""
    env = Env(dut, 1)
    await env.start(20000)

    for mid_traffic in (False, True):
        if mid_traffic:
            env.engines[Q_LOAD].hold = True
            await env.send(tensor_cmd(0))
            for _ in range(3):
                await env.send(copy_cmd(LOAD))
            await env.send(mma_cmd())
            await env.wait_until(lambda: len(env.engines[Q_LOAD].accepted) >= 3, what="loads")
            assert env.free()[Q_LOAD] < 32
        # asynchronous assertion in mid-cycle
        await FallingEdge(dut.clk_i)
        await Timer(2, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert int(dut.cmd_ready_o.value) == 0 and int(dut.apb_pready.value) == 0
        assert int(dut.load_req_valid_o.value) == 0 and int(dut.abort_o.value) == 0
        env.engines[Q_LOAD].hold = False

        # an access phase in reset neither completes nor reports an error
        for write, addr in ((0, 0xFFC), (1, IRQ_ENABLE), (1, 0x098)):
            dut.apb_psel.value = 1
            dut.apb_penable.value = 1
            dut.apb_pwrite.value = write
            dut.apb_paddr.value = addr
            dut.apb_pwdata.value = 0x7F
            await RisingEdge(dut.clk_i)
            await Timer(1, unit="ns")
            assert int(dut.apb_pready.value) == 0, "PREADY high in reset"
            assert int(dut.apb_pslverr.value) == 0, f"PSLVERR high in reset at {addr:#x}"
            assert int(dut.apb_prdata.value) == 0, "PRDATA not 0 in reset"
            assert int(dut.irq_o.value) == 0, "interrupt in reset"
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwdata.value = 0
        await env.wait_cycles(1)

        # release between edges, then count edges that sample rst_ni high
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        dut.cmd_data_i.value = nop_cmd(Q_STORE, irq=1)
        dut.cmd_valid_i.value = 1
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = ID
        # the access phase starts before the readies rise and waits at edge 3
        for edge in (1, 2, 3, 4):
            await Timer(1, unit="ns")
            ready = int(dut.cmd_ready_o.value)
            pready = int(dut.apb_pready.value)
            if edge < 4:
                assert ready == 0 and pready == 0, f"accepted before edge 4 (edge {edge})"
            else:
                assert ready == 1, "command not accepted at edge 4"
                assert pready == 1 and int(dut.apb_pslverr.value) == 0
                assert int(dut.apb_prdata.value) == 0x5957_4D41
                assert env.free() == [32, 32, 32]
            await RisingEdge(dut.clk_i)
            if edge == 2:
                dut.apb_penable.value = 1
        await Timer(1, unit="ns")
        dut.cmd_valid_i.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        await Timer(1, unit="ns")
        assert env.free() == [32, 32, 31], f"first command not taken: {env.free()}"
        await env.wait_retired(Q_STORE, 1)
        assert await env.read(RETIRED + 4 * Q_LOAD) == 0
        assert await env.read(ERR_STATUS) == 0
        assert await env.read(IRQ_ENABLE) == 0, "write in reset took effect"
        for engine in env.engines.values():
            engine.clear()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def setup_phase_before_ready(dut):
    """A write and a read whose setup phase falls in the first cycle after rst_ni rises wait for
    PREADY and complete with their own address. PSLVERR and PRDATA are 0 outside the completing
    cycle of a transfer."""
    env = Env(dut, 23)
    await env.start(20000)
    limit = 0x0000_1234
    for write, data in ((0, 0x0010_0000), (1, limit)):
        dut.rst_ni.value = 0
        await env.wait_cycles(3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        released = env.cycle
        samples = await drive_apb(env, [(write, WDOG_LIMIT, limit if write else 0)])
        assert samples[0][0] == released + 1, f"setup phase in cycle {samples[0][0] - released}"
        assert [s[1:] for s in samples] == [
            ("setup", 0, 0, 0), ("access", 0, 0, 0), ("access", 1, 0, 0 if write else data),
            ("idle", 1, 0, 0)], f"write {write}: {samples}"
    assert await env.read(WDOG_LIMIT) == limit, "write set up in reset was lost"

    # an error ends with its access cycle, and PRDATA is 0 in every cycle but a read's last
    samples = await drive_apb(env, [(0, 0xFFC, 0), (0, ID, 0), (1, 0x098, 5), (1, IRQ_ENABLE, 0),
                                    (0, WDOG_LIMIT, 0)])
    assert [s[1:] for s in samples] == [
        ("setup", 1, 0, 0), ("access", 1, 1, 0), ("setup", 1, 0, 0), ("access", 1, 0, 0x5957_4D41),
        ("setup", 1, 0, 0), ("access", 1, 1, 0), ("setup", 1, 0, 0), ("access", 1, 0, 0),
        ("setup", 1, 0, 0), ("access", 1, 0, limit), ("idle", 1, 0, 0)], samples


@cocotb.test(timeout_time=400, timeout_unit="us")
async def register_map(dut):
    """Identification, reset values, writable fields and PSLVERR on unmapped addresses."""
    env = Env(dut, 2)
    await env.start(20000)
    assert await env.read(ID) == 0x5957_4D41
    assert await env.read(VERSION) == 0x0001_0000
    expected_build = (8 << 12) | (8 << 8) | (BUILD["EnFp8Out"] << 2) | (BUILD["EnFp4"] << 1) \
        | BUILD["EnSparse"]
    assert await env.read(BUILD_REG) == expected_build
    assert await env.read(QSTATUS) == 0x020202
    assert await env.read(FREE) == 0x202020
    for q in range(3):
        assert await env.read(WDOG_LIMIT + 4 * q) == 0x0010_0000
        assert await env.read(RETIRED + 4 * q) == 0
        assert await env.read(POINTERS + 4 * q) == 0
    await env.write(WDOG_LIMIT + 4, 1234)
    await env.write(WDOG_LIMIT + 4, 0)
    assert await env.read(WDOG_LIMIT + 4) == 1234
    await env.write(IRQ_ENABLE, 0xFFFFFFFF)
    assert await env.read(IRQ_ENABLE) == 0x7F
    await env.write(IRQ_ENABLE, 0)
    await env.write(BAR_SELECT, 0x3F)
    assert await env.read(BAR_SELECT) == 0x1F
    assert await env.read(ERR_STATUS) == 0
    for addr in (ERR_DATA0, ERR_DATA1, ERR_DATA2, ERR_DATA3, HALT_CLEAR, ERR_POP):
        assert await env.read(addr) == 0
    for addr in (0x00C, 0x018, 0x02C, 0x03C, 0x04C, 0x05C, 0x078, 0x098, 0x100, 0xFFC, 0x062):
        await env.apb.read(addr, error_expected=True)
        await env.apb.write(addr, 0, error_expected=True)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def routing_and_requests(dut):
    """Routing by opcode and qsel, tensor tables resolved into the requests."""
    env = Env(dut, 3)
    await env.start(20000)
    tables = empty_tables()
    snapshot = {}
    sent = {Q_LOAD: [], Q_MMA: [], Q_STORE: []}
    slots = [0, 0, 0]

    async def issue(beat):
        queue = route(beat)
        opcode = header(beat)["opcode"]
        if opcode == TENSOR:
            tables[queue][payload(beat)["index"]] = tensor_entry(payload(beat))
        snapshot[beat] = {q: [dict(e) for e in t] for q, t in tables.items()}
        if opcode in (LOAD, STORE, STORE_ACC, MMA):
            sent[queue].append((slots[queue], beat))
        slots[queue] += 1
        await env.send(beat)

    await issue(tensor_cmd(2, esize=1, base=0x12345, extents=(128, 32, 3, 2),
                           strides=(16, 64, 256)))
    await issue(tensor_cmd(5, esize=2, base=0xABCDE, extents=(256, 64, 1, 1),
                           strides=(64, 4096, 4096), qsel=Q_STORE))
    await issue(tensor_cmd(6, esize=2, base=0x777, extents=(1, 1, 1, 1), strides=(1, 1, 1),
                           qsel=Q_STORE))
    await issue(copy_cmd(LOAD, tensor=2, sizes=(64, 8, 2, 1), starts=(-8, 3, 1, 0), base=100,
                         stride=8))
    await issue(copy_cmd(STORE, tensor=5, sizes=(32, 16, 1, 1), starts=(4, -1, 0, 0), base=7,
                         stride=16, swizzle=3))
    await issue(acc_cmd(tensor=5, out_fmt=OUT_RAW, n_blocks_m1=3))
    await issue(acc_cmd(tensor=5, out_fmt=OUT_RAW, n_blocks_m1=7, col_block=4, acc_int=1))
    await issue(mma_cmd(k=64, n_blocks_m1=31))
    await issue(nop_cmd(Q_MMA))
    await issue(nop_cmd(Q_STORE))
    await issue(nop_cmd(Q_RSVD))  # faults in the load queue
    await issue(tensor_cmd(1, qsel=Q_LOAD))
    await issue(copy_cmd(LOAD, tensor=1, sizes=(32, 1, 1, 1)))
    for q, count in ((Q_LOAD, 5), (Q_MMA, 2), (Q_STORE, 6)):
        await env.wait_retired(q, count)
    check_requests(env, Q_STORE, sent[Q_STORE], snapshot)
    check_requests(env, Q_MMA, sent[Q_MMA], snapshot)
    # the last LOAD follows the faulting NOP and is cancelled
    check_requests(env, Q_LOAD, sent[Q_LOAD][:1], snapshot)
    assert [e[:4] for e in await env.log_entries()] == [(Q_LOAD, 2, NOP, ERR["QUEUE"])]


@cocotb.test(timeout_time=600, timeout_unit="us")
async def full_queue_and_free_counts(dut):
    """A full MMA queue of waiting commands does not block a LOAD that releases them."""
    env = Env(dut, 4)
    await env.start(30000)
    await env.send(init_cmd(0, arrivals=1, nbytes=256))
    await env.send(tensor_cmd(0, esize=0, extents=(64, 64, 1, 1)))
    for i in range(32):
        await env.send(mma_cmd(wait=(0, 0)))
        await Timer(1, unit="ns")
        assert env.free()[Q_MMA] == 31 - i
    await env.wait_retired(Q_LOAD, 2)
    assert await env.read(FREE) == 32 | (0 << 8) | (32 << 16)
    assert env.free() == [32, 0, 32]
    pointers = await env.read(POINTERS + 4 * Q_MMA)
    assert (pointers >> 16) & 0x3F == 32 and pointers & 0x1F == 0 and (pointers >> 8) & 0x1F == 0
    assert (await env.read(QSTATUS) >> 8) & 0x7 == 0b100

    # the LOAD is taken at once while the MMA queue stays full
    await FallingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    assert int(dut.cmd_ready_o.value) == 1
    assert env.requests(Q_MMA) == []
    await env.send(copy_cmd(LOAD, tensor=0, sizes=(64, 4, 1, 1), arrive=0), timeout=1)
    await env.wait_retired(Q_MMA, 32, limit=4000)
    assert len(env.requests(Q_MMA)) == 32
    assert [a[1:] for a in env.arrivals] == [(Q_LOAD, 0, 256, 0)]
    first_mma = min(env.engines[Q_MMA].first_seen.values())
    assert first_mma > env.arrivals[0][0], "an MMA started before its barrier completed"
    await Timer(1, unit="ns")
    assert env.free() == [32, 32, 32]
    assert await env.read(FREE) == 0x202020


@cocotb.test(timeout_time=600, timeout_unit="us")
async def command_held_at_port(dut):
    """A command for a full queue is taken and held with ready low and its count at 0, blocks a
    command for another queue, and enters in the cycle after a retirement frees an entry.
    Ready never moves with the port inputs of its own cycle."""
    env = Env(dut, 18)
    await env.start(30000)
    await env.write(IRQ_ENABLE, 1 << (1 + Q_MMA))
    env.engines[Q_MMA].hold = True
    await env.send(mma_cmd(irq=1))
    for _ in range(QUEUE_DEPTH - 1):
        await env.send(mma_cmd(), timeout=1)
    await Timer(1, unit="ns")
    assert env.free() == [32, 0, 32]

    async def inputs_leave_ready(expected, offered):
        """Change valid and data within one cycle and end on the offered command."""
        for valid, beat in ((1, mma_cmd()), (1, nop_cmd(Q_LOAD)), (0, mma_cmd()),
                            (1, nop_cmd(Q_STORE)), (0, 0), offered):
            dut.cmd_valid_i.value = valid
            dut.cmd_data_i.value = beat
            await Timer(1, unit="ns")
            ready = int(dut.cmd_ready_o.value)
            assert ready == expected, f"ready {ready} after valid {valid}, data {beat:#x}"

    await FallingEdge(dut.clk_i)
    await inputs_leave_ready(1, (0, 0))

    # the 33rd MMA is taken at once and held
    held = mma_cmd(k=16, n_blocks_m1=0)
    await env.send(held, timeout=1)
    blocked = nop_cmd(Q_LOAD)
    dut.cmd_data_i.value = blocked
    dut.cmd_valid_i.value = 1
    for _ in range(20):
        await FallingEdge(dut.clk_i)
        await inputs_leave_ready(0, (1, blocked))
        assert env.free() == [32, 0, 32], f"free counts {env.free()} with a command held"
    assert len(env.requests(Q_MMA)) == QUEUE_DEPTH

    # the first retirement shows at irq_o in the cycle the held MMA enters
    env.engines[Q_MMA].hold = False
    samples = {}
    while True:
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        samples[env.cycle] = (int(dut.irq_o.value), int(dut.cmd_ready_o.value), env.free()[Q_MMA])
        if samples[env.cycle][1]:
            break
        assert len(samples) < 200, "held command never entered"
    ready_cycle = env.cycle
    await RisingEdge(dut.clk_i)
    dut.cmd_valid_i.value = 0
    irq_cycle = min(cycle for cycle, sample in samples.items() if sample[0])
    assert ready_cycle == irq_cycle + 1, f"ready rose in {ready_cycle}, retirement seen in {irq_cycle}"
    assert all(free == 0 for cycle, (_, _, free) in samples.items() if cycle <= irq_cycle)

    await env.wait_retired(Q_LOAD, 1)
    await env.wait_retired(Q_MMA, QUEUE_DEPTH + 1, limit=4000)
    requests = env.requests(Q_MMA)
    assert len(requests) == QUEUE_DEPTH + 1 and requests[-1]["k"] == 16
    assert [r[2] for r in env.engines[Q_MMA].reports] == [ERR["NONE"]] * (QUEUE_DEPTH + 1)
    await Timer(1, unit="ns")
    assert env.free() == [32, 32, 32]
    assert await env.read(ERR_STATUS) == 0


@cocotb.test(timeout_time=600, timeout_unit="us")
async def held_command_watchdog(dut):
    """The watchdog of a held command counts from the edge after which cmd_ready_o rises again,
    and its fault shows at irq_o after the edge that ends its retire cycle."""
    env = Env(dut, 24)
    await env.start(30000)
    limit = 100
    await env.write(WDOG_LIMIT + 4 * Q_MMA, limit)
    await env.write(IRQ_ENABLE, 1)
    mma = env.engines[Q_MMA]
    mma.hold = True
    for _ in range(QUEUE_DEPTH):
        await env.send(mma_cmd(), timeout=1)
    await env.wait_until(lambda: len(mma.accepted) == QUEUE_DEPTH, what="every MMA started")
    await env.send(mma_cmd(wait=(9, 0)), timeout=1)
    await env.wait_cycles(10)
    pointers = await env.read(POINTERS + 4 * Q_MMA)
    assert (pointers >> 16) & 0x3F == QUEUE_DEPTH, f"occupancy {(pointers >> 16) & 0x3F} while held"
    assert (await env.read(FREE) >> 8) & 0x3F == 0

    mma.hold = False
    while True:
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        if int(dut.cmd_ready_o.value):
            break
        assert int(dut.irq_o.value) == 0
    entered = env.cycle
    while not int(dut.irq_o.value):
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert env.cycle <= entered + limit + 50, "held command never faulted"
    # irq_o rises after the edge that ends the retire cycle
    assert env.cycle == entered + 5 + limit, \
        f"irq_o rose {env.cycle - entered} edges after the held MMA entered"
    assert await env.read(RETIRED + 4 * Q_MMA) == QUEUE_DEPTH + 1
    assert await env.log_entries() == [(Q_MMA, QUEUE_DEPTH, MMA, ERR["WATCHDOG"], 9)]
    assert len(mma.accepted) == QUEUE_DEPTH


@cocotb.test(timeout_time=600, timeout_unit="us")
async def wait_parity(dut):
    """A wait is met when the phase differs from its parity, and only on initialized barriers."""
    env = Env(dut, 5)
    await env.start(30000)
    await env.send(init_cmd(3, arrivals=1, qsel=Q_MMA))
    await env.send(nop_cmd(Q_MMA, wait=(3, 1)))  # phase 0 != 1: met at once
    await env.send(mma_cmd(wait=(3, 0)))
    await env.wait_retired(Q_MMA, 2)
    await env.wait_cycles(40)
    assert env.requests(Q_MMA) == []
    assert (await env.read(QSTATUS) >> 8) & 0x4, "head waiting bit not set"
    # store queue completes phase 0 of barrier 3
    await env.send(nop_cmd(Q_STORE, arrive=3))
    await env.wait_retired(Q_MMA, 3)
    assert len(env.requests(Q_MMA)) == 1
    arrival_cycle = env.arrivals[-1][0]
    assert min(env.engines[Q_MMA].first_seen.values()) > arrival_cycle
    # phase is now 1: parity 0 is met, parity 1 waits for the next completion
    await env.send(mma_cmd(wait=(3, 0)))
    await env.wait_retired(Q_MMA, 4)
    await env.send(mma_cmd(wait=(3, 1)))
    await env.wait_cycles(40)
    assert len(env.requests(Q_MMA)) == 2
    await env.send(nop_cmd(Q_LOAD, arrive=3))
    await env.wait_retired(Q_MMA, 5)
    # a wait on a barrier never initialized is never met, whatever its parity
    await env.send(nop_cmd(Q_STORE, wait=(20, 1)))
    await env.wait_cycles(60)
    assert await env.read(RETIRED + 4 * Q_STORE) == 1
    status = await env.read(QSTATUS)
    assert (status >> 16) & 0x7 == 0b100
    assert await env.read(ERR_STATUS) == 0


@cocotb.test(timeout_time=600, timeout_unit="us")
async def dispatch_and_retire_pointers(dut):
    """Dispatch runs ahead of retirement, which stays in order under out-of-order completion."""
    env = Env(dut, 6)
    await env.start(30000)
    load = env.engines[Q_LOAD]
    load.hold = True
    await env.send(tensor_cmd(0))
    for i in range(3):
        await env.send(copy_cmd(LOAD, sizes=(64, 1 + i, 1, 1), arrive=None))
    await env.wait_until(lambda: len(load.accepted) == 3, what="three loads")
    await env.wait_cycles(4)
    pointers = await env.read(POINTERS)
    assert pointers & 0x1F == 4 and (pointers >> 8) & 0x1F == 1 and (pointers >> 16) == 3
    assert await env.read(RETIRED) == 1

    # complete slot 3, then 1, then 2
    load.hold = False
    order = [3, 1, 2]
    retired_after = []
    for slot in order:
        item = next(i for i in load.inflight if i[1] == slot)
        load.inflight = [item] + [i for i in load.inflight if i is not item]
        load.latency = (0, 0)
        item[0] = 0
        for other in load.inflight[1:]:
            other[0] = 1 << 30
        await env.wait_until(lambda s=slot: any(r[1] == s for r in load.reports), what="done")
        await env.wait_cycles(3)
        retired_after.append(await env.read(RETIRED))
    assert retired_after == [1, 2, 4], f"retirement not in order: {retired_after}"
    pointers = await env.read(POINTERS)
    assert pointers == (4 << 8) | 4


@cocotb.test(timeout_time=600, timeout_unit="us")
async def watchdog_fault_and_halt_clear(dut):
    """A wait that never completes faults through the watchdog; the queue halts until cleared."""
    env = Env(dut, 7)
    await env.start(30000)
    limit = 50
    await env.write(WDOG_LIMIT + 4 * Q_MMA, limit)
    await env.write(IRQ_ENABLE, 1)
    await env.send(nop_cmd(Q_MMA))
    start = await env.send(mma_cmd(wait=(9, 0)))
    await env.send(mma_cmd())
    await env.send(nop_cmd(Q_MMA, arrive=2, irq=1))
    await env.send(init_cmd(2, qsel=Q_STORE))
    await env.wait_until(lambda: int(dut.abort_o.value) & 2, limit=limit + 200, what="halt")
    fault_cycle = env.cycle
    assert limit <= fault_cycle - start <= limit + 12, f"watchdog after {fault_cycle - start}"
    assert int(dut.irq_o.value) == 1
    await env.wait_retired(Q_MMA, 4)
    assert env.requests(Q_MMA) == []
    assert env.arrivals == []
    status = await env.read(QSTATUS)
    assert (status >> 8) & 1 and (status >> 8) & 2, f"QSTATUS {status:#x}"
    # commands sent while halted are accepted and cancelled
    await env.send(mma_cmd())
    await env.wait_retired(Q_MMA, 5)
    assert env.requests(Q_MMA) == []
    assert [e for e in await env.log_entries()] == [(Q_MMA, 1, MMA, ERR["WATCHDOG"], 9)]
    await env.clear_halt(Q_MMA)
    assert int(dut.abort_o.value) == 0
    await env.send(mma_cmd(arrive=2))
    await env.wait_retired(Q_MMA, 6)
    assert len(env.requests(Q_MMA)) == 1
    assert [a[1:] for a in env.arrivals] == [(Q_MMA, 2, 0, 0)]
    assert await env.read(ERR_STATUS) == 0
    assert await env.read(IRQ_STATUS) & 1
    await env.write(IRQ_STATUS, 0x7F)
    assert int(dut.irq_o.value) == 0


@cocotb.test(timeout_time=600, timeout_unit="us")
async def halt_clear_then_immediate_command(dut):
    """With the queue drained, the halt ends with the HALT_CLEAR write and the next command runs."""
    env = Env(dut, 17)
    await env.start(20000)
    await env.write(WDOG_LIMIT + 4 * Q_MMA, 40)
    await env.send(mma_cmd(wait=(9, 0)))
    await env.wait_retired(Q_MMA, 1)
    assert int(dut.abort_o.value) & 2
    assert await env.log_entries() == [(Q_MMA, 0, MMA, ERR["WATCHDOG"], 9)]

    # HALT_CLEAR by hand, so that the command is offered in the cycle after the access
    await FallingEdge(dut.clk_i)
    dut.apb_paddr.value = HALT_CLEAR
    dut.apb_pwdata.value = 1 << Q_MMA
    dut.apb_pwrite.value = 1
    dut.apb_psel.value = 1
    await FallingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    command_sent = cocotb.start_soon(env.send(mma_cmd(k=16, n_blocks_m1=0)))
    await FallingEdge(dut.clk_i)
    abort_after_write = int(dut.abort_o.value) & 2
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    await command_sent

    await env.wait_retired(Q_MMA, 2)
    assert len(env.requests(Q_MMA)) == 1, "command after HALT_CLEAR was cancelled"
    assert env.requests(Q_MMA)[0]["k"] == 16
    assert [r[2] for r in env.engines[Q_MMA].reports] == [ERR["NONE"]]
    assert await env.read(ERR_STATUS) == 0
    assert (await env.read(QSTATUS) >> 8) & 1 == 0
    assert not abort_after_write, "halt still set in the cycle after the HALT_CLEAR access"


VALIDATION_CASES = [
    ("opcode", command(9, qsel=Q_STORE)),
    ("opcode_rsvd_queue", command(15, qsel=Q_RSVD)),
    ("queue_nop", nop_cmd(Q_RSVD)),
    ("queue_tensor_mma", tensor_cmd(0, qsel=Q_MMA)),
    ("queue_init", init_cmd(1, qsel=Q_RSVD)),
    ("load_ok", copy_cmd(LOAD, tensor=1)),
    ("load_format", copy_cmd(LOAD, tensor=3)),
    ("load_extent_align", copy_cmd(LOAD, tensor=2)),
    ("load_size_align", copy_cmd(LOAD, tensor=1, sizes=(36, 1, 1, 1))),
    ("load_start_align", copy_cmd(LOAD, tensor=1, starts=(-2, 0, 0, 0))),
    ("load_start_align_esize4", copy_cmd(LOAD, tensor=4, sizes=(8, 1, 1, 1), starts=(6, 0, 0, 0))),
    ("load_esize4_ok", copy_cmd(LOAD, tensor=4, sizes=(8, 2, 1, 1), starts=(-4, 0, 0, 0))),
    ("load_box", copy_cmd(LOAD, tensor=1, sizes=(64, 4, 0, 1))),
    ("load_box0", copy_cmd(LOAD, tensor=1, sizes=(0, 4, 1, 1))),
    ("load_range", copy_cmd(LOAD, tensor=1, sizes=(64, 64, 4, 1), base=16000, stride=8)),
    ("load_range_edge_ok", copy_cmd(LOAD, tensor=1, sizes=(64, 2, 1, 1), base=16384 - 12,
                                    stride=8)),
    ("load_range_edge", copy_cmd(LOAD, tensor=1, sizes=(64, 2, 1, 1), base=16384 - 11, stride=8)),
    ("load_range_big", copy_cmd(LOAD, tensor=1, sizes=(16, 4095, 4095, 4095), stride=1)),
    ("load_range_stride0", copy_cmd(LOAD, tensor=1, sizes=(16, 4095, 4095, 1), stride=0)),
    ("store_ok", copy_cmd(STORE, tensor=1, sizes=(128, 2, 1, 1))),
    ("store_align", copy_cmd(STORE, tensor=1, sizes=(24, 2, 1, 1))),
    ("store_range", copy_cmd(STORE, tensor=1, sizes=(64, 200, 1, 1), base=15000, stride=8)),
    ("load_4gib_bytes", copy_cmd(LOAD, tensor=1, sizes=(1024, 1024, 1024, 4), stride=0)),
    ("load_under_4gib_bytes", copy_cmd(LOAD, tensor=1, sizes=(1024, 1024, 1024, 3), stride=0)),
    ("load_4gib_words", copy_cmd(LOAD, tensor=4, sizes=(1024, 1024, 1024, 1), stride=0)),
    ("load_under_4gib_words", copy_cmd(LOAD, tensor=4, sizes=(64, 1, 4095, 4095), stride=0)),
    ("load_over_4gib_words", copy_cmd(LOAD, tensor=4, sizes=(68, 1, 4095, 4095), stride=0)),
    ("load_huge", copy_cmd(LOAD, tensor=1, sizes=(4080, 4095, 4095, 4095), stride=0)),
    ("store_4gib_halves", copy_cmd(STORE, tensor=2, sizes=(2048, 1024, 1024, 1), stride=0)),
    ("store_under_4gib_halves", copy_cmd(STORE, tensor=2, sizes=(2048, 1023, 1024, 1),
                                         stride=0)),
    ("store_4gib_zero_size", copy_cmd(STORE, tensor=4, sizes=(1024, 1024, 0, 4), stride=0)),
    ("acc_ok", acc_cmd(tensor=4, out_fmt=OUT_FP32)),
    ("acc_raw_ok", acc_cmd(tensor=4)),
    ("acc_raw_relu_ok", acc_cmd(tensor=4, relu=1)),
    ("acc_raw_scale_bias_ok", acc_cmd(tensor=4, scale_en=1, bias_en=1)),
    ("mma_tf32_k64_ok", mma_cmd(a_fmt=TF32, b_fmt=TF32, k=64,
                                   a={"base": 0, "stride": 16, "swizzle": 4},
                                   b={"base": 1024, "stride": 16, "swizzle": 4})),
    ("acc_format", acc_cmd(tensor=1, out_fmt=OUT_FP32)),
    ("acc_fp16_ok", acc_cmd(tensor=2, out_fmt=OUT_FP16)),
    ("acc_fmt_rsvd", acc_cmd(tensor=4, out_fmt=7)),
    ("acc_shape", acc_cmd(tensor=4, n_blocks_m1=8, col_block=24)),
    ("acc_shape_edge_ok", acc_cmd(tensor=4, n_blocks_m1=7, col_block=24)),
    ("acc_fp8", acc_cmd(tensor=1, out_fmt=OUT_E4M3)),
    ("acc_e5m2", acc_cmd(tensor=1, out_fmt=OUT_E5M2, relu=1, scale_en=1)),
    ("acc_int_raw_ok", acc_cmd(tensor=4, acc_int=1)),
    ("acc_int_fp16", acc_cmd(tensor=2, out_fmt=OUT_FP16, acc_int=1, bias_en=1)),
    ("acc_scale_edge_ok", acc_cmd(tensor=4, out_fmt=OUT_FP32, scale_en=1, scale_base=16384 - 8)),
    ("acc_scale_range", acc_cmd(tensor=4, out_fmt=OUT_FP32, scale_en=1, scale_base=16384 - 7)),
    ("acc_bias_range", acc_cmd(tensor=2, out_fmt=OUT_FP16, n_blocks_m1=31, bias_en=1,
                               bias_base=16384 - 63)),
    ("acc_bias_off_ok", acc_cmd(tensor=4, out_fmt=OUT_FP32, bias_base=16383, scale_en=1)),
    ("acc_raw_vector_ok", acc_cmd(tensor=4, scale_en=1, scale_base=16383)),
    ("acc_range_after_amax", acc_cmd(tensor=4, out_fmt=OUT_FP32, bias_en=1, bias_base=16383,
                                     amax_en=1, amax_tensor=1)),
    ("acc_amax", acc_cmd(tensor=4, amax_en=1, amax_tensor=1)),
    ("acc_amax_ok", acc_cmd(tensor=4, amax_en=1, amax_tensor=4)),
    ("mma_ok", mma_cmd()),
    ("mma_format_rsvd", mma_cmd(a_fmt=7, b_fmt=7)),
    ("mma_format_pair", mma_cmd(a_fmt=FP16, b_fmt=INT8)),
    ("mma_mixed_fp8_ok", mma_cmd(a_fmt=E4M3, b_fmt=E5M2, k=64)),
    ("mma_k_zero", mma_cmd(k=0)),
    ("mma_k_slice", mma_cmd(k=40)),
    ("mma_k_tf32", mma_cmd(a_fmt=TF32, b_fmt=TF32, k=24)),
    ("mma_k_fp8", mma_cmd(a_fmt=E4M3, b_fmt=E4M3, k=48)),
    ("mma_k_sparse", mma_cmd(k=48, sparse=1)),
    ("mma_sparse_ok", mma_cmd(k=64, sparse=1)),
    ("mma_fp4", mma_cmd(a_fmt=FP4, b_fmt=FP4, k=128)),
    ("mma_fp4_ok", fp4_cmd()),
    ("mma_fp4_wide_ok", fp4_cmd(k=1024, scale_a={"base": 2, "stride": 2, "swizzle": 1},
                                scale_b={"base": 8000, "stride": 64, "swizzle": 6})),
    ("mma_fp4_scale_a_stride0", fp4_cmd(scale_a={"base": 12288, "stride": 0, "swizzle": 0})),
    ("mma_fp4_scale_b_stride0", fp4_cmd(scale_b={"base": 12352, "stride": 0, "swizzle": 0})),
    ("mma_fp4_stride0_before_k", fp4_cmd(k=32, scale_a={"base": 0, "stride": 0, "swizzle": 0})),
    ("mma_fp4_stride0_before_n", fp4_cmd(col_block=31, n_blocks_m1=1,
                                         scale_b={"base": 0, "stride": 0, "swizzle": 0})),
    ("mma_fp4_k", fp4_cmd(k=96)),
    ("mma_fp4_scale_a_range", fp4_cmd(scale_a={"base": 16384 - 63, "stride": 1, "swizzle": 0})),
    ("mma_fp4_scale_a_edge_ok", fp4_cmd(scale_a={"base": 16384 - 64, "stride": 1,
                                                 "swizzle": 0})),
    ("mma_fp4_scale_b_range", fp4_cmd(n_blocks_m1=31, scale_b={"base": 16384 - 255, "stride": 1,
                                                               "swizzle": 0})),
    ("mma_fp4_scale_b_edge_ok", fp4_cmd(n_blocks_m1=31, scale_b={"base": 16384 - 256,
                                                                 "stride": 1, "swizzle": 0})),
    ("mma_fp4_scale_b_span_range", fp4_cmd(n_blocks_m1=15, scale_b={"base": 16384 - 254,
                                                                    "stride": 2, "swizzle": 1})),
    ("mma_fp4_scale_wide_range", fp4_cmd(k=1024, scale_a={"base": 16384 - 64 * 63 - 1,
                                                          "stride": 64, "swizzle": 6})),
    ("mma_fp4_scale_a_align", fp4_cmd(scale_a={"base": 0, "stride": 2, "swizzle": 0})),
    ("mma_fp4_scale_b_align", fp4_cmd(scale_b={"base": 1, "stride": 2, "swizzle": 1})),
    ("mma_fp4_scale_row_fit", fp4_cmd(k=1024, scale_a={"base": 0, "stride": 1, "swizzle": 0})),
    ("mma_fp4_scale_even_wide", fp4_cmd(scale_b={"base": 0, "stride": 128, "swizzle": 6})),
    ("mma_fp4_range_before_align", fp4_cmd(
        b={"base": 16384 - 4 * 63, "stride": 4, "swizzle": 2},
        scale_a={"base": 0, "stride": 3, "swizzle": 0})),
    ("mma_tf32_ok", mma_cmd(a_fmt=TF32, b_fmt=TF32, k=32,
                            a={"base": 0, "stride": 8, "swizzle": SWZ_8},
                            b={"base": 1024, "stride": 8, "swizzle": SWZ_8})),
    ("mma_int8_ok", mma_cmd(a_fmt=INT8, b_fmt=INT8, k=128)),
    ("mma_e5m2_ok", mma_cmd(a_fmt=E5M2, b_fmt=E5M2, k=32)),
    ("mma_fp8_range", mma_cmd(a_fmt=E4M3, b_fmt=E5M2, k=256,
                              a={"base": 16384 - 16 * 63 - 15, "stride": 16, "swizzle": 4})),
    ("mma_int8_sparse_ok", mma_cmd(a_fmt=INT8, b_fmt=INT8, k=128, sparse=1)),
    ("mma_sparse_k_int8", mma_cmd(a_fmt=INT8, b_fmt=INT8, k=96, sparse=1)),
    ("mma_sparse_k_fp4", fp4_cmd(k=64, sparse=1)),
    ("mma_sparse_fp4_ok", fp4_cmd(k=128, sparse=1)),
    ("mma_sparse_tf32_ok", mma_cmd(a_fmt=TF32, b_fmt=TF32, k=16, sparse=1,
                                   a={"base": 0, "stride": 2, "swizzle": 1},
                                   b={"base": 1024, "stride": 4, "swizzle": 2})),
    ("mma_sparse_a_half_row", mma_cmd(k=128, sparse=1,
                                      a={"base": 16384 - 8 * 64, "stride": 8, "swizzle": SWZ_8},
                                      b={"base": 0, "stride": 16, "swizzle": 4})),
    ("mma_sparse_meta_edge_ok", mma_cmd(sparse=1, meta={"base": 16384 - 64, "stride": 1,
                                                        "swizzle": 0})),
    ("mma_sparse_meta_range", mma_cmd(sparse=1, meta={"base": 16384 - 63, "stride": 1,
                                                      "swizzle": 0})),
    ("mma_sparse_meta_span_range", mma_cmd(k=256, sparse=1,
                                           a={"base": 0, "stride": 16, "swizzle": 4},
                                           b={"base": 1024, "stride": 32, "swizzle": 5},
                                           meta={"base": 16384 - 126, "stride": 2,
                                                 "swizzle": 1})),
    ("mma_sparse_meta_span_ok", mma_cmd(k=256, sparse=1,
                                        a={"base": 0, "stride": 16, "swizzle": 4},
                                        b={"base": 1024, "stride": 32, "swizzle": 5},
                                        meta={"base": 16384 - 128, "stride": 2, "swizzle": 1})),
    ("mma_sparse_meta_align", mma_cmd(sparse=1, meta={"base": 5, "stride": 2, "swizzle": 0})),
    ("mma_sparse_meta_base_align", mma_cmd(sparse=1, meta={"base": 5, "stride": 2,
                                                           "swizzle": 1})),
    ("mma_sparse_meta_row_fit", mma_cmd(k=256, sparse=1,
                                        a={"base": 0, "stride": 16, "swizzle": 4},
                                        b={"base": 1024, "stride": 32, "swizzle": 5})),
    ("mma_sparse_meta_wide_ok", mma_cmd(k=128, sparse=1, n_blocks_m1=0,
                                        b={"base": 1024, "stride": 16, "swizzle": 4},
                                        meta={"base": 7, "stride": 192, "swizzle": SWZ_64})),
    ("mma_sparse_range_before_align", mma_cmd(sparse=1,
                                              a={"base": 4, "stride": 8, "swizzle": SWZ_8},
                                              meta={"base": 16384 - 60, "stride": 1,
                                                    "swizzle": 0})),
    ("mma_sparse_fp4_meta_range_first", fp4_cmd(k=128, sparse=1,
                                                scale_a={"base": 0, "stride": 3, "swizzle": 0},
                                                meta={"base": 16384 - 10, "stride": 1,
                                                      "swizzle": 0})),
    ("mma_dense_meta_ignored", mma_cmd(meta={"base": 16383, "stride": 5, "swizzle": 7})),
    ("mma_n", mma_cmd(col_block=30, n_blocks_m1=2)),
    ("mma_range_a", mma_cmd(a={"base": 16384 - 8 * 63, "stride": 8, "swizzle": SWZ_8})),
    ("mma_range_b", mma_cmd(b={"base": 16384 - 64 * 8 + 1, "stride": 8, "swizzle": SWZ_8})),
    ("mma_stride_mode", mma_cmd(a={"base": 0, "stride": 8, "swizzle": 2})),
    ("mma_base_align", mma_cmd(a={"base": 4, "stride": 8, "swizzle": SWZ_8})),
    ("mma_row_fit", mma_cmd(k=128, a={"base": 0, "stride": 8, "swizzle": SWZ_8})),
    ("mma_wide_ok", mma_cmd(k=512, a={"base": 3, "stride": 192, "swizzle": SWZ_64},
                            b={"base": 0, "stride": 64, "swizzle": SWZ_64}, n_blocks_m1=0)),
    ("mma_wide_even", mma_cmd(k=256, a={"base": 0, "stride": 128, "swizzle": SWZ_64})),
    ("init_zero", init_cmd(4, arrivals=0, qsel=Q_STORE)),
    ("init_ok", init_cmd(4, arrivals=2, qsel=Q_MMA)),
]


async def validation_setup(env):
    """Tensor entries of both tables that the validation cases name."""
    tables = empty_tables()
    setup = [
        tensor_cmd(1, esize=0, extents=(64, 64, 4, 4)),
        tensor_cmd(2, esize=0, extents=(40, 64, 1, 1)),
        tensor_cmd(3, esize=3),
        tensor_cmd(4, esize=2, extents=(16, 64, 1, 1)),
    ]
    for beat in setup:
        for qsel in (Q_LOAD, Q_STORE):
            tensor = beat & ~(0x3 << 4) | (qsel << 4)
            tables[qsel][payload(tensor)["index"]] = tensor_entry(payload(tensor))
            await env.send(tensor)
    tables[Q_STORE][2] = dict(tables[Q_STORE][2], esize=1)
    await env.send(tensor_cmd(2, esize=1, extents=(40, 64, 1, 1), qsel=Q_STORE))
    assert await env.read(ERR_STATUS) == 0
    return tables


async def check_validation(env, cases, tables):
    """Send each case alone and check its queue, its log entry and its dispatch."""
    seq = [len(env.accepted[q]) for q in range(3)]
    checked = set()
    for name, beat in cases:
        queue = route(beat)
        hdr = header(beat)
        expected = validate(beat, tables, BUILD)
        requests_before = len(env.requests(queue))
        await env.send(beat)
        await env.wait_retired(queue, seq[queue] + 1)
        entries = await env.log_entries()
        if expected == "NONE":
            assert entries == [], f"{name}: unexpected fault {entries}"
            if hdr["opcode"] in (LOAD, STORE, STORE_ACC, MMA):
                assert len(env.requests(queue)) == requests_before + 1, f"{name}: not dispatched"
            if hdr["opcode"] == TENSOR:
                tables[queue][payload(beat)["index"]] = tensor_entry(payload(beat))
        else:
            assert len(entries) == 1, f"{name}: expected {expected}, log {entries}"
            q, s, opcode, err, _ = entries[0]
            assert (q, s, opcode, err) == (queue, seq[queue], hdr["opcode"], ERR[expected]), \
                f"{name}: log {entries[0]}, expected {expected} seq {seq[queue]}"
            assert len(env.requests(queue)) == requests_before, f"{name}: faulted but dispatched"
            await env.clear_halt(queue)
        checked.add(expected)
        seq[queue] += 1
    for q in range(3):
        retired = await env.read(RETIRED + 4 * q)
        assert retired == seq[q], f"queue {q} retired {retired} commands, expected {seq[q]}"
    return checked


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def validation_rules(dut):
    """Each decode rule, with its error and the log entry naming the command."""
    env = Env(dut, 8)
    await env.start(120000)
    tables = await validation_setup(env)
    checked = await check_validation(env, VALIDATION_CASES, tables)
    required = {"OPCODE", "QUEUE", "ALIGN", "TMEM_RANGE", "FORMAT", "SHAPE", "BOX", "BAR_INIT",
                "NONE"}
    # ERR_FEATURE is reachable only in a build that leaves a feature out
    if not all(BUILD[k] for k in ("EnSparse", "EnFp4", "EnFp8Out")):
        required.add("FEATURE")
    assert required <= checked, f"rules not reached: {required - checked}"


def kind_cases(qsel, rng):
    """Every opcode under one qsel, legal and with a payload fault where the kind has one."""
    cases = [
        ("nop", nop_cmd(qsel)),
        ("load", copy_cmd(LOAD, tensor=1, qsel=qsel)),
        ("load_align", copy_cmd(LOAD, tensor=1, sizes=(36, 1, 1, 1), qsel=qsel)),
        ("tensor", tensor_cmd(6, esize=2, extents=(16, 8, 1, 1), qsel=qsel)),
        ("mma", mma_cmd(qsel=qsel)),
        ("mma_shape", mma_cmd(k=40, qsel=qsel)),
        ("mma_sparse", mma_cmd(k=64, sparse=1, qsel=qsel)),
        ("mma_fp4", fp4_cmd(qsel=qsel)),
        ("store", copy_cmd(STORE, tensor=1, sizes=(128, 2, 1, 1), qsel=qsel)),
        ("store_range", copy_cmd(STORE, tensor=1, sizes=(64, 200, 1, 1), base=15000, stride=8,
                                 qsel=qsel)),
        ("store_acc", acc_cmd(tensor=4, out_fmt=OUT_FP32, qsel=qsel)),
        ("store_acc_format", acc_cmd(tensor=1, out_fmt=OUT_FP32, qsel=qsel)),
        ("store_acc_fp8", acc_cmd(tensor=1, out_fmt=OUT_E4M3, qsel=qsel)),
        ("init", init_cmd(20 + qsel, arrivals=1, qsel=qsel)),
        ("init_zero", init_cmd(24, arrivals=0, qsel=qsel)),
    ]
    # Reserved opcodes carry random payload bits, which must not matter.
    for opcode in range(BARRIER_INIT + 1, 16):
        cases.append((f"opcode_{opcode}", command(opcode, qsel=qsel) | rng.getrandbits(224) << 32))
    return [(f"{name}_qsel{qsel}", beat) for name, beat in cases]


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def kinds_by_queue_select(dut):
    """Every command kind under every qsel: the queue it enters and the error it retires with."""
    env = Env(dut, 18)
    await env.start(200000)
    tables = await validation_setup(env)
    rng = random.Random(19)
    cases = [case for qsel in (Q_LOAD, Q_MMA, Q_STORE, Q_RSVD) for case in kind_cases(qsel, rng)]
    checked = await check_validation(env, cases, tables)
    required = {"OPCODE", "QUEUE", "ALIGN", "TMEM_RANGE", "FORMAT", "SHAPE", "BAR_INIT", "NONE"}
    if not all(BUILD[k] for k in ("EnSparse", "EnFp4", "EnFp8Out")):
        required.add("FEATURE")
    assert required <= checked, f"rules not reached: {required - checked}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def engine_fault_cancel_abort(dut):
    """An AXI error halts the load queue only, cancels the rest and aborts its engine."""
    env = Env(dut, 9)
    await env.start(60000)
    load = env.engines[Q_LOAD]
    load.latency = (20, 40)

    def slverr_on_third(request, index):
        return (ERR["AXI_SLVERR"], 0xAB_CDEF_0123) if index == 2 else None

    load.inject = slverr_on_third
    await env.send(init_cmd(7, arrivals=2, nbytes=256, qsel=Q_STORE))
    await env.send(tensor_cmd(0))
    for i in range(6):
        await env.send(copy_cmd(LOAD, sizes=(64, 1, 1, 1), arrive=7 if i < 2 else None))
    for _ in range(4):
        await env.send(mma_cmd(wait=(7, 0)))
    await env.wait_until(lambda: int(dut.abort_o.value) & 1, limit=3000, what="abort")
    assert int(dut.abort_o.value) == 1
    await env.wait_retired(Q_LOAD, 7)
    await env.wait_retired(Q_MMA, 4)
    entries = await env.log_entries()
    assert entries == [(Q_LOAD, 3, LOAD, ERR["AXI_SLVERR"], 0xAB_CDEF_0123)], entries
    # loads 0 and 1 completed and arrived, so the MMAs ran
    assert [a[1:] for a in env.arrivals] == [(Q_LOAD, 7, 128, 0), (Q_LOAD, 7, 128, 0)]
    assert len(env.requests(Q_MMA)) == 4
    # every load handed to the engine was reported exactly once
    slots = sorted(r[1] for r in load.reports)
    assert slots == sorted(request["slot"] for request in env.requests(Q_LOAD))
    # a LOAD sent while halted is cancelled without reaching the engine
    count = len(env.requests(Q_LOAD))
    await env.send(copy_cmd(LOAD, sizes=(64, 1, 1, 1), arrive=7))
    await env.wait_retired(Q_LOAD, 8)
    assert len(env.requests(Q_LOAD)) == count
    assert len(env.arrivals) == 2
    await env.clear_halt(Q_LOAD)
    load.inject = None
    await env.send(copy_cmd(LOAD, sizes=(64, 1, 1, 1), arrive=7))
    await env.wait_retired(Q_LOAD, 9)
    assert len(env.requests(Q_LOAD)) == count + 1
    assert [a[1:] for a in env.arrivals[2:]] == [(Q_LOAD, 7, 128, 0)]


@cocotb.test(timeout_time=600, timeout_unit="us")
async def halt_clear_while_draining(dut):
    """HALT_CLEAR written while an aborted LOAD is still in its engine: the halt ends once that
    LOAD reports, without a second write."""
    env = Env(dut, 19)
    await env.start(30000)
    load = env.engines[Q_LOAD]
    load.hold = True
    load.inject = lambda request, index: (ERR["AXI_SLVERR"], 0x40) if index == 0 else None
    await env.send(tensor_cmd(0))
    for _ in range(2):
        await env.send(copy_cmd(LOAD, sizes=(64, 1, 1, 1), arrive=None))
    await env.wait_until(lambda: len(load.accepted) == 2, what="two loads")

    # the first LOAD fails and the second stays in the engine after the abort
    load.hold_abort = True
    load.inflight[0][0] = 0
    load.inflight[1][0] = 1 << 30
    load.hold = False
    await env.wait_until(lambda: int(dut.abort_o.value) & 1, what="abort")
    await env.write(HALT_CLEAR, 1 << Q_LOAD)
    await env.wait_cycles(20)
    assert await env.read(QSTATUS) & 1, "the halt ended with an aborted LOAD in its engine"

    load.hold_abort = False
    for _ in range(100):
        if not await env.read(QSTATUS) & 1:
            break
    else:
        raise AssertionError("the halt did not end once the aborted LOAD reported")
    assert await env.read(RETIRED + 4 * Q_LOAD) == 3
    assert [r[2] for r in load.reports] == [ERR["AXI_SLVERR"], ERR["CANCELLED"]]
    assert await env.log_entries() == [(Q_LOAD, 1, LOAD, ERR["AXI_SLVERR"], 0x40)]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def barrier_errors(dut):
    """Arrival errors fault the retiring command and name the barrier."""
    env = Env(dut, 10)
    await env.start(60000)
    await env.send(nop_cmd(Q_MMA, arrive=12))  # never initialized
    await env.wait_retired(Q_MMA, 1)
    await env.send(init_cmd(13, arrivals=1, nbytes=64, qsel=Q_LOAD))
    await env.send(tensor_cmd(0))
    await env.send(copy_cmd(LOAD, sizes=(128, 1, 1, 1), arrive=13))  # 256 bytes > 64
    await env.wait_retired(Q_LOAD, 3)
    await env.send(init_cmd(14, arrivals=1, nbytes=0, qsel=Q_STORE))
    await env.send(nop_cmd(Q_STORE, arrive=14))
    await env.send(nop_cmd(Q_STORE, arrive=14))  # completes phase 1 too: count reloads
    await env.wait_retired(Q_STORE, 3)
    await env.send(init_cmd(15, arrivals=1, nbytes=16, qsel=Q_STORE))
    await env.send(nop_cmd(Q_STORE, arrive=15))  # 0 bytes, count met but bytes not
    await env.send(nop_cmd(Q_STORE, arrive=15))  # count would go below zero
    await env.wait_retired(Q_STORE, 6)
    entries = await env.log_entries()
    assert entries == [
        (Q_MMA, 0, NOP, ERR["BAR_UNINIT"], 12),
        (Q_LOAD, 2, LOAD, ERR["BAR_BYTES"], 13),
        (Q_STORE, 5, NOP, ERR["BAR_COUNT"], 15),
    ], entries
    await env.write(BAR_SELECT, 14)
    assert await env.read(BAR_STATUS) == (1 << 16) | 2
    await env.write(BAR_SELECT, 15)
    assert await env.read(BAR_STATUS) == (0 << 16) | 2
    assert await env.read(BAR_BYTES) == 16
    assert await env.read(BAR_RELOAD) == 1
    assert await env.read(BAR_RELOAD_BYTES) == 16
    assert await env.read(BAR_PHASES) == 0


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def error_log_overflow(dut):
    """Sixteen entries are kept, later faults count as overflow, pops return them oldest first."""
    env = Env(dut, 11)
    await env.start(60000)
    for i in range(18):
        queue = i % 3
        await env.send(command(8 + (i % 7), qsel=queue))
        await env.wait_until(lambda q=queue: (int(dut.abort_o.value) >> q) & 1, what="halt")
        await env.clear_halt(queue)
    status = await env.read(ERR_STATUS)
    assert status == (2 << 16) | 16, f"ERR_STATUS {status:#x}"
    entries = await env.log_entries()
    assert entries == [(i % 3, i // 3, 8 + (i % 7), ERR["OPCODE"], 0) for i in range(16)]
    assert await env.read(ERR_STATUS) == 2 << 16


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def barrier_init_ordering(dut):
    """BARRIER_INIT waits for the earlier commands of its queue, and a younger wait sees it."""
    env = Env(dut, 12)
    await env.start(60000)
    load = env.engines[Q_LOAD]
    await env.send(init_cmd(4, arrivals=2, nbytes=16, qsel=Q_LOAD))
    await env.wait_retired(Q_LOAD, 1)
    load.hold = True
    await env.send(copy_cmd(LOAD, sizes=(16, 1, 1, 1), arrive=4))
    await env.send(init_cmd(4, arrivals=2, nbytes=0, qsel=Q_LOAD))
    await env.send(nop_cmd(Q_LOAD, wait=(4, 1)))
    await env.send(copy_cmd(LOAD, sizes=(16, 1, 1, 1), wait=(4, 0)))
    await env.wait_cycles(30)
    # the INIT is held behind the running LOAD
    await env.write(BAR_SELECT, 4)
    assert await env.read(BAR_STATUS) == (2 << 16) | 2
    assert await env.read(BAR_BYTES) == 16
    assert len(load.accepted) == 1
    load.hold = False
    await env.wait_retired(Q_LOAD, 4)
    assert [a[1:] for a in env.arrivals] == [(Q_LOAD, 4, 16, 0)]
    assert await env.read(BAR_STATUS) == (2 << 16) | 2
    assert await env.read(BAR_BYTES) == 0
    assert await env.read(BAR_RELOAD_BYTES) == 0
    # the re-initialized phase 0 holds the wait of parity 0
    await env.wait_cycles(30)
    assert len(load.accepted) == 1
    await env.send(nop_cmd(Q_MMA, arrive=4))
    await env.wait_cycles(30)
    assert len(load.accepted) == 1
    await env.send(nop_cmd(Q_STORE, arrive=4))
    await env.wait_retired(Q_LOAD, 5)
    assert len(load.accepted) == 2
    assert load.first_seen[(4, 1)] > env.arrivals[-1][0]
    assert await env.read(ERR_STATUS) == 0


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def same_cycle_arrivals(dut):
    """Arrivals of the three queues in one cycle each get their own answer."""
    env = Env(dut, 13)
    await env.start(60000)
    for round_index, count in enumerate((2, 1)):
        await env.send(init_cmd(8, arrivals=count, nbytes=16, qsel=Q_LOAD))
        await env.wait_retired(Q_LOAD, 2 * round_index + 1)
        for engine in env.engines.values():
            engine.hold = True
        await env.send(copy_cmd(LOAD, sizes=(16, 1, 1, 1), tensor=7, arrive=8))
        await env.send(mma_cmd(arrive=8))
        await env.send(copy_cmd(STORE, sizes=(16, 1, 1, 1), tensor=7, arrive=8))
        await env.wait_until(lambda r=round_index: all(len(e.accepted) > r
                                                       for e in env.engines.values()),
                             what="requests")
        await FallingEdge(dut.clk_i)
        for engine in env.engines.values():
            for item in engine.inflight:
                item[0] = 0
            engine.hold = False
        for queue in (Q_LOAD, Q_MMA, Q_STORE):
            await env.wait_retired(queue, 2 * round_index + 2 if queue == Q_LOAD
                                   else round_index + 1)
    first, second = env.arrivals[:3], env.arrivals[3:]
    assert len({a[0] for a in first}) == 1 and len({a[0] for a in second}) == 1, env.arrivals
    # the MMA arrival completes phase 0 and the store arrival counts in phase 1
    assert [(a[1], a[3], a[4]) for a in first] == [(Q_LOAD, 16, 0), (Q_MMA, 0, 0),
                                                   (Q_STORE, 0, 0)]
    # after a re-INIT to one arrival the load completes the phase, the MMA uses the
    # reloaded count with bytes still owed, and the store finds no arrival left
    assert [(a[1], a[3], a[4]) for a in second] == [(Q_LOAD, 16, 0), (Q_MMA, 0, 0),
                                                    (Q_STORE, 0, ERR["BAR_COUNT"])]
    await env.write(BAR_SELECT, 8)
    assert await env.read(BAR_STATUS) == (0 << 16) | 3
    assert await env.read(BAR_BYTES) == 16
    assert [e[:4] for e in await env.log_entries()] == [(Q_STORE, 1, STORE, ERR["BAR_COUNT"])]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def reused_slot_arrival_bytes(dut):
    """A load-queue command other than LOAD brings 0 bytes, also in a slot a LOAD used before."""
    env = Env(dut, 16)
    await env.start(60000)
    await env.send(init_cmd(20, arrivals=1, nbytes=0, qsel=Q_STORE))
    await env.wait_retired(Q_STORE, 1)
    await env.send(tensor_cmd(0))
    await env.send(copy_cmd(LOAD, sizes=(64, 4, 1, 1)))
    for _ in range(31):
        await env.send(nop_cmd(Q_LOAD))
    await env.send(nop_cmd(Q_LOAD, arrive=20))
    await env.wait_retired(Q_LOAD, 34)
    assert [a[1:] for a in env.arrivals] == [(Q_LOAD, 20, 0, 0)], env.arrivals
    assert (await env.read(BAR_PHASES) >> 20) & 1 == 1
    assert await env.log_entries() == []


def retire_cycles(env, queue, first, last):
    """Cycles in which the queue retired a command, from its free count (no pushes meanwhile)."""
    cycles = []
    for cycle in range(first, last):
        before, after = env.free_seen[cycle][queue], env.free_seen[cycle + 1][queue]
        assert after >= before, f"queue {queue} took a command at cycle {cycle}"
        # a retirement in cycle c shows in the free count from cycle c + 1
        cycles += [cycle] * (after - before)
    return cycles


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def arrival_retire_timing(dut):
    """Arriving commands retire the cycle after their arrival, two cycles apart; others one a cycle."""
    env = Env(dut, 18)
    await env.start(60000)
    mma = env.engines[Q_MMA]
    await env.send(init_cmd(20, arrivals=5, qsel=Q_STORE))
    await env.wait_retired(Q_STORE, 1)
    mma.hold = True
    await env.send(mma_cmd())
    for _ in range(5):
        await env.send(nop_cmd(Q_MMA, arrive=20))
    for _ in range(3):
        await env.send(nop_cmd(Q_MMA))
    await env.wait_until(lambda: len(mma.accepted) == 1, what="MMA request")
    await env.wait_cycles(20)
    assert await env.read(RETIRED + 4 * Q_MMA) == 0
    assert env.arrivals == []

    start = env.cycle
    mma.hold = False
    await env.wait_retired(Q_MMA, 9)
    await env.wait_cycles(2)
    retired = retire_cycles(env, Q_MMA, start, env.cycle - 1)
    arrivals = [a[0] for a in env.arrivals]
    assert [a[1:] for a in env.arrivals] == [(Q_MMA, 20, 0, 0)] * 5, env.arrivals
    assert len(retired) == 9, retired
    # the first NOP sends its arrival in the cycle the MMA retires
    assert arrivals[0] == retired[0] + 1, (retired, arrivals)
    assert [b - a for a, b in zip(arrivals, arrivals[1:])] == [2] * 4, arrivals
    assert retired[1:6] == [a + 1 for a in arrivals], (retired, arrivals)
    assert retired[6:] == [retired[5] + 1, retired[5] + 2, retired[5] + 3], retired
    await env.write(BAR_SELECT, 20)
    assert await env.read(BAR_STATUS) == (5 << 16) | 3
    assert await env.read(ERR_STATUS) == 0


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def barrier_status_after_select(dut):
    """A BAR_STATUS read right after a BAR_SELECT write shows the new barrier with every arrival
    applied up to the read's setup cycle, and not one applied in its access cycle."""
    env = Env(dut, 25)
    await env.start(60000)
    load = env.engines[Q_LOAD]
    load.latency = (1, 1)
    delays = range(6)
    await env.send(tensor_cmd(0, esize=0, extents=(64, 64, 1, 1)))
    for delay in delays:
        await env.send(init_cmd(1 + delay, arrivals=2, nbytes=512))
    await env.wait_retired(Q_LOAD, 1 + len(delays))

    async def release(delay):
        for _ in range(delay):
            await FallingEdge(dut.clk_i)
        load.hold = False

    positions = set()
    for delay in delays:
        bar = 1 + delay
        await env.write(BAR_SELECT, 0)
        load.hold = True
        arrivals = len(env.arrivals)
        await env.send(copy_cmd(LOAD, tensor=0, sizes=(64, 4, 1, 1), arrive=bar))
        await env.wait_until(lambda: len(load.inflight) == 1, what="LOAD in its engine")
        await FallingEdge(dut.clk_i)
        cocotb.start_soon(release(delay))
        await FallingEdge(dut.clk_i)
        samples = await drive_apb(env, [(1, BAR_SELECT, bar), (0, BAR_STATUS, 0)])
        await env.wait_retired(Q_LOAD, 2 + len(delays) + delay)
        assert [a[1:] for a in env.arrivals[arrivals:]] == [(Q_LOAD, bar, 256, 0)]
        arrival = env.arrivals[arrivals][0]
        read_setup = samples[2][0]
        assert [s[1] for s in samples] == ["setup", "access", "setup", "access", "idle"]
        arrivals_left = 1 if arrival <= read_setup else 2
        assert samples[3][2:] == (1, 0, (arrivals_left << 16) | 2), \
            f"arrival {arrival - read_setup} cycles after the read's setup: {samples[3]}"
        positions.add(arrival - read_setup)
        assert await env.read(BAR_STATUS) == (1 << 16) | 2
        assert await env.read(BAR_BYTES) == 256
    assert {-1, 0, 1} <= positions, f"arrivals at {sorted(positions)} against the read's setup"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def failed_arrival_cancels_next(dut):
    """A failing arrival faults its command, and the next command, ready behind it, never arrives."""
    env = Env(dut, 19)
    await env.start(60000)
    mma = env.engines[Q_MMA]
    await env.send(init_cmd(22, arrivals=4, qsel=Q_LOAD))
    await env.wait_retired(Q_LOAD, 1)
    mma.hold = True
    await env.send(mma_cmd(arrive=23))  # barrier 23 is never initialized
    await env.send(nop_cmd(Q_MMA, arrive=22))
    await env.send(nop_cmd(Q_MMA, arrive=22, irq=1))
    await env.wait_until(lambda: len(mma.accepted) == 1, what="MMA request")
    await env.wait_cycles(20)
    mma.hold = False
    await env.wait_retired(Q_MMA, 3)
    assert [a[1:] for a in env.arrivals] == [(Q_MMA, 23, 0, ERR["BAR_UNINIT"])], env.arrivals
    assert await env.log_entries() == [(Q_MMA, 0, MMA, ERR["BAR_UNINIT"], 23)]
    assert await env.read(IRQ_STATUS) & (1 << (1 + Q_MMA)) == 0
    await env.write(BAR_SELECT, 22)
    assert await env.read(BAR_STATUS) == (4 << 16) | 2
    assert int(dut.abort_o.value) == 2


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def interrupt_events(dut):
    """Retire with irq, queue empty and error events, masking and write-one-to-clear."""
    env = Env(dut, 14)
    await env.start(60000)
    await env.send(nop_cmd(Q_STORE, irq=1))
    await env.wait_retired(Q_STORE, 1)
    assert int(dut.irq_o.value) == 0
    assert await env.read(IRQ_STATUS) == (1 << 3) | (1 << 6)
    await env.write(IRQ_ENABLE, 1 << 6)
    await Timer(1, unit="ns")
    assert int(dut.irq_o.value) == 1
    await env.write(IRQ_STATUS, 1 << 6)
    await Timer(1, unit="ns")
    assert int(dut.irq_o.value) == 0
    assert await env.read(IRQ_STATUS) == 1 << 3
    await env.write(IRQ_STATUS, 0x7F)
    await env.write(IRQ_ENABLE, 0x7F)
    # a queue holding commands does not report empty until its last one retires
    env.engines[Q_MMA].hold = True
    await env.send(mma_cmd())
    await env.send(mma_cmd(irq=1))
    await env.wait_cycles(20)
    assert await env.read(IRQ_STATUS) == 0
    env.engines[Q_MMA].hold = False
    await env.wait_retired(Q_MMA, 2)
    assert await env.read(IRQ_STATUS) == (1 << 2) | (1 << 5)
    await env.write(IRQ_STATUS, 0x7F)
    await env.send(command(12, qsel=Q_LOAD))
    await env.wait_retired(Q_LOAD, 1)
    assert await env.read(IRQ_STATUS) == 1 | (1 << 4)
    assert int(dut.irq_o.value) == 1
    await env.write(IRQ_ENABLE, 0x7E & ~(1 << 4))
    await Timer(1, unit="ns")
    assert int(dut.irq_o.value) == 0


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def random_traffic(dut):
    """Random commands on all queues joined by barrier pairs, random ready and completion order."""
    env = Env(dut, 15)
    await env.start(400000)
    rng = random.Random(16)
    for engine in env.engines.values():
        engine.ready_prob = 0.6
        engine.latency = (1, 30)
    tables = empty_tables()
    pairs = []
    program = []
    for pair in range(8):
        producer, consumer = rng.sample([Q_LOAD, Q_MMA, Q_STORE], 2)
        data_bar, ack_bar = 2 * pair, 2 * pair + 1
        pairs.append({"producer": producer, "consumer": consumer, "data": data_bar,
                      "ack": ack_bar, "links": 0, "acks": 0})
        program.append(init_cmd(ack_bar, arrivals=1, nbytes=256 if consumer == Q_LOAD else 0,
                                qsel=producer))
        program.append(init_cmd(data_bar, arrivals=1, nbytes=512 if producer == Q_LOAD else 0,
                                qsel=producer))
    program += [tensor_cmd(0, esize=1, extents=(64, 64, 4, 1)),
                tensor_cmd(1, esize=2, extents=(64, 64, 1, 1), qsel=Q_STORE)]

    def filler(queue):
        if queue == Q_LOAD:
            return rng.choice([copy_cmd(LOAD, sizes=(64, rng.randint(1, 8), 1, 1)),
                               nop_cmd(Q_LOAD)])
        if queue == Q_MMA:
            return rng.choice([mma_cmd(k=16 * rng.randint(1, 4)), nop_cmd(Q_MMA)])
        return rng.choice([copy_cmd(STORE, tensor=0, sizes=(64, rng.randint(1, 4), 1, 1)),
                           acc_cmd(tensor=1, out_fmt=OUT_RAW), nop_cmd(Q_STORE)])

    def producer_cmd(pair):
        queue = pair["producer"]
        wait = (pair["ack"], (pair["links"] - 1) % 2) if pair["links"] else None
        if queue == Q_LOAD:
            return copy_cmd(LOAD, sizes=(64, 4, 1, 1), arrive=pair["data"], wait=wait)
        if queue == Q_MMA:
            return mma_cmd(arrive=pair["data"], wait=wait)
        return copy_cmd(STORE, tensor=0, sizes=(64, 2, 1, 1), arrive=pair["data"], wait=wait)

    def consumer_cmd(pair):
        queue = pair["consumer"]
        wait = (pair["data"], pair["links"] % 2)
        if queue == Q_MMA:
            return mma_cmd(arrive=pair["ack"], wait=wait)
        if queue == Q_LOAD:
            return copy_cmd(LOAD, sizes=(64, 2, 1, 1), arrive=pair["ack"], wait=wait)
        return nop_cmd(Q_STORE, arrive=pair["ack"], wait=wait)

    # producer link n, then its consumer, then link n + 1 waits for that consumer
    pending = {i: "produce" for i in range(len(pairs))}
    for _ in range(260):
        choice = rng.random()
        if choice < 0.45:
            i = rng.randrange(len(pairs))
            pair = pairs[i]
            if pending[i] == "produce":
                program.append(producer_cmd(pair))
                pending[i] = "consume"
            else:
                program.append(consumer_cmd(pair))
                pair["links"] += 1
                pending[i] = "produce"
        else:
            program.append(filler(rng.choice([Q_LOAD, Q_MMA, Q_STORE])))

    expected = {q: [] for q in range(3)}
    expected_arrivals = {q: [] for q in range(3)}
    snapshot = {}
    slots = [0, 0, 0]
    for beat in program:
        queue = route(beat)
        hdr = header(beat)
        if hdr["opcode"] == TENSOR:
            tables[queue][payload(beat)["index"]] = tensor_entry(payload(beat))
        if hdr["opcode"] in (LOAD, STORE, STORE_ACC, MMA):
            snapshot[beat] = {q: [dict(e) for e in t] for q, t in tables.items()}
            expected[queue].append((slots[queue] % 32, beat))
        if hdr["arrive_en"]:
            nbytes = load_bytes(beat, tables) if hdr["opcode"] == LOAD else 0
            expected_arrivals[queue].append((hdr["arrive_bar"], nbytes))
        assert validate(beat, tables, BUILD) == "NONE"
        slots[queue] += 1

    accept_cycle = {}
    for beat in program:
        accept_cycle.setdefault(beat, []).append(await env.send(beat))
    for q in range(3):
        await env.wait_retired(q, slots[q], limit=60000)
    assert await env.read(ERR_STATUS) == 0

    for q in range(3):
        got = env.requests(q)
        assert len(got) == len(expected[q]), f"queue {q}: {len(got)} of {len(expected[q])}"
        for request, (slot, beat) in zip(got, expected[q]):
            assert request == expected_request(beat, snapshot[beat], slot), f"queue {q} request"
        arrivals = [(a[2], a[3]) for a in env.arrivals if a[1] == q]
        assert arrivals == expected_arrivals[q], f"queue {q} arrivals differ"
        assert all(a[4] == 0 for a in env.arrivals)
        assert sorted(r[1] for r in env.engines[q].reports) == sorted(r["slot"] for r in got)

    # no engine command started before its wait was met
    for q in range(3):
        engine = env.engines[q]
        for index, (slot, beat) in enumerate(expected[q]):
            hdr = header(beat)
            if not hdr["wait_en"]:
                continue
            started = engine.first_seen[(slot, index)]
            bar, parity = hdr["wait_bar"], hdr["wait_parity"]
            accepted = min(c for c in accept_cycle[beat])
            met = [c for c in range(accepted, started)
                   if c in env.phases and ((env.phases[c] >> bar) & 1) != parity]
            assert met, f"queue {q} slot {slot} started at {started} before barrier {bar} met"

    waits = sum(1 for q in range(3) for _, beat in expected[q] if header(beat)["wait_en"])
    counts = [len(expected[q]) for q in range(3)]
    dut._log.info("random traffic: requests %s, arrivals %d, engine waits %d", counts,
                  len(env.arrivals), waits)
    assert min(counts) >= 20 and len(env.arrivals) >= 60 and waits >= 30

    for pair in pairs:
        await env.write(BAR_SELECT, pair["data"])
        status = await env.read(BAR_STATUS)
        assert status & 1 == pair["links"] % 2 or pending[pairs.index(pair)] == "consume"
        await env.write(BAR_SELECT, pair["ack"])
        assert await env.read(BAR_STATUS) & 1 == pair["links"] % 2
    for q in range(3):
        pointers = await env.read(POINTERS + 4 * q)
        assert pointers >> 16 == 0 and pointers & 0x1F == (pointers >> 8) & 0x1F == slots[q] % 32
