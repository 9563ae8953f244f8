"""cocotb tests of the tile memory against its reference model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

from tmem_model import BANKS, LANES, PORTS, READ_PORTS, ROWS, TmemModel

CLOCK_NS = 2
CHUNK_BITS = 128
BANK_BITS = 6
ROW_BITS = 8

# Stall bounds in cycles from the first cycle a request is a lane head (or the operand
# request is presented) to its grant, both counted. LANE_BOUND holds while the lane heads
# of each port name distinct banks, SHARED_BOUND and OP_BOUND under any traffic.
LANE_BOUND = {"dma_wr": 8, "dma_rd": 8, "epi_rd": 9}
SHARED_BOUND = 27
OP_BOUND = 2
# Consecutive cycles in which a lane's ready is low, after the first cycle out of reset
READY_BOUND = 26
# While no two lanes of any ports share a bank, the operand port is denied at
# most once in any window of this many cycles.
OP_DENIAL_SPACING = 5


# A port stalled to its bound is seen only inside the engine, so this cover point is
# sampled here and merged with the top-level ones by make coverage.
@CoverPoint("unit.tmem.stalled_to_bound", xf=lambda port: port, bins=["op", *LANE_BOUND, "ready"])
def sample_stall_bound(port):
    pass


# PACKING


def pack_op_req(op):
    value = 0
    if op is not None:
        value |= 1 << (BANKS + BANKS * ROW_BITS)
        for bank, row in op.items():
            value |= 1 << (BANKS * ROW_BITS + bank)
            value |= row << (bank * ROW_BITS)
    return value


def pack_lanes(requests, with_data):
    data_bits = LANES * CHUNK_BITS if with_data else 0
    row_lsb = data_bits
    bank_lsb = row_lsb + LANES * ROW_BITS
    en_lsb = bank_lsb + LANES * BANK_BITS
    value = 0
    for lane, request in enumerate(requests):
        if request is None:
            continue
        value |= 1 << (en_lsb + lane)
        value |= request[0] << (bank_lsb + lane * BANK_BITS)
        value |= request[1] << (row_lsb + lane * ROW_BITS)
        if with_data:
            value |= request[2] << (lane * CHUNK_BITS)
    return value


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# TRAFFIC


class Traffic:
    """Random requester for the four ports that holds every request until it is accepted."""

    def __init__(self, rng, model):
        self.rng = rng
        self.model = model
        self.op = None
        self.lanes = {p: [None] * LANES for p in PORTS}
        self.configure([0], [0], 0.0, 0.0, 1, "none")

    def configure(self, banks, rows, load, op_load, op_width, sharing):
        self.banks = list(banks)
        self.rows = list(rows)
        self.load = load
        self.op_load = op_load
        self.op_width = op_width
        self.sharing = sharing  # "none", "ports" (across ports only) or "any"

    def busy(self):
        return (self.op is not None or any(r is not None for p in PORTS for r in self.lanes[p])
                or not self.model.idle())

    def next(self, op_gnt, accepted):
        """Pick the next requests after the cycle in which the given lanes were accepted."""
        rng = self.rng
        if self.op is None or op_gnt:
            self.op = None
            if rng.random() < self.op_load:
                count = rng.randint(1, self.op_width)
                chosen = rng.sample(range(BANKS), count) if count < BANKS else range(BANKS)
                self.op = {b: rng.choice(self.rows) for b in chosen}
        # Banks of accepted requests count as taken until they leave tmem, so the
        # sharing rule holds for the lane heads in every cycle.
        taken = {r[0] for port in PORTS for lane, r in enumerate(self.lanes[port])
                 if r is not None and not accepted[port][lane]}
        for port in PORTS:
            taken |= self.model.banks_held(port)
        for port in PORTS:
            held = {r[0] for lane, r in enumerate(self.lanes[port])
                    if r is not None and not accepted[port][lane]} | self.model.banks_held(port)
            for lane in range(LANES):
                if self.lanes[port][lane] is not None and not accepted[port][lane]:
                    continue
                self.lanes[port][lane] = None
                if rng.random() >= self.load:
                    continue
                busy = {"none": taken, "ports": held, "any": set()}[self.sharing]
                free = [b for b in self.banks if b not in busy]
                if not free:
                    continue
                bank = rng.choice(free)
                held.add(bank)
                taken.add(bank)
                row = rng.choice(self.rows)
                if port == "dma_wr":
                    self.lanes[port][lane] = (bank, row, rng.getrandbits(CHUNK_BITS))
                else:
                    self.lanes[port][lane] = (bank, row)


# BENCH


class TmemBench:
    def __init__(self, dut, max_cycles):
        self.dut = dut
        self.model = TmemModel()
        self.max_cycles = max_cycles
        self.cycle = 0
        self.op_wait = 0
        self.lane_wait = {p: [0] * LANES for p in PORTS}
        self.full_run = {p: [0] * LANES for p in PORTS}
        self.worst_full = 0
        self.worst_op = 0
        self.worst_lane = {p: 0 for p in PORTS}
        self.checked_reads = 0
        self.last_op_denial = -OP_DENIAL_SPACING
        self.reserved = set()

    async def start(self):
        self.dut.rst_ni.value = 0
        self.drive(None, {p: [None] * LANES for p in PORTS})
        # Start the clock once reset is applied, so the first edge already sees it.
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        await self.reset(3)

    async def reset(self, cycles):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.model.reset()
        self.op_wait = 0
        self.lane_wait = {p: [0] * LANES for p in PORTS}
        self.full_run = {p: [0] * LANES for p in PORTS}
        self.dut.rst_ni.value = 1

    def drive(self, op, lanes):
        self.dut.op_req_i.value = pack_op_req(op)
        self.dut.dma_wr_req_i.value = pack_lanes(lanes["dma_wr"], True)
        self.dut.dma_rd_req_i.value = pack_lanes(lanes["dma_rd"], False)
        self.dut.epi_rd_req_i.value = pack_lanes(lanes["epi_rd"], False)

    def read_grants(self, op):
        dut = self.dut
        value = dut.op_reserved_o.value.to_unsigned()
        reserved = {bank for bank in range(BANKS) if (value >> bank) & 1}
        assert reserved == self.model.reserved, (
            f"cycle {self.cycle}: reserved banks {sorted(reserved)}, "
            f"expected {sorted(self.model.reserved)}")
        self.reserved = reserved
        op_gnt = op is not None and not reserved.intersection(op)
        ready = {}
        for port, signal in (("dma_wr", dut.dma_wr_rdy_o), ("dma_rd", dut.dma_rd_rdy_o),
                             ("epi_rd", dut.epi_rd_rdy_o)):
            value = signal.value.to_unsigned()
            ready[port] = [bool((value >> lane) & 1) for lane in range(LANES)]
        assert ready == self.model.ready, (
            f"cycle {self.cycle}: lane ready {ready}, expected {self.model.ready}")
        return op_gnt

    async def step(self, op, lanes, check_bounds, check_spacing=False):
        """Drive one cycle and compare ready, responses and write done with the model.

        Returns (op granted, bank grants, accepted). Bank grants are the model's and
        are checked through the responses and write done that follow them.
        """
        dut = self.dut
        self.cycle += 1
        assert self.cycle <= self.max_cycles, f"cycle watchdog expired after {self.max_cycles} cycles"
        self.drive(op, lanes)
        await FallingEdge(dut.clk_i)

        op_gnt = self.read_grants(op)
        exp_op_gnt, gnt, accepted, heads, due, done = self.model.step(op, lanes)
        assert op_gnt == exp_op_gnt, f"cycle {self.cycle}: op grant {op_gnt}, expected {exp_op_gnt}"
        self.check_responses(due, done)
        self.track_waits(op, heads, op_gnt, gnt, check_bounds)
        self.track_ready()
        if check_spacing and op is not None and not op_gnt:
            assert self.cycle - self.last_op_denial >= OP_DENIAL_SPACING, (
                f"cycle {self.cycle}: operand port denied again {self.cycle - self.last_op_denial} "
                "cycles after its last denial")
        if op is not None and not op_gnt:
            self.last_op_denial = self.cycle
        await RisingEdge(dut.clk_i)
        return op_gnt, gnt, accepted

    def check_responses(self, due, done):
        dut = self.dut
        value = dut.dma_wr_done_o.value.to_unsigned()
        got_done = [bool((value >> lane) & 1) for lane in range(LANES)]
        assert got_done == done, f"cycle {self.cycle}: write done {got_done}, expected {done}"
        exp_op_valid, exp_op_data, exp_lane_data, exp_lane_valid = due or (
            False, None, {p: [None] * LANES for p in READ_PORTS},
            {p: [False] * LANES for p in READ_PORTS})

        op_rsp = dut.op_rsp_o.value.to_unsigned()
        op_valid = bool(bits(op_rsp, BANKS * CHUNK_BITS, 1))
        assert op_valid == exp_op_valid, f"cycle {self.cycle}: op response valid {op_valid}"
        if exp_op_valid:
            for bank, expected in exp_op_data.items():
                if expected is not None:
                    got = bits(op_rsp, bank * CHUNK_BITS, CHUNK_BITS)
                    assert got == expected, (
                        f"cycle {self.cycle}: op bank {bank} data {got:#x}, expected {expected:#x}")
                    self.checked_reads += 1

        for port, signal in (("dma_rd", dut.dma_rd_rsp_o), ("epi_rd", dut.epi_rd_rsp_o)):
            rsp = signal.value.to_unsigned()
            for lane in range(LANES):
                valid = bool(bits(rsp, LANES * CHUNK_BITS + lane, 1))
                assert valid == exp_lane_valid[port][lane], (
                    f"cycle {self.cycle}: {port} lane {lane} response valid {valid}")
                expected = exp_lane_data[port][lane]
                if valid and expected is not None:
                    got = bits(rsp, lane * CHUNK_BITS, CHUNK_BITS)
                    assert got == expected, (
                        f"cycle {self.cycle}: {port} lane {lane} data {got:#x}, expected {expected:#x}")
                    self.checked_reads += 1

    def track_ready(self):
        for port in PORTS:
            for lane in range(LANES):
                if self.model.ready[port][lane]:
                    self.full_run[port][lane] = 0
                    continue
                self.full_run[port][lane] += 1
                run = self.full_run[port][lane]
                self.worst_full = max(self.worst_full, run)
                assert run <= READY_BOUND, (
                    f"cycle {self.cycle}: {port} lane {lane} not ready for {run} cycles")
                if run == READY_BOUND:
                    sample_stall_bound("ready")

    def track_waits(self, op, lanes, op_gnt, gnt, check_bounds):
        if op is not None:
            self.op_wait += 1
            if op_gnt:
                self.worst_op = max(self.worst_op, self.op_wait)
                if self.op_wait == OP_BOUND:
                    sample_stall_bound("op")
                self.op_wait = 0
            else:
                assert self.op_wait < OP_BOUND, f"cycle {self.cycle}: operand port waited past its bound"

        for port in PORTS:
            for lane in range(LANES):
                if lanes[port][lane] is None:
                    continue
                self.lane_wait[port][lane] += 1
                waited = self.lane_wait[port][lane]
                if gnt[port][lane]:
                    self.worst_lane[port] = max(self.worst_lane[port], waited)
                    if check_bounds and waited == LANE_BOUND[port]:
                        sample_stall_bound(port)
                    self.lane_wait[port][lane] = 0
                elif check_bounds:
                    assert waited < LANE_BOUND[port], (
                        f"cycle {self.cycle}: {port} lane {lane} waited past its bound")
                else:
                    assert waited < SHARED_BOUND, (
                        f"cycle {self.cycle}: {port} lane {lane} waited past the shared bound")

    async def run_traffic(self, traffic, cycles):
        """Run traffic for a number of cycles, then let every held request finish."""
        check_bounds = traffic.sharing != "any"
        load, op_load = traffic.load, traffic.op_load
        op_gnt, accepted = False, {p: [False] * LANES for p in PORTS}
        for cycle in range(cycles + 64):
            if cycle == cycles:
                traffic.load, traffic.op_load = 0.0, 0.0
            traffic.next(op_gnt, accepted)
            if cycle >= cycles and not traffic.busy():
                break
            op_gnt, _, accepted = await self.step(traffic.op, traffic.lanes, check_bounds,
                                                  traffic.sharing == "none")
        assert not traffic.busy(), "requests still held after the traffic stopped"
        traffic.load, traffic.op_load = load, op_load

    async def drain(self):
        idle = {p: [None] * LANES for p in PORTS}
        for _ in range(3):
            await self.step(None, idle, False)

    def report(self):
        self.dut._log.info("worst waits: op %d, lanes %s, reads checked %d",
                           self.worst_op, self.worst_lane, self.checked_reads)
        coverage_db.export_to_yaml(filename="coverage_tmem.yml")


async def fill(bench, rng, banks, rows):
    """Write every (bank, row) of the given sets through the DMA write port."""
    idle = {p: [None] * LANES for p in PORTS}
    targets = [(b, r) for r in rows for b in banks]
    pending = []
    lanes = dict(idle)
    while targets or any(pending):
        wr = [None] * LANES
        for lane in range(LANES):
            if lane < len(pending) and pending[lane] is not None:
                wr[lane] = pending[lane]
            elif targets:
                bank, row = targets.pop(0)
                wr[lane] = (bank, row, rng.getrandbits(CHUNK_BITS))
        lanes = dict(idle, dma_wr=wr)
        _, _, accepted = await bench.step(None, lanes, True)
        pending = [None if accepted["dma_wr"][l] else wr[l] for l in range(LANES)]
    while not bench.model.idle():
        await bench.step(None, idle, True)


# TESTS


@cocotb.test()
async def random_bounded(dut):
    """Random traffic on all ports, grants and data against the model, stall bounds checked."""
    rng = random.Random(11)
    bench = TmemBench(dut, max_cycles=14000)
    await bench.start()
    await fill(bench, rng, range(8), range(4))
    phases = [
        (range(8), 0.6, 0.5, 64, "ports"),
        (range(4), 0.9, 0.8, 64, "ports"),
        (range(6), 1.0, 1.0, 16, "ports"),
        (range(16), 0.9, 0.9, 64, "none"),
        (range(BANKS), 1.0, 0.9, 64, "none"),
    ]
    traffic = Traffic(rng, bench.model)
    for banks, load, op_load, op_width, sharing in phases:
        traffic.configure(banks, range(4), load, op_load, op_width, sharing)
        await bench.run_traffic(traffic, 1500)
    await bench.drain()
    bench.report()
    assert bench.checked_reads > 5000
    assert bench.worst_lane["epi_rd"] > 5, "traffic never aged an epilogue lane"


@cocotb.test()
async def random_shared_lanes(dut):
    """Random traffic with lanes of one port on one bank, checked against the model."""
    rng = random.Random(23)
    bench = TmemBench(dut, max_cycles=10000)
    await bench.start()
    await fill(bench, rng, range(4), range(2))
    traffic = Traffic(rng, bench.model)
    for banks, load in ((range(1), 0.9), (range(2), 0.7), (range(4), 1.0), (range(BANKS), 1.0)):
        traffic.configure(banks, range(2), load, 0.7, 64, "any")
        await bench.run_traffic(traffic, 2000)
    await bench.drain()
    bench.report()
    assert bench.checked_reads > 3000


@cocotb.test()
async def full_sweep(dut):
    """Every row of every bank written by DMA and read back by every read port."""
    rng = random.Random(5)
    bench = TmemBench(dut, max_cycles=12000)
    await bench.start()
    await fill(bench, rng, range(BANKS), range(ROWS))
    idle = {p: [None] * LANES for p in PORTS}
    for row in range(ROWS):
        await bench.step({b: row for b in range(BANKS)}, idle, True)
    for row in range(0, ROWS, 2):
        rd = [((4 * row + lane) % BANKS, row) for lane in range(LANES)]
        epi = [((4 * row + 32 + lane) % BANKS, row + 1) for lane in range(LANES)]
        await bench.step(None, dict(idle, dma_rd=rd, epi_rd=epi), True)
    await bench.drain()
    bench.report()
    assert bench.checked_reads == BANKS * ROWS + ROWS * 4


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads in flight drops them, and a request in the first cycle after reset is served."""
    rng = random.Random(31)
    bench = TmemBench(dut, max_cycles=4000)
    await bench.start()
    await fill(bench, rng, range(8), range(2))
    idle = {p: [None] * LANES for p in PORTS}
    for round_index in range(4):
        traffic = Traffic(rng, bench.model)
        traffic.configure(range(8), [0, 1], 0.9, 0.8, 64, "ports")
        for _ in range(200 + 37 * round_index):
            op_gnt, _, accepted = await bench.step(traffic.op, traffic.lanes, True)
            traffic.next(op_gnt, accepted)
        bench.drive(None, idle)
        await bench.reset(2 + round_index)
        rd = [(lane, 1) for lane in range(LANES)]
        epi = [(4 + lane, 0) for lane in range(LANES)]
        if round_index % 2 == 0:
            # No lane is ready in the first cycle after reset, and the held requests are
            # accepted and read in the second.
            lanes = dict(idle, dma_rd=rd, epi_rd=epi)
            _, _, accepted = await bench.step(None, lanes, True)
            assert not any(accepted[p][l] for p in PORTS for l in range(LANES)), (
                "lane ready in the first cycle after reset")
            _, gnt, accepted = await bench.step(None, lanes, True)
            assert all(gnt["dma_rd"]) and all(gnt["epi_rd"]), "held request after reset not granted"
        else:
            # The operand port is not ready in the first cycle after reset. Its held request is
            # granted in the next, and lanes wait behind it from there, so their age starts there.
            op_gnt, _, _ = await bench.step({b: 0 for b in range(8)}, idle, True)
            assert not op_gnt, "operand port ready in the first cycle after reset"
            lanes = dict(idle, dma_rd=rd, epi_rd=epi)
            for cycle in range(8):
                _, _, accepted = await bench.step({b: cycle % 2 for b in range(8)}, lanes, True)
                lanes = {p: [None if accepted[p][l] else lanes[p][l] for l in range(LANES)]
                         for p in PORTS}
            assert bench.worst_lane["epi_rd"] >= 5
        await bench.step({b: 0 for b in range(8, 16)}, idle, True)
        await bench.drain()
    bench.report()


