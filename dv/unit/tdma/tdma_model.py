"""Reference model of tile loads and stores, written from the interface rules."""

import numpy as np

NUM_DIMS = 4
TMEM_BYTES = 262144
TMEM_CHUNKS = TMEM_BYTES // 16

ERR = {"NONE": 0, "AXI_SLVERR": 10, "AXI_DECERR": 11, "CANCELLED": 17}


def pack(fields):
    """Pack (width, value) pairs, most significant first, into an integer."""
    value = 0
    for width, field in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def pack_array(values, width):
    """Packed array [n-1:0][width]: element 0 in the low bits."""
    return sum((int(v) & ((1 << width) - 1)) << (i * width) for i, v in enumerate(values))


class Tensor:
    def __init__(self, base, esize, extent, stride):
        assert base % 16 == 0
        self.base = base  # bytes
        self.esize = esize  # bytes per element
        self.extent = list(extent)  # elements, 4 dims
        self.stride = list(stride)  # bytes of dims 1..3 (index 0 unused)

    def fields(self):
        code = {1: 0, 2: 1, 4: 2}[self.esize]
        return [(2, code), (36, self.base >> 4), (80, pack_array(self.extent, 20)),
                (96, pack_array([s >> 4 for s in self.stride[1:]], 32))]

    def addr(self, coord):
        return (self.base + coord[0] * self.esize
                + sum(coord[d] * self.stride[d] for d in range(1, NUM_DIMS)))

    def inside(self, coord):
        return all(0 <= coord[d] < self.extent[d] for d in range(NUM_DIMS))


class Box:
    def __init__(self, start, size):
        self.start = list(start)
        self.size = list(size)

    def fields(self):
        return [(84, pack_array(self.start, 21)), (48, pack_array(self.size, 12))]

    def rows(self):
        """Yield (row index, coordinate of element 0) in walk order."""
        s1, s2 = self.size[1], self.size[2]
        for i3 in range(self.size[3]):
            for i2 in range(s2):
                for i1 in range(s1):
                    yield (i1 + s1 * (i2 + s2 * i3),
                           [self.start[0], self.start[1] + i1, self.start[2] + i2,
                            self.start[3] + i3])


class TmemDesc:
    def __init__(self, base, stride, swizzle=0):
        self.base = base  # chunk
        self.stride = stride  # chunks
        self.swizzle = swizzle  # mode code 0..6

    def fields(self):
        return [(3, self.swizzle), (14, self.stride), (14, self.base)]


def swizzle_index(chunk, mode):
    """Array index row*64+bank of a chunk address."""
    chunk %= TMEM_CHUNKS
    mask = (1 << mode) - 1
    bank = (chunk & 63) ^ ((chunk >> 6) & mask)
    return (chunk >> 6) * 64 + bank


def load_req(slot, tensor, box, tmem):
    return pack([(5, slot)] + tensor.fields() + box.fields() + tmem.fields())


def store_req(slot, tensor, box, tmem=None, acc=None, amax=None):
    """acc: dict(tile, col_block, n) for STORE_ACC; amax: (tensor, start) of its maximum."""
    tmem = tmem or TmemDesc(0, 0)
    epi = [(1, 0), (5, 0), (5, 0), (3, 0), (1, 0), (1, 0), (1, 0), (14, 0), (14, 0), (1, 0),
           (1, 0)]
    if acc:
        epi = [(1, acc["tile"]), (5, acc["col_block"]), (5, acc["n"] // 8 - 1), (3, 0), (1, 0),
               (1, 0), (1, 0), (14, 0), (14, 0), (1, 1 if amax else 0), (1, 0)]
    amax_fields = [(214, 0), (84, 0)]
    if amax:
        amax_fields = amax[0].fields() + [(84, pack_array(amax[1], 21))]
    return pack([(5, slot), (1, 1 if acc else 0)] + tensor.fields() + box.fields()
                + tmem.fields() + epi + amax_fields)


def unpack_done(value):
    value = int(value)
    return {"valid": (value >> 82) & 1, "slot": (value >> 77) & 31, "err": (value >> 72) & 31,
            "addr": (value >> 32) & ((1 << 40) - 1), "bytes": value & 0xFFFFFFFF}


def box_bytes(tensor, box):
    """Map of global byte address -> (row index, byte in row) for the in-bounds part."""
    inside = {}
    row_bytes = box.size[0] * tensor.esize
    for row, coord in box.rows():
        for element in range(box.size[0]):
            c = [coord[0] + element] + coord[1:]
            if tensor.inside(c):
                addr = tensor.addr(c)
                for k in range(tensor.esize):
                    inside[addr + k] = (row, element * tensor.esize + k)
    return inside, row_bytes


def expect_load(gmem, mem_base, tensor, box, tmem):
    """Expected tmem bytes {tmem byte address: value} and done bytes of a LOAD."""
    row_bytes = box.size[0] * tensor.esize
    rows = box.size[1] * box.size[2] * box.size[3]
    out = {}
    for row, coord in box.rows():
        data = np.zeros(row_bytes, dtype=np.uint8)
        for element in range(box.size[0]):
            c = [coord[0] + element] + coord[1:]
            if tensor.inside(c):
                addr = tensor.addr(c) - mem_base
                data[element * tensor.esize:(element + 1) * tensor.esize] = \
                    gmem[addr:addr + tensor.esize]
        start = (tmem.base + row * tmem.stride) * 16
        for j in range(row_bytes):
            out[(start + j) % TMEM_BYTES] = int(data[j])
    return out, rows * row_bytes


def expect_store(tmem_byte, tensor, box, tmem):
    """Expected {global byte address: value} of a STORE from tmem; tmem_byte(addr) reads tmem."""
    out = {}
    for row, coord in box.rows():
        start = (tmem.base + row * tmem.stride) * 16
        for element in range(box.size[0]):
            c = [coord[0] + element] + coord[1:]
            if tensor.inside(c):
                addr = tensor.addr(c)
                for k in range(tensor.esize):
                    out[addr + k] = tmem_byte(start + element * tensor.esize + k)
    return out


def expect_store_acc(acc_word, tensor, start, tile, col_block, n):
    """Expected {global byte address: value} of a raw STORE_ACC; acc_word(tile, row, col)."""
    out = {}
    for r in range(64):
        for c in range(n):
            coord = [start[0] + c, start[1] + r, start[2], start[3]]
            if tensor.inside(coord):
                word = acc_word(tile, r, col_block * 8 + c)
                addr = tensor.addr(coord)
                for k in range(4):
                    out[addr + k] = (word >> (8 * k)) & 0xFF
    return out


def expect_amax(tensor, start, word):
    """Expected {global byte address: value} of the absolute-maximum word, empty out of bounds."""
    if not tensor.inside(start):
        return {}
    addr = tensor.addr(start)
    return {addr + k: (word >> (8 * k)) & 0xFF for k in range(4)}
