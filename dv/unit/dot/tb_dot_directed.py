import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer, with_timeout

CLOCK_NS = 10
ROWS = COLS = 8  # block shape of the step ports; a reduced array fills its first units
SLOTS = 16
FP16, BF16 = 0, 1

# FP16 and BF16 codes
H_ONE, H_TWO, H_THREE, H_HALF = 0x3C00, 0x4000, 0x4200, 0x3800
H_NEG_ONE, H_NEG_ZERO = 0xBC00, 0x8000
H_INF, H_NEG_INF, H_NAN = 0x7C00, 0xFC00, 0x7E00
H_MIN_SUB = 0x0001  # 2^-24
B_ONE, B_TWO, B_THREE = 0x3F80, 0x4000, 0x4040
B_MAX = 0x7F7F
B_MIN_SUB, B_NEG_MIN_SUB = 0x0001, 0x8001  # 2^-133
B_2P103 = 0x7300  # 2^103
B_2M75 = 0x1A00  # 2^-75

# FP32 words
F_ZERO, F_NEG_ZERO = 0x00000000, 0x80000000
F_NAN, F_INF, F_NEG_INF = 0x7FC00000, 0x7F800000, 0xFF800000
F_MAX = 0x7F7FFFFF


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def lanes(*pairs):
    """A and B slot lists from (a, b) code pairs; the remaining slots hold zeros."""
    a = [p[0] for p in pairs] + [0] * (SLOTS - len(pairs))
    b = [p[1] for p in pairs] + [0] * (SLOTS - len(pairs))
    return a, b


# name, format, (a, b), C word, C zero flag, expected word
CASES = [
    ("sixteen ones", FP16, ([H_ONE] * SLOTS, [H_ONE] * SLOTS), F_ZERO, 0, f32(16.0)),
    ("two by three plus one", FP16, lanes((H_TWO, H_THREE)), f32(1.0), 0, f32(7.0)),
    ("negative result", FP16, lanes((H_ONE, H_ONE)), f32(-4.0), 0, f32(-3.0)),
    ("exact cancellation", FP16, lanes((H_ONE, H_ONE), (H_NEG_ONE, H_ONE)), F_ZERO, 0, F_ZERO),
    ("cancellation with C", FP16, lanes((H_TWO, H_ONE)), f32(-2.0), 0, F_ZERO),
    ("all negative zero", FP16, ([H_NEG_ZERO] * SLOTS, [0] * SLOTS), F_NEG_ZERO, 0, F_NEG_ZERO),
    ("negative zeros, C positive", FP16, ([H_NEG_ZERO] * SLOTS, [0] * SLOTS), F_ZERO, 0, F_ZERO),
    ("negative zeros, C from zero", FP16, ([H_NEG_ZERO] * SLOTS, [0] * SLOTS), F_NEG_ZERO, 1,
     F_ZERO),
    ("C from zero ignores data", FP16, lanes((H_HALF, H_ONE)), f32(100.0), 1, f32(0.5)),
    ("NaN operand", FP16, lanes((H_NAN, H_ONE)), f32(1.0), 0, F_NAN),
    ("infinity times zero", FP16, lanes((H_INF, 0)), F_ZERO, 0, F_NAN),
    ("opposite infinities", FP16, lanes((H_INF, H_ONE), (H_NEG_INF, H_ONE)), F_ZERO, 0, F_NAN),
    ("infinity product", FP16, lanes((H_INF, H_ONE)), f32(-5.0), 0, F_INF),
    ("C negative infinity", FP16, lanes((H_ONE, H_ONE)), F_NEG_INF, 0, F_NEG_INF),
    ("C NaN", FP16, lanes((H_ONE, H_ONE)), 0x7F800001, 0, F_NAN),
    ("product against opposite C infinity", FP16, lanes((H_INF, H_ONE)), F_NEG_INF, 0, F_NAN),
    ("subnormal squared", FP16, lanes((H_MIN_SUB, H_MIN_SUB)), F_ZERO, 0, 0x27800000),
    ("tie to even at 2^24", FP16, lanes((H_ONE, H_ONE)), f32(2.0 ** 24), 0, 0x4B800000),
    ("tie rounds up to even", FP16, lanes(*[(H_ONE, H_ONE)] * 3), f32(2.0 ** 24), 0, 0x4B800002),
    ("round up into next binade", FP16, lanes((H_HALF, H_ONE)), 0x4B7FFFFF, 0, 0x4B800000),
    ("product below the window", FP16, lanes((H_NEG_ONE, H_ONE)), f32(2.0 ** 50), 0,
     f32(2.0 ** 50)),
    ("subnormal C", FP16, lanes((0, 0)), 0x00000003, 0, 0x00000003),
    ("bf16 one by three plus half", BF16, lanes((B_ONE, B_THREE)), f32(0.5), 0, f32(3.5)),
    ("bf16 overflow", BF16, lanes((B_MAX, B_TWO)), F_ZERO, 0, F_INF),
    ("bf16 negative overflow", BF16, lanes((B_MAX | 0x8000, B_TWO)), F_ZERO, 0, F_NEG_INF),
    ("bf16 subnormal product", BF16, lanes((B_MIN_SUB, B_ONE)), F_ZERO, 0, 0x00010000),
    ("bf16 underflow to zero", BF16, lanes((B_MIN_SUB, B_MIN_SUB)), F_ZERO, 0, F_ZERO),
    ("bf16 underflow keeps sign", BF16, lanes((B_NEG_MIN_SUB, B_MIN_SUB)), F_ZERO, 0, F_NEG_ZERO),
    ("bf16 half of min subnormal", BF16, lanes((B_2M75, B_2M75)), F_ZERO, 0, F_ZERO),
    ("bf16 rounding overflow", BF16, lanes((B_2P103, B_ONE)), F_MAX, 0, F_INF),
]


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


