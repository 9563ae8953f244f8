"""Random fair traffic through the LOAD progress harness. The harness checks the bound, and
its assumptions check the driver."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CYCLES = 40_000


@cocotb.test()
async def progress_random(dut):
    dut.clk_i.value = 0
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 5)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, CYCLES)
    await RisingEdge(dut.clk_i)

    dones = int(dut.done_count_o.value)
    errors = int(dut.error_count_o.value)
    aborts = int(dut.abort_count_o.value)
    fills = int(dut.fill_count_o.value)
    longest = int(dut.max_wait_o.value)
    dut._log.info(f"{dones} LOADs done, {errors} with an AXI error, {aborts} aborts, "
                  f"{fills} fill writes, longest head wait {longest + 1} cycles")
    assert dones > 2000, "too few LOADs completed for the run to show the bound"
    assert errors > 20 and aborts > 20 and fills > 1000, "traffic missed errors, aborts or fill"
