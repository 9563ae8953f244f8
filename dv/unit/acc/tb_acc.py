"""cocotb tests of the accumulator memory against a dictionary model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 10
READ_LATENCY = 2


def pack_block_req(req):
    if req is None:
        return 0
    tile, row_block, col_block = req
    return 1 << 9 | tile << 8 | row_block << 5 | col_block


def pack_seg_req(req):
    if req is None:
        return 0
    tile, row, seg = req
    return 1 << 10 | tile << 9 | row << 3 | seg


def pack_write(write):
    if write is None:
        return 0
    (tile, row_block, col_block), data = write
    value = 1 << 2057 | tile << 2056 | row_block << 2053 | col_block << 2048
    for index, word in enumerate(data):
        value |= word << (32 * index)
    return value


def block_cells(tile, row_block, col_block):
    return [(tile, row_block * 8 + r, col_block * 8 + c) for r in range(8) for c in range(8)]


def seg_cells(tile, row, seg):
    return [(tile, row, seg * 32 + w) for w in range(32)]


class AccBench:
    def __init__(self, dut, rng, max_cycles):
        self.dut = dut
        self.rng = rng
        self.max_cycles = max_cycles
        self.cycle = 0
        self.model = {}
        self.held = None
        self.block_req = None
        self.seg_req = None
        self.due = {}
        self.checked_words = 0
        self.conflicts = 0
        self.held_reads = 0
        self.held_saw_write = 0
        self.same_cycle_rw = 0

    async def start(self):
        self.dut.rst_ni.value = 0
        self.idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        await self.reset(3)

    async def reset(self, cycles):
        self.dut.rst_ni.value = 0
        self.idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.held = None
        self.block_req = None
        self.seg_req = None
        self.due = {}
        self.dut.rst_ni.value = 1

    def idle(self):
        self.dut.mma_rd_req_i.value = 0
        self.dut.epi_rd_req_i.value = 0
        self.dut.mma_wr_i.value = 0

    def check(self, cond, message):
        assert cond, f"cycle {self.cycle}: {message}"

    async def step(self, block_prob, seg_prob, write_prob, same_tile_prob, write=None):
        rng = self.rng
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.check(self.cycle <= self.max_cycles, "watchdog: cycle limit reached")

        # requests are held until accepted
        if self.block_req is None and rng.random() < block_prob:
            self.block_req = (rng.randrange(2), rng.randrange(8), rng.randrange(32))
        if self.seg_req is None and rng.random() < seg_prob:
            tile = rng.randrange(2)
            if self.block_req is not None:
                same = rng.random() < same_tile_prob
                tile = self.block_req[0] if same else 1 - self.block_req[0]
            self.seg_req = (tile, rng.randrange(64), rng.randrange(8))
        if write is None and rng.random() < write_prob:
            if self.block_req is not None and rng.random() < 0.2:
                target = self.block_req
                self.same_cycle_rw += 1
            else:
                target = (rng.randrange(2), rng.randrange(8), rng.randrange(32))
            write = (target, [rng.getrandbits(32) for _ in range(64)])
        self.dut.mma_rd_req_i.value = pack_block_req(self.block_req)
        self.dut.epi_rd_req_i.value = pack_seg_req(self.seg_req)
        self.dut.mma_wr_i.value = pack_write(write)
        await Timer(1, unit="ns")
        self.sample(write)

    def sample(self, write):
        dut, cycle = self.dut, self.cycle
        ready = self.held is None
        self.check(int(dut.mma_rd_ready_o.value) == int(ready), "block read ready")
        self.check(int(dut.epi_rd_ready_o.value) == int(ready), "segment read ready")
        conflict = ready and self.block_req is not None and self.seg_req is not None \
            and self.block_req[0] == self.seg_req[0]

        # responses due this cycle
        expected = self.due.pop(cycle, {})
        block_rsp = dut.mma_rd_rsp_o.value.to_unsigned()
        seg_rsp = dut.epi_rd_rsp_o.value.to_unsigned()
        self.check(block_rsp >> 2048 == int("block" in expected), "block response valid")
        self.check(seg_rsp >> 1024 == int("seg" in expected), "segment response valid")
        for name, rsp in (("block", block_rsp), ("seg", seg_rsp)):
            for index, word in enumerate(expected.get(name, [])):
                if word is not None:
                    got = (rsp >> (32 * index)) & 0xFFFFFFFF
                    self.check(got == word, f"{name} word {index}: {got:#x} != {word:#x}")
                    self.checked_words += 1

        # reads see the memory before this cycle's write; a held segment read is
        # made in the cycle after its acceptance
        if self.held is not None:
            request, snapshot = self.held
            words = [self.model.get(c) for c in seg_cells(*request)]
            self.due.setdefault(cycle + READ_LATENCY, {})["seg"] = words
            self.held_reads += 1
            if words != snapshot:
                self.held_saw_write += 1
            self.held = None
        if self.block_req is not None and ready:
            cells = block_cells(*self.block_req)
            self.due.setdefault(cycle + READ_LATENCY, {})["block"] = \
                [self.model.get(c) for c in cells]
            self.block_req = None
        if self.seg_req is not None and ready:
            words = [self.model.get(c) for c in seg_cells(*self.seg_req)]
            if conflict:
                self.held = (self.seg_req, words)
                self.conflicts += 1
            else:
                self.due.setdefault(cycle + READ_LATENCY, {})["seg"] = words
            self.seg_req = None
        if write is not None:
            for cell, word in zip(block_cells(*write[0]), write[1]):
                self.model[cell] = word


async def fill(bench):
    """Write every block once, in random order, with reads alongside."""
    blocks = [(t, rb, cb) for t in range(2) for rb in range(8) for cb in range(32)]
    bench.rng.shuffle(blocks)
    for block in blocks:
        data = [bench.rng.getrandbits(32) for _ in range(64)]
        await bench.step(0.5, 0.5, 0.0, 0.5, write=(block, data))
    assert len(bench.model) == 2 * 64 * 256


@cocotb.test()
async def random_traffic(dut):
    """Random block reads, segment reads and block writes on both tiles."""
    bench = AccBench(dut, random.Random(21), 5000)
    await bench.start()
    await fill(bench)
    for _ in range(2000):
        await bench.step(0.7, 0.7, 0.7, 0.3)
    for _ in range(READ_LATENCY + 2):
        await bench.step(0.0, 0.0, 0.0, 0.0)
    dut._log.info("%d words checked, %d tile conflicts, %d same-cycle read and write",
                  bench.checked_words, bench.conflicts, bench.same_cycle_rw)
    assert bench.checked_words > 100000 and bench.conflicts > 100 and bench.same_cycle_rw > 50
    assert bench.held_reads == bench.conflicts


@cocotb.test()
async def same_tile_alternation(dut):
    """Both ports on one tile every cycle: each is accepted every other cycle."""
    bench = AccBench(dut, random.Random(22), 3000)
    await bench.start()
    await fill(bench)
    conflicts = bench.conflicts
    blocks_before = segs_before = 0
    accepted_blocks = accepted_segs = 0
    for _ in range(400):
        blocks_before = bench.block_req
        segs_before = bench.seg_req
        await bench.step(1.0, 1.0, 0.5, 1.0)
        accepted_blocks += bench.block_req is None and blocks_before is not None
        accepted_segs += bench.seg_req is None and segs_before is not None
    assert bench.conflicts - conflicts > 190
    assert 190 <= accepted_blocks <= 210 and 190 <= accepted_segs <= 210


@cocotb.test()
async def held_segment_read(dut):
    """Segment reads held behind block reads of their tile, with writes to the held words."""
    bench = AccBench(dut, random.Random(24), 3000)
    await bench.start()
    await fill(bench)
    rng = bench.rng
    for cycle in range(600):
        tile = (cycle // 150) % 2
        if bench.block_req is None:
            bench.block_req = (tile, rng.randrange(8), rng.randrange(32))
        if bench.seg_req is None:
            bench.seg_req = (tile, rng.randrange(64), rng.randrange(8))
        # a write over the requested segment lands in the meeting cycle, or one
        # over the held segment in the cycle of its read
        target = bench.held[0] if bench.held is not None else bench.seg_req
        write = None
        if rng.random() < 0.7:
            t, row, seg = target
            block = (t, row // 8, seg * 4 + rng.randrange(4))
            write = (block, [rng.getrandbits(32) for _ in range(64)])
        await bench.step(0.0, 0.0, 0.0, 0.0, write=write)
    bench.block_req = bench.seg_req = None
    for _ in range(READ_LATENCY + 2):
        await bench.step(0.0, 0.0, 0.0, 0.0)
    dut._log.info("%d held segment reads, %d of them saw a write of their acceptance cycle",
                  bench.held_reads, bench.held_saw_write)
    assert bench.held_reads >= 290 and bench.held_saw_write >= 100
    assert not bench.due


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads in flight: no stale response, memory kept, ports open in the second cycle."""
    bench = AccBench(dut, random.Random(23), 3000)
    await bench.start()
    await fill(bench)
    for _ in range(50):
        await bench.step(0.8, 0.8, 0.5, 0.5)
    await bench.reset(2)
    checked = bench.checked_words
    await bench.step(1.0, 1.0, 0.0, 1.0)
    for _ in range(200):
        await bench.step(0.8, 0.8, 0.5, 0.5)
    assert bench.checked_words > checked


