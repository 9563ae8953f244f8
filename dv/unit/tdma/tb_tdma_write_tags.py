"""Random overlapping write bursts through the Store ordering harness. The harness checks the
order, and its assumptions check the driver."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CYCLES = 40_000


@cocotb.test()
async def write_order_random(dut):
    dut.clk_i.value = 0
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 5)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, CYCLES)
    await RisingEdge(dut.clk_i)

    aws = int(dut.aw_count_o.value)
    top = int(dut.top_count_o.value)
    held = int(dut.held_count_o.value)
    released = int(dut.top_release_count_o.value)
    touching = int(dut.touch_count_o.value)
    responses = int(dut.b_count_o.value)
    dut._log.info(f"{aws} AWs, {top} ending at 2^40, {released} of them held behind one that "
                  f"does, {touching} next to an open burst, {held} cycles held on an overlap, "
                  f"{responses} B responses")
    assert aws > 5000 and responses > 5000, "too few bursts for the run to show the order"
    assert top > 800 and released > 300, "too few bursts at the top of the address space"
    assert touching > 600 and held > 3000, "too few adjacent or overlapping bursts"
