import itertools
import logging
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, SimTimeoutError, with_timeout
from cocotbext.apb import ApbBus, ApbHost
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource, AxiRSource,
                                        AxiWSink)

import cover_points
from axi_checker import AR_FIELDS, AW_FIELDS, AxiChecker, strobe_runs
from model import commands as cm
from model.engine import AxiFaults, Engine, GlobalMemory

CLOCK_NS = 10
RESET_SYNC_EDGES = 2  # edges sampling rst_n high before the block accepts anything
BEAT_BYTES = 64

# REGISTER MAP
REG_ID = 0x000
REG_VERSION = 0x004
REG_BUILD = 0x008
REG_QSTATUS = 0x010
REG_FREE = 0x014
REG_RETIRED0 = 0x020
REG_POINTERS0 = 0x030
REG_WDOG_LIMIT0 = 0x040
REG_HALT_CLEAR = 0x050
REG_IRQ_ENABLE = 0x054
REG_IRQ_STATUS = 0x058
REG_ERR_STATUS = 0x060
REG_ERR_DATA0 = 0x064
REG_ERR_DATA1 = 0x068
REG_ERR_DATA2 = 0x06C
REG_ERR_DATA3 = 0x070
REG_ERR_POP = 0x074
REG_BAR_SELECT = 0x080
REG_BAR_STATUS = 0x084
REG_BAR_BYTES = 0x088
REG_BAR_PHASES = 0x08C
REG_BAR_RELOAD = 0x090
REG_BAR_RELOAD_BYTES = 0x094
ID_VALUE = 0x5957_4D41


class CheckFailure(AssertionError):
    pass


def pause_pattern(rng, probability):
    """Endless pause generator: True (stall) with the given probability each cycle."""
    if probability <= 0:
        return itertools.repeat(False)
    return (rng.random() < probability for _ in itertools.count())


@dataclass
class MemoryTiming:
    read_latency: tuple = (2, 12)  # cycles from AR to first beat
    write_latency: tuple = (2, 12)  # cycles from last W beat to commit and B
    ar_stall: float = 0.0
    r_stall: float = 0.0
    aw_stall: float = 0.0
    w_stall: float = 0.0
    b_stall: float = 0.0
    interleave: bool = True  # R beats of different IDs interleave
    reorder: bool = True  # bursts complete out of issue order


# AXI MEMORY
@dataclass
class ReadBurst:
    arid: int
    beats: list  # (address, data bytes, resp)
    ready_cycle: int
    sent: int = 0


@dataclass
class WriteBurst:
    awid: int
    address: int
    beats_total: int
    size: int
    writes: list = field(default_factory=list)  # (address, bytes)
    beats: int = 0
    commit_cycle: int = 0
    resp: int = 0


