import dataclasses

import cocotb
from cocotb.triggers import FallingEdge, with_timeout

from model.stimulus import pack

from tb_dot import CLOCK_NS, random_array_step
from tb_dot_sparse import PAIRS, SparseBench, groups, random_sparse_step, with_duplicates

MODE = {"fp16": "wide", "bf16": "wide", "tf32": "wide", "e4m3": "narrow", "e5m2": "narrow",
        "int8": "int", "fp4": "fp4"}
OPC_PORTS = ("step_valid_i", "a_fmt_i", "b_fmt_i", "sparse_i", "a_i", "meta_i", "scale_a_i",
             "b_i", "scale_b_i", "tag_i")
WORDS = 64  # C words of an 8 x 8 block


@dataclasses.dataclass
class Cycle:
    step: object = None
    reset: bool = False  # rst_ni low from this falling edge to the next
    c_noise: tuple = None  # (zero, words) driven while no C is due


class TimingBench(SparseBench):
    """Plays a cycle list with garbage on every input that no step or C uses in that cycle."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.capture = None
        self.widths = {name: len(getattr(dut, name)) for name in OPC_PORTS}
        self.sparse = True
        self.c_driven = []  # (zero, words) at the C port in each cycle
        self.killed = 0  # steps that a reset removed

    async def start(self):
        await super().start()
        self.sparse = bool(int(self.dut.sparse_built_o.value))

    def drive(self, name, value):
        if self.capture is not None:
            self.capture[name] = value
        else:
            super().drive(name, value)

    def encode(self, step):
        """Port values of a step at the opc input."""
        self.capture = {}
        self.drive_step(step)
        fields, self.capture = self.capture, None
        return fields

    def opc_noise(self):
        fields = {name: self.rng.getrandbits(width) for name, width in self.widths.items()}
        fields["step_valid_i"] = 0
        return fields

    def c_noise(self):
        return (self.rng.random() < 0.5, [self.rng.getrandbits(32) for _ in range(WORDS)])

    # STEPS
    def step(self, pair, sparse=None, c_zero_rate=0.0, duplicate_rate=0.0):
        rng = self.rng
        a_fmt, b_fmt = pair
        if sparse is None:
            sparse = self.sparse and rng.random() < 0.5
        if sparse:
            step = random_sparse_step(rng, a_fmt, b_fmt)
            if rng.random() < duplicate_rate:
                with_duplicates(rng, step, [(rng.randrange(8), rng.randrange(groups(a_fmt)))])
        else:
            step = random_array_step(rng, a_fmt, b_fmt)
        step.c_zero = rng.random() < c_zero_rate
        step.tag = rng.getrandbits(self.widths["tag_i"])
        return step

    def changing_pairs(self, count):
        """Format pairs in which every pair has another multiplier mode than the one before."""
        pairs, previous = [], None
        for _ in range(count):
            choices = [p for p in PAIRS if previous is None or MODE[p[0]] != MODE[previous[0]]]
            previous = self.rng.choice(choices)
            pairs.append(previous)
        return pairs

    # SCHEDULE
    def survives(self, cycles, index):
        """A step leaves the array unless a reset falls in one of its cycles."""
        if index < 0 or index >= len(cycles) or cycles[index].step is None:
            return False
        return not any(entry.reset for entry in cycles[index:index + self.step_latency])

    def c_due(self, cycles, index):
        """The step whose C is due at the array in cycle index, if any."""
        issued = index - self.c_latency
        if issued < 0 or issued >= len(cycles) or cycles[issued].step is None:
            return None
        if any(entry.reset for entry in cycles[issued:index + 1]):
            return None
        return cycles[issued].step

    def significant_c(self, step):
        """C words within two binades of each unit's product sum, so that any other C shows.

        INT8 C words stay random, because every bit of them reaches the result.
        """
        words = list(step.c_words)
        if step.a_fmt == "int8":
            return words
        products = dataclasses.replace(step, c_zero=True)
        for word in self.units:
            total = products.expected(word)
            if total is None:
                continue
            exponent = (total >> 23) & 0xFF
            if exponent == 0xFF:
                continue
            exponent = min(max((exponent or 127) + self.rng.randint(-2, 2), 1), 254)
            words[word] = (self.rng.getrandbits(1) << 31) | (exponent << 23) | self.rng.getrandbits(23)
        return words

    def plan_c(self, cycles):
        """Give every cycle without a C a C that differs from the step whose C is next to it.

        Half of them repeat that step's words with the zero flag flipped, so that a C port
        one cycle off differs from the step only in the flag. Two steps in a row never both
        take C as zero.
        """
        previous = None
        for entry in cycles:
            if entry.step is not None:
                entry.step.c_words = self.significant_c(entry.step)
                if previous is not None and previous.c_zero:
                    entry.step.c_zero = False
            previous = entry.step
        for index, entry in enumerate(cycles):
            if self.c_due(cycles, index) is not None:
                continue
            for neighbour in (index - 1, index + 1):
                step = self.c_due(cycles, neighbour)
                if step is None:
                    continue
                if self.rng.random() < 0.5:
                    entry.c_noise = (not step.c_zero, list(step.c_words))
                else:
                    zero = not step.c_zero and self.rng.random() < 0.3
                    entry.c_noise = (zero, self.significant_c(step))
                break

    def frames(self, cycles, total):
        """Values of every input in every cycle: the step or garbage, and C or garbage."""
        frames = []
        for cycle in range(total):
            entry = cycles[cycle] if cycle < len(cycles) else Cycle()
            frame = self.encode(entry.step) if entry.step is not None else self.opc_noise()
            frame["noise_en_i"] = 1
            frame["noise_i"] = self.rng.getrandbits(64)
            due = self.c_due(cycles, cycle)
            if due is not None:
                zero, words = due.c_zero, due.c_words
            else:
                zero, words = entry.c_noise or self.c_noise()
            frame["c_valid_i"] = int(due is not None)
            frame["c_zero_i"] = int(zero)
            frame["c_data_i"] = pack(words, 32)
            frames.append(frame)
            self.c_driven.append((zero, words))
        return frames

    async def play(self, cycles):
        total = len(cycles) + self.step_latency + 2
        frames = self.frames(cycles, total)
        await with_timeout(self._play(cycles, frames), (total + 50) * CLOCK_NS, "ns")

    async def _play(self, cycles, frames):
        dut = self.dut
        for cycle, frame in enumerate(frames):
            await FallingEdge(dut.clk_i)
            past = cycle - self.step_latency
            if 0 <= past < len(cycles) and cycles[past].step is not None:
                if not self.survives(cycles, past):
                    self.killed += 1
            self.check(cycle, cycles[past].step if self.survives(cycles, past) else None)

            dut.rst_ni.value = 0 if cycle < len(cycles) and cycles[cycle].reset else 1
            for name, value in frame.items():
                self.drive(name, value)

    def c_sensitivity(self, cycles):
        """Share of checked results that would change with C taken one cycle early or late."""
        changed = {-1: 0, 1: 0}
        checked = 0
        for index in range(len(cycles)):
            if not self.survives(cycles, index):
                continue
            step = cycles[index].step
            due = index + self.c_latency
            for word in self.units:
                expected = step.expected(word)
                if expected is None:
                    continue
                checked += 1
                for shift in changed:
                    zero, words = self.c_driven[due + shift]
                    moved = dataclasses.replace(step, c_zero=zero, c_words=words)
                    changed[shift] += moved.expected(word) != expected
        return {shift: count / checked for shift, count in changed.items()}, checked

    def expected_results(self, cycles):
        """Words that the surviving steps must give, rows with a duplicate index left out."""
        return sum(cycles[index].step.expected(word) is not None
                   for index in range(len(cycles)) if self.survives(cycles, index)
                   for word in self.units)

    def report_counts(self, cycles):
        steps = sum(entry.step is not None for entry in cycles)
        self.dut._log.info(f"{len(cycles)} cycles, {steps} steps, {len(self.results)} results "
                           f"checked, {self.killed} steps removed by a reset")


def with_gaps(steps, gaps):
    cycles = []
    for step, gap in zip(steps, gaps):
        cycles.append(Cycle(step))
        cycles += [Cycle() for _ in range(gap)]
    return cycles


# TESTS
@cocotb.test()
async def idle_noise_bubbles(dut):
    """Bubbles of 1, 2 and 3 cycles and back-to-back steps, garbage on every idle input."""
    bench = TimingBench(dut, seed=301)
    await bench.start()
    gaps = [0, 1, 2, 3] * 30
    bench.rng.shuffle(gaps)
    steps = [bench.step(bench.rng.choice(PAIRS), c_zero_rate=0.2) for _ in gaps]
    cycles = with_gaps(steps, gaps)
    await bench.play(cycles)
    bench.report_counts(cycles)
    bench.report()
    assert len(bench.results) == len(steps) * len(bench.units)
    assert all(gaps.count(gap) == 30 for gap in (0, 1, 2, 3))


@cocotb.test()
async def mode_change_back_to_back(dut):
    """Back-to-back steps, each with another format pair and multiplier mode than the one before."""
    bench = TimingBench(dut, seed=302)
    await bench.start()
    pairs = bench.changing_pairs(160)
    steps = [bench.step(pair, c_zero_rate=0.2, duplicate_rate=0.15) for pair in pairs]
    cycles = with_gaps(steps, [0] * len(steps))
    await bench.play(cycles)
    bench.report_counts(cycles)
    bench.report()
    assert all(MODE[a[0]] != MODE[b[0]] for a, b in zip(pairs, pairs[1:]))
    if bench.sparse:
        kinds = [hasattr(step, "positions") for step in steps]
        assert sum(a != b for a, b in zip(kinds, kinds[1:])) >= len(steps) // 4
    assert len(bench.results) == bench.expected_results(cycles)


@cocotb.test()
async def c_every_cycle(dut):
    """A fresh C word and zero flag in every cycle, so C taken one cycle early or late shows."""
    bench = TimingBench(dut, seed=303)
    await bench.start()
    cycles = []
    for _ in range(40):
        for _ in range(bench.rng.randint(1, 4)):
            cycles.append(Cycle(bench.step(bench.rng.choice(PAIRS), c_zero_rate=0.3)))
        cycles += [Cycle() for _ in range(bench.rng.randint(1, 3))]
    cycles += [Cycle() for _ in range(4)]
    bench.plan_c(cycles)
    await bench.play(cycles)
    bench.report_counts(cycles)
    bench.report()
    assert len(bench.results) == bench.expected_results(cycles)
    shares, checked = bench.c_sensitivity(cycles)
    dut._log.info(f"{checked} results: C one cycle early changes {shares[-1]:.1%} of them, "
                  f"one cycle late {shares[1]:.1%}")
    assert shares[-1] >= 0.9 and shares[1] >= 0.9, f"C timing would go unseen: {shares}"


@cocotb.test()
async def reset_mid_stream(dut):
    """Resets of 1 to 3 cycles with steps in flight and at the opc input, then steps right after."""
    bench = TimingBench(dut, seed=304)
    await bench.start()
    rng = bench.rng
    lengths = [1, 2, 3] * 4
    rng.shuffle(lengths)
    cycles = []
    first_after = []
    for length in lengths:
        for _ in range(rng.randint(6, 12)):
            step = rng.random() < 0.75
            cycles.append(Cycle(bench.step(rng.choice(PAIRS), c_zero_rate=0.2) if step else None))
        for _ in range(length):
            step = rng.random() < 0.5
            cycles.append(Cycle(bench.step(rng.choice(PAIRS)) if step else None, reset=True))
        first_after.append(len(cycles))
        for _ in range(3):
            cycles.append(Cycle(bench.step(rng.choice(PAIRS), c_zero_rate=0.2)))
    cycles += [Cycle(bench.step(rng.choice(PAIRS))) for _ in range(4)]
    await bench.play(cycles)
    bench.report_counts(cycles)
    bench.report()
    assert bench.killed >= len(lengths) * 3
    assert all(bench.survives(cycles, index) for index in first_after)
    assert len(bench.results) == bench.expected_results(cycles)
