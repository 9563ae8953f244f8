from dataclasses import dataclass

from cocotb.triggers import RisingEdge
from pyuvm import uvm_agent, uvm_analysis_port, uvm_component, uvm_monitor

from axi_checker import AR_FIELDS, AW_FIELDS
from axi_memory import AxiMemory
from edges import ResetEdges

VALIDS = ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid")


@dataclass
class AxiEvent:
    """One handshake or presentation on the manager port, in the order the monitor saw it.

    kind is ar, aw (payload holds the channel's fields), w_presented (the first edge a W
    beat is valid), w (strobe, last), r_last (rid) or b (bid).
    """
    kind: str
    payload: object
    cycle: int


# MONITOR
class AxiMonitor(uvm_monitor):
    """Samples the manager port at every edge: VALID and payload held until READY, nothing
    valid in reset or just after it, and each handshake published in channel order."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def connect_phase(self):
        self.env = self.cdb_get("env")
        self.dut = self.env.dut

    async def run_phase(self):
        dut = self.dut
        env = self.env
        edges = ResetEdges()
        held = {}
        while True:
            await RisingEdge(dut.clk)
            cycle = env.clock_cycle()
            if not edges.sample(int(dut.rst_n.value)):
                held.clear()
                # Flops with an asynchronous reset keep their random initial state until
                # the first edge in reset, so the check starts at the second.
                if edges.low >= 2:
                    for name in VALIDS:
                        if int(getattr(dut, name).value):
                            env.fail(f"{name} high in reset")
                continue
            if edges.early:
                for name in VALIDS:
                    if int(getattr(dut, name).value):
                        env.fail(f"{name} high at edge {edges.high} after reset release")

            for channel, names in (("ar", AR_FIELDS), ("aw", AW_FIELDS)):
                upper = channel.upper()
                valid = int(getattr(dut, f"m_axi_{channel}valid").value)
                ready = int(getattr(dut, f"m_axi_{channel}ready").value)
                if not valid:
                    if channel in held:
                        env.fail(f"{upper}VALID dropped before {upper}READY")
                        del held[channel]
                    continue
                payload = {name: int(getattr(dut, f"m_axi_{name}").value) for name in names}
                if channel in held and held[channel] != payload:
                    env.fail(f"{upper} payload changed while waiting: {held[channel]} -> "
                             f"{payload}")
                if ready:
                    held.pop(channel, None)
                    self.ap.write(AxiEvent(channel, payload, cycle))
                else:
                    held[channel] = payload

            if int(dut.m_axi_wvalid.value):
                beat = (int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value),
                        int(dut.m_axi_wdata.value))
                if "w" not in held:
                    self.ap.write(AxiEvent("w_presented", beat, cycle))
                elif held["w"] != beat:
                    env.fail("W data, strobe or last changed while waiting for WREADY")
                if int(dut.m_axi_wready.value):
                    held.pop("w", None)
                    self.ap.write(AxiEvent("w", beat[:2], cycle))
                else:
                    held["w"] = beat
            elif "w" in held:
                env.fail("WVALID dropped before WREADY")
                del held["w"]

            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(
                    dut.m_axi_rlast.value):
                self.ap.write(AxiEvent("r_last", int(dut.m_axi_rid.value), cycle))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.ap.write(AxiEvent("b", int(dut.m_axi_bid.value), cycle))


# RESPONDER
class AxiResponder(uvm_component):
    """The memory subordinate: serves reads and commits writes once per edge."""

    def connect_phase(self):
        env = self.cdb_get("env")
        self.env = env
        self.memory = AxiMemory(env.dut, env.memory, env.faults, env.timing, env.rng)

    async def run_phase(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value):
                self.memory.tick(self.env.clock_cycle())


# AGENT
class AxiAgent(uvm_agent):
    """Passive monitor of the manager port, with the memory that answers it."""

    def build_phase(self):
        super().build_phase()
        self.monitor = AxiMonitor("monitor", self)
        self.responder = AxiResponder("responder", self)
