from dataclasses import dataclass, field

import ml_dtypes
import numpy as np

from env import Sync
from model import commands as cm

CHUNK = 16


# ELEMENT DATA
def float_codes(rng, fmt, shape, exp_low=-6, exp_high=6, zero_fraction=0.03):
    """Random FP16 or BF16 codes with exponents in [exp_low, exp_high] and some zeros."""
    values = rng.uniform(1.0, 2.0, size=shape) * np.exp2(rng.integers(exp_low, exp_high + 1,
                                                                       size=shape))
    values *= np.where(rng.random(shape) < 0.5, -1.0, 1.0)
    values[rng.random(shape) < zero_fraction] = 0.0
    dtype = np.float16 if fmt == cm.FMT_FP16 else ml_dtypes.bfloat16
    return values.astype(dtype).view(np.uint16)


def small_integer_codes(rng, fmt, shape, limit=4):
    """Integers in [-limit, limit] whose products and sums FP32 holds exactly."""
    values = rng.integers(-limit, limit + 1, size=shape).astype(np.float64)
    dtype = np.float16 if fmt == cm.FMT_FP16 else ml_dtypes.bfloat16
    return values.astype(dtype).view(np.uint16)


def codes_to_float(fmt, codes):
    dtype = np.float16 if fmt == cm.FMT_FP16 else ml_dtypes.bfloat16
    return np.asarray(codes, dtype=np.uint16).view(dtype).astype(np.float64)


def fill_random(memory, rng, address, length):
    memory.write(address, rng.integers(0, 256, size=length, dtype=np.uint8))


def write_rows(memory, address, codes, row_stride):
    """2-D element codes (rows, elements) at address, rows row_stride bytes apart."""
    data = np.ascontiguousarray(codes)
    raw = data.view(np.uint8).reshape(data.shape[0], -1)
    for row in range(raw.shape[0]):
        memory.write(address + row * row_stride, raw[row])


def read_rows(memory, address, rows, row_bytes, row_stride, dtype):
    out = [memory.read(address + row * row_stride, row_bytes) for row in range(rows)]
    return np.stack(out).view(dtype)


