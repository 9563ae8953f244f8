import cocotb
import numpy as np

import stimulus as st
from env import MemoryTiming, watchdog
from model import commands as cm
from model.engine import AxiFaults, Engine
from tb_errors import FP16, begin, clear_halt, finish, operand
from tb_store_order import TOP, PortLog, source_rows, start

LOW = 1 << 39
PRIVATE = 0x2000_0000
BAND_ROWS = 8
SOURCE_ROWS = 16  # 1 KiB rows of random data in tmem chunks 0 to 1023
SOURCE_CHUNKS = SOURCE_ROWS * 64
READBACK = 8192  # tmem chunk of the LOAD read-backs
ACC_COLUMNS = 64

# TENSORS
# (base, elements per row, rows, row pitch in bytes), all with 4-byte elements. The first
# five overlap in the last 4 KiB below 2^40, the next two across the 4 KiB boundary at 2^39.
STORE_TENSORS = (
    (TOP - 4096, 256, 4, 1024),  # rows end at 2^40
    (TOP - 1792, 64, 4, 512),  # last row ends at 2^40
    (TOP - 2704, 160, 3, 1024),  # last row ends 16 bytes below 2^40
    (TOP - 2048, 48, 8, 256),  # last row ends 64 bytes below 2^40
    (TOP - 4096, 16, 64, 64),  # contiguous 64-byte rows up to 2^40
    (LOW - 1536, 256, 3, 1040),  # row 1 crosses 2^39
    (LOW - 1024, 128, 6, 512),  # contiguous rows over 2^39
    (PRIVATE, 256, 64, 1024),  # 1 KiB rows, given out in bands of 8 rows
)
LOAD_TENSORS = (
    (TOP - 4096, 256, 4, 1024),
    (LOW - 1536, 256, 3, 1024),
)
OPERAND_TABLES = (4, 5)
ZONES = ((TOP - 8192, TOP), (LOW - 4096, LOW + 4096), (PRIVATE, PRIVATE + 0x1_0000))


def tensor(builder, queue, index, base, elements, rows, pitch):
    add = builder.store_tensor if queue == cm.Q_STORE else builder.load_tensor
    add(index, cm.ESZ_4, base, [elements, rows, 1, 1], [pitch, pitch * rows, pitch * rows])


# WRITE RESPONSE TIMING
class RandomLatency:
    """B responses 4 to 40 cycles after a burst's last W beat, or 100 to 400 cycles for a
    share of the bursts.

    In a round aimed at a write error, the bursts of the older stores of the round that
    are still open when the faulting store's error burst has its last W beat are held.
    Once the error response is scheduled, the last of them is answered offset cycles from
    it and the others one cycle apart before that, so the older stores complete, and the
    store engine takes the next command, right around the error. The other bursts of the
    faulting store and those of younger ones are answered 3 to 20 cycles after the error,
    so that they keep the engine full. A held burst is let go after HOLD_LIMIT cycles,
    because the error burst may itself wait for it.
    """

    HOLD_LIMIT = 300

    def __init__(self, rng, long_share=0.15, faults=None):
        self.rng = rng
        self.long_share = long_share
        self.faults = faults
        self.checker = None
        self.aim(None)

    def aim(self, faulting, first=0, offset=0):
        """Aim the older stores' responses of the round from store seq first at the error of
        store faulting (None for no aim), offset cycles from it."""
        self.faulting, self.first, self.offset = faulting, first, offset
        self.error_commit = None
        self.held = []
        self.commits = {}

    def _owner(self, burst):
        record = self.checker.writes_out.get(burst.awid) if self.checker else None
        return None if record is None or record.owner is None else record.owner.seq

    def _release(self):
        held = sorted(self.held, key=lambda burst: burst.last_w_cycle)
        last = self.error_commit + self.offset
        for index, burst in enumerate(held):
            self.commits[id(burst)] = last - (len(held) - 1 - index)

    def __call__(self, burst, cycle):
        rng = self.rng
        if self.faulting is not None:
            owner = self._owner(burst)
            failing = any(self.faults.write_error(address, address + len(data))
                          for address, data in burst.writes)
            if owner == self.faulting and failing and self.error_commit is None:
                self.error_commit = burst.last_w_cycle + int(rng.integers(4, 41))
                self._release()
                return self.error_commit
            if owner is not None and self.first <= owner < self.faulting:
                if id(burst) in self.commits:
                    return max(cycle, self.commits[id(burst)])
                if self.error_commit is None and cycle - burst.last_w_cycle < self.HOLD_LIMIT:
                    if all(item is not burst for item in self.held):
                        self.held.append(burst)
                    return None
                self.held = [item for item in self.held if item is not burst]
                return cycle
            if owner is not None and owner >= self.faulting:
                # keep the faulting and younger stores open until after the error
                if self.error_commit is not None:
                    return max(cycle, self.error_commit + int(rng.integers(3, 21)))
                if cycle - burst.last_w_cycle < self.HOLD_LIMIT:
                    return None
                return cycle
        if rng.random() < self.long_share:
            return burst.last_w_cycle + int(rng.integers(100, 401))
        return burst.last_w_cycle + int(rng.integers(4, 41))


