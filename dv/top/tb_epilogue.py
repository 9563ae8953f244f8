import numpy as np
import cocotb

import stimulus as st
from env import Env, MemoryTiming
from model import commands as cm
from tb_formats_staging import FULL_BUILD, Operand, Staging, mma, run_stream

OUT_FORMATS = [cm.OUT_FP32, cm.OUT_FP16, cm.OUT_BF16, cm.OUT_E4M3, cm.OUT_E5M2]
OUT_ESIZE = {cm.OUT_RAW: cm.ESZ_4, cm.OUT_FP32: cm.ESZ_4, cm.OUT_FP16: cm.ESZ_2,
             cm.OUT_BF16: cm.ESZ_2, cm.OUT_E4M3: cm.ESZ_1, cm.OUT_E5M2: cm.ESZ_1}
OUT_BASE = 0x8_0000_0000
AMAX_BASE = 0x9_0000_0030  # 48 bytes into a 64-byte line
AMAX_TABLE = 7


async def start(dut, seed):
    timing = MemoryTiming(read_latency=(4, 40), write_latency=(4, 40), w_stall=0.1, b_stall=0.1)
    env = Env(dut, seed=seed, timing=timing, features=FULL_BUILD)
    await env.start()
    return env


def begin(env):
    env.memory.pages.clear()
    env.memory.pages.update(env.initial.copy().pages)
    return env.new_model()


# ACCUMULATOR CONTENT
def fp16_codes(rng, shape):
    """FP16 codes over a wide range, with infinities, a NaN and subnormals in a few rows."""
    values = rng.uniform(1, 2, shape) * np.exp2(rng.integers(-14, 9, shape))
    values *= np.where(rng.random(shape) < 0.5, -1, 1)
    codes = values.astype(np.float16).view(np.uint16).astype(np.int64)
    if shape[0] == 64:
        codes[5, 0], codes[9, 3], codes[13, 7] = 0x7C00, 0x7E00, 0xFC00
        codes[21] = rng.integers(1, 0x400, shape[1])
    return codes


def random_words(rng, count, low=-40, high=20):
    """FP32 scale or bias words: random sign and mantissa, exponents from low to high."""
    values = rng.uniform(1, 2, count) * np.exp2(rng.integers(low, high + 1, count))
    values *= np.where(rng.random(count) < 0.3, -1, 1)
    words = values.astype(np.float32).view(np.uint32)
    words[rng.random(count) < 0.05] = 0x80000000
    return words