@cocotb.test()
async def operand_starvation(dut):
    """Operand port held off by lanes of three ports that keep meeting on four banks."""
    rng = random.Random(7)
    bench = TmemBench(dut, max_cycles=1000)
    await bench.start()
    await fill(bench, rng, range(LANES), range(1))
    op = {b: 0 for b in range(BANKS)}
    lanes = {p: [None] * LANES for p in PORTS}
    first_request = dict(zip(PORTS, ([7, 4, 8, 3], [3, 11, 7, 8], [8, 7, 6, 10])))
    accepted = {p: [False] * LANES for p in PORTS}
    op_grants = 0
    for cycle in range(300):
        for port in PORTS:
            for lane in range(LANES):
                if accepted[port][lane]:
                    lanes[port][lane] = None
                if lanes[port][lane] is None and cycle >= first_request[port][lane]:
                    data = rng.getrandbits(CHUNK_BITS)
                    lanes[port][lane] = (lane, 0, data) if port == "dma_wr" else (lane, 0)
        op_gnt, _, accepted = await bench.step(op, lanes, True)
        op_grants += op_gnt
    bench.report()
    assert bench.worst_op == OP_BOUND, f"operand port waited {bench.worst_op} cycles"
    assert op_grants >= 150, f"operand port granted in only {op_grants} of 300 cycles"
    assert all(bench.worst_lane[p] > 4 for p in PORTS), "lanes never aged"