# REFERENCES
class Shadow(Engine):
    """The model run without AXI errors, keeping the writes of every store by sequence
    number, so that the writes of cancelled stores are known too."""

    def __init__(self, memory, features):
        super().__init__(memory=memory, faults=AxiFaults(), **features)
        self.writes = {}

    def _write_global(self, queue, seq, writes):
        self.writes[seq] = [(address, bytes(data)) for address, data in writes]
        return super()._write_global(queue, seq, writes)


class Image:
    """Expected bytes of the zones: one exact value each, and the other values a byte of a
    faulting or cancelled store may hold."""

    def __init__(self, memory):
        self.exact = memory.copy()
        self.others = {}

    def write(self, address, data):
        self.exact.write(address, data)
        if self.others:
            for offset in range(len(data)):
                self.others.pop(address + offset, None)

    def write_maybe(self, address, data):
        for offset, value in enumerate(data):
            self.others.setdefault(address + offset, set()).add(value)

    def apply(self, model, shadow, seqs):
        status = {record.seq: record.status for record in model.retirements[cm.Q_STORE]}
        for seq in seqs:
            for address, data in shadow.writes.get(seq, ()):
                if status[seq] == "done":
                    self.write(address, data)
                else:
                    self.write_maybe(address, data)

    def check(self, memory):
        bad = []
        for low, high in ZONES:
            seen = memory.read(low, high - low)
            want = self.exact.read(low, high - low)
            for offset in np.flatnonzero(seen != want):
                address = low + int(offset)
                if int(seen[offset]) not in self.others.get(address, ()):
                    bad.append((address, int(want[offset]), int(seen[offset])))
        assert not bad, (f"{len(bad)} bytes differ from the expected image, first "
                         f"{[(hex(a), w, s) for a, w, s in bad[:6]]} (address, expected, seen)")


# BURST RECORD
WAITED = 4  # cycles from a B to the AW it held


