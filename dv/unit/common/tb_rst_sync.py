"""cocotb test of the reset synchronizer."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

MAX_CYCLES = 200


async def watchdog(dut, cycles):
    """Fail the test if it is still running after the given number of cycles."""
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"cycle watchdog expired after {cycles} cycles")


@cocotb.test()
async def assert_and_release(dut):
    """Reset asserts without a clock edge and releases after the stated number of edges."""
    stages = int(dut.Stages.value)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, MAX_CYCLES))
    for trial in range(4):
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        assert not dut.rst_no.value
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for edge in range(stages):
            await RisingEdge(dut.clk_i)
            await Timer(1, unit="ps")
            assert bool(dut.rst_no.value) == (edge == stages - 1), f"trial {trial} edge {edge}"
        for _ in range(trial + 1):
            await RisingEdge(dut.clk_i)
            assert dut.rst_no.value
        await Timer(300, unit="ps")
        dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        assert not dut.rst_no.value, "reset did not assert asynchronously"