@cocotb.test()
async def stall_bounds_reached(dut):
    """Lanes of three ports and the operand port meeting on one bank wait exactly to the bounds."""
    bench = TmemBench(dut, max_cycles=4000)
    await bench.start()
    for seed, banks in ((1, 2), (9, 3)):
        traffic = Traffic(random.Random(seed), bench.model)
        traffic.configure(range(banks), range(2), 1.0, 1.0, 64, "ports")
        await bench.run_traffic(traffic, 1500)
    await bench.drain()

    # One lane of each port on bank 0, first presented in the given cycle, behind an
    # operand request on every bank that is presented again in every cycle.
    idle = {p: [None] * LANES for p in PORTS}
    for port, starts in (("dma_wr", {"dma_wr": 1, "dma_rd": 0, "epi_rd": 0}),
                         ("dma_rd", {"dma_wr": 0, "dma_rd": 1, "epi_rd": 0}),
                         ("epi_rd", {"dma_wr": 0, "dma_rd": 0, "epi_rd": 0})):
        bench.worst_lane = {p: 0 for p in PORTS}
        lanes = {p: [None] * LANES for p in PORTS}
        served = set()
        for cycle in range(32):
            for other, start in starts.items():
                if cycle == start:
                    lanes[other][0] = (0, 0, cycle) if other == "dma_wr" else (0, 0)
            _, gnt, accepted = await bench.step({b: 0 for b in range(BANKS)}, lanes, True)
            for other in PORTS:
                if accepted[other][0]:
                    lanes[other][0] = None
                if gnt[other][0]:
                    served.add(other)
            if served == set(PORTS):
                break
        assert served == set(PORTS), f"lanes {set(PORTS) - served} never granted"
        await bench.drain()
        assert bench.worst_lane[port] == LANE_BOUND[port], (
            f"{port} worst wait {bench.worst_lane[port]}, bound {LANE_BOUND[port]}")
    bench.report()


