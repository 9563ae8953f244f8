"""cocotb tests of the RAM wrappers' behavioural models."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CYCLES = 3000


async def watchdog(dut, cycles):
    """Fail the test if it is still running after the given number of cycles."""
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"cycle watchdog expired after {cycles} cycles")


async def start(dut):
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, CYCLES + 10))
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def single_port(dut):
    """ywm_ram_1p: read data the cycle after a read request, writes land at the edge."""
    words, width = int(dut.Words.value), int(dut.Width.value)
    rng = random.Random(words * width)
    dut.req_i.value = 0
    await start(dut)
    model = {}
    expect = None
    for cycle in range(CYCLES):
        req = rng.random() < 0.8
        write = rng.random() < (0.7 if cycle < words else 0.3)
        addr = rng.randrange(words)
        data = rng.getrandbits(width)
        dut.req_i.value = req
        dut.we_i.value = write
        dut.addr_i.value = addr
        dut.wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if expect is not None:
            assert int(dut.rdata_o.value) == expect, f"cycle {cycle}: read data"
        expect = None
        if req and write:
            model[addr] = data
        elif req and addr in model:
            expect = model[addr]
        await RisingEdge(dut.clk_i)


@cocotb.test()
async def one_read_one_write(dut):
    """ywm_ram_1r1w: a read of the word written in the same cycle returns the old value."""
    words, width = int(dut.Words.value), int(dut.Width.value)
    rng = random.Random(words + width)
    dut.re_i.value = 0
    dut.we_i.value = 0
    await start(dut)
    model = {}
    expect = None
    same_address = 0
    for cycle in range(CYCLES):
        read = rng.random() < 0.7
        write = rng.random() < 0.6
        waddr = rng.randrange(words)
        raddr = waddr if rng.random() < 0.3 else rng.randrange(words)
        data = rng.getrandbits(width)
        dut.re_i.value = read
        dut.raddr_i.value = raddr
        dut.we_i.value = write
        dut.waddr_i.value = waddr
        dut.wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if expect is not None:
            assert int(dut.rdata_o.value) == expect, f"cycle {cycle}: read data"
        expect = model.get(raddr) if read else None
        same_address += read and write and raddr == waddr and expect is not None
        if write:
            model[waddr] = data
        await RisingEdge(dut.clk_i)
    assert same_address > 50
