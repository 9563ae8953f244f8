"""cocotb test of the FIFO against a Python queue."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

MAX_CYCLES = 6000


async def watchdog(dut, cycles):
    """Fail the test if it is still running after the given number of cycles."""
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"cycle watchdog expired after {cycles} cycles")


@cocotb.test()
async def random_flow(dut):
    """Random valid, ready and flush against a queue model, from reset to full and back."""
    depth = int(dut.Depth.value)
    width = int(dut.Width.value)
    rng = random.Random(depth)
    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    dut.flush_i.value = 0
    dut.in_data_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    cocotb.start_soon(watchdog(dut, MAX_CYCLES))
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    model = deque()
    pushed = popped = 0
    seen_full = False
    held = None
    phases = [(0.9, 0.2), (0.2, 0.9), (0.6, 0.6), (1.0, 1.0)]
    for cycle in range(MAX_CYCLES - 100):
        in_rate, out_rate = phases[(cycle // 500) % len(phases)]
        if held is None and rng.random() < in_rate:
            held = rng.getrandbits(width)
        dut.in_valid_i.value = held is not None
        dut.in_data_i.value = held if held is not None else 0
        dut.out_ready_i.value = rng.random() < out_rate
        flush = rng.random() < 0.002
        dut.flush_i.value = flush
        await FallingEdge(dut.clk_i)

        assert int(dut.count_o.value) == len(model), f"cycle {cycle}: count"
        assert bool(dut.in_ready_o.value) == (len(model) < depth), f"cycle {cycle}: in_ready"
        assert bool(dut.out_valid_o.value) == bool(model), f"cycle {cycle}: out_valid"
        if model:
            assert int(dut.out_data_o.value) == model[0], f"cycle {cycle}: out_data"
        seen_full |= len(model) == depth
        pop = bool(model) and bool(dut.out_ready_i.value)
        push = held is not None and len(model) < depth
        if pop:
            model.popleft()
            popped += 1
        if push:
            model.append(held)
            pushed += 1
            held = None
        if flush:
            model.clear()
        await RisingEdge(dut.clk_i)
    assert seen_full and pushed > 1000 and popped > 1000