@cocotb.test()
async def dma_read_stall_to_bound(dut):
    """A DMA read lane on one bank waits its whole bound behind the operand port, an older
    epilogue lane and a DMA write lane of its own age."""
    rng = random.Random(41)
    bench = TmemBench(dut, max_cycles=200)
    await bench.start()
    await fill(bench, rng, range(1), range(1))
    idle = {p: [None] * LANES for p in PORTS}

    # The operand port asks for bank 0 in every cycle. It wins while no lane has aged, and
    # after each aged lane it is granted as the port denied the cycle before, so the DMA read
    # lane comes after both older lanes and three operand grants between them.
    op = {0: 0}
    lanes = dict(idle, epi_rd=[(0, 0), None, None, None])
    for cycle in range(16):
        if cycle == 1:
            lanes = dict(lanes, dma_wr=[(0, 0, rng.getrandbits(CHUNK_BITS)), None, None, None],
                         dma_rd=[(0, 0), None, None, None])
        _, _, accepted = await bench.step(op, lanes, True)
        lanes = {p: [None if accepted[p][l] else lanes[p][l] for l in range(LANES)] for p in PORTS}
        if cycle >= 1 and bench.model.idle():
            break
    await bench.drain()
    bench.report()
    assert bench.worst_lane["dma_rd"] == LANE_BOUND["dma_rd"], (
        f"dma_rd worst wait {bench.worst_lane['dma_rd']}, bound {LANE_BOUND['dma_rd']}")
    assert bench.worst_lane["epi_rd"] == 5 and bench.worst_lane["dma_wr"] == 6, (
        f"epilogue and DMA write lanes waited {bench.worst_lane['epi_rd']} and "
        f"{bench.worst_lane['dma_wr']} cycles, expected 5 and 6")


