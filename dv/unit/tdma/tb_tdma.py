"""Cocotb tests of the tile DMA and raw epilogue against the reference model."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from tdma_axi import AxiMemory
from tdma_model import (ERR, Box, Tensor, TmemDesc, expect_amax, expect_load, expect_store,
                        expect_store_acc, load_req, store_req, swizzle_index, unpack_done)

MEM_BASE = 0x12_3400_0000
MEM_SIZE = 1 << 20
WATCHDOG_CYCLES = 200_000
SEED_OFFSET = int(os.environ.get("YWM_SEED_OFFSET", "0"))  # CI runs offset 0


# ENVIRONMENT
class Env:
    def __init__(self, dut, seed, model=True, cycles=WATCHDOG_CYCLES, base=MEM_BASE, **axi_args):
        self.dut = dut
        self.cycles = cycles
        seed += SEED_OFFSET
        self.rng = random.Random(seed)
        self.axi = AxiMemory(dut, base, MEM_SIZE, seed, **axi_args) if model else None
        self.load_done = []
        self.store_done = []
        self.store_done_cycle = []
        self.tmem_shadow = {}
        self.real_tmem = hasattr(dut, "g_real")
        if self.real_tmem:
            banks = dut.g_real.u_tmem.g_bank
            self.tmem_rows = [banks[b].u_ram.g_flops.mem_q for b in range(64)]

    async def start(self, stall=True):
        dut = self.dut
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        cocotb.start_soon(self._watchdog())
        for name in ("load_req_valid_i", "store_req_valid_i", "load_abort_i", "store_abort_i",
                     "load_req_i", "store_req_i", "epi_stub_i", "stub_req_ready_i",
                     "stub_beat_valid_i", "stub_beat_i"):
            getattr(dut, name).value = 0
        dut.tmem_stall_en_i.value = int(stall)
        dut.tmem_hold_wr_i.value = 0
        dut.acc_stall_en_i.value = int(stall)
        if self.axi:
            self.axi.start(cocotb.start_soon)
        await ClockCycles(dut.clk_i, 5)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        cocotb.start_soon(self._done_monitor())

    async def _watchdog(self):
        await ClockCycles(self.dut.clk_i, self.cycles)
        raise AssertionError(f"watchdog: test still running after {self.cycles} cycles")

    async def _done_monitor(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            for port, log in ((self.dut.load_done_o, self.load_done),
                              (self.dut.store_done_o, self.store_done)):
                done = unpack_done(port.value)
                if done["valid"]:
                    log.append(done)
                    if log is self.store_done and self.axi:
                        self.store_done_cycle.append(self.axi.cycle)

    async def send(self, kind, request):
        dut = self.dut
        valid = getattr(dut, f"{kind}_req_valid_i")
        ready = getattr(dut, f"{kind}_req_ready_o")
        getattr(dut, f"{kind}_req_i").value = request
        valid.value = 1
        while True:
            await RisingEdge(dut.clk_i)
            if int(ready.value):
                break
        valid.value = 0

    async def wait_done(self, kind, count, limit=100_000):
        log = getattr(self, f"{kind}_done")
        for _ in range(limit):
            if len(log) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{kind}: {len(log)} of {count} completions")

    # TILE MEMORY BACKDOOR
    def tmem_write_random(self, seed):
        rng = random.Random(seed)
        for index in range(16384):
            word = rng.getrandbits(128)
            self.tmem_handle(index).value = word
            self.tmem_shadow[index] = word

    def tmem_handle(self, index):
        """Array entry of bank row index // 64, bank index % 64."""
        if self.real_tmem:
            return self.tmem_rows[index % 64][index // 64]
        return self.dut.g_model.u_tmem.mem[index]

    def tmem_word(self, index):
        return int(self.tmem_handle(index).value)

    def tmem_byte(self, addr, mode):
        return (self.tmem_shadow[swizzle_index(addr >> 4, mode)] >> (8 * (addr & 15))) & 0xFF

    def acc_write_random(self, seed, finite=False):
        """Random acc segments; with finite, no FP32 word is an infinity or NaN."""
        rng = random.Random(seed)
        self.acc_words = {}
        for index in range(1024):
            word = rng.getrandbits(1024)
            if finite:
                for k in range(32):
                    if (word >> (32 * k + 23)) & 0xFF == 0xFF:
                        word &= ~(1 << (32 * k + 30))
            self.dut.u_acc.mem[index].value = word
            self.acc_words[index] = word

    def acc_word(self, tile, row, col):
        seg = self.acc_words[(tile * 64 + row) * 8 + col // 32]
        return (seg >> (32 * (col % 32))) & 0xFFFFFFFF

    def check_axi(self):
        errors = self.axi.errors + self.axi.overlap_errors()
        assert not errors, "\n".join(errors[:10])


# EPILOGUE STAND-IN
class EpiStub:
    """Answers each epilogue request with the raw acc rows and, when asked, the maximum word."""

    def __init__(self, env, amax_words):
        self.env = env
        self.amax_words = list(amax_words)
        self.requests = 0

    def beats(self, request):
        params = request >> 32
        amax_en = (params >> 1) & 1
        n = (((params >> 36) & 31) + 1) * 8
        col_block = (params >> 41) & 31
        tile = (params >> 46) & 1
        count = -(-n * 4 // 64)
        for row in range(64):
            words = [self.env.acc_word(tile, row, col_block * 8 + c) for c in range(n)]
            for beat in range(count):
                chunk = words[16 * beat:16 * beat + 16]
                data = sum(w << (32 * i) for i, w in enumerate(chunk))
                yield (data << 9) | (4 * len(chunk) << 2) | (int(beat == count - 1) << 1)
        if amax_en:
            yield (self.amax_words.pop(0) << 9) | (4 << 2) | (1 << 1) | 1

    async def run(self):
        dut = self.env.dut
        dut.epi_stub_i.value = 1
        dut.stub_req_ready_i.value = 1
        while True:
            await RisingEdge(dut.clk_i)
            if not (int(dut.epi_req_valid_o.value) and int(dut.stub_req_ready_i.value)):
                continue
            request = int(dut.epi_req_o.value)
            dut.stub_req_ready_i.value = 0
            self.requests += 1
            for beat in self.beats(request):
                while self.env.rng.random() < 0.2:
                    await RisingEdge(dut.clk_i)
                dut.stub_beat_i.value = beat
                dut.stub_beat_valid_i.value = 1
                await RisingEdge(dut.clk_i)
                while not int(dut.stub_beat_ready_o.value):
                    await RisingEdge(dut.clk_i)
                dut.stub_beat_valid_i.value = 0
            dut.stub_req_ready_i.value = 1


# RANDOM BOXES
def random_tensor(rng, base, esize, contiguous=False):
    """A 4-D tensor whose rows are whole 16-byte chunks."""
    per_chunk = 16 // esize
    extent0 = per_chunk * rng.randint(1, 12 if not contiguous else 8)
    extent = [extent0, rng.randint(1, 6), rng.randint(1, 3), rng.randint(1, 2)]
    row = extent0 * esize
    stride1 = row if contiguous else row + 16 * rng.randint(0, 3)
    stride2 = stride1 * extent[1] + (0 if contiguous else 16 * rng.randint(0, 2))
    stride3 = stride2 * extent[2] + 16 * rng.randint(0, 2)
    return Tensor(base, esize, extent, [0, stride1, stride2, stride3])


def random_box(rng, tensor, whole_rows=False):
    per_chunk = 16 // tensor.esize
    if whole_rows:
        start0, size0 = 0, tensor.extent[0]
    else:
        size0 = per_chunk * rng.randint(1, 10)
        start0 = per_chunk * rng.randint(-size0 // per_chunk - 1, tensor.extent[0] // per_chunk + 1)
    start, size = [start0], [size0]
    for d in range(1, 4):
        s = rng.randint(1, 4 if d == 1 else 2)
        if whole_rows:
            start.append(0)
            size.append(min(tensor.extent[d], s) if d > 1 else tensor.extent[d])
        else:
            start.append(rng.randint(-s, tensor.extent[d]))
            size.append(s)
    return Box(start, size)


def tensor_span(tensor):
    last = [tensor.extent[d] - 1 for d in range(4)]
    return tensor.addr(last) + tensor.esize - tensor.base


def read_allowed(tensor, box):
    allowed = set()
    for _, coord in box.rows():
        for e in range(box.size[0]):
            c = [coord[0] + e] + coord[1:]
            if tensor.inside(c):
                a = tensor.addr(c)
                allowed.update(range(a, a + tensor.esize))
    return allowed


class Planner:
    """Places tensors in memory and boxes in tmem without overlap."""

    def __init__(self, rng):
        self.rng = rng
        self.mem_next = MEM_BASE + 0x40
        self.tmem_next = 0

    def tensor(self, esize, contiguous=False):
        tensor = random_tensor(self.rng, self.mem_next, esize, contiguous)
        self.mem_next += (tensor_span(tensor) + 0x7F) & ~0x3F
        self.mem_next += 16 * self.rng.randint(0, 7)
        return tensor

    def tmem(self, box, esize, compact=False, mode=None):
        chunks = box.size[0] * esize // 16
        rows = box.size[1] * box.size[2] * box.size[3]
        stride = chunks if compact else chunks + self.rng.randint(0, 2)
        if self.tmem_next + rows * stride + chunks > 16384:
            self.tmem_next = 0
        desc = TmemDesc(self.tmem_next, stride, self.rng.randint(0, 6) if mode is None else mode)
        self.tmem_next += rows * stride + chunks
        return desc


def check_tmem(env, expected):
    """expected: {(array index, byte): value} in physical terms, so swizzle aliases resolve."""
    bad = []
    for (index, byte), value in expected.items():
        got = (env.tmem_word(index) >> (8 * byte)) & 0xFF
        if got != value:
            bad.append(f"tmem word {index} byte {byte}: {got:#04x}, expected {value:#04x}")
    assert not bad, f"{len(bad)} tmem bytes wrong: " + "; ".join(bad[:8])


def physical(image, mode):
    return {(swizzle_index(a >> 4, mode), a & 15): v for a, v in image.items()}


def check_memory(env, expected, initial):
    bad = []
    base = env.axi.base
    for addr, value in expected.items():
        got = int(env.axi.mem[addr - base])
        if got != value:
            bad.append(f"{addr:#x}: {got:#04x}, expected {value:#04x}")
    changed = np.nonzero(env.axi.mem != initial)[0]
    for offset in changed:
        if base + int(offset) not in expected:
            bad.append(f"{base + int(offset):#x} written outside every box")
    assert not bad, f"{len(bad)} memory bytes wrong: " + "; ".join(bad[:8])


# LOAD TESTS
async def run_loads(env, count, esizes, contiguous_share=0.3, overlap=False):
    rng = env.rng
    plan = Planner(rng)
    env.axi.fill_random(rng.getrandbits(32))
    expected, commands = {}, []
    for slot in range(count):
        esize = rng.choice(esizes)
        contiguous = rng.random() < contiguous_share
        tensor = plan.tensor(esize, contiguous)
        box = random_box(rng, tensor, whole_rows=contiguous)
        if overlap and slot % 2 == 1:
            tmem = commands[-1][3]
            tmem = TmemDesc(tmem.base, max(tmem.stride, box.size[0] * esize // 16), tmem.swizzle)
        else:
            tmem = plan.tmem(box, esize, compact=contiguous)
        env.axi.read_allowed |= read_allowed(tensor, box)
        commands.append((slot, tensor, box, tmem))

    for slot, tensor, box, tmem in commands:
        image, nbytes = expect_load(env.axi.mem, MEM_BASE, tensor, box, tmem)
        expected.update(physical(image, tmem.swizzle))
        commands[slot] = (slot, tensor, box, tmem, nbytes)

    for slot, tensor, box, tmem, _ in commands:
        await env.send("load", load_req(slot % 32, tensor, box, tmem))
    await env.wait_done("load", count)
    await ClockCycles(env.dut.clk_i, 20)

    assert len(env.load_done) == count, "extra load completions"
    for done, (slot, _, _, _, nbytes) in zip(env.load_done, commands):
        assert done["slot"] == slot % 32, f"done for slot {done['slot']}, expected {slot % 32}"
        assert done["err"] == ERR["NONE"], f"slot {slot} error {done['err']}"
        assert done["bytes"] == nbytes, f"slot {slot} bytes {done['bytes']}, expected {nbytes}"
    try:
        check_tmem(env, expected)
    except AssertionError:
        for slot, tensor, box, tmem, _ in commands:
            env.dut._log.info(f"slot {slot}: base {tensor.base:#x} esize {tensor.esize} "
                              f"extent {tensor.extent} stride {tensor.stride} box {box.start} "
                              f"{box.size} tmem {tmem.base} {tmem.stride} {tmem.swizzle}")
        raise
    env.check_axi()
    return commands


@cocotb.test()
async def load_edges_fp16(dut):
    """FP16 4-D boxes with negative and past-the-end starts, several in flight."""
    env = Env(dut, 11)
    await env.start()
    await run_loads(env, 24, [2])


@cocotb.test()
async def load_edges_all_sizes(dut):
    """1-, 2- and 4-byte elements, merged and split rows, every swizzle mode."""
    env = Env(dut, 12)
    await env.start()
    await run_loads(env, 32, [1, 2, 4], contiguous_share=0.4)


@cocotb.test()
async def load_merged_rows(dut):
    """Contiguous tensors placed contiguously load as merged bursts."""
    env = Env(dut, 13, read_latency=(20, 60))
    await env.start()
    commands = await run_loads(env, 8, [2], contiguous_share=1.0)
    assert env.axi.max_reads_out > 1, f"only {env.axi.max_reads_out} reads in flight"
    longest_row = max(box.size[0] * tensor.esize for _, tensor, box, _, _ in commands)
    spans = [(length + 1) * 64 for _, length, size in env.axi.ar_log if size == 6]
    assert max(spans) > longest_row, "no burst spans more than one row"


@cocotb.test()
async def load_overlapping_tmem(dut):
    """A LOAD into the tmem range of an earlier LOAD in flight lands after it."""
    env = Env(dut, 14, read_latency=(5, 80))
    await env.start()
    await run_loads(env, 12, [1, 2, 4], overlap=True)


@cocotb.test()
async def load_unaligned_ends(dut):
    """Rows whose in-bounds start and end are not 64-byte aligned land exactly."""
    env = Env(dut, 15)
    await env.start()
    rng = env.rng
    env.axi.fill_random(5)
    tensor = Tensor(MEM_BASE + 0x1010, 2, [8 * 21, 5, 1, 1], [0, 16 * 23, 16 * 23 * 5, 16 * 23 * 5])
    expected, sizes = {}, []
    tmem_base = 0
    for slot, (start0, size0) in enumerate([(8, 40), (-16, 64), (8 * 17, 48), (0, 8 * 21),
                                            (24, 8)]):
        box = Box([start0, -1, 0, 0], [size0, 7, 1, 1])
        tmem = TmemDesc(tmem_base, size0 // 8 + 1, rng.randint(0, 6))
        tmem_base += 8 * (size0 // 8 + 1) + 4
        env.axi.read_allowed |= read_allowed(tensor, box)
        image, nbytes = expect_load(env.axi.mem, MEM_BASE, tensor, box, tmem)
        expected.update(physical(image, tmem.swizzle))
        sizes.append(nbytes)
        await env.send("load", load_req(slot, tensor, box, tmem))

    # With 64-chunk swizzle, the four chunks of a beat placed at 2045 or 4093 meet on one bank
    aligned = Tensor(MEM_BASE + 0x8000, 2, [64, 2, 1, 1], [0, 128, 256, 256])
    for slot, (start1, tmem) in enumerate([(0, TmemDesc(2045, 2048, 6)),
                                           (1, TmemDesc(4093, 4, 6))], start=len(sizes)):
        box = Box([0, start1, 0, 0], [32, 2, 1, 1])
        env.axi.read_allowed |= read_allowed(aligned, box)
        image, nbytes = expect_load(env.axi.mem, MEM_BASE, aligned, box, tmem)
        expected.update(physical(image, tmem.swizzle))
        sizes.append(nbytes)
        await env.send("load", load_req(slot, aligned, box, tmem))

    await env.wait_done("load", len(sizes))
    assert [d["bytes"] for d in env.load_done] == sizes
    assert all(d["err"] == 0 for d in env.load_done)
    check_tmem(env, expected)
    env.check_axi()
    if not env.real_tmem:
        assert int(dut.g_model.u_tmem.same_bank_q.value) > 0, "no beat met itself on one bank"


@cocotb.test()
async def load_error_older_intact(dut):
    """SLVERR on a read beat while an older LOAD is still receiving."""
    env = Env(dut, 16, read_latency=(10, 120))
    await env.start()
    env.axi.fill_random(6)
    older_tensor = Tensor(MEM_BASE + 0x10000, 2, [512, 32, 1, 1], [0, 1024, 1024 * 32, 1024 * 32])
    older_box = Box([0, 0, 0, 0], [512, 32, 1, 1])
    older_tmem = TmemDesc(0, 64, 3)
    bad_tensor = Tensor(MEM_BASE + 0x40000, 4, [64, 4, 1, 1], [0, 256, 1024, 1024])
    bad_box = Box([0, 0, 0, 0], [64, 4, 1, 1])
    bad_tmem = TmemDesc(4096, 16, 0)
    # The younger LOAD reads rows 2 and 3, away from the poisoned beat, so it can only be cancelled
    young_box = Box([0, 2, 0, 0], [64, 2, 1, 1])
    young_tmem = TmemDesc(6000, 16, 0)
    for tensor, box in ((older_tensor, older_box), (bad_tensor, bad_box), (bad_tensor, young_box)):
        env.axi.read_allowed |= read_allowed(tensor, box)
    poison = MEM_BASE + 0x40000 + 256 + 64
    env.axi.read_poison.add(poison)
    image, nbytes = expect_load(env.axi.mem, MEM_BASE, older_tensor, older_box, older_tmem)

    await env.send("load", load_req(3, older_tensor, older_box, older_tmem))
    await env.send("load", load_req(4, bad_tensor, bad_box, bad_tmem))
    await env.send("load", load_req(5, bad_tensor, young_box, young_tmem))
    await env.wait_done("load", 3)

    assert env.axi.poison_sent, "the faulting beat was never sent"
    cycle, others = env.axi.poison_sent[0]
    older_end = older_tensor.base + 1024 * 32
    assert any(older_tensor.base <= a < older_end for a in others), \
        f"older LOAD had no burst outstanding at cycle {cycle}"
    older, bad, young = env.load_done
    assert (older["slot"], older["err"], older["bytes"]) == (3, ERR["NONE"], nbytes)
    assert (bad["slot"], bad["err"]) == (4, ERR["AXI_SLVERR"]), bad
    assert bad["addr"] == poison & ~63, f"fault address {bad['addr']:#x}"
    assert (young["slot"], young["err"]) == (5, ERR["CANCELLED"]), young
    check_tmem(env, physical(image, older_tmem.swizzle))

    # The command unit holds abort while it retires the faulted queue
    dut.load_abort_i.value = 1
    await ClockCycles(dut.clk_i, 4)
    dut.load_abort_i.value = 0
    env.axi.read_poison.clear()
    env.load_done.clear()
    env.tmem_shadow = {}
    await run_loads(env, 4, [2])


@cocotb.test()
async def load_abort_in_flight(dut):
    """Abort while LOADs are in flight: every one reports done, later LOADs run clean."""
    env = Env(dut, 17, read_latency=(30, 90))
    await env.start()
    env.axi.fill_random(7)
    tensor = Tensor(MEM_BASE + 0x20000, 1, [1024, 16, 1, 1], [0, 1024, 16384, 16384])
    box = Box([0, 0, 0, 0], [1024, 16, 1, 1])
    env.axi.read_allowed |= read_allowed(tensor, box)
    for slot in range(3):
        await env.send("load", load_req(slot, tensor, box, TmemDesc(slot * 1100, 64, 0)))
    await ClockCycles(dut.clk_i, 60)
    dut.load_abort_i.value = 1
    await env.wait_done("load", 3)
    dut.load_abort_i.value = 0
    assert [d["slot"] for d in env.load_done] == [0, 1, 2]
    assert all(d["err"] == ERR["CANCELLED"] for d in env.load_done), env.load_done
    env.load_done.clear()
    await run_loads(env, 4, [4])



@cocotb.test()
async def load_abort_early(dut):
    """Abort in each of the first cycles after a LOAD is taken, and while a second LOAD waits
    for the first one's tmem range: every LOAD reports cancelled, and later LOADs run clean."""
    env = Env(dut, 34, read_latency=(30, 90))
    await env.start()
    env.axi.fill_random(8)
    tensor = Tensor(MEM_BASE + 0x20000, 1, [1024, 16, 1, 1], [0, 1024, 16384, 16384])
    box = Box([0, 0, 0, 0], [1024, 16, 1, 1])
    env.axi.read_allowed |= read_allowed(tensor, box)
    for loads in (1, 2):
        for delay in range(6):
            for slot in range(loads):
                await env.send("load", load_req(slot, tensor, box, TmemDesc(0, 64, 0)))
            await ClockCycles(dut.clk_i, delay)
            dut.load_abort_i.value = 1
            await env.wait_done("load", loads)
            dut.load_abort_i.value = 0
            assert [d["slot"] for d in env.load_done] == list(range(loads)), env.load_done
            assert all(d["err"] == ERR["CANCELLED"] for d in env.load_done), (
                f"{loads} LOADs aborted after {delay} cycles: {env.load_done}")
            env.load_done.clear()
            await ClockCycles(dut.clk_i, 4)
    await run_loads(env, 4, [4])


# STORE TESTS
async def run_stores(env, count, esizes, overlap=False):
    rng = env.rng
    env.axi.aw_inside_box = True
    plan = Planner(rng)
    env.tmem_write_random(rng.getrandbits(32))
    env.axi.fill_random(rng.getrandbits(32))
    initial = env.axi.mem.copy()
    expected, commands = {}, []
    for slot in range(count):
        esize = rng.choice(esizes)
        if overlap and slot % 2 == 1:
            tensor, previous = commands[-1][1], commands[-1][2]
            shift = 16 // tensor.esize * rng.randint(0, 2)
            box = Box([previous.start[0] + shift, previous.start[1] + rng.randint(0, 1)]
                      + previous.start[2:], previous.size)
        else:
            tensor = plan.tensor(esize, rng.random() < 0.3)
            box = random_box(rng, tensor, whole_rows=overlap)
        tmem = plan.tmem(box, tensor.esize)
        image = expect_store(lambda a, m=tmem.swizzle: env.tmem_byte(a, m), tensor, box, tmem)
        expected.update(image)
        env.axi.write_allowed |= set(image)
        commands.append((slot, tensor, box, tmem))
    for slot, tensor, box, tmem in commands:
        await env.send("store", store_req(slot % 32, tensor, box, tmem))
    await env.wait_done("store", count)
    await ClockCycles(env.dut.clk_i, 20)
    assert [d["slot"] for d in env.store_done] == [c[0] % 32 for c in commands]
    assert all(d["err"] == ERR["NONE"] for d in env.store_done), env.store_done
    check_memory(env, expected, initial)
    if not overlap:
        twice = [a for a, n in env.axi.written.items() if n != 1]
        assert not twice, f"{len(twice)} bytes written more than once, first {twice[0]:#x}"
    env.check_axi()


@cocotb.test()
async def store_from_tmem(dut):
    """STORE of 4-D boxes with edges: WSTRB exactly the in-bounds bytes."""
    env = Env(dut, 21)
    await env.start()
    await run_stores(env, 24, [1, 2, 4])


@cocotb.test()
async def store_overlapping(dut):
    """Overlapping STOREs: an AW waits for the B of every overlapping burst."""
    env = Env(dut, 22, write_latency=(20, 80))
    await env.start()
    await run_stores(env, 12, [2, 4], overlap=True)
    assert env.axi.overlapping_pairs() > 0, "no overlapping write bursts were exercised"


async def run_store_acc(env, cases):
    env.acc_write_random(env.rng.getrandbits(32))
    env.axi.fill_random(env.rng.getrandbits(32))
    initial = env.axi.mem.copy()
    expected = {}
    for slot, (tensor, start, tile, col_block, n) in enumerate(cases):
        image = expect_store_acc(env.acc_word, tensor, start, tile, col_block, n)
        expected.update(image)
        env.axi.write_allowed |= set(image)
        box = Box(start, [n, 64, 1, 1])
        await env.send("store", store_req(slot, tensor, box,
                                          acc={"tile": tile, "col_block": col_block, "n": n}))
    await env.wait_done("store", len(cases))
    await ClockCycles(env.dut.clk_i, 20)
    assert all(d["err"] == ERR["NONE"] for d in env.store_done), env.store_done
    assert [d["slot"] for d in env.store_done] == list(range(len(cases)))
    check_memory(env, expected, initial)
    env.check_axi()


@cocotb.test()
async def store_acc_raw(dut):
    """STORE_ACC through the raw epilogue, element-aligned boxes with edges."""
    env = Env(dut, 23)
    await env.start()
    t0 = Tensor(MEM_BASE + 0x1000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    t1 = Tensor(MEM_BASE + 0x20000, 4, [100, 50, 2, 1], [0, 416, 416 * 50, 416 * 100])
    t2 = Tensor(MEM_BASE + 0x40000, 4, [40, 70, 1, 1], [0, 160, 160 * 70, 160 * 70])
    cases = [
        (t0, [0, 0, 0, 0], 0, 0, 256),
        (t1, [3, -5, 1, 0], 1, 1, 104),
        (t1, [-9, 20, 0, 0], 0, 3, 24),
        (t2, [17, 30, 0, 0], 1, 20, 96),
        (t1, [50, 0, 5, 0], 0, 0, 8),
        (t2, [1, -60, 0, 0], 1, 29, 8),
        (t0, [64, 3, 0, 0], 0, 1, 64),
        (t0, [2, 0, 0, 0], 1, 5, 128),
    ]
    await run_store_acc(env, cases)


AMAX_TENSOR = Tensor(MEM_BASE + 0x30000, 4, [5, 3, 2, 2], [0, 32, 96, 192])
AMAX_CASES = [
    ([2, 1, 1, 1], True),
    ([4, 2, 1, 1], True),
    ([0, 0, 0, 0], True),
    ([5, 0, 0, 0], False),
    ([-1, 2, 1, 1], False),
    ([3, 3, 0, 0], False),
    ([3, -1, 1, 0], False),
    ([1, 1, 2, 0], False),
    ([1, 1, -1, 1], False),
    ([1, 1, 1, 2], False),
    ([0, 2, 0, -1], False),
]


@cocotb.test()
async def store_acc_amax(dut):
    """Absolute-maximum word after the tile: in bounds it is written last, out of bounds never."""
    env = Env(dut, 28, write_latency=(10, 60))
    await env.start()
    env.acc_write_random(18)
    env.axi.fill_random(19)
    initial = env.axi.mem.copy()
    tile_tensor = Tensor(MEM_BASE + 0x1000, 4, [40, 70, 1, 1], [0, 160, 160 * 70, 160 * 70])
    words = [env.rng.getrandbits(32) for _ in range(len(AMAX_CASES) + 1)]
    stub = EpiStub(env, words)
    cocotb.start_soon(stub.run())

    # The last case puts the maximum inside its own tile, where it must land after the tile.
    cases = [(AMAX_TENSOR, start, inside) for start, inside in AMAX_CASES]
    cases.append((tile_tensor, [10, 20, 0, 0], True))
    expected, amax_addr = {}, {}
    for slot, (amax_tensor, amax_start, inside) in enumerate(cases):
        assert amax_tensor.inside(amax_start) == inside
        n = 8 * env.rng.randint(1, 6)
        col_block = env.rng.randint(0, 32 - n // 8)
        start = [env.rng.randint(-8, 32), env.rng.randint(-10, 40), 0, 0]
        if slot == len(cases) - 1:
            start = [4, 0, 0, 0]
        tile_image = expect_store_acc(env.acc_word, tile_tensor, start, slot % 2, col_block, n)
        amax_image = expect_amax(amax_tensor, amax_start, words[slot])
        expected.update(tile_image)
        expected.update(amax_image)
        env.axi.write_allowed |= set(tile_image) | set(amax_image)
        if amax_image:
            amax_addr[slot] = amax_tensor.addr(amax_start)
        await env.send("store", store_req(slot, tile_tensor, Box(start, [n, 64, 1, 1]),
                                          acc={"tile": slot % 2, "col_block": col_block, "n": n},
                                          amax=(amax_tensor, amax_start)))
    await env.send("store", store_req(len(cases), tile_tensor, Box([0, 0, 0, 0], [8, 64, 1, 1]),
                                      acc={"tile": 0, "col_block": 0, "n": 8}))
    expected.update(expect_store_acc(env.acc_word, tile_tensor, [0, 0, 0, 0], 0, 0, 8))
    env.axi.write_allowed |= set(expected)
    await env.wait_done("store", len(cases) + 1)
    await ClockCycles(dut.clk_i, 20)

    assert all(d["err"] == ERR["NONE"] for d in env.store_done), env.store_done
    assert [d["slot"] for d in env.store_done] == list(range(len(cases) + 1))
    assert stub.requests == len(cases) + 1 and not stub.amax_words
    check_memory(env, expected, initial)
    env.check_axi()
    for slot, addr in amax_addr.items():
        bursts = [b for b in env.axi.aw_log if b["lo"] == addr and b["hi"] == addr + 4]
        assert len(bursts) == 1, f"slot {slot}: {len(bursts)} bursts write only the maximum"
        assert bursts[0]["len"] == 0, f"slot {slot}: maximum burst of {bursts[0]['len'] + 1} beats"
        assert env.store_done_cycle[slot] > bursts[0]["b_cycle"], (
            f"slot {slot}: completed before the B response of its maximum")
    outside = [AMAX_TENSOR.addr(start) for start, inside in AMAX_CASES if not inside]
    assert not any(b["lo"] is not None and b["lo"] <= a < b["hi"]
                   for b in env.axi.aw_log for a in outside), "out-of-bounds maximum written"


@cocotb.test()
async def store_acc_amax_epilogue(dut):
    """Raw STORE_ACC with the maximum from the epilogue itself, over the in-bounds values only."""
    env = Env(dut, 30)
    await env.start()
    env.acc_write_random(22, finite=True)
    env.axi.fill_random(23)
    initial = env.axi.mem.copy()
    tensor = Tensor(MEM_BASE + 0x1000, 4, [40, 70, 1, 1], [0, 160, 160 * 70, 160 * 70])
    expected = {}
    for slot, (start, tile, col_block, n, amax_start) in enumerate([
            ([-3, 10, 0, 0], 1, 2, 24, [2, 1, 1, 1]),
            ([30, -20, 0, 0], 0, 20, 96, [0, 0, 0, 0]),
            ([0, 0, 1, 0], 1, 0, 16, [4, 2, 1, 1])]):
        words = [env.acc_word(tile, r, col_block * 8 + c) & 0x7FFFFFFF
                 for r in range(64) for c in range(n)
                 if tensor.inside([start[0] + c, start[1] + r, start[2], start[3]])]
        expected.update(expect_store_acc(env.acc_word, tensor, start, tile, col_block, n))
        expected.update(expect_amax(AMAX_TENSOR, amax_start, max(words, default=0)))
        env.axi.write_allowed |= set(expected)
        await env.send("store", store_req(slot, tensor, Box(start, [n, 64, 1, 1]),
                                          acc={"tile": tile, "col_block": col_block, "n": n},
                                          amax=(AMAX_TENSOR, amax_start)))
    await env.wait_done("store", 3)
    await ClockCycles(dut.clk_i, 20)
    assert all(d["err"] == ERR["NONE"] for d in env.store_done), env.store_done
    check_memory(env, expected, initial)
    env.check_axi()


@cocotb.test()
async def store_acc_amax_abort(dut):
    """Abort during a STORE_ACC with its maximum: both walks drain and the next one is exact."""
    env = Env(dut, 29, write_latency=(30, 90))
    await env.start()
    env.acc_write_random(20)
    env.axi.fill_random(21)
    words = [env.rng.getrandbits(32) for _ in range(2)]
    stub = EpiStub(env, words)
    cocotb.start_soon(stub.run())
    tensor = Tensor(MEM_BASE + 0x10000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    box = Box([8, 0, 0, 0], [128, 64, 1, 1])
    env.axi.write_allowed |= set(expect_store_acc(env.acc_word, tensor, box.start, 1, 0, 128))
    env.axi.write_allowed |= set(expect_amax(AMAX_TENSOR, [1, 1, 1, 1], words[0]))
    await env.send("store", store_req(0, tensor, box, acc={"tile": 1, "col_block": 0, "n": 128},
                                      amax=(AMAX_TENSOR, [1, 1, 1, 1])))
    await ClockCycles(dut.clk_i, 150)
    assert env.axi.aw_log, "no burst issued before the abort"
    dut.store_abort_i.value = 1
    await env.wait_done("store", 1)
    dut.store_abort_i.value = 0
    assert env.store_done[0]["err"] == ERR["CANCELLED"], env.store_done
    env.check_axi()

    env.store_done.clear()
    env.axi.written = {}
    initial = env.axi.mem.copy()
    small = Tensor(MEM_BASE + 0x50000, 4, [72, 64, 1, 1], [0, 288, 288 * 64, 288 * 64])
    expected = expect_store_acc(env.acc_word, small, [5, 0, 0, 0], 1, 2, 64)
    expected.update(expect_amax(AMAX_TENSOR, [4, 0, 1, 0], words[1]))
    env.axi.write_allowed |= set(expected)
    await env.send("store", store_req(1, small, Box([5, 0, 0, 0], [64, 64, 1, 1]),
                                      acc={"tile": 1, "col_block": 2, "n": 64},
                                      amax=(AMAX_TENSOR, [4, 0, 1, 0])))
    await env.wait_done("store", 1)
    assert env.store_done[0]["err"] == ERR["NONE"], env.store_done
    assert not stub.amax_words, "a maximum beat was never taken"
    check_memory(env, expected, initial)
    env.check_axi()


@cocotb.test()
async def store_error_tags_full(dut):
    """SLVERR on a B response with all 16 write tags in use."""
    env = Env(dut, 24, write_latency=(350, 450))
    await env.start()
    env.tmem_write_random(8)
    env.axi.fill_random(9)
    tensor = Tensor(MEM_BASE + 0x80000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    boxes = [Box([0, 16 * i, 0, 0], [256, 16, 1, 1]) for i in range(4)]
    tmems = [TmemDesc(1024 * i, 64, 0) for i in range(4)]
    images = [expect_store(lambda a: env.tmem_byte(a, 0), tensor, b, t)
              for b, t in zip(boxes, tmems)]
    for image in images:
        env.axi.write_allowed |= set(image)
    poison = MEM_BASE + 0x80000 + 1024 * 16 + 5 * 1024 + 64
    env.axi.write_poison.add(poison)
    initial = env.axi.mem.copy()
    for slot, (box, tmem) in enumerate(zip(boxes, tmems)):
        await env.send("store", store_req(slot, tensor, box, tmem))
    await env.wait_done("store", 4)
    first, bad, young, youngest = env.store_done
    assert first["err"] == ERR["NONE"], first
    assert (bad["slot"], bad["err"]) == (1, ERR["AXI_SLVERR"]), bad
    assert bad["addr"] <= poison < bad["addr"] + 1024, f"fault address {bad['addr']:#x}"
    assert young["err"] == ERR["CANCELLED"] and youngest["err"] == ERR["CANCELLED"]
    assert env.axi.max_writes_out == 16, f"{env.axi.max_writes_out} writes in flight"
    # A beat already registered on W when the error arrives keeps its strobes
    assert env.axi.strobed_after_error <= 1, f"{env.axi.strobed_after_error} beats after the error"
    for addr, value in images[0].items():
        assert env.axi.mem[addr - MEM_BASE] == value, f"older store byte {addr:#x}"
    env.check_axi()

    dut.store_abort_i.value = 1
    await ClockCycles(dut.clk_i, 4)
    dut.store_abort_i.value = 0
    env.axi.write_poison.clear()
    env.axi.b_error_cycle = None
    env.axi.strobed_after_error = 0
    env.store_done.clear()
    env.axi.written = {}
    env.axi.aw_log = []
    env.axi.write_latency = (4, 40)
    await run_stores(env, 4, [4])


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with loads and stores in flight, then a LOAD in the first cycle after reset."""
    env = Env(dut, 31, read_latency=(20, 60), write_latency=(20, 60))
    await env.start()
    env.axi.fill_random(10)
    env.tmem_write_random(11)
    tensor = Tensor(MEM_BASE + 0x30000, 4, [256, 32, 1, 1], [0, 1024, 32768, 32768])
    box = Box([0, 0, 0, 0], [256, 32, 1, 1])
    env.axi.read_allowed |= read_allowed(tensor, box)
    env.axi.write_allowed |= read_allowed(tensor, box)
    await env.send("load", load_req(0, tensor, box, TmemDesc(0, 64, 0)))
    await env.send("store", store_req(1, tensor, box, TmemDesc(4096, 64, 0)))
    await ClockCycles(dut.clk_i, 150)
    assert env.axi.reads or env.axi.writes, "nothing in flight at reset"

    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    env.load_done.clear()
    env.store_done.clear()
    small = Box([0, 0, 0, 0], [64, 4, 1, 1])
    image, nbytes = expect_load(env.axi.mem, MEM_BASE, tensor, small, TmemDesc(8192, 16, 2))
    dut.load_req_i.value = load_req(7, tensor, small, TmemDesc(8192, 16, 2))
    dut.load_req_valid_i.value = 1
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    assert int(dut.load_req_ready_o.value), "LOAD not accepted in the first cycle after reset"
    dut.load_req_valid_i.value = 0
    await env.wait_done("load", 1)
    await ClockCycles(dut.clk_i, 200)
    assert env.load_done == [{"valid": 1, "slot": 7, "err": 0, "addr": 0, "bytes": nbytes}], \
        env.load_done
    assert not env.store_done, "a completion from before the reset"
    check_tmem(env, physical(image, 2))
    env.check_axi()


@cocotb.test()
async def axi_ram_round_trip(dut):
    """LOAD then STORE against the cocotbext-axi memory model with random stalls."""
    from itertools import cycle

    from cocotbext.axi import AxiBus, AxiRam

    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                 reset_active_level=False, size=1 << 20)
    rng = random.Random(41)
    for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                    ram.read_if.ar_channel, ram.read_if.r_channel):
        channel.set_pause_generator(cycle([rng.random() < 0.3 for _ in range(97)]))
    data = bytes(rng.getrandbits(8) for _ in range(65536))
    ram.write(0x10000, data)
    env = Env(dut, 41, model=False)
    await env.start()

    source = Tensor(0x10000, 2, [200, 40, 1, 1], [0, 416, 416 * 40, 416 * 40])
    box = Box([-8, -3, 0, 0], [96, 12, 1, 1])
    target = Tensor(0x40000, 2, [120, 30, 1, 1], [0, 256, 256 * 30, 256 * 30])
    out_box = Box([40, 25, 0, 0], [96, 12, 1, 1])
    tmem = TmemDesc(100, 13, 5)
    await env.send("load", load_req(0, source, box, tmem))
    await env.wait_done("load", 1)
    await env.send("store", store_req(1, target, out_box, tmem))
    await env.wait_done("store", 1)
    assert env.load_done[0]["err"] == 0 and env.store_done[0]["err"] == 0

    region = bytearray(ram.read(0x40000, 256 * 30))
    expected = bytearray(256 * 30)
    for row in range(12):
        for e in range(96):
            src = [box.start[0] + e, box.start[1] + row, 0, 0]
            dst = [out_box.start[0] + e, out_box.start[1] + row, 0, 0]
            if target.inside(dst):
                value = b"\0\0"
                if source.inside(src):
                    a = source.addr(src) - 0x10000
                    value = data[a:a + 2]
                d = target.addr(dst) - 0x40000
                expected[d:d + 2] = value
    assert region == expected, "round trip through tile memory differs"


@cocotb.test()
async def store_acc_abort(dut):
    """Abort during STORE_ACC: the epilogue stream drains and the next STORE_ACC is exact."""
    env = Env(dut, 25, write_latency=(30, 90))
    await env.start()
    tensor = Tensor(MEM_BASE + 0x10000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    env.acc_write_random(12)
    env.axi.fill_random(13)
    box = Box([8, 0, 0, 0], [128, 64, 1, 1])
    env.axi.write_allowed |= set(expect_store_acc(env.acc_word, tensor, box.start, 1, 0, 128))
    await env.send("store", store_req(0, tensor, box, acc={"tile": 1, "col_block": 0, "n": 128}))
    await ClockCycles(dut.clk_i, 150)
    assert env.axi.aw_log, "no burst issued before the abort"
    dut.store_abort_i.value = 1
    await env.wait_done("store", 1)
    dut.store_abort_i.value = 0
    assert env.store_done[0]["err"] == ERR["CANCELLED"], env.store_done
    env.check_axi()

    env.store_done.clear()
    env.axi.written = {}
    await run_store_acc(env, [(Tensor(MEM_BASE + 0x50000, 4, [72, 64, 1, 1],
                                      [0, 288, 288 * 64, 288 * 64]), [5, 0, 0, 0], 1, 2, 64)])


PAGE_OFFSETS = [48 * 64, 49 * 64, 49 * 64 + 16, 62 * 64 + 32, 63 * 64 + 48, 4096 - 16]


@cocotb.test()
async def page_edges(dut):
    """Merged rows starting near the end of a 4 KiB page, loaded and stored back."""
    env = Env(dut, 26)
    await env.start()
    env.axi.fill_random(14)
    env.tmem_write_random(15)
    expected_tmem, expected_mem = {}, {}
    for slot, offset in enumerate(PAGE_OFFSETS):
        page = MEM_BASE + 0x10000 * (slot + 1)
        tensor = Tensor(page + offset, 4, [512, 3, 1, 1], [0, 2048, 6144, 6144])
        box = Box([0, 0, 0, 0], [512, 3, 1, 1])
        tmem = TmemDesc(slot * 400, 128, 0)
        env.axi.read_allowed |= read_allowed(tensor, box)
        image, _ = expect_load(env.axi.mem, MEM_BASE, tensor, box, tmem)
        expected_tmem.update(physical(image, 0))
        await env.send("load", load_req(slot, tensor, box, tmem))
    await env.wait_done("load", len(PAGE_OFFSETS))
    assert all(d["err"] == 0 for d in env.load_done)
    check_tmem(env, expected_tmem)

    initial = env.axi.mem.copy()
    for slot, offset in enumerate(PAGE_OFFSETS):
        page = MEM_BASE + 0x80000 + 0x10000 * slot
        tensor = Tensor(page + offset, 2, [1024, 3, 1, 1], [0, 2048, 6144, 6144])
        box = Box([8, 0, 0, 0], [1024, 3, 1, 1])
        tmem = TmemDesc(slot * 400, 128, 0)
        image = expect_store(lambda a: (env.tmem_word(swizzle_index(a >> 4, 0)) >> (8 * (a & 15)))
                             & 0xFF, tensor, box, tmem)
        expected_mem.update(image)
        env.axi.write_allowed |= set(image)
        await env.send("store", store_req(slot, tensor, box, tmem))
    await env.wait_done("store", len(PAGE_OFFSETS))
    assert all(d["err"] == 0 for d in env.store_done)
    check_memory(env, expected_mem, initial)
    env.check_axi()


@cocotb.test()
async def store_acc_decerr(dut):
    """DECERR on a STORE_ACC burst: the fault names the burst and the next STORE_ACC is exact."""
    env = Env(dut, 27, write_latency=(30, 90))
    await env.start()
    tensor = Tensor(MEM_BASE + 0x10000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    env.acc_write_random(16)
    env.axi.fill_random(17)
    image = expect_store_acc(env.acc_word, tensor, [4, 0, 0, 0], 0, 0, 200)
    env.axi.write_allowed |= set(image)
    poison = MEM_BASE + 0x10000 + 20 * 1024 + 300
    env.axi.write_poison.add(poison)
    env.axi.write_poison_resp = 3
    await env.send("store", store_req(2, tensor, Box([4, 0, 0, 0], [200, 64, 1, 1]),
                                      acc={"tile": 0, "col_block": 0, "n": 200}))
    await env.wait_done("store", 1)
    done = env.store_done[0]
    assert (done["slot"], done["err"]) == (2, ERR["AXI_DECERR"]), done
    assert done["addr"] <= poison < done["addr"] + 1024, f"fault address {done['addr']:#x}"
    assert env.axi.strobed_after_error <= 1, f"{env.axi.strobed_after_error} beats after the error"
    env.check_axi()

    dut.store_abort_i.value = 1
    await ClockCycles(dut.clk_i, 4)
    dut.store_abort_i.value = 0
    env.axi.write_poison.clear()
    env.axi.b_error_cycle = None
    env.store_done.clear()
    await run_store_acc(env, [(Tensor(MEM_BASE + 0x50000, 4, [72, 64, 1, 1],
                                      [0, 288, 288 * 64, 288 * 64]), [5, -2, 0, 0], 0, 8, 64)])


@cocotb.test()
async def load_bandwidth(dut):
    """Read bandwidth of merged 1 KiB bursts at 160 cycles of memory latency."""
    env = Env(dut, 28, read_latency=(160, 160))
    env.axi.ready_prob = 1.0
    env.axi.beat_prob = 1.0
    await env.start(stall=False)
    env.axi.fill_random(18)
    tensor = Tensor(MEM_BASE + 0x40000, 2, [512, 128, 1, 1], [0, 1024, 131072, 131072])
    box = Box([0, 0, 0, 0], [512, 128, 1, 1])
    tmem = TmemDesc(0, 64, 6)
    env.axi.read_allowed |= read_allowed(tensor, box)
    image, nbytes = expect_load(env.axi.mem, MEM_BASE, tensor, box, tmem)
    start = env.axi.cycle
    await env.send("load", load_req(0, tensor, box, tmem))
    await env.wait_done("load", 1)
    cycles = env.axi.cycle - start
    rate = nbytes / cycles
    dut._log.info(f"LOAD of {nbytes} bytes in {cycles} cycles: {rate:.1f} bytes per cycle")
    check_tmem(env, physical(image, 6))
    env.check_axi()
    # 160 cycles at 64 bytes per cycle need 10 KiB, ten 1 KiB bursts, in flight
    assert env.axi.max_reads_out >= 10, f"only {env.axi.max_reads_out} reads in flight"
    # 128 KiB at 64 bytes per cycle is 2,048 cycles, plus the 160-cycle latency once and an
    # allowance of 64 cycles for setup and the pipeline
    assert cycles <= 2048 + 160 + 64, f"{cycles} cycles, {rate:.1f} bytes per cycle"


@cocotb.test()
async def load_done_after_landing(dut):
    """A LOAD whose writes all wait in the tile memory's lane buffers does not complete
    until they have been written to the banks."""
    env = Env(dut, 31)
    await env.start(stall=False)
    env.axi.fill_random(21)
    # Two beats, so every write fits in the lane buffers and the LOAD is fully accepted
    tensor = Tensor(MEM_BASE + 0x1000, 2, [64, 1, 1, 1], [0, 128, 128, 128])
    box = Box([0, 0, 0, 0], [64, 1, 1, 1])
    tmem = TmemDesc(96, 8, 3)
    env.axi.read_allowed |= read_allowed(tensor, box)
    image, nbytes = expect_load(env.axi.mem, MEM_BASE, tensor, box, tmem)
    dut.tmem_hold_wr_i.value = 1
    await env.send("load", load_req(3, tensor, box, tmem))
    await ClockCycles(dut.clk_i, 400)
    assert not env.load_done, "LOAD completed while its writes were held in tile memory"
    dut.tmem_hold_wr_i.value = 0
    await env.wait_done("load", 1, limit=50)
    assert env.load_done[0]["bytes"] == nbytes and env.load_done[0]["err"] == ERR["NONE"]
    check_tmem(env, physical(image, 3))
    env.check_axi()


@cocotb.test()
async def load_abort_held_writes(dut):
    """A LOAD aborted while its writes wait in the tile memory's lane buffers reports done only
    after they land. A LOAD of the same range that follows, in the same context once three
    cancelled LOADs have passed, gets its full byte count and leaves its own data."""
    env = Env(dut, 36)
    await env.start(stall=False)
    env.axi.fill_random(23)
    model = dut.g_model.u_tmem
    box = Box([0, 0, 0, 0], [64, 4, 1, 1])
    tmem = TmemDesc(96, 8, 3)
    first = Tensor(MEM_BASE + 0x1000, 2, [64, 4, 1, 1], [0, 128, 512, 512])
    second = Tensor(MEM_BASE + 0x3000, 2, [64, 4, 1, 1], [0, 128, 512, 512])
    env.axi.read_allowed |= read_allowed(first, box) | read_allowed(second, box)
    first_image, _ = expect_load(env.axi.mem, MEM_BASE, first, box, tmem)
    second_image, nbytes = expect_load(env.axi.mem, MEM_BASE, second, box, tmem)
    assert first_image != second_image

    for fillers in range(4):
        env.load_done.clear()

        # first LOAD fills every write lane buffer and is aborted there
        dut.tmem_hold_wr_i.value = 1
        await env.send("load", load_req(0, first, box, tmem))
        for _ in range(2000):
            await RisingEdge(dut.clk_i)
            if int(model.count_q.value) & 0xFF == 0xAA:
                break
        else:
            raise AssertionError("write lanes never filled with the first LOAD")
        await ClockCycles(dut.clk_i, 20)
        dut.load_abort_i.value = 1
        for slot in range(1, fillers + 1):
            await env.send("load", load_req(slot, first, box, TmemDesc(900, 8, 0)))
        await ClockCycles(dut.clk_i, 300)
        assert not env.load_done, f"aborted LOAD done with its writes held: {env.load_done}"
        held = sum((int(model.count_q.value) >> (2 * lane)) & 3 for lane in range(4))
        assert held == 8, f"{held} writes held in the write lanes"

        # release the lanes and count the writes that land before the first done
        dut.tmem_hold_wr_i.value = 0
        landed = 0
        landed_at_done = None
        for _ in range(5000):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if landed_at_done is None and unpack_done(dut.load_done_o.value)["valid"]:
                landed_at_done = landed
            landed += bin(int(dut.tmem_wr_done.value)).count("1")
            if len(env.load_done) == fillers + 1:
                break
        else:
            raise AssertionError(f"{len(env.load_done)} of {fillers + 1} completions")
        assert landed_at_done is not None and landed_at_done >= held, (
            f"aborted LOAD done after {landed_at_done} of its {held} held writes landed")
        assert [d["slot"] for d in env.load_done] == list(range(fillers + 1)), env.load_done
        assert all(d["err"] == ERR["CANCELLED"] for d in env.load_done), env.load_done

        # The command unit ends the abort only once every aborted LOAD is done
        await RisingEdge(dut.clk_i)
        await ClockCycles(dut.clk_i, 3)
        dut.load_abort_i.value = 0
        await env.send("load", load_req(7, second, box, tmem))
        await env.wait_done("load", fillers + 2, limit=5000)
        assert env.load_done[-1]["slot"] == 7 and env.load_done[-1]["err"] == ERR["NONE"], (
            env.load_done[-1])
        assert env.load_done[-1]["bytes"] == nbytes, (
            f"second LOAD done with {env.load_done[-1]['bytes']} bytes, expected {nbytes}")
        await ClockCycles(dut.clk_i, 4)
        assert len(env.load_done) == fillers + 2, f"extra completions: {env.load_done}"
        check_tmem(env, physical(second_image, 3))
    env.check_axi()


@cocotb.test()
async def load_in_fault_cycle(dut):
    """A LOAD taken in the cycle in which a read error is seen is cancelled with the faulting
    one, and both report done."""
    env = Env(dut, 38, read_latency=(10, 40))
    await env.start(stall=False)
    env.axi.fill_random(6)
    tensor = Tensor(MEM_BASE + 0x40000, 4, [64, 4, 1, 1], [0, 256, 1024, 1024])
    box = Box([0, 0, 0, 0], [64, 4, 1, 1])
    young_box = Box([0, 2, 0, 0], [64, 2, 1, 1])
    env.axi.read_allowed |= read_allowed(tensor, box)
    env.axi.read_poison.add(MEM_BASE + 0x40000 + 256 + 64)
    await env.send("load", load_req(4, tensor, box, TmemDesc(4096, 16, 0)))

    # present the younger LOAD in the cycle of the error, found through the load engine
    for _ in range(5000):
        await FallingEdge(dut.clk_i)
        if int(dut.u_tdma.u_load.fault_event.value):
            break
    else:
        raise AssertionError("the read error was never seen")
    dut.load_req_i.value = load_req(5, tensor, young_box, TmemDesc(6000, 16, 0))
    dut.load_req_valid_i.value = 1
    await RisingEdge(dut.clk_i)
    assert int(dut.load_req_ready_o.value), "LOAD not taken in the cycle of the error"
    dut.load_req_valid_i.value = 0

    await env.wait_done("load", 2, limit=5000)
    bad, young = env.load_done
    assert (bad["slot"], bad["err"]) == (4, ERR["AXI_SLVERR"]), bad
    assert (young["slot"], young["err"]) == (5, ERR["CANCELLED"]), young
    dut.load_abort_i.value = 1
    await ClockCycles(dut.clk_i, 4)
    dut.load_abort_i.value = 0
    env.axi.read_poison.clear()
    env.load_done.clear()
    env.tmem_shadow = {}
    await run_loads(env, 2, [2])


@cocotb.test()
async def load_abort_drops_overlap(dut):
    """An abort of one cycle while a LOAD is outstanding, then a live LOAD of the same tmem
    range: the aborted LOAD reports cancelled, and the live one completes over it with its
    own data. This is done with the reads of the first LOAD in flight, then with its writes
    held in the tile memory's lane buffers."""
    # The case takes about 1,500 cycles, so a LOAD that never completes is stopped after
    # 20,000.
    env = Env(dut, 40, cycles=20_000, read_latency=(150, 250))
    await env.start(stall=False)
    env.axi.fill_random(25)
    model = dut.g_model.u_tmem
    tmem = TmemDesc(96, 64, 0)
    box = Box([0, 0, 0, 0], [512, 8, 1, 1])
    first = Tensor(MEM_BASE + 0x8000, 2, [512, 8, 1, 1], [0, 1024, 8192, 8192])
    second = Tensor(MEM_BASE + 0x10000, 2, [512, 8, 1, 1], [0, 1024, 8192, 8192])
    env.axi.read_allowed |= read_allowed(first, box) | read_allowed(second, box)
    second_image, nbytes = expect_load(env.axi.mem, MEM_BASE, second, box, tmem)

    for held in (False, True):
        env.load_done.clear()
        dut.tmem_hold_wr_i.value = int(held)
        await env.send("load", load_req(0, first, box, tmem))
        if held:
            for _ in range(2000):
                await RisingEdge(dut.clk_i)
                if int(model.count_q.value) & 0xFF == 0xAA:
                    break
            else:
                raise AssertionError("write lanes never filled with the first LOAD")
        else:
            await ClockCycles(dut.clk_i, 40)
            assert int(dut.u_tdma.u_load.tag_valid_q.value), "no read of the first LOAD in flight"

        # one cycle of abort, then the live LOAD
        dut.load_abort_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.load_abort_i.value = 0
        await env.send("load", load_req(1, second, box, tmem))
        if held:
            await ClockCycles(dut.clk_i, 300)
            assert not env.load_done, f"done with the first LOAD's writes held: {env.load_done}"
            dut.tmem_hold_wr_i.value = 0

        await env.wait_done("load", 2, limit=8000)
        aborted, live = env.load_done
        assert (aborted["slot"], aborted["err"]) == (0, ERR["CANCELLED"]), aborted
        assert (live["slot"], live["err"], live["bytes"]) == (1, ERR["NONE"], nbytes), live
        await ClockCycles(dut.clk_i, 20)
        assert len(env.load_done) == 2, f"extra completions: {env.load_done}"
        check_tmem(env, physical(second_image, tmem.swizzle))
    env.check_axi()


@cocotb.test()
async def store_bandwidth(dut):
    """Write bandwidth of merged 1 KiB bursts from tile memory."""
    env = Env(dut, 29, write_latency=(160, 160))
    env.axi.ready_prob = 1.0
    await env.start(stall=False)
    env.tmem_write_random(19)
    env.axi.fill_random(20)
    initial = env.axi.mem.copy()
    tensor = Tensor(MEM_BASE + 0x40000, 4, [256, 128, 1, 1], [0, 1024, 131072, 131072])
    box = Box([0, 0, 0, 0], [256, 128, 1, 1])
    tmem = TmemDesc(0, 64, 6)
    image = expect_store(lambda a: env.tmem_byte(a, 6), tensor, box, tmem)
    env.axi.write_allowed |= set(image)
    start = env.axi.cycle
    await env.send("store", store_req(0, tensor, box, tmem))
    await env.wait_done("store", 1)
    cycles = env.axi.cycle - start
    dut._log.info(f"STORE of {len(image)} bytes in {cycles} cycles: "
                  f"{len(image) / cycles:.1f} bytes per cycle")
    check_memory(env, image, initial)
    env.check_axi()
    # 2,048 beats at one a cycle, the 160-cycle B latency once, and 64 cycles of allowance
    assert cycles <= 2048 + 160 + 64, f"{cycles} cycles"


@cocotb.test()
async def store_acc_bandwidth(dut):
    """A 64 x 256 raw STORE_ACC streams one 64-byte beat a cycle."""
    env = Env(dut, 30, write_latency=(160, 160))
    env.axi.ready_prob = 1.0
    await env.start(stall=False)
    tensor = Tensor(MEM_BASE + 0x20000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    start = env.axi.cycle
    await run_store_acc(env, [(tensor, [0, 0, 0, 0], 1, 0, 256)])
    cycles = env.axi.cycle - start - 20
    dut._log.info(f"STORE_ACC of 64 x 256 words in {cycles} cycles")
    # 1,024 beats at one a cycle, the 160-cycle B latency once, and 64 cycles of allowance
    assert cycles <= 1024 + 160 + 64, f"{cycles} cycles"


@cocotb.test()
async def store_acc_wready_toggle(dut):
    """STORE_ACC while WREADY alternates every cycle and, in other windows, at random."""
    env = Env(dut, 31)
    await env.start()
    pick = random.Random(env.rng.getrandbits(32))

    # WREADY windows of 128 cycles, toggling and random in turn
    def w_ready(cycle):
        if (cycle // 128) % 2 == 0:
            return cycle % 2 == 0
        return pick.random() < 0.5

    env.axi.w_ready_rule = w_ready
    t0 = Tensor(MEM_BASE + 0x1000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    t1 = Tensor(MEM_BASE + 0x20000, 4, [100, 50, 2, 1], [0, 416, 416 * 50, 416 * 100])
    t2 = Tensor(MEM_BASE + 0x40000, 4, [40, 70, 1, 1], [0, 160, 160 * 70, 160 * 70])
    cases = [
        (t0, [0, 0, 0, 0], 0, 0, 256),
        (t1, [3, -5, 1, 0], 1, 1, 104),
        (t1, [-9, 20, 0, 0], 0, 3, 24),
        (t2, [17, 30, 0, 0], 1, 20, 96),
        (t2, [1, -60, 0, 0], 0, 29, 8),
    ]
    await run_store_acc(env, cases)

    # The boxes do not overlap, so each byte of every box is strobed exactly once, so no beat was lost or sent twice.
    expected = set()
    for tensor, start, tile, col_block, n in cases:
        expected |= set(expect_store_acc(env.acc_word, tensor, start, tile, col_block, n))
    repeated = sorted(a for a, times in env.axi.written.items() if times != 1)
    missing = sorted(expected - set(env.axi.written))
    assert not repeated, f"{len(repeated)} bytes strobed more than once, first {repeated[0]:#x}"
    assert not missing, f"{len(missing)} bytes never strobed, first {missing[0]:#x}"


@cocotb.test()
async def dim3_walk(dut):
    """LOAD and STORE boxes three deep in dimension 3 with a padded dimension-3 stride."""
    env = Env(dut, 32)
    await env.start()
    env.axi.fill_random(21)
    env.tmem_write_random(22)

    # Loads
    source = Tensor(MEM_BASE + 0x2000, 2, [64, 3, 2, 4], [0, 160, 512, 1072])
    load_cases = [
        (Box([0, 0, 0, 0], [64, 3, 2, 4]), TmemDesc(0, 8, 0)),
        (Box([-8, 1, -1, 1], [32, 2, 2, 3]), TmemDesc(400, 5, 3)),
    ]
    expected_tmem, sizes = {}, []
    for slot, (box, tmem) in enumerate(load_cases):
        env.axi.read_allowed |= read_allowed(source, box)
        image, nbytes = expect_load(env.axi.mem, MEM_BASE, source, box, tmem)
        expected_tmem.update(physical(image, tmem.swizzle))
        sizes.append(nbytes)
        await env.send("load", load_req(slot, source, box, tmem))
    await env.wait_done("load", len(load_cases))
    assert [(d["slot"], d["err"], d["bytes"]) for d in env.load_done] == \
        [(slot, ERR["NONE"], nbytes) for slot, nbytes in enumerate(sizes)], env.load_done
    check_tmem(env, expected_tmem)

    # Stores from a region the loads left alone
    env.tmem_write_random(23)
    initial = env.axi.mem.copy()
    target = Tensor(MEM_BASE + 0x8000, 4, [24, 2, 3, 5], [0, 112, 368, 1200])
    store_cases = [
        (Box([0, 0, 0, 0], [24, 2, 3, 5]), TmemDesc(1000, 6, 0)),
        (Box([4, -1, 1, 2], [8, 3, 2, 3]), TmemDesc(1200, 2, 5)),
    ]
    expected_mem = {}
    for slot, (box, tmem) in enumerate(store_cases):
        image = expect_store(lambda a, m=tmem.swizzle: env.tmem_byte(a, m), target, box, tmem)
        expected_mem.update(image)
        env.axi.write_allowed |= set(image)
        await env.send("store", store_req(slot, target, box, tmem))
    await env.wait_done("store", len(store_cases))
    await ClockCycles(dut.clk_i, 20)
    assert [(d["slot"], d["err"]) for d in env.store_done] == \
        [(slot, ERR["NONE"]) for slot in range(len(store_cases))], env.store_done
    check_memory(env, expected_mem, initial)
    env.check_axi()


@cocotb.test()
async def load_fill_both_sides(dut):
    """LOAD boxes wider than the tensor on both sides of dimension 0, so every row in bounds
    has a lead and a tail fill around its burst."""
    # The case takes 128 cycles, so a load that never completes is stopped at about eight
    # times that.
    env = Env(dut, 33, cycles=1_000)
    await env.start()
    env.axi.fill_random(24)
    source = Tensor(MEM_BASE + 0x2000, 2, [32, 4, 1, 1], [0, 80, 320, 320])
    cases = [
        (Box([-16, 0, 0, 0], [64, 4, 1, 1]), TmemDesc(0, 8, 0)),
        (Box([-8, -1, 0, 0], [48, 6, 1, 1]), TmemDesc(600, 6, 3)),
        (Box([-32, 1, 0, 0], [128, 2, 1, 1]), TmemDesc(1200, 16, 0)),
    ]
    expected, sizes = {}, []
    for slot, (box, tmem) in enumerate(cases):
        env.axi.read_allowed |= read_allowed(source, box)
        image, nbytes = expect_load(env.axi.mem, MEM_BASE, source, box, tmem)
        expected.update(physical(image, tmem.swizzle))
        sizes.append(nbytes)
        await env.send("load", load_req(slot, source, box, tmem))
    await env.wait_done("load", len(cases))
    assert [(d["slot"], d["err"], d["bytes"]) for d in env.load_done] == \
        [(slot, ERR["NONE"], nbytes) for slot, nbytes in enumerate(sizes)], env.load_done
    check_tmem(env, expected)
    env.check_axi()


ADDRESS_TOP = 1 << 40


@cocotb.test()
async def store_top_of_memory(dut):
    """Overlapping STOREs and a STORE_ACC with its maximum, all ending exactly at 2^40. Each AW
    that overlaps an outstanding burst is held until that burst's B response, and the later
    data stands."""
    env = Env(dut, 42, base=ADDRESS_TOP - MEM_SIZE, write_latency=(60, 60))
    await env.start()
    env.tmem_write_random(26)
    env.acc_write_random(27)
    env.axi.fill_random(28)
    initial = env.axi.mem.copy()
    word = env.rng.getrandbits(32)
    stub = EpiStub(env, [word])
    cocotb.start_soon(stub.run())

    # Two STOREs of one 64-byte row, then two of a 1 KiB row, each pair from different tmem
    row = Tensor(ADDRESS_TOP - 64, 4, [16, 1, 1, 1], [0, 64, 64, 64])
    wide = Tensor(ADDRESS_TOP - 1024, 4, [256, 1, 1, 1], [0, 1024, 1024, 1024])
    stores = [
        (row, TmemDesc(0, 4, 0)),
        (row, TmemDesc(100, 4, 0)),
        (wide, TmemDesc(200, 64, 0)),
        (wide, TmemDesc(300, 64, 0)),
    ]
    expected = {}
    for slot, (tensor, tmem) in enumerate(stores):
        box = Box([0, 0, 0, 0], tensor.extent)
        image = expect_store(lambda a: env.tmem_byte(a, 0), tensor, box, tmem)
        expected.update(image)
        env.axi.write_allowed |= set(image)
        await env.send("store", store_req(slot, tensor, box, tmem))

    # A 64 x 16 tile whose last row ends at 2^40, with its maximum in the last 4 bytes
    tile = Tensor(ADDRESS_TOP - 4096, 4, [16, 64, 1, 1], [0, 64, 4096, 4096])
    amax_tensor = Tensor(ADDRESS_TOP - 16, 4, [4, 1, 1, 1], [0, 16, 16, 16])
    tile_image = expect_store_acc(env.acc_word, tile, [0, 0, 0, 0], 0, 0, 16)
    amax_image = expect_amax(amax_tensor, [3, 0, 0, 0], word)
    assert set(amax_image) <= set(tile_image)
    expected.update(tile_image)
    expected.update(amax_image)
    env.axi.write_allowed |= set(tile_image)
    await env.send("store", store_req(len(stores), tile, Box([0, 0, 0, 0], [16, 64, 1, 1]),
                                      acc={"tile": 0, "col_block": 0, "n": 16},
                                      amax=(amax_tensor, [3, 0, 0, 0])))
    await env.wait_done("store", len(stores) + 1)
    await ClockCycles(dut.clk_i, 20)

    assert [(d["slot"], d["err"]) for d in env.store_done] == \
        [(slot, ERR["NONE"]) for slot in range(len(stores) + 1)], env.store_done
    assert not stub.amax_words, "the maximum beat was never taken"
    check_memory(env, expected, initial)
    env.check_axi()
    # each STORE pair, and the tile's last row with the maximum
    assert env.axi.overlapping_pairs() >= 3, f"{env.axi.overlapping_pairs()} overlapping pairs"


class CompletionSweep:
    """B responses in a set order: every burst but two as soon as it is due, then the error
    response and the one that completes the oldest STORE, offset cycles after the error."""

    def __init__(self, error_addr, complete_addr, others, offset):
        self.error_addr = error_addr
        self.complete_addr = complete_addr
        self.others = others  # bursts answered ahead of the pair
        self.offset = offset
        self.pair = None
        self.wait = 0

    def __call__(self, due):
        keys = (self.error_addr, self.complete_addr)
        if self.pair is None:
            early = [w for w in due if w["addr"] not in keys]
            if early:
                self.others -= 1
                return early[0]
            if self.others > 0 or len(due) < 2:
                return None
            first, second = keys if self.offset > 0 else keys[::-1]
            self.pair = [first, second]
            self.wait = abs(self.offset)
        if self.wait == abs(self.offset) and self.pair:
            first = self.pair.pop(0)
            self.wait -= 1
            return next(w for w in due if w["addr"] == first)
        if self.wait > 0:
            self.wait -= 1
            return None
        if self.pair:
            second = self.pair.pop(0)
            return next(w for w in due if w["addr"] == second)
        return due[0] if due else None


@cocotb.test()
async def store_in_fault_cycle(dut):
    """Four STOREs fill the engine and a STORE_ACC or STORE waits for room. The second STORE
    gets SLVERR, and the B response that completes the first is swept from 4 cycles before
    the error response to 2 cycles after it, so that the waiting command is taken in the cycle
    of the error at one point. It issues no AW and strobes no byte, and it retires as
    cancelled."""
    env = Env(dut, 43, write_latency=(4, 4))
    await env.start()
    env.tmem_write_random(29)
    env.acc_write_random(30)
    env.axi.fill_random(31)
    store = dut.u_tdma.u_store
    tensor = Tensor(MEM_BASE + 0x10000, 4, [256, 64, 1, 1], [0, 1024, 65536, 65536])
    acc_tensor = Tensor(MEM_BASE + 0x40000, 4, [64, 64, 1, 1], [0, 256, 16384, 16384])
    commands = [
        (Box([0, 0, 0, 0], [256, 4, 1, 1]), TmemDesc(0, 64, 0)),
        (Box([0, 8, 0, 0], [256, 2, 1, 1]), TmemDesc(1024, 64, 0)),
        (Box([0, 16, 0, 0], [256, 1, 1, 1]), TmemDesc(2048, 64, 0)),
        (Box([0, 20, 0, 0], [256, 1, 1, 1]), TmemDesc(3072, 64, 0)),
    ]
    images = [expect_store(lambda a: env.tmem_byte(a, 0), tensor, box, tmem)
              for box, tmem in commands]
    for image in images:
        env.axi.write_allowed |= set(image)
    error_addr = tensor.base + 9 * 1024
    complete_addr = tensor.base + 3 * 1024
    env.axi.write_poison.add(error_addr + 64)
    fifth_store = (Box([0, 32, 0, 0], [256, 8, 1, 1]), TmemDesc(4096, 64, 0))
    fifth_ranges = {
        "STORE_ACC": (acc_tensor.base, acc_tensor.base + 64 * 256),
        "STORE": (tensor.base + 32 * 1024, tensor.base + 40 * 1024),
    }

    # cycles in which the engine takes a request while it sees the error response
    coincidences = []
    failures = []

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            if int(store.alloc.value) and int(store.fault_event.value):
                coincidences.append((kind, offset))

    cocotb.start_soon(watch())
    kind, offset = None, None
    for kind in ("STORE_ACC", "STORE"):
        for offset in (-4, -3, -2, -1, 1, 2):
            env.axi.b_rule = CompletionSweep(error_addr, complete_addr, 6, offset)
            for slot, (box, tmem) in enumerate(commands):
                await env.send("store", store_req(slot, tensor, box, tmem))
            if kind == "STORE_ACC":
                fifth = store_req(4, acc_tensor, Box([0, 0, 0, 0], [64, 64, 1, 1]),
                                  acc={"tile": 0, "col_block": 0, "n": 64})
            else:
                fifth = store_req(4, tensor, *fifth_store)
            cocotb.start_soon(env.send("store", fifth))
            await env.wait_done("store", 5, limit=20_000)
            await ClockCycles(dut.clk_i, 20)

            point = f"{kind} with the completing B {offset:+d} cycles from the error"
            results = [(d["slot"], d["err"]) for d in env.store_done]
            if results != [(0, ERR["NONE"]), (1, ERR["AXI_SLVERR"]), (2, ERR["CANCELLED"]),
                           (3, ERR["CANCELLED"]), (4, ERR["CANCELLED"])]:
                failures.append(f"{point}: slots and codes {results}")
            if env.store_done[1]["addr"] != error_addr:
                failures.append(f"{point}: fault address {env.store_done[1]['addr']:#x}")
            if env.axi.b_error_cycle is None:
                failures.append(f"{point}: no error response")
            lo, hi = fifth_ranges[kind]
            late = [b for b in env.axi.aw_log if lo <= b["addr"] < hi]
            if late:
                failures.append(f"{point}: {len(late)} AWs of the waiting command, first "
                                f"{late[0]['addr']:#x} at cycle {late[0]['aw_cycle']}, error "
                                f"at {env.axi.b_error_cycle}")
            if env.axi.strobed_after_error > 1:
                failures.append(f"{point}: {env.axi.strobed_after_error} beats with strobes "
                                f"after the error")
            older = [a for a, v in images[0].items() if env.axi.mem[a - MEM_BASE] != v]
            if older:
                failures.append(f"{point}: {len(older)} bytes of the older STORE wrong")
            failures += [f"{point}: {text}" for text in
                         env.axi.errors + env.axi.overlap_errors()]
            env.axi.errors = []

            # the command unit holds abort while it retires the faulted queue
            dut.store_abort_i.value = 1
            await ClockCycles(dut.clk_i, 4)
            dut.store_abort_i.value = 0
            await ClockCycles(dut.clk_i, 4)
            env.store_done.clear()
            env.axi.b_error_cycle = None
            env.axi.strobed_after_error = 0
            env.axi.aw_log = []
            env.axi.written = {}

    dut._log.info(f"request taken in the error cycle at {coincidences}")
    failing = sorted({text.split(":")[0] for text in failures})
    assert not failures, "\n".join(failing + failures[:12])
    kinds = {k for k, _ in coincidences}
    assert kinds == {"STORE_ACC", "STORE"}, f"taken in the error cycle only at {coincidences}"

    # the killed STORE_ACCs leave no epilogue request or beat, and a later one runs in full
    assert not int(dut.epi_req_valid_o.value), "epilogue request still presented"
    assert not int(dut.u_epi.beat_valid_o.value), "epilogue beat still presented"
    env.axi.b_rule = None
    image = expect_store_acc(env.acc_word, acc_tensor, [0, 0, 0, 0], 0, 0, 64)
    env.axi.write_allowed |= set(image)
    await env.send("store", store_req(5, acc_tensor, Box([0, 0, 0, 0], [64, 64, 1, 1]),
                                      acc={"tile": 0, "col_block": 0, "n": 64}))
    await env.wait_done("store", 1, limit=20_000)
    assert (env.store_done[0]["slot"], env.store_done[0]["err"]) == (5, ERR["NONE"]), \
        env.store_done
    wrong = [a for a, v in image.items() if env.axi.mem[a - MEM_BASE] != v]
    assert not wrong, f"{len(wrong)} bytes of the later STORE_ACC wrong, first {wrong[0]:#x}"
    env.check_axi()


@cocotb.test()
async def store_error_aw_held(dut):
    """A B error arrives while the first AW of a younger STORE or STORE_ACC is presented with
    AWREADY low. The AW stays valid and unchanged until AWREADY, its W beats carry WSTRB zero,
    and the younger command issues nothing more."""
    env = Env(dut, 44, write_latency=(6, 6))
    await env.start()
    env.tmem_write_random(32)
    env.acc_write_random(34)
    env.axi.fill_random(33)
    initial = env.axi.mem.copy()
    tensor = Tensor(MEM_BASE + 0x20000, 4, [256, 8, 1, 1], [0, 4096, 32768, 32768])
    acc_tensor = Tensor(MEM_BASE + 0x40000, 4, [64, 64, 1, 1], [0, 256, 16384, 16384])
    older = (Box([0, 0, 0, 0], [16, 1, 1, 1]), TmemDesc(0, 4, 0))
    younger = (Box([0, 2, 0, 0], [256, 2, 1, 1]), TmemDesc(1000, 64, 0))
    older_image = expect_store(lambda a: env.tmem_byte(a, 0), tensor, *older)
    younger_images = {
        "STORE": expect_store(lambda a: env.tmem_byte(a, 0), tensor, *younger),
        "STORE_ACC": expect_store_acc(env.acc_word, acc_tensor, [0, 0, 0, 0], 0, 0, 64),
    }
    younger_addrs = {"STORE": tensor.base + 2 * 4096, "STORE_ACC": acc_tensor.base}
    env.axi.write_allowed |= set(older_image)
    for image in younger_images.values():
        env.axi.write_allowed |= set(image)
    error_addr = tensor.base
    env.axi.write_poison.add(error_addr)

    # AWREADY for the older burst, then low until 8 cycles after the error response
    def aw_ready(cycle):
        if not env.axi.aw_log:
            return True
        error = env.axi.b_error_cycle
        return error is not None and cycle > error + 8

    env.axi.aw_ready_rule = aw_ready
    failures = []
    for kind in ("STORE", "STORE_ACC"):
        await env.send("store", store_req(0, tensor, *older))
        if kind == "STORE":
            await env.send("store", store_req(1, tensor, *younger))
        else:
            await env.send("store", store_req(1, acc_tensor, Box([0, 0, 0, 0], [64, 64, 1, 1]),
                                              acc={"tile": 0, "col_block": 0, "n": 64}))
        await env.wait_done("store", 2, limit=20_000)
        await ClockCycles(dut.clk_i, 40)

        results = [(d["slot"], d["err"]) for d in env.store_done]
        if results != [(0, ERR["AXI_SLVERR"]), (1, ERR["CANCELLED"])]:
            failures.append(f"{kind}: slots and codes {results}")
        if env.store_done[0]["addr"] != error_addr:
            failures.append(f"{kind}: fault address {env.store_done[0]['addr']:#x}")
        error = env.axi.b_error_cycle
        held = [b for b in env.axi.aw_log if b["addr"] != error_addr]
        if error is None:
            failures.append(f"{kind}: no error response")
        elif [b["addr"] for b in held] != [younger_addrs[kind]]:
            failures.append(f"{kind}: AWs after the older one {[hex(b['addr']) for b in held]}")
        else:
            burst = held[0]
            if not burst["shown_cycle"] <= error < burst["aw_cycle"]:
                failures.append(f"{kind}: AW shown at {burst['shown_cycle']}, taken at "
                                f"{burst['aw_cycle']}, error at {error}")
            if burst["beat"] != burst["len"] + 1:
                failures.append(f"{kind}: {burst['beat']} W beats of {burst['len'] + 1}")
            if burst["lo"] is not None:
                failures.append(f"{kind}: held AW strobed {burst['lo']:#x}..{burst['hi']:#x}")
        if env.axi.strobed_after_error:
            failures.append(f"{kind}: {env.axi.strobed_after_error} strobed beats after the "
                            f"error")
        if [a for a, v in older_image.items() if env.axi.mem[a - MEM_BASE] != v]:
            failures.append(f"{kind}: older STORE bytes wrong")
        changed = [a for a in younger_images[kind]
                   if env.axi.mem[a - MEM_BASE] != initial[a - MEM_BASE]]
        if changed:
            failures.append(f"{kind}: {len(changed)} bytes of the younger command written")
        failures += [f"{kind}: {text}" for text in env.axi.errors + env.axi.overlap_errors()]
        env.axi.errors = []

        # abort retires the faulted queue before the next pair
        dut.store_abort_i.value = 1
        await ClockCycles(dut.clk_i, 4)
        dut.store_abort_i.value = 0
        await ClockCycles(dut.clk_i, 4)
        env.store_done.clear()
        env.axi.b_error_cycle = None
        env.axi.strobed_after_error = 0
        env.axi.aw_log = []
        env.axi.written = {}
    assert not failures, "\n".join(failures)


# BURST SHAPES
RUN_BYTES = 2048


def interface_runs(tensor, box):
    """Runs [lo, hi) of global bytes: in-bounds row parts in walk order, each joined to the
    run before it while contiguous in memory, the run staying within 2 KiB."""
    runs = []
    for _, coord in box.rows():
        inside = [coord[0] + e for e in range(box.size[0])
                  if tensor.inside([coord[0] + e] + coord[1:])]
        if not inside:
            if runs:
                runs.append(None)
            continue
        lo = tensor.addr([inside[0]] + coord[1:])
        hi = tensor.addr([inside[-1]] + coord[1:]) + tensor.esize
        last = runs[-1] if runs else None
        if last and last[1] == lo and hi - last[0] <= RUN_BYTES:
            runs[-1] = (last[0], hi)
        else:
            runs.append((lo, hi))
    return [run for run in runs if run]


def interface_bursts(runs):
    """(AxADDR, AxLEN, AxSIZE) of runs cut by Interface, Bursts: 64-byte beats from the first
    byte up to the last 64-byte boundary, the rest in 16-byte beats, at most 16 beats, never
    across 4 KiB."""
    bursts = []
    for lo, hi in runs:
        addr = lo
        wide_end = hi & ~63
        while addr < wide_end:
            first = addr & ~63
            beats = min(16, (wide_end - first) // 64, (PAGE - first % PAGE) // 64)
            bursts.append((addr, beats - 1, 6))
            addr = first + 64 * beats
        if addr < hi:
            bursts.append((addr, (hi - addr) // 16 - 1, 4))
    return bursts


PAGE = 4096

# Tensor (base offset, element size, extents, strides), box, tmem placement
BURST_CASES = [
    # 64 contiguous 16-byte rows into tmem at stride 2
    ((0x1000, 2, [8, 64, 1, 1], [0, 16, 1024, 1024]), ([0, 0, 0, 0], [8, 64, 1, 1]), (0, 2, 0)),
    # 16 contiguous 64-byte rows at tmem stride 8
    ((0x2000, 2, [32, 16, 1, 1], [0, 64, 1024, 1024]), ([0, 0, 0, 0], [32, 16, 1, 1]),
     (200, 8, 3)),
    # one 16-byte row from 0x30 to 0x40
    ((0x3030, 2, [8, 1, 1, 1], [0, 16, 16, 16]), ([0, 0, 0, 0], [8, 1, 1, 1]), (400, 1, 0)),
    # one 976-byte row from 0x50
    ((0x4050, 2, [488, 1, 1, 1], [0, 976, 976, 976]), ([0, 0, 0, 0], [488, 1, 1, 1]),
     (500, 61, 6)),
    # 48-byte rows from 0x10, several to a beat, at a tmem stride of 5
    ((0x5010, 4, [12, 40, 1, 1], [0, 48, 1920, 1920]), ([0, 0, 0, 0], [12, 40, 1, 1]),
     (600, 5, 6)),
    # 32-byte rows, a lead cut off by the tensor start, crossing a 4 KiB boundary
    ((0x6f20, 1, [32, 24, 1, 1], [0, 32, 768, 768]), ([-16, 0, 0, 0], [48, 24, 1, 1]),
     (900, 4, 2)),
    # three contiguous rows of 1,008 bytes, two of which fit a 2 KiB run
    ((0x8040, 4, [252, 3, 1, 1], [0, 1008, 3024, 3024]), ([0, 0, 0, 0], [252, 3, 1, 1]),
     (1200, 64, 0)),
]


# Runs that end short of, at or just past a 64-byte boundary, rows split by out-of-bounds
# rows, and rows clipped on either side
RUN_EDGE_CASES = [
    # one row [0x10, 0x30), short of the first 64-byte boundary
    ((0xA010, 2, [16, 1, 1, 1], [0, 32, 32, 32]), ([0, 0, 0, 0], [16, 1, 1, 1]), (0, 2, 0)),
    # one row [0x10, 0x40), ending at it
    ((0xA110, 2, [24, 1, 1, 1], [0, 48, 48, 48]), ([0, 0, 0, 0], [24, 1, 1, 1]), (10, 3, 1)),
    # one row [0x10, 0x50), one chunk past it
    ((0xA210, 2, [32, 1, 1, 1], [0, 64, 64, 64]), ([0, 0, 0, 0], [32, 1, 1, 1]), (20, 4, 2)),
    # 129 contiguous 16-byte rows from 0xC10, a full 2 KiB run across 4 KiB and one row more
    ((0xBC10, 2, [8, 129, 1, 1], [0, 16, 2064, 2064]), ([0, 0, 0, 0], [8, 129, 1, 1]),
     (100, 1, 0)),
    # rows one chunk apart in dimension 2, each followed by an out-of-bounds row of dimension 1
    ((0xD030, 2, [8, 1, 4, 1], [0, 16, 16, 64]), ([0, 0, 0, 0], [8, 2, 4, 1]), (300, 3, 4)),
    # the same with out-of-bounds rows in front, behind and in dimension 3
    ((0xD130, 2, [8, 1, 4, 2], [0, 16, 16, 64]), ([0, -1, -1, 0], [8, 3, 6, 2]), (400, 2, 5)),
    # packed 48-byte rows, box 16 bytes left of the tensor and 64 bytes wide
    ((0xE010, 4, [12, 20, 1, 1], [0, 48, 960, 960]), ([-4, 0, 0, 0], [16, 20, 1, 1]),
     (500, 5, 3)),
    # the same box clipped on the right
    ((0xE810, 4, [12, 20, 1, 1], [0, 48, 960, 960]), ([0, 0, 0, 0], [16, 20, 1, 1]),
     (700, 4, 6)),
    # the same box 16 bytes in, clipped by two chunks on the right
    ((0xF010, 4, [12, 20, 1, 1], [0, 48, 960, 960]), ([4, 0, 0, 0], [16, 20, 1, 1]),
     (900, 4, 0)),
]


def burst_case(cases, index):
    (offset, esize, extent, stride), (start, size), (base, tstride, mode) = cases[index]
    return (Tensor(MEM_BASE + offset, esize, extent, stride), Box(start, size),
            TmemDesc(base, tstride, mode))


async def check_burst_shapes(dut, kind, cases):
    env = Env(dut, 34)
    await env.start()
    env.axi.fill_random(25)
    env.tmem_write_random(26)
    env.axi.aw_inside_box = True
    initial = env.axi.mem.copy()
    wrong = []
    for slot in range(len(cases)):
        tensor, box, tmem = burst_case(cases, slot)
        expected = interface_bursts(interface_runs(tensor, box))
        if kind == "load":
            env.axi.read_allowed |= read_allowed(tensor, box)
            image, nbytes = expect_load(env.axi.mem, MEM_BASE, tensor, box, tmem)
            issued = len(env.axi.ar_log)
            await env.send("load", load_req(slot, tensor, box, tmem))
            await env.wait_done("load", slot + 1)
            done = env.load_done[slot]
            assert (done["err"], done["bytes"]) == (ERR["NONE"], nbytes), done
            check_tmem(env, physical(image, tmem.swizzle))
            got = env.axi.ar_log[issued:]
        else:
            image = expect_store(lambda a, m=tmem.swizzle: env.tmem_byte(a, m), tensor, box,
                                 tmem)
            env.axi.write_allowed |= set(image)
            issued = len(env.axi.aw_log)
            await env.send("store", store_req(slot, tensor, box, tmem))
            await env.wait_done("store", slot + 1)
            assert env.store_done[slot]["err"] == ERR["NONE"], env.store_done[slot]
            got = [(w["addr"], w["len"], w["size"]) for w in env.axi.aw_log[issued:]]
        if got != expected:
            wrong.append(f"case {slot}: {[(hex(a), n, s) for a, n, s in got[:6]]} "
                         f"({len(got)} bursts), expected "
                         f"{[(hex(a), n, s) for a, n, s in expected[:6]]} ({len(expected)})")
    if kind == "store":
        await ClockCycles(dut.clk_i, 20)
        every = {}
        for slot in range(len(cases)):
            tensor, box, tmem = burst_case(cases, slot)
            every.update(expect_store(lambda a, m=tmem.swizzle: env.tmem_byte(a, m), tensor, box,
                                      tmem))
        check_memory(env, every, initial)
        twice = [a for a, n in env.axi.written.items() if n != 1]
        assert not twice, f"{len(twice)} bytes written more than once, first {twice[0]:#x}"
    env.check_axi()
    assert not wrong, "\n".join(wrong)


@cocotb.test()
async def load_burst_shapes(dut):
    """LOAD bursts of contiguous rows at any tmem stride, and of unaligned rows, have the
    shapes of Interface, Bursts, and every byte lands at its place in tmem."""
    await check_burst_shapes(dut, "load", BURST_CASES)


@cocotb.test()
async def store_burst_shapes(dut):
    """STORE bursts of the same boxes have the same shapes, with WSTRB exactly the box."""
    await check_burst_shapes(dut, "store", BURST_CASES)


@cocotb.test()
async def load_run_edges(dut):
    """LOAD runs short of, at and past a 64-byte boundary, a 2 KiB run and one row more, rows
    split by out-of-bounds rows and rows clipped on either side: bursts address only box
    bytes, every in-bounds row lands in its own tmem row and the rest is zero filled."""
    await check_burst_shapes(dut, "load", RUN_EDGE_CASES)


@cocotb.test()
async def store_run_edges(dut):
    """STOREs of the same boxes address only box bytes and write exactly the in-bounds ones."""
    await check_burst_shapes(dut, "store", RUN_EDGE_CASES)
