import itertools
from dataclasses import dataclass

import cocotb

from model.formats import fp32_bits
from model.numerics import PRODUCTS, SparseIndexError, fused_step, sparse_select
from model.stimulus import choose_top, element_width, fp4_row, fp32_word, operand_row, pack

from tb_dot import COLS, FMT_CODE, ROWS, SPREAD, DotBench, random_array_step

PAIRS = [("fp16", "fp16"), ("bf16", "bf16"), ("tf32", "tf32"), ("e4m3", "e4m3"),
         ("e5m2", "e5m2"), ("e4m3", "e5m2"), ("e5m2", "e4m3"), ("int8", "int8"), ("fp4", "fp4")]
LEGAL = [(first, second) for first in range(4) for second in range(4) if first != second]
DUPLICATES = [(position, position) for position in range(4)]
SPARSE_BLOCKS = 4


def groups(fmt):
    """2:4 groups of one sparse step: two stored values each."""
    return PRODUCTS[fmt] // 2


@dataclass
class SparseStep:
    a_fmt: str
    b_fmt: str
    a_rows: list  # ROWS lists of stored codes
    positions: list  # ROWS lists of group positions, one per stored code
    b_cols: list  # COLS lists of twice as many codes
    c_words: list
    c_zero: bool = False
    a_scales: list = None  # four E8M0 bytes per row (FP4)
    b_scales: list = None
    meta_noise: int = 0  # metadata bits past the step's groups
    tag: int = 0
    sparse: bool = True

    def duplicates(self, row):
        pairs = self.positions[row]
        return [g for g in range(groups(self.a_fmt)) if pairs[2 * g] == pairs[2 * g + 1]]

    def err(self):
        """(err, row, group): the lowest row with a duplicate and its lowest duplicate group."""
        for row in range(ROWS):
            found = self.duplicates(row)
            if found:
                return 1, row, found[0]
        return 0, 0, 0

    def unit_inputs(self, row, col):
        c = 0 if self.c_zero else self.c_words[row * COLS + col]
        a, b = sparse_select(self.a_rows[row], self.positions[row], self.b_cols[col])
        return (self.a_fmt, self.b_fmt, a, b, c,
                self.a_scales[row] if self.a_scales else None,
                self.b_scales[col] if self.b_scales else None)

    def expected(self, word):
        """Model result of a unit, or None when its row has a duplicate (the step writes nothing)."""
        try:
            return fused_step(*self.unit_inputs(word // COLS, word % COLS))
        except SparseIndexError:
            return None


class SparseBench(DotBench):
    """Drives sparse steps beside dense ones and checks the error fields with every result."""

    def drive_step(self, step):
        if not isinstance(step, SparseStep):
            super().drive_step(step)
            return
        a_width = element_width(step.a_fmt)
        b_width = element_width(step.b_fmt)
        a_word = sum(pack(row, a_width) << (256 * r) for r, row in enumerate(step.a_rows))
        b_word = sum(pack(col, b_width) << (512 * c) for c, col in enumerate(step.b_cols))
        meta = sum(pack(row, 2) << (128 * r) for r, row in enumerate(step.positions))
        scale_a = sum(pack(s, 8) << (32 * i) for i, s in enumerate(step.a_scales or []))
        scale_b = sum(pack(s, 8) << (32 * i) for i, s in enumerate(step.b_scales or []))
        self.drive("step_valid_i", 1)
        self.drive("a_fmt_i", FMT_CODE[step.a_fmt])
        self.drive("b_fmt_i", FMT_CODE[step.b_fmt])
        self.drive("sparse_i", 1)
        self.drive("a_i", a_word)
        self.drive("b_i", b_word)
        self.drive("meta_i", meta | step.meta_noise)
        self.drive("scale_a_i", scale_a)
        self.drive("scale_b_i", scale_b)
        self.drive("tag_i", step.tag)

    def check(self, cycle, step):
        if not isinstance(step, SparseStep):
            super().check(cycle, step)
            return
        dut = self.dut
        assert int(dut.d_valid_o.value) == 1, f"cycle {cycle}: step result missing"
        assert int(dut.d_tag_o.value) == step.tag, f"cycle {cycle}: tag"
        err, row, group = step.err()
        seen = (int(dut.d_err_o.value), int(dut.d_err_row_o.value), int(dut.d_err_group_o.value))
        if err:
            assert seen == (err, row, group), (
                f"cycle {cycle}: {step.a_fmt} err, row, group {seen}, expected {(err, row, group)}")
        else:
            assert seen[0] == 0, f"cycle {cycle}: {step.a_fmt} err set without a duplicate"
        text = str(dut.d_data_o.value)
        assert set(text) <= {"0", "1"}, f"cycle {cycle}: unknown result bits"
        data = int(text, 2)
        for word in self.units:
            expected = step.expected(word)
            if expected is None:
                continue
            value = (data >> (32 * word)) & 0xFFFFFFFF
            self.results.append((step, word, value))
            if value != expected:
                self.mismatches.append((step, word, expected, value))


# STIMULUS
def legal_positions(rng, fmt):
    return [p for _ in range(groups(fmt)) for p in rng.sample(range(4), 2)]


def random_sparse_step(rng, a_fmt, b_fmt=None, positions=None):
    """Fresh stored A rows, positions, B columns of twice the length and C words."""
    b_fmt = b_fmt or a_fmt
    count = PRODUCTS[a_fmt]
    half = SPREAD // 2
    positions = positions or [legal_positions(rng, a_fmt) for _ in range(ROWS)]
    if a_fmt == "int8":
        a_rows = [[rng.getrandbits(8) for _ in range(count)] for _ in range(ROWS)]
        b_cols = [[rng.getrandbits(8) for _ in range(2 * count)] for _ in range(COLS)]
        words = [rng.getrandbits(32) for _ in range(ROWS * COLS)]
        return SparseStep(a_fmt, b_fmt, a_rows, positions, b_cols, words)

    if a_fmt == "fp4":
        a_tops = [rng.randint(-40, 40) for _ in range(ROWS)]
        b_tops = [rng.randint(-40, 40) for _ in range(COLS)]
        # scales come from rows of the logical length, four blocks each
        a_pairs = [fp4_row(rng, 2 * count, top, half) for top in a_tops]
        b_pairs = [fp4_row(rng, 2 * count, top, half) for top in b_tops]
        step = SparseStep(a_fmt, b_fmt, [p[0][:count] for p in a_pairs], positions,
                          [p[0] for p in b_pairs], [],
                          a_scales=[p[1] for p in a_pairs], b_scales=[p[1] for p in b_pairs])
    else:
        a_tops = [choose_top(rng, a_fmt, half) for _ in range(ROWS)]
        b_tops = [choose_top(rng, b_fmt, half) for _ in range(COLS)]
        step = SparseStep(a_fmt, b_fmt,
                          [operand_row(rng, a_fmt, count, top, half) for top in a_tops],
                          positions,
                          [operand_row(rng, b_fmt, 2 * count, top, half) for top in b_tops], [])
    step.c_words = [fp32_word(rng, a_tops[r] + b_tops[c] - rng.randrange(SPREAD) + 1,
                              zero_rate=0.03)
                    for r in range(ROWS) for c in range(COLS)]
    return step


def with_duplicates(rng, step, places):
    """Give the groups (row, group) of places a repeated position, each of the four in turn."""
    for index, (row, group) in enumerate(places):
        position = DUPLICATES[(index + rng.randrange(4)) % 4][0]
        step.positions[row][2 * group:2 * group + 2] = [position, position]
    return step


async def run_sparse(dut, seed, make_steps, bubble_rate=0.0):
    bench = SparseBench(dut, seed=seed)
    await bench.start()
    steps = make_steps(bench.rng)
    await bench.run(steps, bubble_rate=bubble_rate)
    bench.report()
    return bench, steps


# TESTS
@cocotb.test()
async def sparse_index_patterns(dut):
    """Each legal position pair in every group of every row, and each duplicate pair, in every format."""

    def make(rng):
        steps = []
        for a_fmt, b_fmt in PAIRS:
            count = groups(a_fmt)
            for shift in range(len(LEGAL)):
                positions = [[p for g in range(count) for p in LEGAL[(r + g + shift) % len(LEGAL)]]
                             for r in range(ROWS)]
                steps.append(random_sparse_step(rng, a_fmt, b_fmt, positions))
            for pair in DUPLICATES:
                step = random_sparse_step(rng, a_fmt, b_fmt)
                row, group = rng.randrange(ROWS), rng.randrange(count)
                step.positions[row][2 * group:2 * group + 2] = list(pair)
                steps.append(step)
        return steps

    bench, steps = await run_sparse(dut, 201, make)
    assert sum(step.err()[0] for step in steps) == len(PAIRS) * len(DUPLICATES)
    assert len(bench.results) >= len(PAIRS) * len(LEGAL) * len(bench.units)


@cocotb.test()
async def sparse_duplicate_places(dut):
    """A duplicate in each row at the first and last group, then several per step, in every format."""

    def make(rng):
        steps = []
        for a_fmt, b_fmt in PAIRS:
            last = groups(a_fmt) - 1
            for row, group in itertools.product(range(ROWS), (0, last)):
                steps.append(with_duplicates(rng, random_sparse_step(rng, a_fmt, b_fmt),
                                             [(row, group)]))
            for _ in range(6):
                places = [(rng.randrange(ROWS), rng.randrange(last + 1))
                          for _ in range(rng.randint(2, 6))]
                steps.append(with_duplicates(rng, random_sparse_step(rng, a_fmt, b_fmt), places))
            # the lowest row wins over a lower group of a later row
            steps.append(with_duplicates(rng, random_sparse_step(rng, a_fmt, b_fmt),
                                         [(6, 0), (3, last), (3, last // 2), (7, 0)]))
        return steps

    _, steps = await run_sparse(dut, 202, make)
    for step in steps:
        assert step.err()[0] == 1
    last_step = steps[-1]
    assert last_step.err() == (1, 3, (groups(last_step.a_fmt) - 1) // 2)


@cocotb.test()
async def sparse_ignored_metadata(dut):
    """Metadata bits past the step's groups are ignored, zero (equal positions) or noise."""

    def make(rng):
        steps = []
        for a_fmt, b_fmt in PAIRS:
            used = 4 * groups(a_fmt)
            for noise in (False, True):
                step = random_sparse_step(rng, a_fmt, b_fmt)
                if noise and used < 128:
                    for row in range(ROWS):
                        step.meta_noise |= (rng.getrandbits(128 - used) << used) << (128 * row)
                steps.append(step)
        return steps

    _, steps = await run_sparse(dut, 203, make)
    assert not any(step.err()[0] for step in steps)


@cocotb.test()
async def random_sparse_formats(dut):
    """Random sparse steps of every format mixed with dense steps, with bubbles, against the model."""

    def make(rng):
        steps = [random_sparse_step(rng, a, b) for a, b in PAIRS for _ in range(12)]
        steps += [random_array_step(rng, a, b) for a, b in PAIRS for _ in range(3)]
        steps += [with_duplicates(rng, random_sparse_step(rng, a, b),
                                  [(rng.randrange(ROWS), rng.randrange(groups(a)))])
                  for a, b in PAIRS]
        rng.shuffle(steps)
        return steps

    await run_sparse(dut, 204, make, bubble_rate=0.2)


TF32_SPECIALS = [0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001]


@cocotb.test()
async def sparse_tf32_unselected_specials(dut):
    """Sparse TF32 with infinities and NaNs in B at positions no row selects, then at random ones.

    A TF32 step fills slots 0 to 7, and the empty slots 8 to 15 must not pass on a B
    special from the candidates of their group.
    """

    def make(rng):
        steps = []
        for _ in range(6):
            positions = [[p for _ in range(groups("tf32")) for p in rng.sample((1, 2, 3), 2)]
                         for _ in range(ROWS)]
            step = random_sparse_step(rng, "tf32", positions=positions)
            for col in step.b_cols:
                for group in range(groups("tf32")):
                    col[4 * group] = rng.choice(TF32_SPECIALS)
            steps.append(step)
        for _ in range(6):
            step = random_sparse_step(rng, "tf32")
            for col in step.b_cols:
                for group in range(groups("tf32")):
                    if rng.random() < 0.5:
                        col[4 * group + rng.randrange(4)] = rng.choice(TF32_SPECIALS)
            steps.append(step)
        return steps

    bench, steps = await run_sparse(dut, 207, make)
    unselected = [step.expected(word) for step in steps[:6] for word in bench.units]
    selected = [step.expected(word) for step in steps[6:] for word in bench.units]
    assert all((value & 0x7F800000) != 0x7F800000 for value in unselected)
    assert any((value & 0x7F800000) == 0x7F800000 for value in selected)
    assert len(bench.results) == len(steps) * len(bench.units)


def e8m0(exp):
    return exp + 127


@cocotb.test()
async def sparse_fp4_block_masking(dut):
    """C = 2^20, one product 2^-4 in one block and 16 products 2^-29 in another, over all four blocks.

    The small products lie below the window and are dropped one by one, which leaves a tie that
    rounds to even (0x49800000). Summing the block exactly first would give 0x49800001. Rows with
    the small block at 2^-28 keep it and round up.
    """
    count = PRODUCTS["fp4"]
    per_block = count // SPARSE_BLOCKS
    layouts = [(0, 1, -29), (1, 2, -29), (2, 3, -29), (3, 0, -29), (0, 3, -29), (2, 1, -29),
               (1, 3, -28), (3, 2, -28)]
    written = {-29: 0x49800000, -28: 0x49800001}

    def make(rng):
        positions = [legal_positions(rng, "fp4") for _ in range(ROWS)]
        a_rows, a_scales = [], []
        for row, (big, small, small_exp) in enumerate(layouts):
            codes = [0] * count
            codes[per_block * big + rng.randrange(per_block)] = 0x2
            for index in range(per_block * small, per_block * (small + 1)):
                codes[index] = 0x2
            scales = [127] * SPARSE_BLOCKS
            scales[big], scales[small] = e8m0(-4), e8m0(small_exp)
            a_rows.append(codes)
            a_scales.append(scales)
        # B holds 1.0 where a row selects and 6.0 elsewhere, so a wrong pick shows
        b_cols = []
        for col in range(COLS):
            chosen = positions[col]
            codes = [0x7] * (2 * count)
            for index, position in enumerate(chosen):
                codes[4 * (index // 2) + position] = 0x2
            b_cols.append(codes)
        words = [fp32_bits(2.0**20)] * (ROWS * COLS)
        step = SparseStep("fp4", "fp4", a_rows, positions, b_cols, words,
                          a_scales=a_scales, b_scales=[[127] * SPARSE_BLOCKS] * COLS)
        return [step]

    bench, _ = await run_sparse(dut, 205, make)
    seen = {word: value for _, word, value in bench.results}
    for row, (_, _, small_exp) in enumerate(layouts):
        word = row * COLS + row
        if word in seen:
            assert seen[word] == written[small_exp], (
                f"row {row}: seen {seen[word]:#010x}, written {written[small_exp]:#010x}")


@cocotb.test()
async def sparse_err_with_tag(dut):
    """Failing and clean steps back to back and between bubbles: err, row and group stay with the tag."""

    def make(rng):
        steps = []
        for index in range(24):
            a_fmt, b_fmt = PAIRS[index % len(PAIRS)]
            if index % 3 == 2:
                steps.append(random_array_step(rng, a_fmt, b_fmt))
                continue
            step = random_sparse_step(rng, a_fmt, b_fmt)
            if index % 3 == 0:
                with_duplicates(rng, step, [(index % ROWS, (5 * index) % groups(a_fmt))])
            steps.append(step)
        return steps

    bench = SparseBench(dut, seed=206)
    await bench.start()
    steps = make(bench.rng)
    await bench.run(steps)
    await bench.run(steps[::-1], bubble_rate=0.4)
    bench.report()
    failing = [step.err() for step in steps if isinstance(step, SparseStep) and step.err()[0]]
    assert len(failing) == 8 and len({row for _, row, _ in failing}) > 1
