from dataclasses import dataclass, field

import numpy as np

from command_agent import Sync
from model import commands as cm
from model import stimulus as operands
from model.engine import NUM_BARRIERS, TMEM_CHUNKS, TensorEntry, box_rows
from tb_epilogue import OUT_ESIZE, random_words
from tb_formats_staging import FORMAT_CODES, SLICES, random_operand

CHUNK = 16
LINE_CHUNKS = 64

# TILE MEMORY MAP
VECTOR_BASE = TMEM_CHUNKS - 128  # scale and bias words, loaded once per stream
COPY_SLOT = (VECTOR_BASE - 2048, VECTOR_BASE)
MMA_SLOTS = ((0, 7104), (7104, 14208))

# GLOBAL MEMORY MAP
INPUT_BASE = 0x10_0000_0000
INPUT_HIGH = 0xFF_0000_0000  # in the top 4 GiB of the 40-bit space
INPUT_WINDOW = 0x100_0000
OUTPUT_BASE = 0x20_0000_0000
OUTPUT_HIGH = 0xFE_0000_0000
OUTPUT_WINDOW = 0x10_0000
AMAX_BASE = 0x30_0000_0040
AMAX_EXTENT = 4096
VECTOR_SOURCE = 0x0F00_0000

# store table entry that every absolute maximum goes to, unless it lands in its own tile
AMAX_TABLE = 7
PAIRS = [("fp16", "fp16"), ("bf16", "bf16"), ("tf32", "tf32"), ("e4m3", "e4m3"),
         ("e5m2", "e5m2"), ("e4m3", "e5m2"), ("e5m2", "e4m3"), ("int8", "int8"), ("fp4", "fp4")]
OUT_FORMATS = [cm.OUT_RAW, cm.OUT_FP32, cm.OUT_FP16, cm.OUT_BF16, cm.OUT_E4M3, cm.OUT_E5M2]
ELEMENT_BITS = {"fp16": 16, "bf16": 16, "tf32": 32, "e4m3": 8, "e5m2": 8, "int8": 8, "fp4": 4}


