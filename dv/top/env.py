import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge, SimTimeoutError, with_timeout
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_root

import cover_points
import registers as regs
from axi_memory import MemoryTiming, pause_pattern  # noqa: F401
from command_agent import CommandStreamSequence, Sync  # noqa: F401
from edges import RESET_SYNC_EDGES
from model import commands as cm
from model.engine import QUEUE_DEPTH, AxiFaults, Engine, GlobalMemory, address_ranges, box_rows
from registers import Registers
from scoreboard import CheckFailure, describe  # noqa: F401
from top_env import TopTest

CLOCK_NS = 10

# the register map under its former names
REG_ID = regs.ID
REG_VERSION = regs.VERSION
REG_BUILD = regs.BUILD
REG_QSTATUS = regs.QSTATUS
REG_FREE = regs.FREE
REG_RETIRED0 = regs.RETIRED0
REG_POINTERS0 = regs.POINTERS0
REG_WDOG_LIMIT0 = regs.WDOG_LIMIT0
REG_HALT_CLEAR = regs.HALT_CLEAR
REG_IRQ_ENABLE = regs.IRQ_ENABLE
REG_IRQ_STATUS = regs.IRQ_STATUS
REG_ERR_STATUS = regs.ERR_STATUS
REG_ERR_DATA0 = regs.ERR_DATA0
REG_ERR_DATA1 = regs.ERR_DATA1
REG_ERR_DATA2 = regs.ERR_DATA2
REG_ERR_DATA3 = regs.ERR_DATA3
REG_ERR_POP = regs.ERR_POP
REG_BAR_SELECT = regs.BAR_SELECT
REG_BAR_STATUS = regs.BAR_STATUS
REG_BAR_BYTES = regs.BAR_BYTES
REG_BAR_PHASES = regs.BAR_PHASES
REG_BAR_RELOAD = regs.BAR_RELOAD
REG_BAR_RELOAD_BYTES = regs.BAR_RELOAD_BYTES
ID_VALUE = regs.ID_VALUE


