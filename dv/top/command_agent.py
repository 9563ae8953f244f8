from dataclasses import dataclass

from cocotb.triggers import RisingEdge
from pyuvm import (uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer)

import cover_points
from edges import ResetEdges
from model import commands as cm


@dataclass
class Sync:
    """Stream marker: everything before it is accepted before anything after it is offered."""
    idle: bool = False  # also wait until every accepted command has retired


@dataclass
class Accepted:
    """A command seen entering the command port."""
    queue: int
    seq: int
    cycle: int
    command: object


# ITEMS AND SEQUENCES
class StreamItem(uvm_sequence_item):
    """A run of commands and Sync markers for the vector core to offer."""

    def __init__(self, name, stream):
        super().__init__(name)
        self.stream = list(stream)


class CommandStreamSequence(uvm_sequence):
    """Hands one command stream to the vector core and returns once every command is in."""

    def __init__(self, name, stream):
        super().__init__(name)
        self.stream = stream

    async def body(self):
        item = StreamItem("stream", self.stream)
        await self.start_item(item)
        await self.finish_item(item)


# DRIVER
class VectorCoreDriver(uvm_driver):
    """Offers each stream on the command port, the oldest command whose queue has room first.

    The vector core keeps one head per queue, so a full queue never blocks the other two.
    A Sync marker holds back everything after it until everything before it is accepted.
    Where the environment sets command_gaps, a cycle it marks offers nothing new, which
    puts random gaps between commands. Where it sets ignore_free_counts, the vector core
    offers every command in stream order, so a command for a full queue is held at the
    port until its queue has room. A reset ends the stream, and commands not yet accepted
    are dropped.
    """

    def connect_phase(self):
        self.env = self.cdb_get("env")
        self.dut = self.env.dut

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            await self.offer(item.stream)
            self.seq_item_port.item_done()

    async def offer(self, stream):
        dut = self.dut
        pending = list(stream)
        recent = [0, 0, 0]
        current = None
        while pending or current is not None:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                # the vector core loses the rest of its stream in a reset
                dut.cmd_valid.value = 0
                return
            accepted_now = [0, 0, 0]
            if current is not None and int(dut.cmd_ready.value):
                accepted_now[current.queue()] += 1
                self.env.accepted_at[id(current)] = self.env.cycle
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
            gaps = self.env.command_gaps
            if gaps is not None and next(gaps):
                dut.cmd_valid.value = 0
                continue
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
                        await self.env.wait_retired()
                    return await self._choose(pending, free, recent)
                return None
            if self.env.ignore_free_counts:
                return item
            queue = item.queue()
            if queue in seen:
                continue
            seen.add(queue)
            if free[queue] - recent[queue] > 0:
                return item
        return None


# MONITOR
class CommandMonitor(uvm_monitor):
    """Publishes every command accepted on the command port, numbered within its queue."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def connect_phase(self):
        self.env = self.cdb_get("env")
        self.dut = self.env.dut

    async def run_phase(self):
        dut = self.dut
        edges = ResetEdges()
        counts = [0, 0, 0]
        while True:
            await RisingEdge(dut.clk)
            if not edges.sample(int(dut.rst_n.value)):
                counts = [0, 0, 0]
                continue
            if edges.early and int(dut.cmd_ready.value):
                self.env.fail(f"cmd_ready high at edge {edges.high} after reset release")
            for queue, free in enumerate((dut.cmd_free_load, dut.cmd_free_mma,
                                          dut.cmd_free_store)):
                if not edges.early and int(free.value) == 0:
                    cover_points.sample_queue_full(queue)
            if int(dut.cmd_valid.value) and int(dut.cmd_ready.value):
                command = cm.decode(int(dut.cmd_data.value))
                queue = command.queue()
                self.ap.write(Accepted(queue, counts[queue], self.env.clock_cycle(), command))
                counts[queue] += 1


# AGENT
class CommandAgent(uvm_agent):
    def build_phase(self):
        super().build_phase()
        self.monitor = CommandMonitor("monitor", self)
        if self.active():
            self.sequencer = uvm_sequencer("sequencer", self)
            self.driver = VectorCoreDriver("driver", self)

    def connect_phase(self):
        if self.active():
            self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