# TILE MEMORY LAYOUT
def operand_stride(k, element_bytes=2):
    """Row stride in chunks and swizzle mode that make a K-major operand conflict-free."""
    chunks = max(2, -(-k * element_bytes // CHUNK))
    stride = 1 << (chunks - 1).bit_length()
    if stride <= 64:
        return stride, stride.bit_length() - 1
    stride = -(-chunks // 64) * 64
    if (stride // 64) % 2 == 0:
        stride += 64
    return stride, cm.SWZ_64


# STREAM BUILDER
@dataclass
class Builder:
    """Collects a command stream with barrier and tensor-table bookkeeping."""
    stream: list = field(default_factory=list)
    next_bar: int = 0
    uses: dict = field(default_factory=dict)  # barrier -> completed phases expected so far

    def add(self, *commands):
        self.stream.extend(commands)
        return commands[-1] if commands else None

    def barrier(self, arrivals, nbytes=0, qsel=cm.Q_LOAD, bar=None):
        if bar is None:
            bar = self.next_bar
            self.next_bar += 1
        self.add(cm.BarrierInit(bar=bar, arrivals=arrivals, bytes=nbytes, qsel=qsel))
        self.uses[bar] = 0
        return bar

    def phase_wait(self, bar):
        """Parity that waits for the next completion of bar."""
        parity = self.uses[bar] % 2
        self.uses[bar] += 1
        return parity

    def sync(self, idle=False):
        self.add(Sync(idle=idle))

    def load_tensor(self, index, esize, base, extent, stride):
        return self.add(cm.Tensor(index=index, esize=esize, base=base, extent=list(extent),
                                  stride=list(stride), qsel=cm.Q_LOAD))

    def store_tensor(self, index, esize, base, extent, stride):
        return self.add(cm.Tensor(index=index, esize=esize, base=base, extent=list(extent),
                                  stride=list(stride), qsel=cm.Q_STORE))


@dataclass
class Operand:
    """A K-major operand matrix placed in global memory and loaded to tile memory."""
    codes: np.ndarray  # (rows, K) uint16
    address: int
    row_stride: int  # bytes
    tmem_base: int  # chunk
    tmem_stride: int
    swizzle: int

    @property
    def desc(self):
        return cm.TmemDesc(self.tmem_base, self.tmem_stride, self.swizzle)

    @property
    def box_bytes(self):
        return self.codes.shape[0] * self.codes.shape[1] * 2


def place_operand(memory, codes, address, tmem_base, row_pad=0):
    rows, k = codes.shape
    row_stride = -(-(k * 2 + row_pad) // CHUNK) * CHUNK
    write_rows(memory, address, codes, row_stride)
    stride, swizzle = operand_stride(k)
    return Operand(codes, address, row_stride, tmem_base, stride, swizzle)


def load_operand(builder, operand, tensor_index, wait=None, arrive=None):
    """TENSOR for the operand and a 2-D LOAD of all its rows."""
    rows, k = operand.codes.shape
    builder.load_tensor(tensor_index, cm.ESZ_2, operand.address, [k, rows, 1, 1],
                        [operand.row_stride, operand.row_stride * rows, operand.row_stride * rows])
    load = cm.Load(tensor=tensor_index, start=[0, 0, 0, 0], size=[k, rows, 1, 1],
                   tmem=operand.desc)
    if wait is not None:
        load.wait(*wait)
    if arrive is not None:
        load.arrive(arrive)
    return builder.add(load)


def store_acc_region(builder, tensor_index, address, tile, col_block, n, rows_extent=64,
                     cols_extent=None, start=(0, 0), wait=None, arrive=None, row_stride=None):
    """TENSOR for an FP32 output matrix and a raw STORE_ACC of a 64 x N region into it."""
    cols_extent = cols_extent or n
    row_stride = row_stride or -(-cols_extent * 4 // CHUNK) * CHUNK
    builder.store_tensor(tensor_index, cm.ESZ_4, address, [cols_extent, rows_extent, 1, 1],
                         [row_stride, row_stride * rows_extent, row_stride * rows_extent])
    command = cm.StoreAcc(tensor=tensor_index, start=[start[0], start[1], 0, 0], tile=tile,
                          col_block=col_block, n=n, out_fmt=cm.OUT_RAW)
    if wait is not None:
        command.wait(*wait)
    if arrive is not None:
        command.arrive(arrive)
    builder.add(command)
    return row_stride


def mma(a, b, fmt, n, k, tile=0, col_block=0, c_zero=True, wait=None, arrive=None):
    command = cm.Mma(a_fmt=fmt, b_fmt=fmt, k=k, n=n, col_block=col_block, tile=tile,
                     c_zero=c_zero, a=a.desc, b=b.desc)
    if wait is not None:
        command.wait(*wait)
    if arrive is not None:
        command.arrive(arrive)
    return command


# MMA JOBS
@dataclass
class Job:
    fmt: int
    n: int
    k: int
    tile: int
    col_block: int
    chain: int = 1  # MMAs on the same region, the first with C zero
    c_from_acc: bool = False  # the first MMA also takes C from the accumulator


def job_stream(builder, memory, rng, jobs, slots=2, out_base=0x4000_0000, in_base=0x1000_0000,
               integer=False):
    """Jobs in order through tile-memory slots and the accumulator tiles.

    Each job loads A (64 x K) and B (N x K), runs its MMAs and stores the region raw. Each
    job has its own operand barrier, since re-arming one would let a waiting MMA see the
    previous job's phase. A job's loads wait for the store of the job that used the slot
    before it, and an MMA that overwrites accumulator columns still being stored waits
    for the latest store.
    """
    slot_chunks = 16384 // slots
    make = small_integer_codes if integer else float_codes
    staged = []
    for number, job in enumerate(jobs):
        slot = number % slots
        a_stride, _ = operand_stride(job.k)
        base = slot * slot_chunks
        in_address = in_base + number * 0x10_0000
        a = place_operand(memory, make(rng, job.fmt, (64, job.k)), in_address, base,
                          row_pad=16 * (number % 3))
        b = place_operand(memory, make(rng, job.fmt, (job.n, job.k)), in_address + 0x8_0000,
                          base + 64 * a_stride)
        staged.append((a, b))
    bar_in = [builder.barrier(2, a.box_bytes + b.box_bytes) for a, b in staged]
    bar_mma = [builder.barrier(1, 0, qsel=cm.Q_MMA) for _ in range(slots)]
    bar_out = [builder.barrier(1, 0, qsel=cm.Q_STORE) for _ in range(slots)]
    builder.sync(idle=True)

    outputs = []
    stored = []  # (tile, first column, end column) of the stores so far
    latest_store = None
    for number, (job, (a, b)) in enumerate(zip(jobs, staged)):
        slot = number % slots
        free = None
        if number >= slots:
            free = (bar_out[slot], (builder.uses[bar_out[slot]] - 1) % 2)
        load_operand(builder, a, 0, wait=free, arrive=bar_in[number])
        load_operand(builder, b, 1, arrive=bar_in[number])

        columns = (job.col_block * 8, job.col_block * 8 + job.n)
        if latest_store is not None and any(
                tile == job.tile and low < columns[1] and columns[0] < high
                for tile, low, high in stored):
            builder.add(cm.Nop(qsel=cm.Q_MMA).wait(*latest_store))
            stored = []
        for index in range(job.chain):
            first = index == 0
            command = mma(a, b, job.fmt, job.n, job.k, job.tile, job.col_block,
                          first and not job.c_from_acc)
            if first:
                command.wait(bar_in[number], builder.phase_wait(bar_in[number]))
            if index == job.chain - 1:
                command.arrive(bar_mma[slot])
            builder.add(command)
        mma_parity = builder.phase_wait(bar_mma[slot])

        out_address = out_base + number * 0x2_0000
        store_acc_region(builder, 2, out_address, job.tile, job.col_block, job.n,
                         wait=(bar_mma[slot], mma_parity), arrive=bar_out[slot])
        latest_store = (bar_out[slot], builder.phase_wait(bar_out[slot]))
        stored.append((job.tile, columns[0], columns[1]))
        outputs.append((job, a, b, out_address))
    return outputs, bar_in + bar_mma + bar_out


def overlaps(store_key, key, n):
    tile, col_block, store_n = store_key
    low, high = col_block * 8, col_block * 8 + store_n
    return low < key[1] * 8 + n and key[1] * 8 < high