class BurstLog:
    """Every write burst as the AXI checker matched it to its store, with its B edge."""

    def __init__(self, env):
        self.env = env
        self.bursts = []
        checker = env.checker
        hold = checker._check_aw_hold
        respond = checker.on_b

        def on_aw_hold(burst):
            burst.b_cycle = None
            self.bursts.append(burst)
            hold(burst)

        def on_b(ident):
            burst = checker.writes_out.get(ident)
            if burst is not None:
                burst.b_cycle = env.cycle
            respond(ident)

        checker._check_aw_hold = on_aw_hold
        checker.on_b = on_b

    def overlaps(self, since=0):
        """Pairs of bursts whose written ranges overlap, each later AW accepted only after the
        earlier B. Returns the pair count and the count whose later AW was accepted within
        WAITED cycles of that B, which shows the hold delaying it."""
        bursts = [burst for burst in self.bursts if burst.aw_cycle >= since and burst.span]
        pairs = 0
        gaps = []
        for index, later in enumerate(bursts):
            gap = None
            for earlier in bursts[:index]:
                if not (later.span[0] < earlier.span[1] and earlier.span[0] < later.span[1]):
                    continue
                pairs += 1
                assert earlier.b_cycle is not None and later.aw_cycle > earlier.b_cycle, (
                    f"AW {later.address:#x} accepted at cycle {later.aw_cycle} before the B "
                    f"(cycle {earlier.b_cycle}) of the overlapping burst {earlier.address:#x}")
                since_b = later.aw_cycle - earlier.b_cycle
                gap = since_b if gap is None else min(gap, since_b)
            if gap is not None:
                gaps.append(gap)
        self.env.log.info("cycles from the last overlapping B to each AW: %s", sorted(gaps))
        return pairs, sum(gap <= WAITED for gap in gaps)

    def last_b(self, seq, since):
        cycles = [burst.b_cycle for burst in self.bursts if burst.aw_cycle >= since
                  and burst.owner is not None and burst.owner.seq == seq]
        return max(cycles) if cycles and None not in cycles else None


