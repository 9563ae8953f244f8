from dataclasses import dataclass, field, fields

# OPCODES AND QUEUES
OP_NOP = 0
OP_LOAD = 1
OP_TENSOR = 2
OP_MMA = 3
OP_STORE = 4
OP_STORE_ACC = 5
OP_BARRIER_INIT = 6

Q_LOAD = 0
Q_MMA = 1
Q_STORE = 2
Q_RSVD = 3
QUEUE_NAMES = ("load", "mma", "store")

OPCODE_NAMES = {
    OP_NOP: "NOP",
    OP_LOAD: "LOAD",
    OP_TENSOR: "TENSOR",
    OP_MMA: "MMA",
    OP_STORE: "STORE",
    OP_STORE_ACC: "STORE_ACC",
    OP_BARRIER_INIT: "BARRIER_INIT",
}

# FORMATS
FMT_FP16 = 0
FMT_BF16 = 1
FMT_TF32 = 2
FMT_E4M3 = 3
FMT_E5M2 = 4
FMT_INT8 = 5
FMT_FP4 = 6
FMT_RSVD = 7
FMT_NAMES = {
    FMT_FP16: "fp16",
    FMT_BF16: "bf16",
    FMT_TF32: "tf32",
    FMT_E4M3: "e4m3",
    FMT_E5M2: "e5m2",
    FMT_INT8: "int8",
    FMT_FP4: "fp4",
}

OUT_RAW = 0
OUT_FP32 = 1
OUT_FP16 = 2
OUT_BF16 = 3
OUT_E4M3 = 4
OUT_E5M2 = 5

SWZ_NONE = 0
SWZ_2 = 1
SWZ_4 = 2
SWZ_8 = 3
SWZ_16 = 4
SWZ_32 = 5
SWZ_64 = 6

ESZ_1 = 0
ESZ_2 = 1
ESZ_4 = 2
ESIZE_BYTES = {ESZ_1: 1, ESZ_2: 2, ESZ_4: 4}

# ERROR CODES
ERR_NONE = 0
ERR_OPCODE = 1
ERR_QUEUE = 2
ERR_ALIGN = 3
ERR_TMEM_RANGE = 4
ERR_FORMAT = 5
ERR_SHAPE = 6
ERR_FEATURE = 7
ERR_BOX = 8
ERR_BAR_INIT = 9
ERR_AXI_SLVERR = 10
ERR_AXI_DECERR = 11
ERR_SPARSE_IDX = 12
ERR_BAR_UNINIT = 13
ERR_BAR_COUNT = 14
ERR_BAR_BYTES = 15
ERR_WATCHDOG = 16
ERR_CANCELLED = 17

ERR_NAMES = {
    value: name for name, value in globals().items()
    if name.startswith("ERR_") and isinstance(value, int)
}

# FIELD WIDTHS
CMD_WIDTH = 256
HDR_WIDTH = 32
PAYLOAD_WIDTH = CMD_WIDTH - HDR_WIDTH
NUM_DIMS = 4
CHUNK_ADDR_WIDTH = 14
EXTENT_WIDTH = 20
COORD_WIDTH = 21
BOX_SIZE_WIDTH = 12
STRIDE_WIDTH = 32
TENSOR_BASE_WIDTH = 36
COL_BLOCK_WIDTH = 5
K_WIDTH = 16


def _mask(width):
    return (1 << width) - 1


def to_signed(value, width):
    value &= _mask(width)
    return value - (1 << width) if value >> (width - 1) else value


class BitWriter:
    """Packs fields from bit 0 upwards, like an SV packed struct read from its last member."""

    def __init__(self):
        self.value = 0
        self.position = 0

    def put(self, value, width):
        if isinstance(value, bool):
            value = int(value)
        if value < 0:
            value &= _mask(width)
        if value >> width:
            raise ValueError(f"value {value:#x} does not fit in {width} bits")
        self.value |= value << self.position
        self.position += width

    def put_array(self, values, width):
        for value in values:
            self.put(value, width)

    def skip(self, width):
        self.position += width