class Step:
    def __init__(self, fmt, a_rows, b_cols, c_words, c_zero, expected, name):
        self.fmt = fmt
        self.a_rows = a_rows
        self.b_cols = b_cols
        self.c_words = c_words
        self.c_zero = c_zero
        self.expected = expected
        self.name = name
        self.tag = 0


def uniform_step(case):
    name, fmt, (a, b), c_word, c_zero, expected = case
    return Step(fmt, [a] * ROWS, [b] * COLS, [c_word] * (ROWS * COLS), c_zero,
                [expected] * (ROWS * COLS), name)


def placement_step():
    """Unit (r, c) forms (r + 1) * (c + 1) + 64 r + c, so a crossed row, column or word shows."""
    halves = [0x3C00, 0x4000, 0x4200, 0x4400, 0x4500, 0x4600, 0x4700, 0x4800]  # 1 to 8
    a_rows = [[halves[r]] + [0] * (SLOTS - 1) for r in range(ROWS)]
    b_cols = [[halves[c]] + [0] * (SLOTS - 1) for c in range(COLS)]
    c_words = [f32(64.0 * r + c) for r in range(ROWS) for c in range(COLS)]
    expected = [f32((r + 1) * (c + 1) + 64.0 * r + c) for r in range(ROWS) for c in range(COLS)]
    return Step(FP16, a_rows, b_cols, c_words, 0, expected, "unit placement")


async def start(dut):
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
    for port in ("step_valid_i", "a_fmt_i", "b_fmt_i", "sparse_i", "a_i", "meta_i", "scale_a_i",
                 "b_i", "scale_b_i", "tag_i", "c_valid_i", "c_zero_i", "c_data_i", "noise_en_i",
                 "noise_i"):
        getattr(dut, port).value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    built = (int(dut.rows_o.value), int(dut.cols_o.value)) if hasattr(dut, "rows_o") else (ROWS, COLS)
    return int(dut.c_latency_o.value), int(dut.step_latency_o.value), built


def drive_step(dut, step):
    dut.step_valid_i.value = int(step is not None)
    if step is None:
        return
    dut.a_fmt_i.value = step.fmt
    dut.b_fmt_i.value = step.fmt
    dut.a_i.value = sum(pack(row, 16) << (256 * r) for r, row in enumerate(step.a_rows))
    dut.b_i.value = sum(pack(col, 16) << (512 * c) for c, col in enumerate(step.b_cols))
    dut.tag_i.value = step.tag


def drive_c(dut, step):
    dut.c_valid_i.value = int(step is not None)
    dut.c_zero_i.value = int(step is not None and step.c_zero)
    dut.c_data_i.value = pack(step.c_words, 32) if step is not None else 0


async def run_steps(dut, schedule):
    c_latency, step_latency, (rows, cols) = await start(dut)
    errors = []
    checked = 0
    for cycle in range(len(schedule) + step_latency + 2):
        await FallingEdge(dut.clk_i)
        past = cycle - step_latency
        step = schedule[past] if 0 <= past < len(schedule) else None
        assert int(dut.d_valid_o.value) == int(step is not None), f"cycle {cycle}: valid"
        if step is not None:
            assert int(dut.d_tag_o.value) == step.tag, f"cycle {cycle}: tag of {step.name}"
            assert int(dut.d_err_o.value) == 0, f"cycle {cycle}: err"
            data = dut.d_data_o.value.to_unsigned()
            for word in range(ROWS * COLS):
                seen = (data >> (32 * word)) & 0xFFFFFFFF
                expected = step.expected[word] if (word // COLS < rows and word % COLS < cols) else 0
                checked += 1
                if seen != expected:
                    errors.append(f"{step.name} word {word}: expected {expected:#010x}"
                                  f" seen {seen:#010x}")
        drive_step(dut, schedule[cycle] if cycle < len(schedule) else None)
        back = cycle - c_latency
        drive_c(dut, schedule[back] if 0 <= back < len(schedule) else None)
    for line in errors[:20]:
        dut._log.error(line)
    assert checked > 0
    assert not errors, f"{len(errors)} words differ"


@cocotb.test()
async def directed_back_to_back(dut):
    """Every case on every unit, one step per cycle."""
    schedule = [uniform_step(case) for case in CASES] + [placement_step()]
    for index, step in enumerate(schedule):
        step.tag = (index * 0x1234 + 7) & 0x7FFF
    await with_timeout(run_steps(dut, schedule), 2000 * CLOCK_NS, "ns")


@cocotb.test()
async def directed_with_bubbles(dut):
    """Idle cycles between steps keep valid low and results in order."""
    schedule = []
    for index, case in enumerate(CASES[:8]):
        step = uniform_step(case)
        step.tag = index + 1
        schedule += [step, None] if index % 2 else [step]
    await with_timeout(run_steps(dut, schedule), 2000 * CLOCK_NS, "ns")