@cocotb.test()
async def b_read_beside_aged_lane(dut):
    """An 8-bank B read is granted in every cycle while aged lanes wait on another bank."""
    rng = random.Random(43)
    bench = TmemBench(dut, max_cycles=200)
    await bench.start()
    await fill(bench, rng, [63], range(1))
    idle = {p: [None] * LANES for p in PORTS}

    # Full operand reads keep one lane of each port waiting on bank 63 until all three
    # have aged. B reads on banks 0 to 7 follow, one per cycle, while bank 63 drains.
    lanes = dict(idle, dma_wr=[(63, 0, rng.getrandbits(CHUNK_BITS)), None, None, None],
                 dma_rd=[(63, 0), None, None, None], epi_rd=[(63, 0), None, None, None])
    b_read = {b: 0 for b in range(8)}
    b_grants = 0
    reserved_cycles = 0
    for cycle in range(12):
        op = {b: 0 for b in range(BANKS)} if cycle < 4 else b_read
        op_gnt, _, accepted = await bench.step(op, lanes, True)
        if cycle < 4:
            assert op_gnt, f"cycle {cycle}: full operand read refused before any lane aged"
        else:
            assert op_gnt, f"cycle {cycle}: B read refused beside reserved banks {sorted(bench.reserved)}"
            b_grants += 1
            reserved_cycles += bench.reserved == {63}
        lanes = {p: [None if accepted[p][l] else lanes[p][l] for l in range(LANES)] for p in PORTS}
    await bench.drain()
    bench.report()
    assert b_grants == 8
    assert reserved_cycles == 3, f"bank 63 reserved in {reserved_cycles} of the B read cycles"
    assert bench.worst_lane == {"dma_wr": 5, "dma_rd": 6, "epi_rd": 7}, (
        f"lane waits {bench.worst_lane}, expected 5, 6 and 7")