# RANDOM COMMANDS
def random_store(rng, index, band=None):
    """A random STORE box, or with band given one inside that band of rows of the last
    tensor, which no other band meets."""
    _, elements, rows, _ = STORE_TENSORS[index]
    width = 4 * int(rng.integers(1, elements // 4 + 3))
    chunks = width // 4
    stride = chunks + int(rng.integers(0, 3))
    most = (SOURCE_CHUNKS - chunks) // stride + 1  # rows that fit the source rows
    if band is None:
        height = min(int(rng.integers(1, rows + 2)), most)
        row = int(rng.integers(-1, rows))
    else:
        height = 1
        row = band * BAND_ROWS + int(rng.integers(0, BAND_ROWS))
    first = int(rng.integers(0, SOURCE_CHUNKS - (height - 1) * stride - chunks + 1))
    return cm.Store(tensor=index, start=[4 * int(rng.integers(-2, elements // 4)), row, 0, 0],
                    size=[width, height, 1, 1], tmem=cm.TmemDesc(first, stride, cm.SWZ_NONE))


def random_store_acc(rng, index):
    _, elements, rows, _ = STORE_TENSORS[index]
    n = int(rng.choice([8, 16, 32]))
    command = cm.StoreAcc(tensor=index, tile=0, n=n, out_fmt=cm.OUT_RAW,
                          col_block=int(rng.integers(0, (ACC_COLUMNS - n) // 8 + 1)),
                          start=[int(rng.integers(-4, elements)), int(rng.integers(-63, rows)),
                                 0, 0])
    if rng.random() < 0.4:
        other = int(rng.integers(len(STORE_TENSORS)))
        _, elements, rows, _ = STORE_TENSORS[other]
        command.amax_en = True
        command.amax_tensor = other
        command.amax_start = [int(rng.integers(elements)), int(rng.integers(rows)), 0, 0]
    return command


def random_stores(rng, count, acc_share=0.3, repeat=0.5):
    """Stores over random tensors, each on the tensor of the one before it at the given
    rate, so that neighbours in the queue often meet while the first awaits its B."""
    commands = []
    shared = len(STORE_TENSORS) - 1  # the banded tensor is left out
    index = int(rng.integers(shared))
    for _ in range(count):
        if rng.random() >= repeat:
            index = int(rng.integers(shared))
        make = random_store_acc if rng.random() < acc_share else random_store
        commands.append(make(rng, index))
    return commands


def banded_stores(rng, count, acc_share=0.3):
    """Stores that never meet one another: one-row STOREs in bands of their own of the last
    tensor, and at most one STORE_ACC of up to four rows in the last 4 KiB below 2^40. No AW
    waits for an older burst and few write tags are taken, so the engine takes the next
    command as soon as it has room."""
    bands = rng.permutation(STORE_TENSORS[-1][2] // BAND_ROWS)
    commands = []
    acc_done = False
    for position in range(count):
        if not acc_done and rng.random() < acc_share:
            commands.append(random_store_acc(rng, int(rng.integers(3))))
            acc_done = True
        else:
            commands.append(random_store(rng, len(STORE_TENSORS) - 1, int(bands[position])))
    return commands


def random_readback(rng, builder, store_done):
    """A LOAD of a zone once every store before it has retired, and a STORE of what it
    read into a random place of the zones."""
    table = int(rng.integers(len(LOAD_TENSORS)))
    _, elements, rows, _ = LOAD_TENSORS[table]
    width = 4 * int(rng.integers(1, 65))
    height = int(rng.integers(1, rows + 1))
    load = cm.Load(tensor=table, start=[4 * int(rng.integers(-4, elements // 4)),
                                        int(rng.integers(-1, rows)), 0, 0],
                   size=[width, height, 1, 1], tmem=cm.TmemDesc(READBACK, 64, cm.SWZ_NONE))
    loaded = builder.barrier(1, 4 * width * height)
    builder.add(cm.Nop(qsel=cm.Q_STORE).arrive(store_done))
    builder.add(load.wait(store_done, builder.phase_wait(store_done)).arrive(loaded))
    index = int(rng.integers(len(STORE_TENSORS)))
    _, elements, rows, _ = STORE_TENSORS[index]
    copy = cm.Store(tensor=index, start=[4 * int(rng.integers(-2, elements // 4)),
                                         int(rng.integers(-1, rows)), 0, 0],
                    size=list(load.size), tmem=load.tmem)
    builder.add(copy.wait(loaded, builder.phase_wait(loaded)))
    return loaded


# SETUP
async def sweep_start(dut, seed, latency, faults=None):
    """Source rows in tmem, one 64 x 64 accumulator tile and every tensor entry, staged and
    retired before the sweep."""
    timing = MemoryTiming(commit_rule=latency, aw_stall=0.1, w_stall=0.1, ar_stall=0.05,
                          r_stall=0.05)
    env = await start(dut, seed, timing, faults)
    latency.checker = env.checker
    rng = np.random.default_rng(seed)
    staging = st.Builder()
    source_rows(env, rng, staging, 1024, rows=SOURCE_ROWS)
    a = operand(env, rng, 64, 16, 0x1100_0000, 4096)
    b = operand(env, rng, ACC_COLUMNS, 16, 0x1108_0000, 5120)
    ready = staging.barrier(2, a.box_bytes + b.box_bytes)
    mma_done = staging.barrier(1, qsel=cm.Q_MMA)
    st.load_operand(staging, a, OPERAND_TABLES[0], arrive=ready)
    st.load_operand(staging, b, OPERAND_TABLES[1], arrive=ready)
    staging.add(st.mma(a, b, FP16, ACC_COLUMNS, 16, tile=0, wait=(ready, 0), arrive=mma_done))
    for index, shape in enumerate(STORE_TENSORS):
        tensor(staging, cm.Q_STORE, index, *shape)
    for index, shape in enumerate(LOAD_TENSORS):
        tensor(staging, cm.Q_LOAD, index, *shape)
    staging.sync(idle=True)

    begin(env)
    shadow = Shadow(env.initial.copy(), env.features)
    image = Image(env.initial)
    await send(env, shadow, staging.stream)
    await env.wait_retired(env.model.retired_counts())
    return env, rng, shadow, image, staging.next_bar


def feed(shadow, stream):
    for item in stream:
        if isinstance(item, cm.Command):
            shadow.submit(item)
    shadow.run()


async def send(env, shadow, stream):
    feed(shadow, stream)
    await env.send(stream)


async def run_body(env, body, cycles):
    """Run a test body, writing the stream and the failure to the case file if it fails."""
    try:
        await watchdog(body, cycles)
    except AssertionError as failure:
        env.dump_case([str(failure)])
        raise


# STORE ORDERING SWEEP
ORDER_ROUNDS = 3
ORDER_STORES = 10


@cocotb.test()
async def store_order_random_sweep(dut):
    """Random STOREs and STORE_ACCs over overlapping tensors at and below 2^40 and across
    2^39, under random B latencies, each round closed by a LOAD that reads a zone back
    behind the stores' barrier and a STORE of what it read."""
    seed = 221
    latency = RandomLatency(np.random.default_rng(seed + 1000))
    env, rng, shadow, image, next_bar = await sweep_start(dut, seed, latency)
    bursts = BurstLog(env)

    async def body():
        bar = next_bar
        for _ in range(ORDER_ROUNDS):
            builder = st.Builder(next_bar=bar)
            store_done = builder.barrier(1, qsel=cm.Q_STORE)
            builder.add(*random_stores(rng, ORDER_STORES))
            loaded = random_readback(rng, builder, store_done)
            bar = builder.next_bar
            first = env.model.accepted[cm.Q_STORE]
            await send(env, shadow, builder.stream)
            await finish(env, barriers=(store_done, loaded))
            assert not env.model.error_history, env.model.error_history
            image.apply(env.model, shadow, range(first, env.model.accepted[cm.Q_STORE]))
            image.check(env.memory)

        pairs, held = bursts.overlaps()
        ends = sorted({burst.span[1] for burst in bursts.bursts if burst.span})
        top = [end for end in ends if end in (TOP, TOP - 16, TOP - 64)]
        env.log.info("%d write bursts, %d overlapping pairs, %d AWs accepted right after "
                     "the B they overlap, "
                     "bursts ending at %s", len(bursts.bursts), pairs, held,
                     [hex(end) for end in top])
        assert held >= 5, f"only {held} AWs were accepted right after an overlapping B"
        assert {TOP, TOP - 16, TOP - 64} <= set(ends), (
            f"no burst ends at one of 2^40, 2^40 - 16 and 2^40 - 64: {[hex(e) for e in top]}")
    await run_body(env, body(), 60000)


# WRITE ERROR SWEEP
ERROR_ROUNDS = 10
ERROR_STORES = 7
ERROR_WINDOW = 8  # cycles between the error response and an older store's last B
# An older store's last B two cycles before the error response lets the engine take the
# next store in the error cycle, so the aim is weighted there.
AIM_OFFSETS = (-4, -3, -2, -2, -2, -1, 0, 1)


def fault_ranges(rng, shadow, seqs):
    """One-byte SLVERR ranges for a round, each with the first store of the round that
    writes the byte. In three rounds of four, the second or third store that writes gets
    one in its first row, so that an older store is still open and younger ones wait for
    room in the engine at the error. Half of these rounds add one in a younger store."""
    writers = [seq for seq in seqs if shadow.writes.get(seq)]
    if len(writers) < 3 or rng.random() < 0.25:
        return []
    chosen = [writers[int(rng.integers(1, 3))]]
    if rng.random() < 0.5 and chosen[0] != writers[-1]:
        younger = writers[writers.index(chosen[0]) + 1:]
        chosen.append(younger[int(rng.integers(len(younger)))])
    ranges = []
    for seq in chosen:
        address, data = shadow.writes[seq][0]
        byte = address + int(rng.integers(len(data)))
        owner = next(other for other in seqs if any(
            low <= byte < low + len(values) for low, values in shadow.writes.get(other, ())))
        ranges.append((byte, owner))
    return ranges


@cocotb.test()
async def write_error_random_sweep(dut):
    """Rounds of random STOREs and STORE_ACCs over the same tensors, some with SLVERR on
    one or two bursts, placed near the last B of an older store, under random B
    latencies. After each faulted round the store queue is cleared for the next."""
    seed = 231
    faults = AxiFaults()
    latency = RandomLatency(np.random.default_rng(seed + 1000), faults=faults)
    env, rng, shadow, image, next_bar = await sweep_start(dut, seed, latency, faults)
    ports = PortLog(dut, env)
    bursts = BurstLog(env)

    async def body():
        faulted = near = 0
        offsets = []
        for number in range(ERROR_ROUNDS):
            builder = st.Builder(next_bar=next_bar + number)
            stored = builder.barrier(ERROR_STORES, qsel=cm.Q_STORE)
            make = banded_stores if number % 2 else random_stores
            for command in make(rng, ERROR_STORES, acc_share=0.4):
                builder.add(command.arrive(stored))
            model = env.model
            first = model.accepted[cm.Q_STORE]
            feed(shadow, builder.stream)
            seqs = list(range(first, first + len(builder.stream)))
            ranges = fault_ranges(rng, shadow, seqs)
            faults.writes[:] = [(byte, byte + 1, 2) for byte, _ in ranges]
            offset = int(rng.choice(AIM_OFFSETS))
            env.log.info("round %d from store seq %d, SLVERR at %s, older B aimed at %+d",
                         number, first, [(hex(byte), owner) for byte, owner in ranges], offset)
            latency.aim(min(owner for _, owner in ranges) if ranges else None, first, offset)
            events = len(env.axi.error_events)
            since = env.cycle
            await env.send(builder.stream)
            await env.wait_retired(model.retired_counts(), poll=8)

            details = {}
            new_errors = env.axi.error_events[events:]
            if ranges:
                faulting = min(owner for _, owner in ranges)
                record = model.error_history[-1]
                assert (record.queue, record.seq) == (cm.Q_STORE, faulting), (
                    f"round {number}: model faults {record}, first owner {faulting}")
                owned = {byte for byte, owner in ranges if owner == faulting}
                awaddrs = [awaddr for kind, awaddr, beat in new_errors
                           if kind == "write" and beat in owned]
                # With two failing bursts the log names the first error response's burst. The
                # second gets no error response if its beats came after the first, strobes low.
                first_error = next((awaddr for edge, _, resp, awaddr in ports.b
                                    if edge > since and resp and awaddr in awaddrs), None)
                assert first_error is not None, (
                    f"round {number}: error responses {new_errors} for the faulting store's "
                    f"bytes {[hex(byte) for byte in owned]}")
                details[(cm.Q_STORE, faulting)] = first_error
            else:
                assert not new_errors, new_errors
            await finish(env, barriers=(stored,), details=details)

            # no AW and no strobed W beat presented after the first error response
            errors = [edge for edge, _, resp, _ in ports.b if edge > since and resp]
            if errors:
                faulted += 1
                error_edge = errors[0]
                late_aw = [(edge, hex(address)) for edge, address in ports.aw_rises
                           if edge > error_edge]
                late_strobes = [(edge, hex(strobe)) for edge, strobe in ports.w_beats
                                if edge > error_edge and strobe]
                assert not late_aw, (f"round {number}: AW rises after the error response at "
                                     f"edge {error_edge}: {late_aw[:4]}")
                assert not late_strobes, (f"round {number}: W beats presented after the error "
                                          f"response at edge {error_edge} carry strobes: "
                                          f"{late_strobes[:4]}")
                status = {r.seq: r.status for r in model.retirements[cm.Q_STORE]}
                round_offsets = [last - error_edge for last in (
                    bursts.last_b(seq, since) for seq in seqs if status[seq] == "done")
                    if last is not None]
                offsets += round_offsets
                env.log.info("round %d: error response at edge %d, older stores' last B at %s",
                             number, error_edge, round_offsets)
                if any(abs(offset) <= ERROR_WINDOW for offset in round_offsets):
                    near += 1
            image.apply(model, shadow, seqs)
            image.check(env.memory)
            faults.writes.clear()
            latency.aim(None)
            if model.halted[cm.Q_STORE]:
                await clear_halt(env, cm.Q_STORE)

        pairs, held = bursts.overlaps()
        env.log.info("%d of %d rounds faulted, %d with an older store's last B within %d "
                     "cycles of the error response, offsets %s; %d overlapping pairs, %d held",
                     faulted, ERROR_ROUNDS, near, ERROR_WINDOW, sorted(offsets), pairs, held)
        assert faulted >= ERROR_ROUNDS // 2, f"only {faulted} rounds had a write error"
        assert near >= 3, f"only {near} error responses came near an older store's last B"
    await run_body(env, body(), 60000)