@cocotb.test()
async def reset_holds_requests(dut):
    """Requests on both ports during reset and in the first cycle after it are not taken."""
    bench = AccBench(dut, random.Random(25), 3000)
    await bench.start()
    await fill(bench)
    rng = bench.rng
    for round_index in range(8):
        for _ in range(20):
            await bench.step(0.8, 0.8, 0.5, 0.5)
        same_tile = round_index % 2 == 0
        block = (rng.randrange(2), rng.randrange(8), rng.randrange(32))
        tile = block[0] if same_tile else 1 - block[0]
        seg = (tile, rng.randrange(64), rng.randrange(8))

        # reset cycles, then the first cycle after reset, all with both requests up
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.mma_wr_i.value = 0
        dut.mma_rd_req_i.value = pack_block_req(block)
        dut.epi_rd_req_i.value = pack_seg_req(seg)
        for cycle in range(4):
            await FallingEdge(dut.clk_i)
            if cycle == 3:
                dut.rst_ni.value = 1
            await Timer(1, unit="ns")
            phase = "after reset" if cycle == 3 else "in reset"
            bench.check(int(dut.mma_rd_ready_o.value) == 0, f"block read ready {phase}")
            bench.check(int(dut.epi_rd_ready_o.value) == 0, f"segment read ready {phase}")
            bench.check(dut.mma_rd_rsp_o.value.to_unsigned() >> 2048 == 0,
                        f"block response {phase}")
            bench.check(dut.epi_rd_rsp_o.value.to_unsigned() >> 1024 == 0,
                        f"segment response {phase}")

        # the same requests are taken from the second cycle and answered once
        bench.held = None
        bench.due = {}
        bench.block_req = block
        bench.seg_req = seg
        await bench.step(0.0, 0.0, 0.0, 0.0)
        bench.check(bench.block_req is None and bench.seg_req is None,
                    "requests not taken in the second cycle after reset")
        for _ in range(READ_LATENCY + 2):
            await bench.step(0.0, 0.0, 0.0, 0.0)
        assert not bench.due
    assert bench.checked_words > 8 * 64