def ceil16(value):
    return -(-value // CHUNK) * CHUNK


def divisors(value):
    return [d for d in range(1, value + 1) if value % d == 0]


def legal_strides(row_chunks, small_rows=False):
    """The three smallest (stride, swizzle) pairs of the conflict-free rule."""
    options = [(1, cm.SWZ_NONE)] if small_rows and row_chunks == 1 else []
    options += [(1 << j, j) for j in range(1, 7) if (1 << j) >= row_chunks]
    multiple = 192
    while len(options) < 3:
        if (multiple // 64) % 2 and multiple >= row_chunks:
            options.append((multiple, cm.SWZ_64))
        multiple += 64
    return options[:3]


@dataclass
class Ring:
    """A barrier of one arrival per phase, arrived once per use of a tile-memory slot."""
    bar: int
    phases: int = 0  # arrivals sent so far in this epoch


@dataclass
class Queues:
    load: list = field(default_factory=list)
    mma: list = field(default_factory=list)
    store: list = field(default_factory=list)

    def count(self):
        return len(self.load) + len(self.mma) + len(self.store)


class SoakStream:
    """A random mixed command stream over every command kind and format of the default build.

    Work comes in jobs. An MMA job loads its operands into one of two tile-memory slots
    through boxes of one to four dimensions with edge fill, runs a chain of MMAs into one
    accumulator region and stores it through the epilogue. A copy job moves a box of bytes
    through a third slot and stores it back. Queues are joined only by barriers:

    * each job has a barrier of its own that its LOADs arrive on with their bytes;
    * per MMA slot, a barrier that the last MMA of each job arrives on (computed) and one
      that the last store command arrives on (stored), and per copy slot a stored barrier.

    These per-slot barriers count one phase per use, and each use waits for the phase of
    the use before, so no phase can complete twice under a waiter. An MMA that overwrites
    columns stored since the MMA queue last waited for a store first waits, through a NOP,
    for the store of the latest MMA job. Barriers are re-initialized only between epochs,
    which start after every command has retired.
    """

    def __init__(self, memory, seed, target_commands, job_order=False):
        self.memory = memory
        self.job_order = job_order
        self.rng = np.random.default_rng(seed)
        self.chain_rng = np.random.default_rng([seed, 4])
        # Three streams in ten take short MMAs and small copies, so that many more commands
        # are in flight and the queues and barriers turn over faster.
        self.small = np.random.default_rng([seed, 5]).random() < 0.3
        self.target = target_commands
        high = self.rng.random() < 0.3
        self.input_base = INPUT_HIGH if high else INPUT_BASE
        self.output_base = OUTPUT_HIGH if high else OUTPUT_BASE
        self.stream = []
        self.commands = 0
        self.jobs = 0
        self.stores = 0
        self.load_table = 0
        self.store_table = 0
        self.amax_index = 0
        self.epoch = 0
        self.defined = {}  # (tile, column block) -> True for INT32 words, False for FP32
        self.counts = dict(mma=0, sparse=0, fp4=0, mixed=0, long_chains=0, load=0, reloads=0,
                           store=0, store_acc=0, store_acc_over=0, jobs_mma=0, jobs_copy=0,
                           epochs=0, nop_arrivals=0)
        self.copy_output = None  # TensorEntry of the last copy job's first STORE

    # COMMAND COUNT
    def _emit(self, item):
        self.stream.append(item)
        if not isinstance(item, Sync):
            self.commands += 1

    def _emit_all(self, items):
        for item in items:
            self._emit(item)

    # STREAM
    def build(self):
        self._preamble()
        while self.commands < self.target:
            self._epoch()
        return self.stream

    def _preamble(self):
        """Scale and bias vectors in tile memory, and the amax tensor of the store table."""
        words = np.concatenate([random_words(self.rng, 256),
                                random_words(self.rng, 256, -30, 12)])
        self.memory.write(VECTOR_SOURCE, words.astype("<u4").view(np.uint8))
        self._emit(cm.Tensor(index=0, esize=cm.ESZ_4, base=VECTOR_SOURCE, extent=[512, 1, 1, 1],
                             stride=[2048, 2048, 2048], qsel=cm.Q_LOAD))
        self._emit(cm.Load(tensor=0, size=[512, 1, 1, 1],
                           tmem=cm.TmemDesc(VECTOR_BASE, 128, cm.SWZ_NONE)))
        self._emit(cm.Tensor(index=AMAX_TABLE, esize=cm.ESZ_4, base=AMAX_BASE,
                             extent=[AMAX_EXTENT, 1, 1, 1], stride=[0, 0, 0], qsel=cm.Q_STORE))
        self.memory.write(AMAX_BASE, self.rng.integers(0, 256, 4 * AMAX_EXTENT, dtype=np.uint8))
        self.stream.append(Sync(idle=True))

    def _epoch(self):
        """Jobs on fresh barriers.

        Barriers that no command has used since reset can be initialized in mid-stream,
        because a waiter finds them uninitialized until then. Half the streams do so in
        their first epoch. Every other epoch initializes all its barriers up front.
        """
        rng = self.rng
        self.counts["epochs"] += 1
        bars = list(rng.permutation(NUM_BARRIERS))
        self.mma_slots = [(Ring(int(bars.pop())), Ring(int(bars.pop()))) for _ in MMA_SLOTS]
        self.copy_ring = Ring(int(bars.pop()))
        rings = [ring for pair in self.mma_slots for ring in pair] + [self.copy_ring]
        upfront = self.epoch > 0 or rng.random() < 0.5
        self.upfront = upfront
        self.latest_stored = None  # (bar, parity) of the latest MMA job's stored phase
        self.stored_regions = []  # (tile, low, high) stored since the MMA queue last waited
        self.slot_use = [0, 0]
        inits = [cm.BarrierInit(bar=ring.bar, arrivals=1, qsel=int(rng.integers(3)))
                 for ring in rings]
        jobs = Queues()
        job_inits = []
        ends = []  # per job, the end of its part of each queue
        job_limit = int(rng.integers(2, len(bars) + 1))
        while bars and len(job_inits) < job_limit and \
                self.commands + len(inits) + len(job_inits) + jobs.count() < self.target:
            bar = int(bars.pop())
            if rng.random() < 0.7:
                init = self._mma_job(jobs, bar)
            else:
                init = self._copy_job(jobs, bar)
            job_inits.append(init)
            ends.append((len(jobs.load), len(jobs.mma), len(jobs.store)))

        if self.epoch > 0:
            self.stream.append(Sync(idle=True))
        self._emit_all(inits)
        if upfront:
            self._emit_all(job_inits)
        self.stream.append(Sync(idle=True))
        self._emit_all(self._in_job_order(jobs, ends) if self.job_order else
                       self._interleave(jobs))
        self.epoch += 1

    @staticmethod
    def _in_job_order(queues, ends):
        """Job after job, each as LOADs, MMAs and stores, so that every command comes after
        every command it waits for."""
        out = []
        begin = (0, 0, 0)
        for end in ends:
            for items, low, high in zip((queues.load, queues.mma, queues.store), begin, end):
                out += items[low:high]
            begin = end
        return out

    def _interleave(self, queues):
        lists = [list(queues.load), list(queues.mma), list(queues.store)]
        out = []
        while any(lists):
            open_lists = [items for items in lists if items]
            out.append(open_lists[self.rng.integers(len(open_lists))].pop(0))
        return out

    # BARRIER HELPERS
    def _loaded_barrier(self, jobs, bar, loads, nbytes, load_list):
        """INIT of a job's LOAD barrier, with now and then a NOP of another queue arriving.

        Mid-stream INITs go ahead of the job's LOADs in the load queue, so every arrival
        comes after them. A NOP of another queue could arrive first, so NOPs join only
        barriers that were initialized up front. In job order the NOP is in the load queue,
        because one in a later queue could wait at the port behind the MMAs that need it.
        """
        arrivals = loads
        if self.upfront and self.rng.random() < 0.3:
            queue = cm.Q_LOAD if self.job_order else int(self.rng.integers(3))
            nop = cm.Nop(qsel=queue).arrive(bar)
            (jobs.load, jobs.mma, jobs.store)[queue].append(nop)
            arrivals += 1
            self.counts["nop_arrivals"] += 1
        init = cm.BarrierInit(bar=bar, arrivals=arrivals, bytes=nbytes,
                              qsel=int(self.rng.integers(3)) if self.upfront else cm.Q_LOAD)
        if not self.upfront:
            load_list.insert(0, init)
        return init

    @staticmethod
    def _ring_wait(command, ring, uses):
        """Wait for the phase of the previous use of a slot, if there was one."""
        if uses > 0:
            command.wait(ring.bar, (uses - 1) % 2)
        return command

    # TENSOR BOXES
    def _next_load_table(self):
        self.load_table = (self.load_table + 1) % 8
        return self.load_table

    def _next_store_table(self):
        self.store_table = (self.store_table + 1) % AMAX_TABLE
        return self.store_table

    def _box_shape(self, count, row_bytes, fill):
        """Element size, box size, box start and tensor extents for count rows of row_bytes.

        With fill, the box may hang over every side of the tensor.
        """
        rng = self.rng
        esize = int(rng.choice([code for code in (cm.ESZ_1, cm.ESZ_2, cm.ESZ_4)
                                if row_bytes % cm.ESIZE_BYTES[code] == 0]))
        e = cm.ESIZE_BYTES[esize]
        first = int(rng.choice(divisors(count)))
        second = int(rng.choice(divisors(count // first)))
        size = [row_bytes // e, first, second, count // (first * second)]
        order = rng.permutation(3) + 1
        size[1:] = [size[d] for d in order]
        unit = CHUNK // e
        if fill:
            start = [unit * int(rng.choice([-2, -1, 0, 0, 0, 1]))]
            extent = [max(unit, start[0] + size[0] + unit * int(rng.choice([-2, -1, 0, 0, 1])))]
        else:
            start = [unit * int(rng.choice([0, 0, 1]))]
            extent = [start[0] + size[0] + unit * int(rng.choice([0, 0, 2]))]
        for d in range(1, 4):
            if fill and rng.random() < 0.4:
                low = int(rng.choice([-2, -1, 0, 1]))
                start.append(low)
                extent.append(max(1, low + size[d] + int(rng.choice([-2, -1, 0, 1]))))
            else:
                low = int(rng.choice([0, 0, 1]))
                start.append(low)
                extent.append(low + size[d] + int(rng.choice([0, 0, 1])))
        return esize, size, start, extent

    def _tensor_layout(self, window, esize, extent):
        """Base and byte strides of a tensor at a random 16-byte place in a window."""
        e = cm.ESIZE_BYTES[esize]
        pads = [CHUNK * int(self.rng.choice([0, 0, 0, 1, 3])) for _ in range(3)]
        stride1 = ceil16(extent[0] * e) + pads[0]
        stride2 = stride1 * extent[1] + pads[1]
        stride3 = stride2 * extent[2] + pads[2]
        base = window + CHUNK * int(self.rng.integers(0, 256))
        return base, [stride1, stride2, stride3], stride3 * extent[3]

    def box_load(self, rows, desc, window, fill=True):
        """TENSOR and LOAD that put rows (count x row bytes) at desc through a random box.

        The tensor holds the rows where the box finds them in bounds and copies of their
        bytes elsewhere, so out-of-bounds parts come in as zero fill and every in-bounds
        byte is a code of the operand's own format. Returns the commands and the box bytes.
        """
        rows = np.ascontiguousarray(rows, dtype=np.uint8)
        count, row_bytes = rows.shape
        esize, size, start, extent = self._box_shape(count, row_bytes, fill)
        e = cm.ESIZE_BYTES[esize]
        base, strides, total = self._tensor_layout(window, esize, extent)
        flat = rows.reshape(-1)
        self.memory.write(base, np.resize(flat, total))
        entry = TensorEntry(esize, base, extent, strides)
        for index, (low, high), address in box_rows(entry, start, size):
            if address is not None:
                self.memory.write(address, rows[index, low * e:high * e])
        table = self._next_load_table()
        tensor = cm.Tensor(index=table, esize=esize, base=base, extent=extent, stride=strides,
                           qsel=cm.Q_LOAD)
        load = cm.Load(tensor=table, start=start, size=size, tmem=desc)
        self.counts["load"] += 1
        return [tensor, load], count * row_bytes

    def box_store(self, count, row_bytes, desc):
        """TENSOR and STORE of count rows at desc to a fresh tensor, clipped at its edges."""
        esize, size, start, extent = self._box_shape(count, row_bytes, fill=True)
        window = self.output_base + self.stores * OUTPUT_WINDOW
        self.stores += 1
        base, strides, total = self._tensor_layout(window, esize, extent)
        self.memory.write(base, self.rng.integers(0, 256, total, dtype=np.uint8))
        table = self._next_store_table()
        tensor = cm.Tensor(index=table, esize=esize, base=base, extent=extent, stride=strides,
                           qsel=cm.Q_STORE)
        self.counts["store"] += 1
        return [tensor, cm.Store(tensor=table, start=start, size=size, tmem=desc)]

    # JOBS
    def _copy_job(self, jobs, bar):
        """A LOAD with any stride and swizzle, and one or two STOREs of what it loaded.

        The LOAD takes random bytes, or now and then a box over the tensor that the last
        copy job stored, which its wait on the copy slot orders after that job's B responses.
        """
        rng = self.rng
        self.counts["jobs_copy"] += 1
        window = self.input_base + self.jobs * INPUT_WINDOW
        self.jobs += 1
        reload = self.copy_output is not None and rng.random() < 0.4
        while True:
            if reload:
                size = self._reload_box()
                count = int(np.prod(size[1:]))
                row_chunks = size[0] * self.copy_output.esize_bytes // CHUNK
            else:
                count = int(rng.integers(1, 97) if rng.random() < 0.8 else
                            rng.integers(97, 1501))
                row_chunks = int(rng.integers(1, 33 if count < 97 else 5))
                if self.small:
                    count, row_chunks = min(count, 1 + count % 4), min(row_chunks, 4)
            stride = row_chunks + int(rng.choice([0, 0, 1, 3, 17]))
            offset = int(rng.integers(0, LINE_CHUNKS))
            if offset + (count - 1) * stride + row_chunks <= COPY_SLOT[1] - COPY_SLOT[0]:
                break
        desc = cm.TmemDesc(COPY_SLOT[0] + offset, stride, int(rng.integers(0, 8)))
        if reload:
            loads, nbytes = self._reload(size, desc)
        else:
            data = rng.integers(0, 256, (count, row_chunks * CHUNK), dtype=np.uint8)
            loads, nbytes = self.box_load(data, desc, window)
        uses = self.copy_ring.phases
        self._ring_wait(loads[-1], self.copy_ring, uses)
        loads[-1].arrive(bar)
        init = self._loaded_barrier(jobs, bar, 1, nbytes, loads)
        jobs.load += loads

        stores = self.box_store(count, row_chunks * CHUNK, desc)
        stores[-1].wait(bar, 0)
        self.copy_output = TensorEntry(stores[0].esize, stores[0].base, list(stores[0].extent),
                                       list(stores[0].stride))
        if rng.random() < 0.3:
            stores += self.box_store(count, row_chunks * CHUNK, desc)
        stores[-1].arrive(self.copy_ring.bar)
        self.copy_ring.phases += 1
        jobs.store += stores
        return init

    def _reload_box(self):
        """Box size over the last stored copy tensor, at most 32 chunks by 96 rows."""
        rng = self.rng
        entry = self.copy_output
        unit = CHUNK // entry.esize_bytes
        size = [unit * int(rng.integers(1, 33))]
        rows = 1
        for d in range(1, 4):
            size.append(int(rng.integers(1, max(2, min(96 // rows, entry.extent[d] + 2) + 1))))
            rows *= size[-1]
        return size

    def _reload(self, size, desc):
        rng = self.rng
        entry = self.copy_output
        unit = CHUNK // entry.esize_bytes
        start = [unit * int(rng.integers(-2, entry.extent[0] // unit + 1))]
        start += [int(rng.integers(-1, entry.extent[d] + 1)) for d in range(1, 4)]
        table = self._next_load_table()
        tensor = cm.Tensor(index=table, esize=entry.esize, base=entry.base,
                           extent=list(entry.extent), stride=list(entry.stride), qsel=cm.Q_LOAD)
        self.counts["load"] += 1
        self.counts["reloads"] += 1
        return [tensor, cm.Load(tensor=table, start=start, size=size, tmem=desc)], \
            int(np.prod(size)) * entry.esize_bytes

    def _mma_shape(self):
        rng = self.rng
        while True:
            a_name, b_name = PAIRS[rng.integers(len(PAIRS))]
            sparse = rng.random() < 0.3
            passes = int(rng.choice([1, 1, 2, 2, 3, 4, 5, 6, 8]))
            k = passes * SLICES[a_name] * (2 if sparse else 1)
            blocks = int(rng.choice([rng.integers(1, 9), rng.integers(9, 17),
                                     rng.integers(17, 33)], p=[0.55, 0.3, 0.15]))
            if self.small:
                passes, blocks = min(passes, 2), min(blocks, 2)
                k = passes * SLICES[a_name] * (2 if sparse else 1)
            n = 8 * blocks
            layout = self._operand_layout(a_name, b_name, sparse, k, n)
            if layout is not None:
                return a_name, b_name, sparse, k, n, layout

    def _operand_layout(self, a_name, b_name, sparse, k, n):
        """Row chunks, row count and (stride, swizzle) of every operand matrix, or None when
        they do not fit a slot."""
        a_elements = k // 2 if sparse else k
        parts = {"a": (64, -(-a_elements * ELEMENT_BITS[a_name] // 128), False),
                 "b": (n, -(-k * ELEMENT_BITS[b_name] // 128), False)}
        if sparse:
            parts["meta"] = (64, -(-k // 128), True)
        if a_name == "fp4":
            parts["scale_a"] = (64, -(-k // 512), True)
            parts["scale_b"] = (n, -(-k // 512), True)
        layout = {}
        chunks = 0
        for name, (rows, row_chunks, small) in parts.items():
            options = legal_strides(row_chunks, small)
            stride, swizzle = options[int(self.rng.choice([0, 0, 0, 1, 2]))]
            layout[name] = (rows, row_chunks, stride, swizzle)
            chunks += -(-rows * stride // LINE_CHUNKS) * LINE_CHUNKS
        if chunks > MMA_SLOTS[0][1] - MMA_SLOTS[0][0]:
            return None
        return layout

    def _mma_job(self, jobs, bar):
        rng = self.rng
        self.counts["jobs_mma"] += 1
        window = self.input_base + self.jobs * INPUT_WINDOW
        self.jobs += 1
        a_name, b_name, sparse, k, n, layout = self._mma_shape()
        slot = int(rng.integers(2))
        computed, stored = self.mma_slots[slot]
        uses = self.slot_use[slot]
        self.slot_use[slot] += 1
        tile = int(rng.integers(2))
        col_block = int(rng.integers(0, 33 - n // 8))
        integer = a_name == "int8"

        # operand codes
        spread = int(rng.choice([4, 12, 24, 40]))
        a_elements = k // 2 if sparse else k
        a = random_operand(rng, a_name, 64, a_elements, specials=rng.random() < 0.2,
                           spread=spread)
        b = random_operand(rng, b_name, n, k, specials=rng.random() < 0.2, spread=spread)
        matrices = {"a": operands.operand_bytes(a_name, a.codes),
                    "b": operands.operand_bytes(b_name, b.codes)}
        if sparse:
            positions = operands.sparse_positions(rng, 64, k)
            matrices["meta"] = operands.meta_bytes(positions)
        if a_name == "fp4":
            a_scales = rng.integers(118, 136, (64, k // 32))
            if rng.random() < 0.1:
                a_scales[int(rng.integers(64)), 0] = 0xFF
            matrices["scale_a"] = operands.scale_bytes(a_scales)
            matrices["scale_b"] = operands.scale_bytes(b.scales)

        # tile-memory places, each matrix on lines of its own
        chunk = MMA_SLOTS[slot][0]
        descs = {}
        loads = []
        nbytes = 0
        for name, (rows, row_chunks, stride, swizzle) in layout.items():
            descs[name] = cm.TmemDesc(chunk, stride, swizzle)
            chunk += -(-rows * stride // LINE_CHUNKS) * LINE_CHUNKS
            data = matrices[name]
            if data.shape[1] < row_chunks * CHUNK:
                data = np.pad(data, ((0, 0), (0, row_chunks * CHUNK - data.shape[1])))
            # zero metadata would be a duplicate index, so metadata is loaded without fill
            commands, box_bytes = self.box_load(data, descs[name], window + len(loads) * 0x20_0000,
                                                fill=name != "meta")
            commands[-1].arrive(bar)
            loads += commands
            nbytes += box_bytes
        # operands load in a random order, and only the first LOAD need wait for the slot
        order = rng.permutation(len(loads) // 2)
        loads = [item for i in order for item in loads[2 * i:2 * i + 2]]
        load_commands = [item for item in loads if isinstance(item, cm.Load)]
        every = rng.random() < 0.5
        for index, command in enumerate(load_commands):
            if index == 0 or every:
                self._ring_wait(command, stored, uses)
        init = self._loaded_barrier(jobs, bar, len(load_commands), nbytes, loads)
        jobs.load += loads

        # ignored descriptors carry junk
        meta = descs.get("meta") or self._junk_desc()
        scale_a = descs.get("scale_a") or self._junk_desc()
        scale_b = descs.get("scale_b") or self._junk_desc()

        # MMA queue
        columns = (col_block * 8, col_block * 8 + n)
        if self.latest_stored is not None and any(
                t == tile and low < columns[1] and columns[0] < high
                for t, low, high in self.stored_regions):
            jobs.mma.append(cm.Nop(qsel=cm.Q_MMA).wait(*self.latest_stored))
            self.stored_regions = []
        blocks = [(tile, block) for block in range(col_block, col_block + n // 8)]
        c_from_acc = all(key in self.defined for key in blocks) and rng.random() < 0.5
        chain = int(rng.choice([1, 1, 2, 2, 3, 4]))
        steps = n * k // (SLICES[a_name] * (2 if sparse else 1))
        if steps <= 128 and self.chain_rng.random() < 0.15:
            # a long chain of short MMAs, enough to fill the MMA queue
            chain = int(self.chain_rng.integers(8, 41))
            self.counts["long_chains"] += 1
        slice_k = SLICES[a_name] * (2 if sparse else 1)
        for index in range(chain):
            sub_n, sub_block, sub_k = n, col_block, k
            if index > 0 and rng.random() < 0.3:
                sub_n = 8 * int(rng.integers(1, n // 8 + 1))
                sub_block = col_block + int(rng.integers(0, (n - sub_n) // 8 + 1))
                sub_k = slice_k * int(rng.integers(1, k // slice_k + 1))
            c_zero = (index == 0 and not c_from_acc) or (index > 0 and rng.random() < 0.1)
            command = cm.Mma(a_fmt=FORMAT_CODES[a_name], b_fmt=FORMAT_CODES[b_name], k=sub_k,
                             n=sub_n, col_block=sub_block, tile=tile, c_zero=c_zero,
                             sparse=sparse, a=descs["a"], b=descs["b"], meta=meta,
                             scale_a=scale_a, scale_b=scale_b)
            command.irq = rng.random() < 0.1
            if index == 0:
                command.wait(bar, 0)
            jobs.mma.append(command)
            self.counts["mma"] += 1
            self.counts["sparse"] += sparse
            self.counts["fp4"] += a_name == "fp4"
            self.counts["mixed"] += a_name != b_name
        jobs.mma[-1].arrive(computed.bar)
        computed_parity = computed.phases % 2
        computed.phases += 1
        for key in blocks:
            self.defined[key] = integer

        # store queue
        stores = []
        if rng.random() < 0.3:
            back = self.box_store(64, layout["a"][1] * CHUNK, descs["a"])
            back[-1].wait(bar, 0)
            stores += back
        wait = (computed.bar, computed_parity)
        stores += self._store_acc(tile, col_block, n, integer, wait)
        if rng.random() < 0.2:
            if rng.random() < 0.4:
                stores += self._store_acc_over(stores[-2], stores[-1], integer, wait)
            else:
                stores += self._store_acc(tile, col_block, n, integer, wait)
        stores[-1].arrive(stored.bar)
        stored.phases += 1
        jobs.store += stores
        self.latest_stored = (stored.bar, uses % 2)
        self.stored_regions.append((tile, columns[0], columns[1]))
        return init

    def _junk_desc(self):
        return cm.TmemDesc(int(self.rng.integers(TMEM_CHUNKS)), int(self.rng.integers(TMEM_CHUNKS)),
                           int(self.rng.integers(8)))

    def _store_acc_over(self, tensor, first, integer, wait):
        """A second STORE_ACC into the box of the first, from part of its region, in another
        output format of the same element size, so that the later data must stand."""
        rng = self.rng
        self.counts["store_acc"] += 1
        self.counts["store_acc_over"] += 1
        sub_n = 8 * int(rng.integers(1, first.n // 8 + 1))
        sub_block = first.col_block + int(rng.integers(0, (first.n - sub_n) // 8 + 1))
        formats = [fmt for fmt in OUT_FORMATS if OUT_ESIZE[fmt] == tensor.esize]
        out_fmt = formats[rng.integers(len(formats))]
        arithmetic = out_fmt != cm.OUT_RAW
        vector_room = TMEM_CHUNKS - VECTOR_BASE - sub_n // 4
        command = cm.StoreAcc(tensor=first.tensor, start=list(first.start), tile=first.tile,
                              col_block=sub_block, n=sub_n, out_fmt=out_fmt,
                              relu=arithmetic and rng.random() < 0.5,
                              scale_en=arithmetic and rng.random() < 0.6,
                              bias_en=arithmetic and rng.random() < 0.6,
                              scale_base=VECTOR_BASE + int(rng.integers(0, vector_room + 1)),
                              bias_base=VECTOR_BASE + int(rng.integers(0, vector_room + 1)),
                              acc_int=integer, amax_en=rng.random() < 0.5,
                              amax_tensor=AMAX_TABLE, amax_start=[self.amax_index, 0, 0, 0])
        self.amax_index += 1
        return [command.wait(*wait)]

    def _store_acc(self, tile, col_block, n, integer, wait):
        """TENSOR and STORE_ACC of the job's region or part of it, with a random epilogue."""
        rng = self.rng
        self.counts["store_acc"] += 1
        sub_n = n if rng.random() < 0.7 else 8 * int(rng.integers(1, n // 8 + 1))
        sub_block = col_block + int(rng.integers(0, (n - sub_n) // 8 + 1))
        out_fmt = OUT_FORMATS[rng.integers(len(OUT_FORMATS))]
        arithmetic = out_fmt != cm.OUT_RAW
        esize = OUT_ESIZE[out_fmt]
        e = cm.ESIZE_BYTES[esize]
        columns = max(1, sub_n + int(rng.integers(-8, 10)))
        rows = int(rng.integers(56, 71))
        depth = [int(rng.integers(1, 3)), int(rng.integers(1, 3))]
        start = [int(rng.integers(-5, 6)), int(rng.integers(-5, 6)),
                 int(rng.integers(0, depth[0])), int(rng.integers(0, depth[1]))]
        if rng.random() < 0.05:
            start[2] = depth[0]  # the whole tile outside the tensor
        window = self.output_base + self.stores * OUTPUT_WINDOW
        self.stores += 1
        base, strides, total = self._tensor_layout(window, esize, [columns, rows] + depth)
        self.memory.write(base, rng.integers(0, 256, total, dtype=np.uint8))
        table = self._next_store_table()
        tensor = cm.Tensor(index=table, esize=esize, base=base, extent=[columns, rows] + depth,
                           stride=strides, qsel=cm.Q_STORE)
        vector_room = TMEM_CHUNKS - VECTOR_BASE - sub_n // 4
        command = cm.StoreAcc(tensor=table, start=start, tile=tile, col_block=sub_block, n=sub_n,
                              out_fmt=out_fmt, relu=arithmetic and rng.random() < 0.5,
                              scale_en=arithmetic and rng.random() < 0.6,
                              bias_en=arithmetic and rng.random() < 0.6,
                              scale_base=VECTOR_BASE + int(rng.integers(0, vector_room + 1)),
                              bias_base=VECTOR_BASE + int(rng.integers(0, vector_room + 1)),
                              acc_int=integer if rng.random() < 0.95 else not integer)
        if rng.random() < 0.6:
            command.amax_en = True
            if e == 4 and rng.random() < 0.15:
                # the maximum lands on an element of the tile's own box
                command.amax_tensor = table
                command.amax_start = [max(0, start[0]) + int(rng.integers(0, 4)),
                                      max(0, start[1]) + int(rng.integers(0, 4)),
                                      start[2], start[3]]
            else:
                command.amax_tensor = AMAX_TABLE
                place = self.amax_index if rng.random() < 0.9 else int(rng.choice([-1, -7,
                                                                                   AMAX_EXTENT]))
                command.amax_start = [place, 0, 0, 0]
                self.amax_index += 1
        command.irq = rng.random() < 0.1
        command.wait(*wait)
        return [tensor, command]