class BitReader:
    def __init__(self, value):
        self.value = value
        self.position = 0

    def get(self, width):
        result = (self.value >> self.position) & _mask(width)
        self.position += width
        return result

    def get_array(self, count, width):
        return [self.get(width) for _ in range(count)]


# TILE MEMORY DESCRIPTOR
@dataclass
class TmemDesc:
    base: int = 0  # chunk address
    stride: int = 0  # chunks between rows
    swizzle: int = SWZ_NONE

    def pack(self, writer):
        writer.put(self.base, CHUNK_ADDR_WIDTH)
        writer.put(self.stride, CHUNK_ADDR_WIDTH)
        writer.put(self.swizzle, 3)

    @classmethod
    def unpack(cls, reader):
        return cls(reader.get(CHUNK_ADDR_WIDTH), reader.get(CHUNK_ADDR_WIDTH), reader.get(3))


TMEM_DESC_WIDTH = 2 * CHUNK_ADDR_WIDTH + 3


# HEADER
@dataclass
class Command:
    """Fields shared by every command: header barrier wait, arrival and interrupt."""
    wait_en: bool = False
    wait_bar: int = 0
    wait_parity: int = 0
    arrive_en: bool = False
    arrive_bar: int = 0
    irq: bool = False
    qsel: int = Q_LOAD

    OPCODE = None

    @property
    def opcode(self):
        return self.OPCODE

    def queue(self):
        return route(self.opcode, self.qsel)

    def wait(self, bar, parity):
        self.wait_en, self.wait_bar, self.wait_parity = True, bar, parity
        return self

    def arrive(self, bar):
        self.arrive_en, self.arrive_bar = True, bar
        return self

    def header(self):
        writer = BitWriter()
        writer.put(self.opcode, 4)
        writer.put(self.qsel, 2)
        writer.put(self.irq, 1)
        writer.put(self.wait_en, 1)
        writer.put(self.wait_bar, 5)
        writer.put(self.wait_parity, 1)
        writer.put(self.arrive_en, 1)
        writer.put(self.arrive_bar, 5)
        return writer.value

    def pack_payload(self, writer):
        pass

    def encode(self):
        writer = BitWriter()
        self.pack_payload(writer)
        if writer.position > PAYLOAD_WIDTH:
            raise ValueError("payload overflows the command")
        return self.header() | (writer.value << HDR_WIDTH)

    def name(self):
        return OPCODE_NAMES.get(self.opcode, f"OP{self.opcode}")


def route(opcode, qsel):
    """Queue that a command enters."""
    if opcode == OP_LOAD:
        return Q_LOAD
    if opcode == OP_MMA:
        return Q_MMA
    if opcode in (OP_STORE, OP_STORE_ACC):
        return Q_STORE
    return Q_LOAD if qsel == Q_RSVD else qsel


@dataclass
class Nop(Command):
    OPCODE = OP_NOP


@dataclass
class RawCommand(Command):
    """Any opcode with a raw payload, for reserved encodings."""
    raw_opcode: int = 15
    payload: int = 0

    @property
    def opcode(self):
        return self.raw_opcode

    def pack_payload(self, writer):
        writer.put(self.payload, PAYLOAD_WIDTH)


@dataclass
class Tensor(Command):
    OPCODE = OP_TENSOR
    index: int = 0
    esize: int = ESZ_2
    base: int = 0  # byte address, a multiple of 16
    extent: list = field(default_factory=lambda: [1, 1, 1, 1])  # elements
    stride: list = field(default_factory=lambda: [0, 0, 0])  # bytes, dims 1 to 3

    def pack_payload(self, writer):
        writer.put(self.index, 3)
        writer.put(self.esize, 2)
        writer.skip(3)
        writer.put(self.base >> 4, TENSOR_BASE_WIDTH)
        writer.put_array(self.extent, EXTENT_WIDTH)
        writer.put_array([s >> 4 for s in self.stride], STRIDE_WIDTH)

    def unpack_payload(self, reader):
        self.index = reader.get(3)
        self.esize = reader.get(2)
        reader.get(3)
        self.base = reader.get(TENSOR_BASE_WIDTH) << 4
        self.extent = reader.get_array(NUM_DIMS, EXTENT_WIDTH)
        self.stride = [s << 4 for s in reader.get_array(NUM_DIMS - 1, STRIDE_WIDTH)]