class AxiMemory:
    """AXI4 subordinate over a GlobalMemory with latency, reordering and error injection.

    cocotbext-axi supplies the channel endpoints and their pause generators. Its AxiRam
    serves one burst at a time in order, which cannot show 32 reads in flight at 160
    cycles or out-of-order completion, so the scheduling lives here.
    """

    def __init__(self, env, memory, faults, timing, rng):
        dut = env.dut
        self.env = env
        self.memory = memory
        self.faults = faults
        self.timing = timing
        self.rng = rng
        bus = AxiBus.from_prefix(dut, "m_axi")
        reset = dut.rst_n
        self.ar = AxiARSink(bus.read.ar, dut.clk, reset, False)
        self.r = AxiRSource(bus.read.r, dut.clk, reset, False)
        self.aw = AxiAWSink(bus.write.aw, dut.clk, reset, False)
        self.w = AxiWSink(bus.write.w, dut.clk, reset, False)
        self.b = AxiBSource(bus.write.b, dut.clk, reset, False)
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.log.setLevel(logging.WARNING)
        self.set_timing(timing)
        self.reads = []
        self.writes = []  # in AW order, awaiting their W beats
        self.committing = []
        self.last_commit = {}
        self.current_read = None
        self.error_events = []  # (kind, burst address, beat address)
        self.reset_state()

    def set_timing(self, timing):
        self.timing = timing
        self.ar.set_pause_generator(pause_pattern(self.rng, timing.ar_stall))
        self.r.set_pause_generator(pause_pattern(self.rng, timing.r_stall))
        self.aw.set_pause_generator(pause_pattern(self.rng, timing.aw_stall))
        self.w.set_pause_generator(pause_pattern(self.rng, timing.w_stall))
        self.b.set_pause_generator(pause_pattern(self.rng, timing.b_stall))

    def reset_state(self):
        """The memory subordinate shares ARESETn with the block: everything in flight is lost."""
        # the cocotbext sources keep their queues through a reset, so empty them here
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.clear()
        self.reads = []
        self.writes = []
        self.committing = []
        self.last_commit = {}
        self.current_read = None
        self.early_w = []

    def _beat_addresses(self, address, length, size):
        step = 1 << size
        aligned = address & ~(step - 1)
        return [address] + [aligned + n * step for n in range(1, length + 1)]

    def accept_ar(self, ar, cycle):
        arid, address = int(ar.arid), int(ar.araddr)
        length, size = int(ar.arlen), int(ar.arsize)
        beats = []
        for beat_address in self._beat_addresses(address, length, size):
            lane0 = beat_address & ~(BEAT_BYTES - 1)
            end = (beat_address & ~((1 << size) - 1)) + (1 << size)
            data = self.memory.read(lane0, BEAT_BYTES)
            resp = 0
            hit = self.faults.read_error(beat_address, end)
            if hit is not None:
                resp = hit[0]
                self.error_events.append(("read", address, beat_address))
            beats.append((beat_address, bytes(data), resp))
        low, high = self.timing.read_latency
        self.reads.append(ReadBurst(arid, beats, cycle + self.rng.randint(low, high)))

    def accept_aw(self, aw, cycle):
        self.writes.append(WriteBurst(int(aw.awid), int(aw.awaddr), int(aw.awlen) + 1,
                                      int(aw.awsize)))

    def accept_w(self, beat, cycle):
        burst = next((item for item in self.writes if item.beats < item.beats_total), None)
        if burst is None:
            # W may lead its AW, and the channel endpoints may deliver them an edge apart
            self.early_w.append(beat)
            return
        addresses = self._beat_addresses(burst.address, burst.beats_total - 1, burst.size)
        beat_address = addresses[burst.beats]
        lane0 = beat_address & ~(BEAT_BYTES - 1)
        data = int(beat.wdata).to_bytes(BEAT_BYTES, "little")
        strobe = int(beat.wstrb)
        for low, high in strobe_runs(strobe):
            burst.writes.append((lane0 + low, data[low:high]))
        burst.beats += 1
        if burst.beats == burst.beats_total:
            self.writes.remove(burst)
            low, high = self.timing.write_latency
            commit = cycle + self.rng.randint(low, high)
            if not self.timing.reorder:
                commit = max(commit, max(self.last_commit.values(), default=0) + 1)
            commit = max(commit, self.last_commit.get(burst.awid, 0) + 1)
            self.last_commit[burst.awid] = commit
            burst.commit_cycle = commit
            self.committing.append(burst)

    def tick(self, cycle):
        """Per-cycle work after the edge: take requests, commit writes, feed R and B."""
        while not self.ar.empty():
            self.accept_ar(self.ar.recv_nowait(), cycle)
        while not self.aw.empty():
            self.accept_aw(self.aw.recv_nowait(), cycle)
        early, self.early_w = self.early_w, []
        for beat in early:
            self.accept_w(beat, cycle)
        while not self.w.empty():
            self.accept_w(self.w.recv_nowait(), cycle)

        # commit writes whose time has come, in random order among IDs
        due = [burst for burst in self.committing if burst.commit_cycle <= cycle]
        for burst in due:
            self.committing.remove(burst)
            hit = None
            for address, data in burst.writes:
                hit = hit or self.faults.write_error(address, address + len(data))
            if hit is None:
                for address, data in burst.writes:
                    self.memory.write(address, data)
            else:
                self.error_events.append(("write", burst.address, hit[1]))
            transaction = self.b._transaction_obj()
            transaction.bid = burst.awid
            transaction.bresp = 0 if hit is None else hit[0]
            self.b.send_nowait(transaction)

        # read data, up to two beats queued at the R source
        while self.r.count() < 2:
            burst = self._next_read(cycle)
            if burst is None:
                break
            beat_address, data, resp = burst.beats[burst.sent]
            burst.sent += 1
            transaction = self.r._transaction_obj()
            transaction.rid = burst.arid
            transaction.rdata = int.from_bytes(data, "little")
            transaction.rresp = resp
            transaction.rlast = burst.sent == len(burst.beats)
            self.r.send_nowait(transaction)
            if burst.sent == len(burst.beats):
                self.reads.remove(burst)
                if self.current_read is burst:
                    self.current_read = None

    def _next_read(self, cycle):
        if self.current_read is not None and not self.timing.interleave:
            return self.current_read
        ready = [burst for burst in self.reads if burst.ready_cycle <= cycle]
        if not self.timing.reorder:
            ready = ready[:1] if self.reads and self.reads[0].ready_cycle <= cycle else []
        if not ready:
            return None
        burst = self.rng.choice(ready)
        self.current_read = burst
        return burst

    def busy(self):
        return bool(self.reads or self.writes or self.committing or self.early_w
                    or not self.r.idle()
                    or not self.b.idle())