@cocotb.test()
async def shared_stall_to_bound(dut):
    """Every lane of the three ports on one bank, behind full operand reads, waits to the shared
    bound in turn."""
    rng = random.Random(47)
    bench = TmemBench(dut, max_cycles=200)
    await bench.start()
    await fill(bench, rng, [0], range(1))
    idle = {p: [None] * LANES for p in PORTS}

    # All twelve lanes arrive together, so they leave in the fixed order, one every other
    # cycle once aged, and epilogue lane 3 is granted last.
    lanes = {p: [(0, 0, rng.getrandbits(CHUNK_BITS)) if p == "dma_wr" else (0, 0)
                 for _ in range(LANES)] for p in PORTS}
    granted = {}
    for cycle in range(SHARED_BOUND + 4):
        _, gnt, accepted = await bench.step({b: 0 for b in range(BANKS)}, lanes, False)
        for port in PORTS:
            for lane in range(LANES):
                if gnt[port][lane]:
                    granted[(port, lane)] = cycle + 1
        lanes = {p: [None if accepted[p][l] else lanes[p][l] for l in range(LANES)] for p in PORTS}
    await bench.drain()
    bench.report()
    order = [(port, lane) for port in PORTS for lane in range(LANES)]
    assert [granted.get(key) for key in order] == list(range(5, SHARED_BOUND + 1, 2)), (
        f"lane waits {granted}")


