"""cocotb tests of the epilogue, checked against the numerics of the reference model."""

import os
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model import formats
from model import numerics

CLOCK_NS = 2
ROWS = 64
COLS = 256
SEG_WORDS = 32
LANES = 4
CHUNK_BITS = 128
TMEM_CHUNKS = 16384
READ_LATENCY = 2
FP8_BUILT = os.environ.get("EPI_FP8_OUT", "1") == "1"

OUT_CODES = {"raw": 0, "fp32": 1, "fp16": 2, "bf16": 3, "e4m3": 4, "e5m2": 5}
OUT_BYTES = {"raw": 4, "fp32": 4, "fp16": 2, "bf16": 2, "e4m3": 1, "e5m2": 1}
ARITH_FORMATS = ["fp32", "fp16", "bf16"] + (["e4m3", "e5m2"] if FP8_BUILT else [])

# Exponent windows (unbiased) that reach past both ends of each output format
EXP_WINDOW = {"fp32": (-150, 128), "raw": (-150, 128), "fp16": (-27, 17), "bf16": (-150, 128),
              "e4m3": (-12, 10), "e5m2": (-19, 17)}


# FIELD PACKING


def pack_fields(fields):
    """Pack (value, width) pairs, first pair in the most significant bits."""
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def fp32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class Tile:
    """One STORE_ACC as the epilogue sees it."""

    def __init__(self, n, col_block, out_fmt="raw", relu=False, scale_en=False, bias_en=False,
                 amax_en=False, acc_int=False, tile=0, scale_base=0, bias_base=0,
                 rows=(0, ROWS), cols=None):
        self.n = n
        self.col_block = col_block
        self.out_fmt = out_fmt
        self.relu = relu
        self.scale_en = scale_en
        self.bias_en = bias_en
        self.amax_en = amax_en
        self.acc_int = acc_int
        self.tile = tile
        self.scale_base = scale_base
        self.bias_base = bias_base
        self.rows = rows
        self.cols = cols if cols is not None else (0, n)
        self.scale = []
        self.bias = []

    def packed(self):
        params = pack_fields([
            (self.tile, 1), (self.col_block, 5), (self.n // 8 - 1, 5),
            (OUT_CODES[self.out_fmt], 3), (self.relu, 1), (self.scale_en, 1), (self.bias_en, 1),
            (self.scale_base, 14), (self.bias_base, 14), (self.amax_en, 1), (self.acc_int, 1)])
        return pack_fields([(params, 47), (self.rows[0], 7), (self.rows[1], 7),
                            (self.cols[0], 9), (self.cols[1], 9)])

    def describe(self):
        return (f"N={self.n} col_block={self.col_block} {self.out_fmt} relu={int(self.relu)} "
                f"scale={int(self.scale_en)} bias={int(self.bias_en)} int={int(self.acc_int)} "
                f"amax={int(self.amax_en)} rows={self.rows} cols={self.cols}")


# EXPECTED OUTPUT FROM THE MODEL


def expected_beats(tile, acc):
    """Beats (data, bytes, row_last, amax) of a tile, computed with the model numerics."""
    esize = OUT_BYTES[tile.out_fmt]
    beats = []
    seen = []
    for r in range(ROWS):
        row = bytearray()
        for j in range(tile.n):
            word = acc[tile.tile][r][tile.col_block * 8 + j]
            if tile.out_fmt == "raw":
                out = word
                _, value = numerics.epilogue(word, int_acc=tile.acc_int)
            else:
                out, value = numerics.epilogue(
                    word, tile.scale[j] if tile.scale_en else None,
                    tile.bias[j] if tile.bias_en else None, tile.relu, tile.out_fmt,
                    tile.acc_int)
            row += out.to_bytes(esize, "little")
            if tile.rows[0] <= r < tile.rows[1] and tile.cols[0] <= j < tile.cols[1]:
                seen.append(value)
        for start in range(0, len(row), 64):
            chunk = bytes(row[start:start + 64])
            beats.append((int.from_bytes(chunk, "little"), len(chunk),
                          start + 64 >= len(row), False))
    if tile.amax_en:
        beats.append((numerics.abs_max(seen), 4, True, True))
    return beats


# VALUE GENERATORS


class Values:
    """Random FP32 and INT32 words with the corners of each output format."""

    def __init__(self, rng):
        self.rng = rng

    def fp32_in(self, lo, hi):
        rng = self.rng
        exp = rng.randint(lo, hi)
        if exp < -126:
            bits = rng.getrandbits(23) >> min(23, -126 - exp)
            bits = max(bits, 1)
        elif exp > 127:
            bits = 0x7F800000
        else:
            bits = ((exp + 127) << 23) | rng.getrandbits(23)
        return bits | (rng.getrandbits(1) << 31)

    def tie(self, fmt):
        """FP32 value halfway between two neighbours of fmt, or past its largest value."""
        rng = self.rng
        info = formats.FORMATS[fmt]
        top = info.max_code
        code = rng.randint(0, top)
        low = formats.to_float(fmt, code)
        if code == top:
            high = low + (low - formats.to_float(fmt, code - 1))
        else:
            high = formats.to_float(fmt, code + 1)
        return fp32_bits((low + high) / 2) | (rng.getrandbits(1) << 31)

    def special(self):
        rng = self.rng
        sign = rng.getrandbits(1) << 31
        return rng.choice([
            0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
            0x7F800000 | max(1, rng.getrandbits(22)), 0x7F7FFFFF | sign, 0x00000001 | sign,
            0x007FFFFF | sign, 0x00800000 | sign, rng.getrandbits(23) | sign])

    def fp32(self, out_fmt):
        rng = self.rng
        pick = rng.random()
        if pick < 0.08:
            return self.special()
        if pick < 0.20 and out_fmt in ("fp16", "bf16", "e4m3", "e5m2"):
            return self.tie(out_fmt)
        if pick < 0.25:
            return self.fp32_in(-150, 128)
        return self.fp32_in(*EXP_WINDOW[out_fmt])

    def int32(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.05:
            return rng.choice([0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x80000001])
        if pick < 0.30:
            # halfway between two FP32 values
            width = rng.randint(25, 31)
            drop = width - 24
            value = (1 << (width - 1)) | rng.getrandbits(width - 1)
            value = (value >> drop << drop) | (1 << (drop - 1))
            return (-value) & 0xFFFFFFFF if rng.getrandbits(1) else value
        return rng.getrandbits(rng.randint(1, 32))

    def scale(self, out_fmt):
        rng = self.rng
        pick = rng.random()
        if pick < 0.04:
            return self.special()
        if pick < 0.10:
            return 0x3F800000 | (rng.getrandbits(1) << 31)
        lo, hi = (-8, 8) if out_fmt in ("e4m3", "e5m2", "fp16") else (-60, 60)
        return self.fp32_in(lo, hi)

    def bias(self, out_fmt):
        rng = self.rng
        if rng.random() < 0.04:
            return self.special()
        return self.fp32_in(*EXP_WINDOW[out_fmt])


# BENCH


class EpiBench:
    def __init__(self, dut, seed, stall=0.2):
        self.dut = dut
        self.rng = random.Random(seed)
        self.values = Values(self.rng)
        self.acc = [[[0] * COLS for _ in range(ROWS)] for _ in range(2)]
        self.tmem = {}
        self.beats = []
        self.acc_ready_stall = stall
        self.acc_hold = stall  # share of accepted reads that acc holds for a cycle
        self.acc_held = None
        self.held_reads = 0
        self.grant_stall = stall
        self.beat_stall = stall
        self.acc_pipe = [None] * READ_LATENCY
        self.tmem_pipe = [[None] * LANES for _ in range(READ_LATENCY)]
        self.held = [None] * LANES
        self.lane_queue = [[] for _ in range(LANES)]
        self.cycle = 0
        self.max_stall = 0
        self.waits = [0] * LANES
        self.beat_cycles = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        await self.reset()
        cocotb.start_soon(self.drive())

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.req_valid_i.value = 0
        dut.req_i.value = 0
        dut.acc_rd_ready_i.value = 0
        dut.acc_rd_rsp_i.value = 0
        dut.tmem_rd_rdy_i.value = 0
        dut.tmem_rd_rsp_i.value = 0
        dut.beat_ready_i.value = 0
        self.acc_pipe = [None] * READ_LATENCY
        self.acc_held = None
        self.tmem_pipe = [[None] * LANES for _ in range(READ_LATENCY)]
        self.held = [None] * LANES
        self.lane_queue = [[] for _ in range(LANES)]
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def drive(self):
        """Accumulator, tile memory and beat sink, decided at each falling edge."""
        dut = self.dut
        rng = self.rng
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if not dut.rst_ni.value:
                continue

            # accumulator segment port
            response = self.acc_pipe.pop(0)
            rsp = 0
            if response is not None:
                tile, row, seg = response
                words = self.acc[tile][row][seg * SEG_WORDS:(seg + 1) * SEG_WORDS]
                rsp = 1 << (SEG_WORDS * 32)
                for i, word in enumerate(words):
                    rsp |= word << (32 * i)
            dut.acc_rd_rsp_i.value = rsp
            # A held read is made one cycle after its acceptance, with the
            # ready low in that cycle, as acc does when the MMA reads its tile.
            request = int(dut.acc_rd_req_o.value)
            if self.acc_held is not None:
                ready = False
                self.acc_pipe.append(self.acc_held)
                self.acc_held = None
            else:
                ready = rng.random() >= self.acc_ready_stall
                accepted = None
                if ready and request >> 10 & 1:
                    accepted = (request >> 9 & 1, request >> 3 & 0x3F, request & 7)
                if accepted is not None and rng.random() < self.acc_hold:
                    self.acc_held = accepted
                    self.held_reads += 1
                    accepted = None
                self.acc_pipe.append(accepted)
            dut.acc_rd_ready_i.value = int(ready)

            # tile memory epilogue lanes
            # Each lane accepts into a two-entry buffer and takes its head to the bank unless
            # it stalls, so a response can come any number of cycles after acceptance.
            returned = self.tmem_pipe.pop(0)
            rsp = 0
            for lane, chunk in enumerate(returned):
                if chunk is not None:
                    rsp |= 1 << (LANES * CHUNK_BITS + lane)
                    rsp |= self.tmem.get(chunk, 0) << (CHUNK_BITS * lane)
            dut.tmem_rd_rsp_i.value = rsp
            request = int(dut.tmem_rd_req_o.value)
            ready = [len(queue) < 2 for queue in self.lane_queue]
            dut.tmem_rd_rdy_i.value = sum(int(r) << lane for lane, r in enumerate(ready))
            granted = [None] * LANES
            for lane in range(LANES):
                queue = self.lane_queue[lane]
                if request >> (56 + lane) & 1:
                    bank = request >> (32 + 6 * lane) & 0x3F
                    row = request >> (8 * lane) & 0xFF
                    chunk = row << 6 | bank
                    if self.held[lane] is not None:
                        assert self.held[lane] == chunk, f"lane {lane} changed an unaccepted request"
                    if ready[lane]:
                        queue.append(chunk)
                        self.held[lane] = None
                        self.waits[lane] = 0
                    else:
                        self.held[lane] = chunk
                        self.waits[lane] += 1
                else:
                    assert self.held[lane] is None, f"lane {lane} dropped an unaccepted request"
                if queue and rng.random() >= self.grant_stall:
                    granted[lane] = queue.pop(0)
            self.tmem_pipe.append(granted)

            # beat sink
            ready = rng.random() >= self.beat_stall
            dut.beat_ready_i.value = int(ready)
            if ready and dut.beat_valid_o.value:
                beat = int(dut.beat_o.value)
                self.beats.append((beat >> 9, beat >> 2 & 0x7F, beat >> 1 & 1, beat & 1))

    async def send(self, tile, now=False):
        """Present one request until it is accepted; now drives it in the current cycle."""
        dut = self.dut
        if not now:
            await FallingEdge(dut.clk_i)
        dut.req_i.value = tile.packed()
        dut.req_valid_i.value = 1
        # sampled mid-cycle, so this is the ready of the cycle the request is presented in
        while not dut.req_ready_o.value:
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0

    async def expect(self, tiles, expected, first, timeout=None):
        """Wait for the beats of tiles and compare them with the expected lists."""
        dut = self.dut
        total = sum(len(beats) for beats in expected)
        limit = timeout or 4000 + 40 * total
        waited = 0
        while len(self.beats) - first < total:
            await RisingEdge(dut.clk_i)
            waited += 1
            assert waited < limit, (f"watchdog: {len(self.beats) - first} of {total} beats "
                                    f"({tiles[0].describe()})")
        got = iter(self.beats[first:first + total])
        for tile, beats in zip(tiles, expected):
            for index, want in enumerate(beats):
                have = next(got)
                data, nbytes, row_last, amax = want
                mask = (1 << (8 * nbytes)) - 1
                ok = (have[1] == nbytes and have[2] == row_last and have[3] == amax
                      and (have[0] & mask) == data)
                assert ok, (f"beat {index} of {tile.describe()}: expected bytes={nbytes} "
                            f"row_last={int(row_last)} amax={int(amax)} data={data:#x}, got "
                            f"bytes={have[1]} row_last={have[2]} amax={have[3]} "
                            f"data={have[0] & mask:#x}")
        return total

    async def run_tile(self, tile, now=False, timeout=None):
        """Send one request and check every beat it returns against the model."""
        expected = expected_beats(tile, self.acc)
        first = len(self.beats)
        await self.send(tile, now)
        return await self.expect([tile], [expected], first, timeout)

    # STIMULUS

    def fill(self, tile):
        """Random accumulator words for the tile's region and, if used, its vectors."""
        fmt = "fp32" if tile.out_fmt == "raw" else tile.out_fmt
        for r in range(ROWS):
            for j in range(tile.n):
                column = tile.col_block * 8 + j
                word = self.values.int32() if tile.acc_int else self.values.fp32(fmt)
                self.acc[tile.tile][r][column] = word
        tile.scale = [self.values.scale(fmt) for _ in range(tile.n)]
        tile.bias = [self.values.bias(fmt) for _ in range(tile.n)]
        chunks = tile.n // 4
        tile.scale_base = self.rng.randint(0, TMEM_CHUNKS - chunks)
        tile.bias_base = self.rng.randint(0, TMEM_CHUNKS - chunks)
        self.place(tile.scale_base, tile.scale)
        self.place(tile.bias_base, tile.bias)

    def place(self, base, words):
        for index in range(0, len(words), 4):
            value = 0
            for w, word in enumerate(words[index:index + 4]):
                value |= word << (32 * w)
            self.tmem[base + index // 4] = value

    def random_bounds(self, tile):
        rng = self.rng
        pick = rng.random()
        if pick < 0.4:
            return
        row_lo = rng.randint(0, ROWS)
        row_hi = rng.randint(row_lo, ROWS)
        col_lo = rng.randint(0, tile.n)
        col_hi = rng.randint(col_lo, tile.n)
        tile.rows = (row_lo, row_hi)
        tile.cols = (col_lo, col_hi)

    def random_tile(self, n=None, col_block=None, out_fmt=None):
        rng = self.rng
        if n is None:
            n = 8 * rng.randint(1, 32)
        if col_block is None:
            col_block = rng.randint(0, 32 - n // 8)
        tile = Tile(n, col_block, out_fmt or rng.choice(["raw"] + ARITH_FORMATS),
                    relu=rng.random() < 0.5, scale_en=rng.random() < 0.6,
                    bias_en=rng.random() < 0.6, amax_en=rng.random() < 0.7,
                    acc_int=rng.random() < 0.3, tile=rng.getrandbits(1))
        self.random_bounds(tile)
        self.fill(tile)
        return tile


# TESTS


@cocotb.test()
async def every_shape_raw(dut):
    """Raw words for every N at every column offset within a segment."""
    bench = EpiBench(dut, seed=11)
    await bench.start()
    rng = bench.rng
    for n in range(8, COLS + 8, 8):
        for offset in range(4):
            blocks = [b for b in range(32 - n // 8 + 1) if b % 4 == offset]
            if not blocks:
                continue
            tile = Tile(n, rng.choice(blocks), "raw", acc_int=rng.random() < 0.5,
                        amax_en=rng.random() < 0.5, tile=rng.getrandbits(1))
            bench.random_bounds(tile)
            bench.fill(tile)
            await bench.run_tile(tile)


@cocotb.test()
async def every_shape_converted(dut):
    """Every N at every column offset, rotating through the output formats and options."""
    bench = EpiBench(dut, seed=12)
    await bench.start()
    rng = bench.rng
    count = 0
    for n in range(8, COLS + 8, 8):
        for offset in range(4):
            blocks = [b for b in range(32 - n // 8 + 1) if b % 4 == offset]
            if not blocks:
                continue
            fmt = ARITH_FORMATS[count % len(ARITH_FORMATS)]
            count += 1
            tile = bench.random_tile(n, rng.choice(blocks), fmt)
            await bench.run_tile(tile)


@cocotb.test()
async def formats_and_options(dut):
    """Every output format with each combination of ReLU, scale, bias and word type."""
    bench = EpiBench(dut, seed=13)
    await bench.start()
    rng = bench.rng
    for fmt in ARITH_FORMATS:
        for relu in (False, True):
            for scale_en in (False, True):
                for bias_en in (False, True):
                    for acc_int in (False, True):
                        n = 8 * rng.randint(1, 8)
                        tile = Tile(n, rng.randint(0, 32 - n // 8), fmt, relu, scale_en,
                                    bias_en, amax_en=True, acc_int=acc_int,
                                    tile=rng.getrandbits(1))
                        bench.random_bounds(tile)
                        bench.fill(tile)
                        await bench.run_tile(tile)


@cocotb.test()
async def special_values(dut):
    """Infinities, NaNs, signed zeros, subnormals, ties and saturation in every format."""
    bench = EpiBench(dut, seed=14)
    await bench.start()
    rng = bench.rng
    values = bench.values
    corners = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
               0x7F800001, 0xFFBFFFFF, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
               0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000,
               fp32_bits(65504.0), fp32_bits(65520.0), fp32_bits(-65520.0), fp32_bits(65519.0),
               fp32_bits(448.0), fp32_bits(464.0), fp32_bits(-464.0), fp32_bits(480.0),
               fp32_bits(57344.0), fp32_bits(61440.0), fp32_bits(-61440.0),
               fp32_bits(2.0 ** -24), fp32_bits(2.0 ** -25), fp32_bits(3 * 2.0 ** -26),
               fp32_bits(2.0 ** -9), fp32_bits(2.0 ** -10), fp32_bits(2.0 ** -16),
               fp32_bits(2.0 ** -17), fp32_bits(-(2.0 ** -17)), 0x7F7F8000, 0x7F7FFFFF]
    scales = [0x3F800000, 0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000,
              0x00000001, 0x7F7FFFFF, 0x40000000, 0x3F000000, 0x00400000, 0x5F000000]
    biases = [0x80000000, 0x00000000, 0x7F800000, 0xFF800000, 0x7FA00000, 0x00000001,
              0x80000001, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF]
    for fmt in ARITH_FORMATS:
        for variant in range(4):
            n = 64
            tile = Tile(n, rng.choice([0, 5, 10, 23]), fmt, relu=variant & 1 == 1,
                        scale_en=variant >= 2, bias_en=variant >= 2, amax_en=True,
                        tile=variant & 1)
            for r in range(ROWS):
                for j in range(n):
                    if rng.random() < 0.6:
                        word = rng.choice(corners)
                    else:
                        word = values.tie(fmt) if fmt != "fp32" else values.fp32("fp32")
                    bench.acc[tile.tile][r][tile.col_block * 8 + j] = word
            tile.scale = [rng.choice(scales) for _ in range(n)]
            tile.bias = [rng.choice(biases) for _ in range(n)]
            tile.scale_base = 100 * variant
            tile.bias_base = 2000 + 100 * variant
            bench.place(tile.scale_base, tile.scale)
            bench.place(tile.bias_base, tile.bias)
            await bench.run_tile(tile)

    # INT32 extremes and conversion ties
    for fmt in ["raw"] + ARITH_FORMATS:
        tile = Tile(32, 7, fmt, amax_en=True, acc_int=True)
        words = [0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x80000001, 0x01000001, 0x01000003,
                 0xFEFFFFFF, 0x00FFFFFF, 0x02000002, 0x7FFFFFC0, 0x7FFFFF80, 0x7FFFFF7F]
        for r in range(ROWS):
            for j in range(32):
                bench.acc[0][r][56 + j] = rng.choice(words) if rng.random() < 0.5 else values.int32()
        await bench.run_tile(tile)


@cocotb.test()
async def amax_edges(dut):
    """Absolute maximum with empty, single-element and edge ranges, and with NaN in or out."""
    bench = EpiBench(dut, seed=15)
    await bench.start()
    rng = bench.rng
    cases = [((0, 64), (0, 64)), ((0, 0), (0, 64)), ((0, 64), (0, 0)), ((64, 64), (64, 64)),
             ((63, 64), (63, 64)), ((0, 1), (0, 1)), ((0, 1), (63, 64)), ((63, 64), (0, 1)),
             ((10, 11), (31, 33)), ((5, 60), (1, 63)), ((32, 33), (0, 64))]
    for fmt in ["raw", "fp16", "fp32"] + (["e4m3"] if FP8_BUILT else []):
        for rows, cols in cases:
            tile = Tile(64, rng.randint(0, 24), fmt, relu=rng.random() < 0.5, amax_en=True,
                        rows=rows, cols=cols, acc_int=fmt == "raw" and rng.random() < 0.5)
            bench.fill(tile)
            # one large value and one NaN, each placed in or out of the bounds
            for word in (0x7F000000, 0x7FC00001):
                r, j = rng.randrange(ROWS), rng.randrange(64)
                if not tile.acc_int:
                    bench.acc[0][r][tile.col_block * 8 + j] = word
            await bench.run_tile(tile)

    # negative values only: with ReLU the maximum is +0
    tile = Tile(32, 3, "fp16", relu=True, amax_en=True)
    for r in range(ROWS):
        for j in range(32):
            bench.acc[0][r][24 + j] = 0x80000000 | bench.values.fp32_in(-20, 10)
    await bench.run_tile(tile)
    tile = Tile(32, 3, "fp16", relu=False, amax_en=True)
    await bench.run_tile(tile)


@cocotb.test()
async def heavy_backpressure(dut):
    """Long stalls on the beat port, the tile memory lanes and the accumulator port."""
    bench = EpiBench(dut, seed=16, stall=0.75)
    await bench.start()
    for _ in range(6):
        tile = bench.random_tile(n=8 * bench.rng.randint(1, 12))
        await bench.run_tile(tile)
    bench.beat_stall = 0.95
    bench.grant_stall = 0.0
    await bench.run_tile(bench.random_tile(n=64, out_fmt="fp16"))
    bench.beat_stall = 0.0
    bench.grant_stall = 0.95
    await bench.run_tile(bench.random_tile(n=128, out_fmt="bf16"))


@cocotb.test()
async def random_tiles(dut):
    """Random tiles back to back with moderate stalls everywhere."""
    bench = EpiBench(dut, seed=17, stall=0.3)
    await bench.start()
    for _ in range(24):
        await bench.run_tile(bench.random_tile())


@cocotb.test()
async def beat_rate(dut):
    """With no stalls a 16-bit output leaves one full beat per cycle."""
    bench = EpiBench(dut, seed=18, stall=0.0)
    await bench.start()
    tile = Tile(256, 0, "fp16", scale_en=True, bias_en=True)
    bench.fill(tile)
    start = bench.cycle
    beats = await bench.run_tile(tile)
    cycles = bench.cycle - start
    dut._log.info("fp16 N=256 tile: %d beats in %d cycles", beats, cycles)
    # 512 beats, plus vector load and pipeline fill
    assert cycles <= beats + 80, f"{beats} beats took {cycles} cycles"


@cocotb.test()
async def reset_mid_tile(dut):
    """A reset in the middle of a tile leaves no stale beat, and a request in the first cycle
    after the reset is served exactly."""
    bench = EpiBench(dut, seed=19, stall=0.2)
    await bench.start()
    for fmt in ("fp16", "raw"):
        tile = bench.random_tile(n=128, out_fmt=fmt)
        await bench.send(tile)
        for _ in range(150):
            await RisingEdge(dut.clk_i)
        assert bench.beats, "no beat before the reset"
        await bench.reset(cycles=2)
        before = len(bench.beats)
        await bench.run_tile(bench.random_tile(n=64, out_fmt="bf16"), now=True)
        assert len(bench.beats) > before
    await bench.reset(cycles=2)
    for _ in range(20):
        await RisingEdge(dut.clk_i)
        assert not dut.beat_valid_o.value, "beat after reset"


@cocotb.test()
async def back_to_back(dut):
    """Requests held valid while the previous tile drains run in order without a gap."""
    bench = EpiBench(dut, seed=20, stall=0.25)
    await bench.start()
    rng = bench.rng
    for bank in range(2):
        for r in range(ROWS):
            for c in range(COLS):
                bench.acc[bank][r][c] = (bench.values.int32() if r % 2
                                         else bench.values.fp32(rng.choice(ARITH_FORMATS)))
    tiles, expected = [], []
    for index in range(10):
        n = 8 * rng.randint(1, 32)
        tile = Tile(n, rng.randint(0, 32 - n // 8), rng.choice(["raw"] + ARITH_FORMATS),
                    relu=rng.random() < 0.5, scale_en=rng.random() < 0.7,
                    bias_en=rng.random() < 0.7, amax_en=rng.random() < 0.7,
                    acc_int=rng.random() < 0.3, tile=rng.getrandbits(1))
        bench.random_bounds(tile)
        fmt = "fp32" if tile.out_fmt == "raw" else tile.out_fmt
        tile.scale = [bench.values.scale(fmt) for _ in range(n)]
        tile.bias = [bench.values.bias(fmt) for _ in range(n)]
        tile.scale_base = 128 * index
        tile.bias_base = 4096 + 128 * index
        bench.place(tile.scale_base, tile.scale)
        bench.place(tile.bias_base, tile.bias)
        tiles.append(tile)
        expected.append(expected_beats(tile, bench.acc))
    first = len(bench.beats)

    async def sender():
        await bench.send(tiles[0])
        for tile in tiles[1:]:
            await bench.send(tile, now=True)

    cocotb.start_soon(sender())
    await bench.expect(tiles, expected, first)
    assert bench.held_reads > 100, "no accumulator read was held"