# REGISTERS
class Registers:
    def __init__(self, env):
        dut = env.dut
        bus = ApbBus.from_prefix(dut, "s_apb")
        self.host = ApbHost(bus, dut.clk, timeout_max=100000, seednum=1)
        self.host.log.setLevel(logging.WARNING)
        self.host.return_int = True

    async def read(self, address):
        return int(await self.host.read(address))

    async def write(self, address, value):
        await self.host.write(address, value)


# ENVIRONMENT
@dataclass
class Sync:
    """Stream marker: everything before it is accepted before anything after it is offered."""
    idle: bool = False  # also wait until every accepted command has retired


class Env:
    def __init__(self, dut, seed=1, timing=None, features=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seed = seed
        self.errors = []
        self.cycle = 0
        self.edges_high = 0  # rising edges that sampled rst_n high since the last reset
        self.features = features or {}
        self.initial = GlobalMemory()
        self.memory = GlobalMemory()
        self.model = None
        self.accepted = [0, 0, 0]
        self.accept_cycles = []
        self.accepted_at = {}  # id(command) -> acceptance cycle
        self.log = logging.getLogger("cocotb.env")
        self.timing = timing or MemoryTiming()
        self.checker = AxiChecker(self)
        self.faults = None
        self.axi = None
        self.registers = None
        self.last_b_cycle = 0
        self.first_accept_cycle = None
        self.edges_low = 0

    # SETUP
    async def start(self, faults=None):
        """Clock, bus models and reset."""
        dut = self.dut
        self.faults = faults or AxiFaults()
        dut.cmd_valid.value = 0
        dut.cmd_data.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.axi = AxiMemory(self, self.memory, self.faults, self.timing, self.rng)
        self.registers = Registers(self)
        cocotb.start_soon(self._monitor())
        for _ in range(5):
            await RisingEdge(dut.clk)
        await self.release_reset()

    async def release_reset(self):
        dut = self.dut
        dut.rst_n.value = 1
        while self.edges_high < RESET_SYNC_EDGES + 1:
            await RisingEdge(dut.clk)

    async def reset(self, cycles=4):
        """Assert rst_n for the block and its memory subordinate together."""
        dut = self.dut
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.axi.reset_state()
        self.checker.reset_state()
        for _ in range(cycles):
            await RisingEdge(dut.clk)

    def new_model(self, memory=None):
        self.model = Engine(memory=memory if memory is not None else self.initial.copy(),
                            faults=self.faults, **self.features)
        self.accepted = [0, 0, 0]
        return self.model

    def fail(self, message):
        self.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(f"cycle {self.cycle}: {message}")

    def check(self):
        if self.errors:
            raise CheckFailure("; ".join(self.errors[:5]))

    # PER-CYCLE MONITOR
    async def _monitor(self):
        dut = self.dut
        checker = self.checker
        held = {}
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.edges_high = 0
                self.edges_low += 1
                held.clear()
                # Flops with an asynchronous reset keep their random initial
                # state until the first edge in reset, so the check starts
                # at the second.
                if self.edges_low >= 2:
                    for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid"):
                        if int(getattr(dut, name).value):
                            self.fail(f"{name} high in reset")
                continue
            self.edges_low = 0
            self.edges_high += 1
            early = self.edges_high <= RESET_SYNC_EDGES
            if early:
                for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "cmd_ready",
                             "s_apb_pready"):
                    if int(getattr(dut, name).value):
                        self.fail(f"{name} high at edge {self.edges_high} after reset release")

            for channel, fields_, callback in (("ar", AR_FIELDS, checker.on_ar),
                                               ("aw", AW_FIELDS, checker.on_aw)):
                valid = int(getattr(dut, f"m_axi_{channel}valid").value)
                ready = int(getattr(dut, f"m_axi_{channel}ready").value)
                if not valid:
                    if channel in held:
                        self.fail(f"{channel.upper()}VALID dropped before {channel.upper()}READY")
                        del held[channel]
                    continue
                payload = {name: int(getattr(dut, f"m_axi_{name}").value) for name in fields_}
                if channel in held and held[channel] != payload:
                    self.fail(f"{channel.upper()} payload changed while waiting: "
                              f"{held[channel]} -> {payload}")
                if ready:
                    held.pop(channel, None)
                    callback(payload)
                else:
                    held[channel] = payload

            wvalid = int(dut.m_axi_wvalid.value)
            if wvalid:
                wready = int(dut.m_axi_wready.value)
                strobe = int(dut.m_axi_wstrb.value)
                last = int(dut.m_axi_wlast.value)
                data = int(dut.m_axi_wdata.value)
                if "w" not in held and not checker.w_expected():
                    self.fail("WVALID high before the AW of its burst was accepted")
                if "w" in held and held["w"] != (strobe, last, data):
                    self.fail("W data, strobe or last changed while waiting for WREADY")
                if wready:
                    held.pop("w", None)
                    checker.on_w(strobe, last)
                else:
                    held["w"] = (strobe, last, data)
            elif "w" in held:
                self.fail("WVALID dropped before WREADY")
                del held["w"]

            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(
                    dut.m_axi_rlast.value):
                checker.on_r_last(int(dut.m_axi_rid.value))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                checker.on_b(int(dut.m_axi_bid.value))
                self.last_b_cycle = self.cycle

            self.axi.tick(self.cycle)

    # VECTOR CORE
    async def send(self, stream, model_ahead=True):
        """Offer a stream to the command port, oldest command whose queue has room first.

        The model takes the stream first so that the box checker knows every footprint.
        """
        dut = self.dut
        items = list(stream)
        if self.model is None:
            self.new_model()
        if model_ahead:
            for item in items:
                if not isinstance(item, Sync):
                    self.model_submit(item)
        pending = []
        for item in items:
            pending.append(item)
        recent = [0, 0, 0]
        current = None
        while pending or current is not None:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                dut.cmd_valid.value = 0
                current = None
                continue
            accepted_now = [0, 0, 0]
            if current is not None and int(dut.cmd_ready.value):
                queue = current.queue()
                self._accepted(current)
                accepted_now[queue] += 1
                index = next(i for i, item in enumerate(pending) if item is current)
                del pending[index]
                current = None
                dut.cmd_valid.value = 0
            if current is not None:
                continue
            free = [int(dut.cmd_free_load.value), int(dut.cmd_free_mma.value),
                    int(dut.cmd_free_store.value)]
            # a count may lag its acceptance by up to two edges
            lagging = [now + before for now, before in zip(accepted_now, recent)]
            recent = accepted_now
            chosen = await self._choose(pending, free, lagging)
            if chosen is None:
                dut.cmd_valid.value = 0
                continue
            current = chosen
            dut.cmd_data.value = current.encode()
            dut.cmd_valid.value = 1
        dut.cmd_valid.value = 0

    async def _choose(self, pending, free, recent):
        seen = set()
        for item in pending:
            if isinstance(item, Sync):
                if item is pending[0]:
                    del pending[0]
                    if item.idle:
                        await self.wait_retired()
                    return await self._choose(pending, free, recent)
                return None
            queue = item.queue()
            if queue in seen:
                continue
            seen.add(queue)
            if free[queue] - recent[queue] > 0:
                return item
        return None

    def model_submit(self, command):
        queue, seq = self.model.submit(command)
        self.model.run()

    def _accepted(self, command):
        queue = command.queue()
        seq = self.accepted[queue]
        self.accepted[queue] += 1
        if self.first_accept_cycle is None:
            self.first_accept_cycle = self.cycle
        self.accept_cycles.append(self.cycle)
        self.accepted_at[id(command)] = self.cycle
        cover_points.sample(command)

    # COMPLETION
    async def retired(self):
        return [await self.registers.read(REG_RETIRED0 + 4 * q) for q in range(3)]

    async def wait_retired(self, counts=None, poll=64):
        """Poll RETIRED until each queue has retired what it accepted."""
        while True:
            target = counts or self.accepted
            seen = await self.retired()
            if all(s >= t for s, t in zip(seen, target)):
                return seen
            self.check()
            for _ in range(poll):
                await RisingEdge(self.dut.clk)

    async def wait_axi_quiet(self, cycles=8):
        quiet = 0
        while quiet < cycles:
            await RisingEdge(self.dut.clk)
            quiet = 0 if self.axi.busy() or self.checker.reads_out or self.checker.writes_out \
                else quiet + 1

    async def wait_halted(self, queue, poll=32):
        while not (await self.registers.read(REG_QSTATUS) >> (8 * queue)) & 1:
            self.check()
            for _ in range(poll):
                await RisingEdge(self.dut.clk)

    # SCOREBOARD
    async def read_error_log(self):
        status = await self.registers.read(REG_ERR_STATUS)
        entries = []
        for _ in range(status & 0x1F):
            data0 = await self.registers.read(REG_ERR_DATA0)
            seq = await self.registers.read(REG_ERR_DATA1)
            detail = await self.registers.read(REG_ERR_DATA2)
            detail |= (await self.registers.read(REG_ERR_DATA3) & 0xFF) << 32
            entries.append(dict(queue=data0 & 3, opcode=(data0 >> 4) & 0xF,
                                err=(data0 >> 8) & 0x1F, seq=seq, detail=detail))
            await self.registers.write(REG_ERR_POP, 1)
        return entries, status >> 16

    def _detail_ok(self, expected, seen):
        if expected.err in (cm.ERR_AXI_SLVERR, cm.ERR_AXI_DECERR):
            kind = "read" if expected.queue == cm.Q_LOAD else "write"
            choices = {expected.detail} | {burst for k, burst, _ in self.axi.error_events
                                            if k == kind} | {beat for k, _, beat in
                                                             self.axi.error_events if k == kind}
            return seen in choices
        if expected.err in (cm.ERR_BAR_UNINIT, cm.ERR_BAR_COUNT, cm.ERR_BAR_BYTES,
                            cm.ERR_WATCHDOG, cm.ERR_BAR_INIT):
            return seen == expected.detail
        return True

    async def scoreboard(self, barriers=(), compare_memory=True):
        """Compare retirements, the error log, barriers, halts and memory with the model."""
        model = self.model
        self.check()
        problems = []
        seen = await self.retired()
        expected = model.retired_counts()
        if seen != expected:
            problems.append(f"RETIRED {seen}, model {expected}")

        entries, overflow = await self.read_error_log()
        if len(entries) != len(model.error_log) or overflow != model.error_overflow:
            problems.append(f"error log {entries} (overflow {overflow}), model "
                            f"{[describe(e) for e in model.error_log]} "
                            f"(overflow {model.error_overflow})")
        else:
            # entries of different queues may land in either order
            entries.sort(key=lambda entry: (entry["queue"], entry["seq"]))
            for record in model.error_log:
                cover_points.sample_fault(record.err)
            for got, want in zip(entries, sorted(model.error_log,
                                                 key=lambda record: (record.queue, record.seq))):
                same = (got["queue"], got["opcode"], got["err"], got["seq"]) == (
                    want.queue, want.opcode, want.err, want.seq)
                if not same or not self._detail_ok(want, got["detail"]):
                    problems.append(f"error log entry {got}, model {describe(want)}")

        # the entries read here are popped, so the model forgets them too
        model.error_log.clear()

        status = await self.registers.read(REG_QSTATUS)
        for queue in range(3):
            if bool((status >> (8 * queue)) & 1) != model.halted[queue]:
                problems.append(f"queue {cm.QUEUE_NAMES[queue]} halted "
                                f"{bool((status >> (8 * queue)) & 1)}, model "
                                f"{model.halted[queue]}")

        for bar in barriers:
            await self.registers.write(REG_BAR_SELECT, bar)
            word = await self.registers.read(REG_BAR_STATUS)
            left_bytes = await self.registers.read(REG_BAR_BYTES)
            state = model.barriers[bar]
            got = (word & 1, (word >> 1) & 1, word >> 16, left_bytes)
            want = (state.phase, int(state.initialized), state.arrivals_left, state.bytes_left)
            if got != want:
                problems.append(f"barrier {bar} (phase, init, arrivals, bytes) {got}, "
                                f"model {want}")

        if compare_memory:
            await self.wait_axi_quiet()
            self.checker.check_complete()
            problems += self.errors
            differences = model.memory.compare(self.memory, limit=1 << 20)
            ranges = []
            for address, want, got in differences:
                if ranges and ranges[-1][1] == address:
                    ranges[-1][1] = address + 1
                else:
                    ranges.append([address, address + 1, want, got])
            if differences:
                problems.append(f"memory: {len(differences)} bytes differ in {len(ranges)} ranges")
            for low, high, want, got in ranges[:12]:
                problems.append(f"memory {low:#x}..{high:#x}: first byte model {want:#04x}, "
                                f"seen {got:#04x}")
        cover_points.report(self.log, f"coverage_{self.seed}.yml")
        if problems:
            self.dump_case(problems)
            raise CheckFailure("\n".join(problems[:20]))

    def dump_case(self, problems):
        """Write the accepted stream and the mismatches, to hand a failure back as a case."""
        lines = [f"# seed {self.seed}"]
        for (queue, seq), command in sorted(self.model.commands.items()):
            lines.append(f"{cm.QUEUE_NAMES[queue]:5} {seq:3} {command.encode():064x}  {command}")
        lines += ["# expected versus seen"] + [f"# {problem}" for problem in problems]
        with open(f"case_seed{self.seed}.txt", "w") as handle:
            handle.write("\n".join(lines) + "\n")

    async def run_stream(self, stream, barriers=(), timeout_cycles=200000, settle=False):
        """Send a stream, wait for every retirement and compare with the model."""
        try:
            await with_timeout(self._run_stream(stream, barriers, settle),
                               timeout_cycles * CLOCK_NS, "ns")
        except SimTimeoutError:
            seen = await with_timeout(self.retired(), 1000 * CLOCK_NS, "ns")
            status = await with_timeout(self.registers.read(REG_QSTATUS), 1000 * CLOCK_NS, "ns")
            problem = (f"no completion within {timeout_cycles} cycles: RETIRED {seen}, "
                       f"model {self.model.retired_counts()}, QSTATUS {status:#08x}")
            self.dump_case([problem] + self.errors)
            raise CheckFailure(problem) from None

    async def _run_stream(self, stream, barriers, settle):
        await self.send(stream)
        if settle:
            self.model.settle()
        await self.wait_retired(self.model.retired_counts())
        await self.scoreboard(barriers)


def describe(record):
    return (f"queue {cm.QUEUE_NAMES[record.queue]} seq {record.seq} "
            f"{cm.OPCODE_NAMES.get(record.opcode, record.opcode)} "
            f"{cm.ERR_NAMES.get(record.err, record.err)} detail {record.detail:#x}")


async def watchdog(coroutine, cycles):
    """Run a test body under a cycle budget; running out fails the test."""
    return await with_timeout(coroutine, cycles * CLOCK_NS, "ns")