@cocotb.test()
async def ready_stall_to_bound(dut):
    """A lane whose next head meets the shared worst case keeps its ready low to the bound."""
    rng = random.Random(53)
    bench = TmemBench(dut, max_cycles=200)
    await bench.start()
    await fill(bench, rng, [5], range(1))
    idle = {p: [None] * LANES for p in PORTS}

    def request(port, bank):
        return (bank, 0, rng.getrandbits(CHUNK_BITS)) if port == "dma_wr" else (bank, 0)

    # Cycle 0: every lane is accepted on its own bank, and an operand read of those banks
    # keeps them all waiting. Cycle 1: every lane is accepted again on bank 5, and the first
    # requests leave, so the bank-5 requests are heads from cycle 2. Cycle 2: epilogue lane 3
    # is accepted a third time, which fills its buffer until its bank-5 head is granted last,
    # behind operand reads of bank 5 in every cycle.
    order = [(port, lane) for port in PORTS for lane in range(LANES)]
    first = {p: [request(p, 10 + PORTS.index(p) * LANES + l) for l in range(LANES)] for p in PORTS}
    second = {p: [request(p, 5) for _ in range(LANES)] for p in PORTS}
    third = dict(idle, epi_rd=[None, None, None, request("epi_rd", 40)])
    steps = [({10 + i: 0 for i in range(len(order))}, first), (None, second), ({5: 0}, third)]
    low = 0
    for cycle in range(SHARED_BOUND + 6):
        op, lanes = steps[cycle] if cycle < len(steps) else ({5: 0}, idle)
        _, _, accepted = await bench.step(op, lanes, False)
        if cycle < len(steps):
            assert all(accepted[p][l] for p in PORTS for l in range(LANES)
                       if lanes[p][l] is not None), f"cycle {cycle}: request not accepted"
        low = low + 1 if not bench.model.ready["epi_rd"][3] else low
    while not bench.model.idle():
        await bench.step(None, idle, False)
    await bench.drain()
    bench.report()
    assert low == READY_BOUND, f"epilogue lane 3 not ready for {low} cycles"
    assert bench.worst_full == READY_BOUND, f"longest not-ready run {bench.worst_full}"
