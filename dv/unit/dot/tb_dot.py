import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer, with_timeout

from model.formats import bf16_bits, fp16_bits, fp32_bits
from model.numerics import PRODUCTS, error_bound, evaluate, exact_step, fp32_value, fused_step
from model.stimulus import (
    choose_top, element_width, fp4_row, fp32_word, operand_row, pack, random_step)

CLOCK_NS = 10
ROWS = COLS = 8
FMT_CODE = {"fp16": 0, "bf16": 1, "tf32": 2, "e4m3": 3, "e5m2": 4, "int8": 5, "fp4": 6}
TAG_BITS = 15
SPREAD = 40
ACCURACY_STEPS = int(os.environ.get("YWM_DOT_ACCURACY_STEPS", "100000"))
MAX_PRINTED = 20

ONE = 0x3F800000
NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000


@dataclass
class ArrayStep:
    a_fmt: str
    b_fmt: str
    a_rows: list  # ROWS lists of codes
    b_cols: list  # COLS lists of codes
    c_words: list  # ROWS * COLS FP32 or INT32 words
    c_zero: bool = False
    a_scales: list = None  # per row, E8M0 bytes per 32 elements
    b_scales: list = None
    tag: int = 0
    fill: dict = field(default_factory=dict)  # don't-care fields, driven with noise

    def unit_inputs(self, row, col):
        c = 0 if self.c_zero else self.c_words[row * COLS + col]
        return (self.a_fmt, self.b_fmt, self.a_rows[row], self.b_cols[col], c,
                self.a_scales[row] if self.a_scales else None,
                self.b_scales[col] if self.b_scales else None)

    def expected(self, word):
        return fused_step(*self.unit_inputs(word // COLS, word % COLS))


def describe(inputs):
    a_fmt, b_fmt, a, b, c, a_scales, b_scales = inputs
    text = (f"{a_fmt}/{b_fmt} a={[hex(x) for x in a]} b={[hex(x) for x in b]} c={c:#010x}")
    if a_scales:
        text += f" scales a={a_scales} b={b_scales}"
    return text


class DotBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.c_latency = 0
        self.step_latency = 0
        self.mismatches = []
        self.results = []  # (array step, word index, seen)
        self.driven = {}
        self.rounded = None  # exact sums rounded once, kept by the accuracy tests
        self.rows, self.cols = ROWS, COLS
        self.units = list(range(ROWS * COLS))

    async def start(self):
        dut = self.dut
        # reset is applied before the first clock edge, so the assertions never see random state
        self.idle()
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.c_latency = int(dut.c_latency_o.value)
        self.step_latency = int(dut.step_latency_o.value)
        # a reduced array computes only the units (r, c) with r < rows and c < cols
        self.rows = int(dut.rows_o.value)
        self.cols = int(dut.cols_o.value)
        self.units = [row * COLS + col for row in range(self.rows) for col in range(self.cols)]
        assert self.c_latency < self.step_latency

    def drive(self, name, value):
        # wide ports are costly to write through VPI, so unchanged values are not written again
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def idle(self):
        for name in ("step_valid_i", "a_fmt_i", "b_fmt_i", "sparse_i", "a_i", "meta_i", "scale_a_i",
                     "b_i", "scale_b_i", "tag_i", "c_valid_i", "c_zero_i", "c_data_i",
                     "noise_en_i", "noise_i"):
            self.drive(name, 0)

    def drive_step(self, step):
        if step is None:
            self.drive("step_valid_i", 0)
            return
        a_width = element_width(step.a_fmt)
        b_width = element_width(step.b_fmt)
        a_word = sum(pack(row, a_width) << (index * 256) for index, row in enumerate(step.a_rows))
        b_word = 0
        for index, col in enumerate(step.b_cols):
            high = step.fill.get("b_high", [0] * COLS)[index]
            b_word |= (pack(col, b_width) | (high << 256)) << (index * 512)
        scale_a = sum(pack(s, 8) << (32 * i) for i, s in enumerate(step.a_scales or []))
        scale_b = sum(pack(s, 8) << (32 * i) for i, s in enumerate(step.b_scales or []))
        if step.a_scales:
            # scale blocks 2 and 3 of a dense step carry noise
            scale_a |= step.fill.get("scale_a_high", 0)
            scale_b |= step.fill.get("scale_b_high", 0)
        self.drive("step_valid_i", 1)
        self.drive("a_fmt_i", FMT_CODE[step.a_fmt])
        self.drive("b_fmt_i", FMT_CODE[step.b_fmt])
        self.drive("sparse_i", 0)
        self.drive("a_i", a_word)
        self.drive("b_i", b_word)
        self.drive("meta_i", step.fill.get("meta", 0))
        self.drive("scale_a_i", scale_a or step.fill.get("scale_a", 0))
        self.drive("scale_b_i", scale_b or step.fill.get("scale_b", 0))
        self.drive("tag_i", step.tag)

    def drive_c(self, step):
        if step is None:
            self.drive("c_valid_i", 0)
            self.drive("c_zero_i", 0)
            return
        self.drive("c_valid_i", 1)
        self.drive("c_zero_i", int(step.c_zero))
        self.drive("c_data_i", pack(step.c_words, 32))

    def check(self, cycle, step):
        dut = self.dut
        valid = dut.d_valid_o.value
        assert valid.is_resolvable, f"cycle {cycle}: d_valid_o is {valid}"
        if step is None:
            assert int(valid) == 0, f"cycle {cycle}: result valid without a step"
            return
        assert int(valid) == 1, f"cycle {cycle}: step result missing"
        assert int(dut.d_tag_o.value) == step.tag, f"cycle {cycle}: tag"
        assert int(dut.d_err_o.value) == 0, f"cycle {cycle}: err set on a dense step"
        # a string read avoids building a Logic object for each of the 2,048 bits
        text = str(dut.d_data_o.value)
        assert set(text) <= {"0", "1"}, f"cycle {cycle}: unknown result bits"
        data = int(text, 2)
        for word in self.units:
            seen = (data >> (32 * word)) & 0xFFFFFFFF
            if self.rounded is None:
                expected = step.expected(word)
            else:
                expected, rounded, _ = evaluate(*step.unit_inputs(word // COLS, word % COLS))
                self.rounded.append(rounded)
            self.results.append((step, word, seen))
            if seen != expected:
                self.mismatches.append((step, word, expected, seen))

    async def run(self, steps, bubble_rate=0.0):
        """Issue steps (with random bubbles) and check every result cycle against the model."""
        schedule = []
        for step in steps:
            while self.rng.random() < bubble_rate:
                schedule.append(None)
            step.tag = self.rng.getrandbits(TAG_BITS)
            schedule.append(step)
        total = len(schedule) + self.step_latency + 2
        await with_timeout(self._cycles(schedule, total), (total + 50) * CLOCK_NS, "ns")

    async def _cycles(self, schedule, total):
        for cycle in range(total):
            await FallingEdge(self.dut.clk_i)
            past = cycle - self.step_latency
            self.check(cycle, schedule[past] if 0 <= past < len(schedule) else None)
            self.drive_step(schedule[cycle] if cycle < len(schedule) else None)
            back = cycle - self.c_latency
            self.drive_c(schedule[back] if 0 <= back < len(schedule) else None)

    def report(self):
        for step, word, expected, seen in self.mismatches[:MAX_PRINTED]:
            inputs = step.unit_inputs(word // COLS, word % COLS)
            self.dut._log.error(
                f"unit ({word // COLS},{word % COLS}) c_zero={int(step.c_zero)} {describe(inputs)} "
                f"expected {expected:#010x} seen {seen:#010x}")
        assert not self.mismatches, f"{len(self.mismatches)} results differ from the model"


# STIMULUS
def random_array_step(rng, a_fmt, b_fmt=None, noise=True, rows=ROWS, cols=COLS):
    """Fresh A rows, B columns and C words, each unit's terms spread over SPREAD binades.

    Only the first rows and cols are drawn, the others stay zero.
    """
    b_fmt = b_fmt or a_fmt
    count = PRODUCTS[a_fmt]
    half = SPREAD // 2
    zero_rows = [[0] * count for _ in range(ROWS - rows)]
    zero_cols = [[0] * count for _ in range(COLS - cols)]
    if a_fmt == "int8":
        a_rows = [random_step(rng, "int8")[0] for _ in range(rows)] + zero_rows
        b_cols = [random_step(rng, "int8")[1] for _ in range(cols)] + zero_cols
        words = [rng.getrandbits(32) for _ in range(ROWS * COLS)]
        return ArrayStep(a_fmt, b_fmt, a_rows, b_cols, words)

    if a_fmt == "fp4":
        a_tops = [rng.randint(-40, 40) for _ in range(rows)]
        b_tops = [rng.randint(-40, 40) for _ in range(cols)]
        a_pairs = [fp4_row(rng, count, top, half) for top in a_tops]
        b_pairs = [fp4_row(rng, count, top, half) for top in b_tops]
        unit_scales = [[127, 127]]
        step = ArrayStep(a_fmt, b_fmt, [p[0] for p in a_pairs] + zero_rows,
                         [p[0] for p in b_pairs] + zero_cols, [],
                         a_scales=[p[1] for p in a_pairs] + unit_scales * (ROWS - rows),
                         b_scales=[p[1] for p in b_pairs] + unit_scales * (COLS - cols))
    else:
        a_tops = [choose_top(rng, a_fmt, half) for _ in range(rows)]
        b_tops = [choose_top(rng, b_fmt, half) for _ in range(cols)]
        step = ArrayStep(a_fmt, b_fmt,
                         [operand_row(rng, a_fmt, count, top, half) for top in a_tops] + zero_rows,
                         [operand_row(rng, b_fmt, count, top, half) for top in b_tops] + zero_cols,
                         [])
    step.c_words = [
        fp32_word(rng, a_tops[row] + b_tops[col] - rng.randrange(SPREAD) + 1, zero_rate=0.03)
        if row < rows and col < cols else 0
        for row in range(ROWS) for col in range(COLS)
    ]
    if noise:
        # fields a dense step does not use carry noise
        step.fill = {
            "meta": rng.getrandbits(ROWS * 128),
            "scale_a": rng.getrandbits(ROWS * 32),
            "scale_b": rng.getrandbits(COLS * 32),
            "b_high": [rng.getrandbits(256) for _ in range(COLS)],
        }
        if a_fmt == "fp4":
            step.fill["scale_a_high"] = scale_noise(rng, ROWS)
            step.fill["scale_b_high"] = scale_noise(rng, COLS)
    return step


def scale_noise(rng, count):
    """Bytes 2 and 3 of each 32-bit scale word, NaN codes among them."""
    word = 0
    for index in range(count):
        for block in (2, 3):
            byte = 0xFF if rng.random() < 0.25 else rng.getrandbits(8)
            word |= byte << (32 * index + 8 * block)
    return word


def directed_array_steps(rng, fmt, cases, c_zero=False, b_fmt=None):
    """Place each (a, b, c) case on a diagonal unit; the other units mix those rows and columns.

    FP4 cases add the A and B scale bytes of the two blocks: (a, b, c, a_scales, b_scales).
    """
    steps = []
    count = PRODUCTS[fmt]
    unit_scales = [127, 127]
    for first in range(0, len(cases), ROWS):
        group = [tuple(case) + (unit_scales, unit_scales)[len(case) - 3:]
                 for case in cases[first:first + ROWS]]
        while len(group) < ROWS:
            group.append(([0] * count, [0] * count, 0, unit_scales, unit_scales))
        rows = [list(case[0]) + [0] * (count - len(case[0])) for case in group]
        cols = [list(case[1]) + [0] * (count - len(case[1])) for case in group]
        words = [rng.getrandbits(32) for _ in range(ROWS * COLS)]
        for index, case in enumerate(group):
            words[index * COLS + index] = case[2]
        step = ArrayStep(fmt, b_fmt or fmt, rows, cols, words, c_zero=c_zero)
        if fmt == "fp4":
            step.a_scales = [list(case[3]) for case in group]
            step.b_scales = [list(case[4]) for case in group]
        steps.append(step)
    return steps


def fp16_cases():
    tiny, neg_tiny = 0x0001, 0x8001
    h = fp16_bits
    return [
        # subnormal products cancelling to zero, with C = -0
        ([tiny, neg_tiny, 0x0003, 0x0003], [tiny, tiny, 0x0002, 0x8002], 0x80000000),
        # normalized exponents of subnormal products keep C = 2^-80
        ([tiny, neg_tiny], [tiny, tiny], 0x17800000),
        # emax from the exponent sum keeps C = 2^-48, which breaks a tie
        ([h(1.5), h(2.0**-12)], [h(1.5), h(2.0**-11)], fp32_bits(2.0**-48)),
        # exact cancellation
        ([h(1.0), h(-3.0)], [h(1.0), h(0.5)], fp32_bits(0.5)),
        ([h(1.0)], [h(1.0)], 0xBF800000),
        # all terms -0
        ([0x8000] * 16, [0x0000] * 16, 0x80000000),
        ([0x8000] * 8 + [0x0000] * 8, [0x0000] * 8 + [0x8000] * 8, 0x80000000),
        ([0x8000] * 16, [0x8000] * 16, 0x80000000),
        # NaN inputs
        ([0x7E00], [h(1.0)], ONE),
        ([h(1.0), 0x0000], [h(1.0), 0xFC01], 0),
        ([h(1.0)], [h(1.0)], 0xFFFFFFFF),
        # infinity times zero
        ([0x7C00], [0x0000], 0),
        ([0x8000, h(1.0)], [0xFC00, h(2.0)], ONE),
        # opposite infinities
        ([0x7C00, 0x7C00], [h(1.0), h(-1.0)], 0),
        ([0x7C00], [h(2.0)], NEG_INF),
        # infinities with finite terms
        ([0x7C00, 0x7BFF], [h(1.0), 0x7BFF], fp32_bits(123.0)),
        ([0xFC00, h(3.0)], [h(0.5), h(3.0)], 0x7F7FFFFF),
        ([h(1.0)], [h(1.0)], POS_INF),
        # FP32 subnormal results come only through C
        ([], [], 0x00000003),
        ([0x8001], [0x0001], 0x80400000),
        # ties at the rounding point
        ([h(2.0**-12)], [h(2.0**-12)], ONE),
        ([h(2.0**-12)], [h(2.0**-12)], ONE + 1),
        ([h(-(2.0**-12))], [h(2.0**-12)], 0xBF800001),
        ([h(2.0**-12), h(2.0**-14)], [h(2.0**-12), h(2.0**-14)], ONE),
        # terms below the window
        ([h(2.0**-12), 0x0001], [h(2.0**-11), 0x0001], fp32_bits(2.0)),
        ([h(1.0), 0x0001, 0x8001], [h(1.0), 0x0001, 0x0001], 0x80000000),
        # largest products
        ([0x7BFF] * 16, [0x7BFF] * 16, 0x7F7FFFFF),
        ([0x7BFF] * 16, [0xFBFF] * 16, 0),
    ]


def bf16_cases():
    b = bf16_bits
    return [
        # overflow to infinity
        ([b(2.0**52)], [b(2.0**51)], 0x7F7FFFFF),
        ([b(2.0**52)], [b(-(2.0**51))], 0xFF7FFFFF),
        ([b(2.0**52)], [b(2.0**50)], 0x7F7FFFFF),
        ([0x7F7F], [0x7F7F], 0),
        ([0x7F7F, 0x7F7F], [0x7F7F, 0xFF7F], ONE),
        # FP32 subnormal results
        ([b(2.0**-75)], [b(2.0**-74)], 0),
        ([b(2.0**-75)], [b(2.0**-75)], 0),
        ([b(1.5 * 2.0**-75)], [b(2.0**-74)], 0),
        ([b(2.0**-75)], [b(-(2.0**-75))], 0x80000001),
        ([0x0080], [0x0080], 0),
        ([0x0001], [0x3F80], 0x00400000),
        # terms below the window and truncation toward zero
        ([b(2.0**-12), b(2.0**-30)], [b(2.0**-12), b(2.0**-30)], ONE),
        ([b(2.0**-30)], [b(2.0**-30)], 0xBF800000),
        ([b(-(2.0**-30))], [b(2.0**-30)], ONE),
        # specials
        ([0x7FC1], [0x3F80], 0),
        ([0x7F80], [0x0000], 0),
        ([0x7F80, 0xFF80], [0x3F80, 0x3F80], 0),
        ([0x7F80, 0x3F80], [0xBF80, 0x3F80], 0x7F7FFFFF),
        # exact cancellation and zero signs
        ([b(3.0), b(-1.5)], [b(1.0), b(2.0)], 0x80000000),
        ([0x8000] * 16, [0x3F80] * 16, 0x80000000),
    ]


# TESTS
@cocotb.test()
async def random_fp16_bf16(dut):
    """Random FP16 and BF16 steps with bubbles, bit for bit against the model."""
    bench = DotBench(dut, seed=101)
    await bench.start()
    steps = [random_array_step(bench.rng, fmt) for fmt in ("fp16", "bf16") for _ in range(150)]
    bench.rng.shuffle(steps)
    await bench.run(steps, bubble_rate=0.3)
    bench.report()


@cocotb.test()
async def directed_corners(dut):
    """Subnormals, cancellation, specials, overflow, ties, truncation, zero signs, review cases."""
    bench = DotBench(dut, seed=102)
    await bench.start()
    steps = directed_array_steps(bench.rng, "fp16", fp16_cases())
    steps += directed_array_steps(bench.rng, "bf16", bf16_cases())
    await bench.run(steps)

    # diagonal units carry the cases; check them against their written outcome too
    written = {
        ("fp16", 1): 0x17800000, ("fp16", 2): 0x40100001, ("fp16", 0): 0,
        ("fp16", 4): 0, ("fp16", 5): 0x80000000, ("fp16", 8): NAN, ("fp16", 11): NAN,
        ("fp16", 13): NAN, ("fp16", 15): POS_INF, ("fp16", 16): NEG_INF,
        ("fp16", 20): ONE, ("fp16", 21): ONE + 2, ("fp16", 24): 0x40000000,
        ("bf16", 0): POS_INF, ("bf16", 1): NEG_INF, ("bf16", 2): 0x7F7FFFFF,
        ("bf16", 5): 1, ("bf16", 6): 0, ("bf16", 7): 2, ("bf16", 11): ONE,
    }
    seen = {}
    counters = {"fp16": 0, "bf16": 0}
    for step, word, value in bench.results:
        row, col = divmod(word, COLS)
        if row == col:
            seen[(step.a_fmt, counters[step.a_fmt] + row)] = value
        if word == bench.units[-1]:
            counters[step.a_fmt] += ROWS
    full = len(bench.units) == ROWS * COLS
    for key, value in written.items():
        if not full and key not in seen:
            continue
        assert seen[key] == value, f"case {key}: seen {seen[key]:#010x}, written {value:#010x}"
    bench.report()


@cocotb.test()
async def c_zero_flag(dut):
    """With the zero flag, C is +0 whatever the C data holds."""
    bench = DotBench(dut, seed=103)
    await bench.start()
    cases = [([0x8000] * 16, [0x0000] * 16, 0x80000000), ([0x3C00], [0x3C00], 0x7FC00000)]
    cases += [(random_step(bench.rng, "fp16")[0], random_step(bench.rng, "fp16")[1], 0xFFFFFFFF)
              for _ in range(6)]
    steps = directed_array_steps(bench.rng, "fp16", cases, c_zero=True)
    steps += [random_array_step(bench.rng, "bf16") for _ in range(4)]
    for step in steps[1:]:
        step.c_zero = True
    await bench.run(steps, bubble_rate=0.2)
    diagonal = [value for step, word, value in bench.results[:len(bench.units)] if word % (COLS + 1) == 0]
    assert diagonal[0] == 0 and diagonal[1] == ONE
    bench.report()


async def accuracy(dut, fmt, seed, b_fmt=None):
    b_fmt = b_fmt or fmt
    name = fmt if b_fmt == fmt else f"{fmt} x {b_fmt}"
    bench = DotBench(dut, seed=seed)
    bench.rounded = []
    await bench.start()
    array_steps = -(-ACCURACY_STEPS // len(bench.units))
    steps = [random_array_step(bench.rng, fmt, b_fmt, noise=False, rows=bench.rows,
                               cols=bench.cols)
             for _ in range(array_steps)]
    await bench.run(steps)

    misses, beyond, total = [], [], 0
    for (step, word, seen), rounded in zip(bench.results, bench.rounded):
        total += 1
        if seen == rounded:
            continue
        inputs = step.unit_inputs(word // COLS, word % COLS)
        misses.append((inputs, rounded, seen))
        exact = exact_step(*inputs)
        bound = error_bound(*inputs)
        special = (seen & 0x7F800000) == 0x7F800000
        if isinstance(exact, str) or bound is None or special or abs(fp32_value(seen) - exact) > bound:
            beyond.append(misses[-1])
    for inputs, rounded, seen in misses:
        dut._log.info(f"miss: {describe(inputs)} seen {seen:#010x} correctly rounded {rounded:#010x}")
    rate = 1 - len(misses) / total
    dut._log.info(f"{name}: {total} fused steps from {array_steps} array steps, {len(misses)} not "
                  f"correctly rounded ({rate:.5%}), {len(beyond)} beyond the error bound")
    bench.report()
    assert total >= ACCURACY_STEPS
    assert rate >= 0.999, f"{name}: {rate:.5%} correctly rounded"
    assert not beyond, f"{name}: {len(beyond)} results beyond the error bound"


@cocotb.test()
async def accuracy_fp16(dut):
    """100,000 FP16 fused steps: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "fp16", 104)


@cocotb.test()
async def accuracy_bf16(dut):
    """100,000 BF16 fused steps: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "bf16", 105)


@cocotb.test()
async def accuracy_tf32(dut):
    """100,000 TF32 fused steps from FP32 operands: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "tf32", 111)


@cocotb.test()
async def accuracy_e4m3(dut):
    """100,000 E4M3 fused steps: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "e4m3", 112)


@cocotb.test()
async def accuracy_e5m2(dut):
    """100,000 E5M2 fused steps: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "e5m2", 113)


@cocotb.test()
async def accuracy_e4m3_e5m2(dut):
    """100,000 fused steps of E4M3 A with E5M2 B: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "e4m3", 114, "e5m2")


@cocotb.test()
async def accuracy_fp4(dut):
    """100,000 FP4 fused steps with block scales: 99.9% correctly rounded, none beyond the bound."""
    await accuracy(dut, "fp4", 115)


@cocotb.test()
async def random_other_formats(dut):
    """TF32, E4M3, E5M2, mixed FP8, INT8 and FP4 steps with bubbles and noise against the model."""
    bench = DotBench(dut, seed=106)
    await bench.start()
    pairs = [("tf32", "tf32"), ("e4m3", "e4m3"), ("e5m2", "e5m2"), ("e4m3", "e5m2"),
             ("e5m2", "e4m3"), ("int8", "int8"), ("fp4", "fp4")]
    steps = [random_array_step(bench.rng, a, b) for a, b in pairs for _ in range(20)]
    steps += [random_array_step(bench.rng, fmt) for fmt in ("fp16", "bf16") for _ in range(10)]
    bench.rng.shuffle(steps)
    await bench.run(steps, bubble_rate=0.2)
    bench.report()


def e8m0(exp):
    return exp + 127


def other_format_cases():
    """(a format, b format, cases, written outcomes by case index) outside FP16 and BF16."""
    tf32 = [
        ([0x7F800001], [ONE], 0),  # NaN whose payload sits in the bits TF32 drops
        ([0x7F7FF000], [0x00000000], 0),  # rounds to infinity, then times zero
        ([0x7F7FF000], [ONE], 0),
        ([0x3F801000, 0x3F803000], [ONE, ONE], 0),  # ties to even in opc
        ([0x00001000, 0x00003000], [0x7E800000, 0x7E800000], 0),  # subnormal operands
        ([0x00000001], [0x7F000000], ONE),
        # subnormal products cancelling to zero
        ([0x00002000, 0x80002000], [0x00002000, 0x00002000], 0x80000000),
        ([0x00002000, 0x80002000], [ONE, ONE], 0x80000000),
        ([0xFF7FF000], [ONE], 0),
    ]
    tf32_written = {0: NAN, 1: NAN, 2: POS_INF, 3: 0x40002000, 5: ONE, 6: 0, 7: 0, 8: NEG_INF}
    # E4M3 0x7F NaN, 0x7E 448, 0x38 1.0; E5M2 0x7C infinity, 0x7D NaN, 0x3C 1.0
    e4m3_e5m2 = [
        ([0x7F], [0x38], 0),  # E4M3 NaN
        ([0x00], [0x7C], 0),  # zero times E5M2 infinity
        ([0x7E], [0xFC], 0),  # 448 times -infinity
        ([0x7E, 0x01], [0x7B, 0x01], 0),  # largest and smallest values
        ([0x81, 0x01], [0x01, 0x01], 0x80000000),  # subnormal products cancel
        ([0x7F], [0x7C], 0),  # NaN against infinity
        ([0xFF], [0x00], ONE),  # negative NaN times zero
        ([0x7E, 0xFE], [0x7C, 0x7C], 0),  # infinities of both signs
        ([0x38], [0x7D], 0),  # E5M2 NaN
        ([0x38], [0xFC], POS_INF),  # -infinity against C = +infinity
        ([0x7E], [0x7C], NEG_INF),
    ]
    e4m3_e5m2_written = {0: NAN, 1: NAN, 2: NEG_INF, 4: 0, 5: NAN, 6: NAN, 7: NAN, 8: NAN,
                         9: NAN, 10: NAN}
    e5m2_e4m3 = [
        ([0x7C], [0x7F], 0),  # infinity against E4M3 NaN
        ([0x7C], [0x38], fp32_bits(-5.0)),
        ([0xFC], [0x00], 0),  # -infinity times zero
        ([0x7E], [0x38], 0),  # E5M2 NaN
        ([0x7B], [0x7E], 0),  # 57344 * 448
        ([0x7C], [0xB8], NEG_INF),
        ([0x01, 0x81], [0x01, 0x01], 0x80000000),  # subnormal products cancel
        ([0x7C, 0x7C], [0x38, 0xB8], 0),
    ]
    e5m2_e4m3_written = {0: NAN, 1: POS_INF, 2: NAN, 3: NAN, 4: fp32_bits(57344.0 * 448.0),
                         5: NEG_INF, 6: 0, 7: NAN}
    e4m3 = [
        ([0x01, 0x81], [0x01, 0x01], 0x80000000),  # subnormal products cancel
        ([0x01, 0x81], [0x01, 0x01], fp32_bits(2.0**-60)),
        ([0x7F], [0x00], 0),
        ([0x7E] * 32, [0x7E] * 32, 0),
        ([0xF8], [0x78], 0x80000000),  # 1.1111 * 2^8 squared, negative
    ]
    e4m3_written = {0: 0, 1: fp32_bits(2.0**-60), 2: NAN, 3: fp32_bits(32 * 448.0 * 448.0)}
    e5m2 = [
        ([0x7C], [0x3C], 0),
        ([0x7D], [0x00], 0),
        ([0x01, 0x81], [0x01, 0x01], fp32_bits(2.0**-80)),
        ([0x01, 0x81], [0x01, 0x01], 0x80000000),  # subnormal products cancel
        ([0x7B] * 32, [0x7B] * 32, 0),
        ([0x7B] * 32, [0xFB] * 32, 0),
    ]
    e5m2_written = {0: POS_INF, 1: NAN, 2: fp32_bits(2.0**-80), 3: 0}
    int8 = [
        ([0x80] * 32, [0x80] * 32, 0x7FFFFFFF),  # a = b = -128
        ([0x80] * 32, [0x7F] * 32, 0x80000000),  # wraps upward past -2^31
        ([0xFF] * 32, [0x01] * 32, 0x00000010),
        ([0x7F] * 32, [0x7F] * 32, 0x7FFFFFFF),  # wraps downward past 2^31 - 1
        ([0x80] * 32, [0x80] * 32, 0x80000000),
        ([0x80, 0x7F], [0x80, 0x80], 0),
        ([0x00] * 32, [0x80] * 32, 0xDEADBEEF),
    ]
    int8_written = {0: 0x8007FFFF, 1: 0x7FF81000, 2: 0x00000010 - 32, 3: 0x8007E01F,
                    4: 0x80080000, 5: 128, 6: 0xDEADBEEF}
    return [("tf32", "tf32", tf32, tf32_written),
            ("e4m3", "e5m2", e4m3_e5m2, e4m3_e5m2_written),
            ("e5m2", "e4m3", e5m2_e4m3, e5m2_e4m3_written),
            ("e4m3", "e4m3", e4m3, e4m3_written),
            ("e5m2", "e5m2", e5m2, e5m2_written),
            ("int8", "int8", int8, int8_written)]


def fp4_cases():
    """(a, b, c, a scales, b scales) of FP4 corners, and written outcomes by case index.

    FP4 codes: 0x1 is 0.5, 0x2 is 1.0, 0x7 is 6.0, bit 3 the sign.
    """
    one = [127, 127]
    block1 = [0] * 32
    cases = [
        # subnormal products cancelling to zero
        ([0x1, 0x9], [0x1, 0x1], 0x80000000, [e8m0(-100)] * 2, one),
        ([0x1, 0x9], [0x1, 0x1], 0x80000000, one, one),
        # scales that differ by more than the window: block 1 lies below it
        ([0x2] + [0] * 31 + [0x7] * 32, [0x2] + [0] * 31 + [0x7] * 32, 0,
         [e8m0(60), e8m0(-10)], one),
        # and block 0 below block 1
        ([0x7] * 32 + [0x2] * 32, [0x7] * 32 + [0x2] * 32, 0, [e8m0(-40), e8m0(20)], one),
        # block 1 partly masked
        ([0x2] + [0] * 31 + [0x7] * 32, [0x2] + [0] * 31 + [0x7] * 32, 0,
         [e8m0(0), e8m0(-49)], one),
        # NaN scales, also with zero elements and on the B side
        ([0x2], [0x2], ONE, [0xFF, 127], one),
        ([0] * 64, [0] * 64, ONE, one, [127, 0xFF]),
        ([0x2] + block1, [0x2] + block1, 0, [0xFF, 0xFF], [0xFF, 0xFF]),
        # the smallest and largest scales
        ([0x7] * 64, [0x7] * 64, 0, [0, 0], [0, 0]),
        ([0x7] * 64, [0x7] * 64, 0, [254, 254], [254, 254]),
        ([0xF] * 64, [0x7] * 64, 0, [254, 254], [254, 254]),
        # C above every product, and all products -0
        ([0x1] * 64, [0x1] * 64, fp32_bits(2.0**60), one, one),
        ([0x8] * 64, [0x0] * 64, 0x80000000, one, one),
        ([0x8] * 64, [0x8] * 64, 0x80000000, one, one),
    ]
    written = {0: 0, 1: 0, 5: NAN, 6: NAN, 7: NAN, 9: POS_INF, 10: NEG_INF,
               11: fp32_bits(2.0**60), 12: 0x80000000, 13: 0}
    return cases, written


def diagonal(bench):
    """Results of the diagonal units in case order, for steps from directed_array_steps."""
    values = {}
    for index, (step, word, seen) in enumerate(bench.results):
        row, col = divmod(word, COLS)
        if row == col:
            values[(id(step), row)] = seen
    return values


async def run_directed(dut, seed, groups):
    """groups: (a format, b format, cases, written); checks the model and the written outcomes."""
    bench = DotBench(dut, seed=seed)
    await bench.start()
    placed = []
    for a_fmt, b_fmt, cases, written in groups:
        steps = directed_array_steps(bench.rng, a_fmt, cases, b_fmt=b_fmt)
        placed.append((a_fmt, b_fmt, steps, written))
    await bench.run([step for _, _, steps, _ in placed for step in steps])
    values = diagonal(bench)
    for a_fmt, b_fmt, steps, written in placed:
        for index, expected in written.items():
            key = (id(steps[index // ROWS]), index % ROWS)
            if key not in values:
                continue  # a reduced array does not hold this unit
            assert values[key] == expected & 0xFFFFFFFF, (
                f"{a_fmt}/{b_fmt} case {index}: seen {values[key]:#010x}, "
                f"written {expected & 0xFFFFFFFF:#010x}")
    bench.report()


@cocotb.test()
async def directed_other_formats(dut):
    """TF32 rounding and specials, FP8 specials in both positions, subnormal cancellation, INT8 wraparound."""
    await run_directed(dut, 108, other_format_cases())


@cocotb.test()
async def directed_fp4(dut):
    """FP4 subnormal cancellation, scale gaps beyond the window, NaN and extreme scales, zero signs."""
    cases, written = fp4_cases()
    await run_directed(dut, 109, [("fp4", "fp4", cases, written)])


@cocotb.test()
async def fp4_block_masking(dut):
    """C = 2^20, one product 2^-4 in block 0 and 32 products 2^-29 in block 1 give 0x49800000."""
    bench = DotBench(dut, seed=107)
    await bench.start()
    count = PRODUCTS["fp4"]
    a = [0x2] + [0] * 31 + [0x2] * 32
    rows = [a] + [[0] * count for _ in range(ROWS - 1)]
    cols = [list(a)] + [[0] * count for _ in range(COLS - 1)]
    # row 1 moves block 1 up to 2^-28, the last weight the window keeps, which breaks the tie
    rows[1] = list(a)
    step = ArrayStep("fp4", "fp4", rows, cols, [0x49800000] * (ROWS * COLS),
                     a_scales=[[127 - 4, 127 - 29], [127 - 4, 127 - 28]] + [[127, 127]] * (ROWS - 2),
                     b_scales=[[127, 127]] * COLS)
    cols[1] = list(a)
    await bench.run([step])
    seen = {word: value for _, word, value in bench.results}
    assert seen[0] == 0x49800000, f"unit (0,0) seen {seen[0]:#010x}"
    assert seen[COLS + 1] == 0x49800001, f"unit (1,1) seen {seen[COLS + 1]:#010x}"
    bench.report()
