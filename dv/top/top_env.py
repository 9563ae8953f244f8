from pyuvm import uvm_env, uvm_test

from apb_agent import ApbAgent
from axi_agent import AxiAgent
from command_agent import CommandAgent
from scoreboard import Scoreboard


class TopEnv(uvm_env):
    """Agents on the command, APB and AXI ports, and the scoreboard their monitors feed."""

    def build_phase(self):
        self.command = CommandAgent("command", self)
        self.apb = ApbAgent("apb", self)
        self.axi = AxiAgent("axi", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.command.monitor.ap.connect(self.scoreboard.commands.analysis_export)
        self.axi.monitor.ap.connect(self.scoreboard.axi.analysis_export)
        self.apb.monitor.ap.connect(self.scoreboard.apb.analysis_export)


class TopTest(uvm_test):
    """Builds the environment and keeps it running while a cocotb test body drives it.

    The body (a test of tb_top.py and the other top-level test modules) acts as the
    virtual sequence. It reaches the components through Env, which starts this test.
    """

    def build_phase(self):
        self.env = TopEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        facade = self.cdb_get("env")
        facade.attach(self.env)
        await facade.finished.wait()
        self.drop_objection()
