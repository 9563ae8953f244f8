import logging
from dataclasses import dataclass

from cocotb.triggers import RisingEdge
from cocotbext.apb import ApbBus, ApbHost
from pyuvm import (uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer)

from edges import ResetEdges


@dataclass
class Access:
    """A completed APB transfer as seen on the bus."""
    address: int
    write: bool
    data: int
    error: bool
    cycle: int


# ITEMS AND SEQUENCES
class RegisterItem(uvm_sequence_item):
    def __init__(self, name, address, write=False, value=0, error_expected=False):
        super().__init__(name)
        self.address = address
        self.write = write
        self.value = value
        self.error_expected = error_expected
        self.result = None


class RegisterSequence(uvm_sequence):
    """One register read or write; a read leaves its value in result."""

    def __init__(self, name, address, write=False, value=0, error_expected=False):
        super().__init__(name)
        self.item = RegisterItem("access", address, write, value, error_expected)

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)

    @property
    def result(self):
        return self.item.result


# DRIVER
class ApbDriver(uvm_driver):
    """Runs register items through the cocotbext-apb host."""

    def connect_phase(self):
        dut = self.cdb_get("env").dut
        bus = ApbBus.from_prefix(dut, "s_apb")
        self.host = ApbHost(bus, dut.clk, timeout_max=100000, seednum=1)
        self.host.log.setLevel(logging.WARNING)
        self.host.return_int = True

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.write:
                await self.host.write(item.address, item.value,
                                      error_expected=item.error_expected)
            else:
                item.result = int(await self.host.read(item.address,
                                                       error_expected=item.error_expected))
            self.seq_item_port.item_done()


# MONITOR
class ApbMonitor(uvm_monitor):
    """Publishes every completed transfer and checks that PREADY stays low out of reset."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def connect_phase(self):
        self.env = self.cdb_get("env")
        self.dut = self.env.dut

    async def run_phase(self):
        dut = self.dut
        edges = ResetEdges()
        while True:
            await RisingEdge(dut.clk)
            if not edges.sample(int(dut.rst_n.value)) or not int(dut.s_apb_pready.value):
                continue
            if edges.early:
                self.env.fail(f"s_apb_pready high at edge {edges.high} after reset release")
            if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value):
                write = bool(int(dut.s_apb_pwrite.value))
                data = dut.s_apb_pwdata.value if write else dut.s_apb_prdata.value
                self.ap.write(Access(int(dut.s_apb_paddr.value), write,
                                     int(data) if data.is_resolvable else 0,
                                     bool(int(dut.s_apb_pslverr.value)),
                                     self.env.clock_cycle()))


# AGENT
class ApbAgent(uvm_agent):
    def build_phase(self):
        super().build_phase()
        self.monitor = ApbMonitor("monitor", self)
        if self.active():
            self.sequencer = uvm_sequencer("sequencer", self)
            self.driver = ApbDriver("driver", self)

    def connect_phase(self):
        if self.active():
            self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