@dataclass
class Copy(Command):
    """LOAD (global to tile memory) and STORE (tile memory to global) share this payload."""
    tensor: int = 0
    start: list = field(default_factory=lambda: [0, 0, 0, 0])  # signed elements
    size: list = field(default_factory=lambda: [1, 1, 1, 1])
    tmem: TmemDesc = field(default_factory=TmemDesc)

    def pack_payload(self, writer):
        writer.put(self.tensor, 3)
        writer.put_array(self.start, COORD_WIDTH)
        writer.put_array(self.size, BOX_SIZE_WIDTH)
        self.tmem.pack(writer)

    def unpack_payload(self, reader):
        self.tensor = reader.get(3)
        self.start = [to_signed(s, COORD_WIDTH) for s in reader.get_array(NUM_DIMS, COORD_WIDTH)]
        self.size = reader.get_array(NUM_DIMS, BOX_SIZE_WIDTH)
        self.tmem = TmemDesc.unpack(reader)


@dataclass
class Load(Copy):
    OPCODE = OP_LOAD


@dataclass
class Store(Copy):
    OPCODE = OP_STORE


@dataclass
class Mma(Command):
    OPCODE = OP_MMA
    a_fmt: int = FMT_FP16
    b_fmt: int = FMT_FP16
    k: int = 16
    n: int = 8  # columns, 8 to 256 in steps of 8
    col_block: int = 0  # first column / 8
    tile: int = 0
    c_zero: bool = True
    sparse: bool = False
    a: TmemDesc = field(default_factory=TmemDesc)
    b: TmemDesc = field(default_factory=TmemDesc)
    meta: TmemDesc = field(default_factory=TmemDesc)
    scale_a: TmemDesc = field(default_factory=TmemDesc)
    scale_b: TmemDesc = field(default_factory=TmemDesc)

    def pack_payload(self, writer):
        writer.put(self.a_fmt, 3)
        writer.put(self.b_fmt, 3)
        writer.put(self.k, K_WIDTH)
        writer.put(self.n // 8 - 1, COL_BLOCK_WIDTH)
        writer.put(self.col_block, COL_BLOCK_WIDTH)
        writer.put(self.tile, 1)
        writer.put(self.c_zero, 1)
        writer.put(self.sparse, 1)
        for desc in (self.a, self.b, self.meta, self.scale_a, self.scale_b):
            desc.pack(writer)

    def unpack_payload(self, reader):
        self.a_fmt = reader.get(3)
        self.b_fmt = reader.get(3)
        self.k = reader.get(K_WIDTH)
        self.n = (reader.get(COL_BLOCK_WIDTH) + 1) * 8
        self.col_block = reader.get(COL_BLOCK_WIDTH)
        self.tile = reader.get(1)
        self.c_zero = bool(reader.get(1))
        self.sparse = bool(reader.get(1))
        self.a, self.b, self.meta, self.scale_a, self.scale_b = (
            TmemDesc.unpack(reader) for _ in range(5))


@dataclass
class StoreAcc(Command):
    OPCODE = OP_STORE_ACC
    tensor: int = 0
    start: list = field(default_factory=lambda: [0, 0, 0, 0])
    tile: int = 0
    col_block: int = 0
    n: int = 8
    out_fmt: int = OUT_RAW
    relu: bool = False
    scale_en: bool = False
    bias_en: bool = False
    scale_base: int = 0  # chunk address
    bias_base: int = 0
    amax_en: bool = False
    amax_tensor: int = 0
    amax_start: list = field(default_factory=lambda: [0, 0, 0, 0])
    acc_int: bool = False  # region holds INT32 words

    def pack_payload(self, writer):
        writer.put(self.tensor, 3)
        writer.put_array(self.start, COORD_WIDTH)
        writer.put(self.tile, 1)
        writer.put(self.col_block, COL_BLOCK_WIDTH)
        writer.put(self.n // 8 - 1, COL_BLOCK_WIDTH)
        writer.put(self.out_fmt, 3)
        writer.put(self.relu, 1)
        writer.put(self.scale_en, 1)
        writer.put(self.bias_en, 1)
        writer.put(self.scale_base, CHUNK_ADDR_WIDTH)
        writer.put(self.bias_base, CHUNK_ADDR_WIDTH)
        writer.put(self.amax_en, 1)
        writer.put(self.amax_tensor, 3)
        writer.put_array(self.amax_start, COORD_WIDTH)
        writer.put(self.acc_int, 1)

    def unpack_payload(self, reader):
        self.tensor = reader.get(3)
        self.start = [to_signed(s, COORD_WIDTH) for s in reader.get_array(NUM_DIMS, COORD_WIDTH)]
        self.tile = reader.get(1)
        self.col_block = reader.get(COL_BLOCK_WIDTH)
        self.n = (reader.get(COL_BLOCK_WIDTH) + 1) * 8
        self.out_fmt = reader.get(3)
        self.relu = bool(reader.get(1))
        self.scale_en = bool(reader.get(1))
        self.bias_en = bool(reader.get(1))
        self.scale_base = reader.get(CHUNK_ADDR_WIDTH)
        self.bias_base = reader.get(CHUNK_ADDR_WIDTH)
        self.amax_en = bool(reader.get(1))
        self.amax_tensor = reader.get(3)
        self.amax_start = [to_signed(s, COORD_WIDTH)
                           for s in reader.get_array(NUM_DIMS, COORD_WIDTH)]
        self.acc_int = bool(reader.get(1))


@dataclass
class BarrierInit(Command):
    OPCODE = OP_BARRIER_INIT
    bar: int = 0
    arrivals: int = 1
    bytes: int = 0

    def pack_payload(self, writer):
        writer.put(self.bar, 5)
        writer.put(self.arrivals, 16)
        writer.put(self.bytes, 32)

    def unpack_payload(self, reader):
        self.bar = reader.get(5)
        self.arrivals = reader.get(16)
        self.bytes = reader.get(32)


COMMAND_CLASSES = {
    OP_NOP: Nop,
    OP_LOAD: Load,
    OP_TENSOR: Tensor,
    OP_MMA: Mma,
    OP_STORE: Store,
    OP_STORE_ACC: StoreAcc,
    OP_BARRIER_INIT: BarrierInit,
}

HEADER_FIELDS = ("wait_en", "wait_bar", "wait_parity", "arrive_en", "arrive_bar", "irq", "qsel")


# DECODE
def decode(word):
    """Command object of a 256-bit word (RawCommand for a reserved opcode)."""
    reader = BitReader(word)
    opcode = reader.get(4)
    qsel = reader.get(2)
    irq = bool(reader.get(1))
    wait_en = bool(reader.get(1))
    wait_bar = reader.get(5)
    wait_parity = reader.get(1)
    arrive_en = bool(reader.get(1))
    arrive_bar = reader.get(5)
    header = dict(wait_en=wait_en, wait_bar=wait_bar, wait_parity=wait_parity,
                  arrive_en=arrive_en, arrive_bar=arrive_bar, irq=irq, qsel=qsel)
    payload = word >> HDR_WIDTH
    cls = COMMAND_CLASSES.get(opcode)
    if cls is None:
        return RawCommand(raw_opcode=opcode, payload=payload, **header)
    command = cls(**header)
    if hasattr(command, "unpack_payload"):
        command.unpack_payload(BitReader(payload))
    return command


def same(left, right):
    """Field-by-field equality that ignores unused header bits of fixed-queue opcodes."""
    if type(left) is not type(right):
        return False
    for item in fields(left):
        if item.name == "qsel" and left.opcode in (OP_LOAD, OP_MMA, OP_STORE, OP_STORE_ACC):
            continue
        if getattr(left, item.name) != getattr(right, item.name):
            return False
    return True
