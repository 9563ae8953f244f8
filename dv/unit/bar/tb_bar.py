"""Barrier unit against a sequential Python model of the barrier rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

NUM_BARRIERS = 32
NUM_QUEUES = 3

ERR_NONE = 0
ERR_BAR_UNINIT = 13
ERR_BAR_COUNT = 14
ERR_BAR_BYTES = 15


class Barrier:
    def __init__(self):
        self.phase = 0
        self.initialized = 0
        self.arrivals_left = 0
        self.bytes_left = 0
        self.arrivals_reload = 0
        self.bytes_reload = 0


class BarrierModel:
    """Barrier rules: INIT first, then arrivals in load, MMA, store order."""

    def __init__(self):
        self.bars = [Barrier() for _ in range(NUM_BARRIERS)]
        self.answers = [ERR_NONE] * NUM_QUEUES  # last cycle's, as the outputs show them

    def step(self, init, arrivals):
        if init is not None:
            bar, count, nbytes = init
            b = self.bars[bar]
            b.phase, b.initialized = 0, 1
            b.arrivals_left = b.arrivals_reload = count
            b.bytes_left = b.bytes_reload = nbytes
        errors = []
        for arrival in arrivals:
            if arrival is None:
                errors.append(ERR_NONE)
                continue
            bar, nbytes = arrival
            b = self.bars[bar]
            if not b.initialized:
                errors.append(ERR_BAR_UNINIT)
            elif b.arrivals_left == 0:
                errors.append(ERR_BAR_COUNT)
            elif nbytes > b.bytes_left:
                errors.append(ERR_BAR_BYTES)
            else:
                errors.append(ERR_NONE)
                b.arrivals_left -= 1
                b.bytes_left -= nbytes
                if b.arrivals_left == 0 and b.bytes_left == 0:
                    b.phase ^= 1
                    b.arrivals_left = b.arrivals_reload
                    b.bytes_left = b.bytes_reload
        return errors

    def phases(self):
        return sum(b.phase << i for i, b in enumerate(self.bars))


def pack_init(init):
    if init is None:
        return 0
    bar, count, nbytes = init
    return (1 << 53) | (bar << 48) | (count << 32) | nbytes


def pack_arrivals(arrivals):
    value = 0
    for k, arrival in enumerate(arrivals):
        if arrival is not None:
            bar, nbytes = arrival
            value |= ((1 << 37) | (bar << 32) | nbytes) << (38 * k)
    return value


def unpack_status(value):
    return {
        "phase": (value >> 97) & 1,
        "initialized": (value >> 96) & 1,
        "arrivals_left": (value >> 80) & 0xFFFF,
        "bytes_left": (value >> 48) & 0xFFFFFFFF,
        "arrivals_reload": (value >> 32) & 0xFFFF,
        "bytes_reload": value & 0xFFFFFFFF,
    }


async def reset(dut):
    dut.init_i.value = 0
    dut.arrive_i.value = 0
    dut.select_i.value = 0
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def drive_and_check(dut, model, init, arrivals, select):
    """Drive one cycle, then compare the registered answers and the state after the edge."""
    dut.init_i.value = pack_init(init)
    dut.arrive_i.value = pack_arrivals(arrivals)
    dut.select_i.value = select
    await Timer(1, unit="ns")
    # the answers are registered, so the outputs still hold the previous cycle's
    previous = [(int(dut.arrive_err_o.value) >> (5 * k)) & 0x1F for k in range(NUM_QUEUES)]
    assert previous == model.answers, f"answers {previous} changed before the edge"
    expected = model.step(init, arrivals)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    got = [(int(dut.arrive_err_o.value) >> (5 * k)) & 0x1F for k in range(NUM_QUEUES)]
    assert got == expected, f"errors {got} != {expected} for init {init} arrivals {arrivals}"
    model.answers = expected
    assert int(dut.phase_o.value) == model.phases(), (
        f"phases {int(dut.phase_o.value):#010x} != {model.phases():#010x}")
    status = unpack_status(int(dut.status_o.value))
    b = model.bars[select]
    assert status == {
        "phase": b.phase,
        "initialized": b.initialized,
        "arrivals_left": b.arrivals_left,
        "bytes_left": b.bytes_left,
        "arrivals_reload": b.arrivals_reload,
        "bytes_reload": b.bytes_reload,
    }, f"barrier {select} status {status}"
    await Timer(1, unit="ns")
    return expected


@cocotb.test(timeout_time=200, timeout_unit="us")
async def directed_rules(dut):
    """Each rule once: uninitialized, count, bytes, completion, same-cycle order."""
    model = BarrierModel()
    await reset(dut)
    await drive_and_check(dut, model, None, [(3, 0), None, None], 3)
    await drive_and_check(dut, model, (3, 2, 64), [None, None, None], 3)
    await drive_and_check(dut, model, None, [(3, 80), None, None], 3)
    await drive_and_check(dut, model, None, [(3, 64), (3, 0), None], 3)
    assert model.bars[3].phase == 1
    await drive_and_check(dut, model, None, [(3, 0), (3, 0), (3, 64)], 3)
    await drive_and_check(dut, model, (5, 1, 0), [(5, 0), (5, 0), (5, 0)], 5)
    assert model.bars[5].phase == 1
    await drive_and_check(dut, model, (5, 1, 16), [None, (5, 16), (5, 0)], 5)
    await drive_and_check(dut, model, (6, 2, 16), [None, (6, 16), (6, 0)], 6)
    await drive_and_check(dut, model, None, [(6, 0), None, None], 6)
    await drive_and_check(dut, model, None, [(6, 0), None, None], 6)
    # an INIT in the same cycle as arrivals on its barrier applies first
    await drive_and_check(dut, model, (6, 1, 32), [(6, 32), (6, 0), None], 6)
    for _ in range(4):
        await drive_and_check(dut, model, None, [None, None, None], 6)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_arrivals(dut):
    """Random INITs and same-cycle arrivals on a few barriers, with errors."""
    rng = random.Random(11)
    model = BarrierModel()
    await reset(dut)
    hot = [0, 1, 2, 31]
    completions = 0
    errors = {ERR_BAR_UNINIT: 0, ERR_BAR_COUNT: 0, ERR_BAR_BYTES: 0}
    for _ in range(6000):
        init = None
        if rng.random() < 0.06:
            bar = rng.choice(hot + [rng.randrange(NUM_BARRIERS)])
            init = (bar, rng.choice([1, 1, 2, 3, 5, 0xFFFF]), rng.choice([0, 16, 64, 1024, 0xFFFFFFFF]))
        arrivals = []
        for _ in range(NUM_QUEUES):
            if rng.random() < 0.5:
                bar = rng.choice(hot + [rng.randrange(NUM_BARRIERS)])
                left = model.bars[bar].bytes_left
                nbytes = rng.choice([0, 16, left, left, left + 16, rng.randrange(1 << 32)])
                arrivals.append((bar, nbytes & 0xFFFFFFFF))
            else:
                arrivals.append(None)
        phases_before = model.phases()
        select = rng.choice(hot + [rng.randrange(NUM_BARRIERS)])
        answers = await drive_and_check(dut, model, init, arrivals, select)
        completions += bin(phases_before ^ model.phases()).count("1")
        for answer in answers:
            if answer != ERR_NONE:
                errors[answer] += 1
    assert completions > 100, f"only {completions} phase flips"
    assert min(errors.values()) > 20, f"error mix {errors}"