class Setup:
    """Operands, scale and bias vectors in tile memory, and MMAs that fill both tiles.

    Each tile gets FP32 words from its own FP16 MMA over all 256 columns. With integer set,
    two chained INT8 MMAs of K = 1024 then put INT32 words in columns 0 to 63 of tile 1,
    and their large rows exceed 2^24. Every STORE_ACC waits for the MMA barrier.
    """

    def __init__(self, env, rng, integer=False):
        self.builder = st.Builder()
        staging = Staging(env.initial, 0x1000_0000)
        a16 = Operand("fp16", fp16_codes(rng, (64, 16))).stage(staging)
        b16 = Operand("fp16", fp16_codes(rng, (256, 16))).stage(staging)
        other16 = Operand("fp16", fp16_codes(rng, (256, 16))).stage(staging)
        self.scales = random_words(rng, 256)
        self.biases = random_words(rng, 256, -30, 12)
        self.scale_base = staging.vector(self.scales)
        self.bias_base = staging.vector(self.biases)
        if integer:
            a8 = Operand("int8", self.int8_codes(rng, 64)).stage(staging)
            b8 = Operand("int8", self.int8_codes(rng, 64)).stage(staging)
        loaded = staging.finish(self.builder)
        self.done = self.builder.barrier(1, qsel=cm.Q_MMA)
        self.builder.add(cm.Nop(qsel=cm.Q_MMA).wait(loaded, 0))
        self.builder.add(mma(a16, b16, 256, tile=0))
        self.builder.add(mma(a16, other16, 256, tile=1))
        if integer:
            self.builder.add(mma(a8, b8, 64, tile=1))
            self.builder.add(mma(a8, b8, 64, tile=1, c_zero=False))
        self.builder.add(cm.Nop(qsel=cm.Q_MMA).arrive(self.done))
        self.builder.store_tensor(AMAX_TABLE, cm.ESZ_4, AMAX_BASE, [4096, 1, 1, 1], [0, 0, 0])
        self.stores = 0

    @staticmethod
    def int8_codes(rng, rows):
        """Rows of one sign and large magnitude, and rows of mixed values."""
        values = rng.integers(-128, 128, (rows, 1024))
        for row in range(0, rows, 2):
            sign = 1 if row % 4 else -1
            values[row] = sign * rng.integers(100, 128, 1024)
        return values & 0xFF

    def store(self, out_fmt, n, col_block=0, tile=0, relu=False, scale=False, bias=False,
              acc_int=False, extent=None, start=(0, 0), amax=True, table=None):
        """A STORE_ACC into its own output tensor; its amax goes to the next word."""
        number = self.stores
        self.stores += 1
        esize = OUT_ESIZE[out_fmt]
        columns, rows = extent or (n, 64)
        row_stride = -(-columns * cm.ESIZE_BYTES[esize] // 16) * 16
        table = number % 7 if table is None else table
        self.builder.store_tensor(table, esize, OUT_BASE + number * 0x10_0000,
                                  [columns, rows, 1, 1], [row_stride, row_stride * rows,
                                                          row_stride * rows])
        command = cm.StoreAcc(tensor=table, start=[start[0], start[1], 0, 0], tile=tile,
                              col_block=col_block, n=n, out_fmt=out_fmt, relu=relu,
                              scale_en=scale, bias_en=bias, scale_base=self.scale_base,
                              bias_base=self.bias_base, acc_int=acc_int, amax_en=amax,
                              amax_tensor=AMAX_TABLE, amax_start=[number, 0, 0, 0])
        return self.builder.add(command.wait(self.done, 0))

    async def run(self, env, timeout_cycles=150000):
        begin(env)
        await run_stream(env, self.builder.stream, timeout_cycles)
        assert env.model.error_history == []


# OUTPUT FORMATS AND OPTIONS
@cocotb.test()
async def epilogue_formats_fp32_acc(dut):
    """Every output format with and without ReLU, scale and bias, from FP32 words."""
    env = await start(dut, 61)
    setup = Setup(env, np.random.default_rng(61))
    for out_fmt in OUT_FORMATS:
        for options in range(8):
            setup.store(out_fmt, 32, col_block=4 + options, relu=bool(options & 1),
                        scale=bool(options & 2), bias=bool(options & 4))
    setup.store(cm.OUT_RAW, 32, col_block=2)
    await setup.run(env)


@cocotb.test()
async def epilogue_formats_int32_acc(dut):
    """Every output format with and without ReLU, scale and bias, from INT32 words."""
    env = await start(dut, 62)
    setup = Setup(env, np.random.default_rng(62), integer=True)
    for out_fmt in OUT_FORMATS:
        for options in range(8):
            setup.store(out_fmt, 64 - 8 * (options % 4), col_block=options % 4, tile=1,
                        relu=bool(options & 1), scale=bool(options & 2),
                        bias=bool(options & 4), acc_int=True)
    setup.store(cm.OUT_RAW, 64, tile=1, acc_int=True)
    await setup.run(env, timeout_cycles=250000)


# WIDTHS AND OFFSETS
def width_cases(every):
    """(N, column block) pairs: every offset with N = 8 and with its widest N, or all pairs."""
    for col_block in range(32):
        widths = range(1, 33 - col_block) if every else sorted({1, 32 - col_block})
        for blocks in widths:
            yield 8 * blocks, col_block


async def widths_and_offsets(dut, seed, every, raw_only=False):
    env = await start(dut, seed)
    setup = Setup(env, np.random.default_rng(seed))
    for index, (n, col_block) in enumerate(width_cases(every)):
        out_fmt = cm.OUT_RAW if raw_only else ([cm.OUT_RAW] + OUT_FORMATS)[index % 6]
        arithmetic = out_fmt != cm.OUT_RAW
        setup.store(out_fmt, n, col_block=col_block, tile=index % 2,
                    relu=bool(index & 2) and arithmetic, scale=arithmetic,
                    bias=bool(index & 4) and arithmetic, amax=index % 3 == 0 and not raw_only)
    await setup.run(env, timeout_cycles=400000 if every else 150000)


@cocotb.test()
async def epilogue_widths_and_offsets(dut):
    """Every column offset with N = 8 and with the widest N that fits, in every format."""
    await widths_and_offsets(dut, 63, every=False)


@cocotb.test()
async def epilogue_raw_widths_and_offsets(dut):
    """The same widths and offsets in raw mode without the absolute maximum."""
    await widths_and_offsets(dut, 68, every=False, raw_only=True)


@cocotb.test()
async def epilogue_every_width_and_offset(dut):
    """Every N from 8 to 256 at every column offset that it fits."""
    await widths_and_offsets(dut, 64, every=True)


# EDGE TILES AND THE ABSOLUTE MAXIMUM
EDGE_CASES = [
    # (output extent (columns, rows), box start (column, row))
    ((20, 50), (0, 0)),
    ((37, 64), (-5, -3)),
    ((24, 64), (8, 30)),
    ((200, 70), (190, 40)),
    ((13, 9), (-3, 0)),
    ((32, 64), (32, 0)),  # wholly outside: amax +0
    ((32, 64), (0, -64)),
]


@cocotb.test()
async def epilogue_edge_tiles(dut):
    """Boxes with rows and columns outside the tensor in every format: only in-bounds
    elements are written and enter the absolute maximum (design review S6)."""
    env = await start(dut, 65)
    setup = Setup(env, np.random.default_rng(65))
    for index, (extent, corner) in enumerate(EDGE_CASES):
        for out_fmt in [cm.OUT_RAW] + OUT_FORMATS:
            setup.store(out_fmt, 32, col_block=(index * 3) % 29, tile=index % 2,
                        relu=out_fmt == cm.OUT_FP16, scale=out_fmt != cm.OUT_RAW,
                        bias=out_fmt in (cm.OUT_BF16, cm.OUT_E4M3), extent=extent, start=corner)
    await setup.run(env)


@cocotb.test()
async def epilogue_amax_nan(dut):
    """Regions with a NaN in bounds give a NaN maximum, also through ReLU and FP8 output.
    The same rows clipped away leave an ordinary maximum."""
    env = await start(dut, 66)
    setup = Setup(env, np.random.default_rng(66))
    for out_fmt in [cm.OUT_RAW] + OUT_FORMATS:
        arithmetic = out_fmt != cm.OUT_RAW
        setup.store(out_fmt, 16, col_block=0, relu=arithmetic, scale=arithmetic)
        # rows 5, 9 and 13 hold the infinities and the NaN, and row 21 the subnormal products
        setup.store(out_fmt, 16, col_block=0, extent=(16, 64), start=(0, -14))
        setup.store(out_fmt, 16, col_block=0, extent=(16, 9), start=(0, 0))
    await setup.run(env)


@cocotb.test()
async def epilogue_amax_positions(dut):
    """The amax element at every in-bounds position of a 4-D tensor, covering every 4-byte
    lane of a beat, and at out-of-bounds positions (not written)."""
    env = await start(dut, 67)
    setup = Setup(env, np.random.default_rng(67))
    extent = [5, 3, 2, 2]
    strides = [16, 64, 208]  # bytes
    setup.builder.store_tensor(6, cm.ESZ_4, AMAX_BASE + 0x1000, extent, strides)
    positions = [[c0, c1, c2, c3] for c3 in range(2) for c2 in range(2) for c1 in range(3)
                 for c0 in range(5)]
    outside = [[-1, 0, 0, 0], [5, 0, 0, 0], [0, -1, 0, 0], [0, 3, 0, 0], [0, 0, -1, 0],
               [0, 0, 2, 0], [0, 0, 0, -1], [0, 0, 0, 2], [-(1 << 20), 0, 0, 0]]
    for index, position in enumerate(positions + outside):
        out_fmt = OUT_FORMATS[index % 5]
        command = setup.store(out_fmt, 8, col_block=index % 32, table=index % 6,
                              scale=bool(index & 1))
        command.amax_tensor, command.amax_start = 6, position
    await setup.run(env)


@cocotb.test()
async def epilogue_amax_inside_tile_box(dut):
    """The amax element is element (3, 2) of the tile's own FP32 output, so the word is
    written over the tile's value after the tile."""
    env = await start(dut, 69)
    setup = Setup(env, np.random.default_rng(69))
    for out_fmt in (cm.OUT_FP32, cm.OUT_RAW):
        command = setup.store(out_fmt, 8, col_block=5, table=0, scale=out_fmt == cm.OUT_FP32)
        command.amax_tensor, command.amax_start = 0, [3, 2, 0, 0]
    await setup.run(env)