class SampledEngine(Engine):
    """The reference model, sampling the cover points of each command and fault as it runs it.

    The metadata of a sparse MMA is read when the model executes the MMA, because a later
    LOAD may overwrite it before the end of the stream. The start address of every box row
    is kept for the burst cover points, and the address of every absolute maximum that a
    STORE_ACC writes for the box checker.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.row_starts = {}  # (queue, seq) -> start addresses of the in-bounds box rows
        self.row_spans = {}  # (queue, seq) -> sorted (low, high) bytes of each in-bounds box row
        self.amax_addresses = {}  # (queue, seq) -> address of the amax word of a STORE_ACC

    def _execute(self, queue, seq, command):
        result = super()._execute(queue, seq, command)
        rows = self._record_rows(queue, seq, command)
        if rows is not None:
            self.row_starts[(queue, seq)] = sorted(low for low, _ in rows)
        cover_points.sample_execution(self, command, result)
        return result

    def _undefine_effects(self, queue, seq, command):
        super()._undefine_effects(queue, seq, command)
        # A cancelled STORE_ACC may have bursts in flight, whose written bytes the AW hold
        # check needs, because its beats can carry the next row's bytes with strobes low.
        if command.opcode == cm.OP_STORE_ACC and self._validate(queue, command)[0] == cm.ERR_NONE:
            self._record_rows(queue, seq, command)

    def _record_rows(self, queue, seq, command):
        """Keep the row spans and the amax address of a LOAD, STORE or STORE_ACC, and return
        its in-bounds rows."""
        if command.opcode not in (cm.OP_LOAD, cm.OP_STORE, cm.OP_STORE_ACC):
            return None
        table = self.tables[0 if queue == cm.Q_LOAD else 1]
        size = command.size if command.opcode != cm.OP_STORE_ACC else [command.n, 64, 1, 1]
        entry = table[command.tensor]
        rows = [(address, address + (hi - lo) * entry.esize_bytes)
                for _, (lo, hi), address in box_rows(entry, command.start, size)
                if address is not None]
        self.row_spans[(queue, seq)] = sorted(
            piece for low, high in rows for piece in address_ranges(low, high))
        if command.opcode == cm.OP_STORE_ACC and command.amax_en:
            for _, _, address in box_rows(self.tables[1][command.amax_tensor],
                                          command.amax_start, [1, 1, 1, 1]):
                if address is not None:
                    self.amax_addresses[(queue, seq)] = address
        return rows

    def _fault(self, queue, seq, command, err, detail, choices=()):
        super()._fault(queue, seq, command, err, detail, choices)
        cover_points.sample_fault(queue, err)
        cover_points.sample_error_log(self.error_overflow)


class Env:
    """The top-level environment as a test body sees it.

    start() runs TopTest, whose pyuvm environment holds the command, APB and AXI agents
    and the scoreboard. The methods here reach into that tree, so a test reads as a
    sequence of stream, register and check steps.
    """

    def __init__(self, dut, seed=1, timing=None, features=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seed = seed
        self.errors = []
        self.features = features or {}
        self.initial = GlobalMemory()
        self.memory = GlobalMemory()
        self.model = None
        self.accepted = [0, 0, 0]
        self.accept_cycles = []
        self.accepted_at = {}  # id(command) -> acceptance cycle
        self.log = logging.getLogger("cocotb.env")
        self.timing = timing or MemoryTiming()
        self.command_gaps = None  # endless bools, True where the vector core idles a cycle
        self.ignore_free_counts = False  # offer in stream order, holding a command at the port
        self.faults = None
        self.tree = None
        self.axi = None
        self.checker = None
        self.registers = None
        self.last_b_cycle = 0
        self.first_accept_cycle = None
        self.finished = Event()
        self._attached = Event()

    # SETUP
    async def start(self, faults=None):
        """Clock, the pyuvm environment and reset."""
        dut = self.dut
        self.faults = faults or AxiFaults()
        dut.cmd_valid.value = 0
        dut.cmd_data.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        # the configuration database outlives a test, so an earlier test's entry is cleared
        ConfigDB().clear()
        ConfigDB().set(None, "*", "env", self)
        cocotb.start_soon(uvm_root().run_test(TopTest, keep_set={ConfigDB}))
        await self._attached.wait()
        for _ in range(5):
            await RisingEdge(dut.clk)
        await self.release_reset()

    def attach(self, tree):
        """Called by TopTest once its components are built and connected."""
        self.tree = tree
        self.axi = tree.axi.responder.memory
        self.checker = tree.scoreboard.checker
        self.registers = Registers(tree.apb)
        self._attached.set()

    @property
    def cycle(self):
        return self.clock_cycle()

    @staticmethod
    def clock_cycle():
        return int(get_sim_time("ns")) // CLOCK_NS

    async def release_reset(self):
        self.dut.rst_n.value = 1
        for _ in range(RESET_SYNC_EDGES + 1):
            await RisingEdge(self.dut.clk)

    async def reset(self, cycles=4):
        """Assert rst_n for the block and its memory subordinate together."""
        dut = self.dut
        cover_points.sample_reset(bool(self.checker.reads_out),
                                  bool(self.checker.writes_out or self.checker.aw_order),
                                  int(dut.cmd_free_mma.value) < QUEUE_DEPTH)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.axi.reset_state()
        self.checker.reset_state()
        for _ in range(cycles):
            await RisingEdge(dut.clk)

    def new_model(self, memory=None):
        self.model = SampledEngine(memory=memory if memory is not None else self.initial.copy(),
                                   faults=self.faults, **self.features)
        self.accepted = [0, 0, 0]
        return self.model

    def fail(self, message):
        self.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(f"cycle {self.cycle}: {message}")

    def check(self):
        if self.errors:
            raise CheckFailure("; ".join(self.errors[:5]))

    # VECTOR CORE
    async def send(self, stream, model_ahead=True):
        """Offer a stream to the command port through the command agent.

        The model takes the stream first so that the box checker knows every footprint.
        """
        items = list(stream)
        if self.model is None:
            self.new_model()
        if model_ahead:
            for item in items:
                if not isinstance(item, Sync):
                    self.model_submit(item)
        await CommandStreamSequence("stream", items).start(self.tree.command.sequencer)

    def model_submit(self, command):
        self.model.submit(command)
        self.model.run()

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
        # The model takes each stream before the port does, so a command offered before this
        # read is already in the model and keeps its uncertain outcome.
        if self.model is not None:
            self.model.halt_seen(queue)

    # SCOREBOARD
    async def read_error_log(self):
        return await self.tree.scoreboard.read_error_log()

    async def scoreboard(self, barriers=(), compare_memory=True):
        """Compare retirements, the error log, barriers, halts and memory with the model."""
        await self.tree.scoreboard.compare(barriers, compare_memory)

    def dump_case(self, problems):
        self.tree.scoreboard.dump_case(problems)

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


async def watchdog(coroutine, cycles):
    """Run a test body under a cycle budget; running out fails the test."""
    return await with_timeout(coroutine, cycles * CLOCK_NS, "ns")
