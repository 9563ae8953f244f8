import numpy as np

from model import commands as cm
from model import stimulus as st

FULL_BUILD = dict(built_formats=set(cm.FMT_NAMES), sparse_built=True, epilogue_raw_only=False)
FORMAT_CODES = {name: code for code, name in cm.FMT_NAMES.items()}


# STAGING
class Job:
    """Operands placed in global memory and loaded to tile memory by the engine's own LOADs.

    With positions given, the MMA is sparse: A holds K/2 values per row and the metadata rows
    are staged after B.
    """

    def __init__(self, engine, a_fmt, b_fmt, a_codes, b_codes, a_scales=None, b_scales=None,
                 positions=None, first_chunk=0, first_address=0x10_0000):
        self.engine = engine
        self.a_fmt, self.b_fmt = a_fmt, b_fmt
        self.k = b_codes.shape[1]
        self.n = b_codes.shape[0]
        self.next_chunk = first_chunk
        self.next_address = first_address
        self.table = 0
        self.a = self.stage(st.operand_bytes(a_fmt, a_codes))
        self.b = self.stage(st.operand_bytes(b_fmt, b_codes))
        self.meta = None
        if positions is not None:
            self.meta = self.stage(st.meta_bytes(positions), small=True)
        self.scale_a = self.scale_b = cm.TmemDesc()
        if a_scales is not None:
            self.scale_a = self.stage(st.scale_bytes(a_scales), small=True)
            self.scale_b = self.stage(st.scale_bytes(b_scales), small=True)

    def stage(self, rows, small=False):
        count, row_bytes = rows.shape
        address = self.next_address
        self.next_address += 0x10_0000
        for row in range(count):
            self.engine.memory.write(address + row * row_bytes, rows[row])
        row_chunks = row_bytes // 16
        if small and row_chunks == 1:
            stride, swizzle = 1, cm.SWZ_NONE
        else:
            stride, swizzle = operand_stride(row_chunks)
        desc = cm.TmemDesc(self.next_chunk, stride, swizzle)
        self.next_chunk += -(-count * stride // 64) * 64
        self.engine.submit(cm.Tensor(index=self.table, esize=cm.ESZ_1, base=address,
                                     extent=[row_bytes, count, 1, 1],
                                     stride=[row_bytes, row_bytes * count, row_bytes * count]))
        self.engine.submit(cm.Load(tensor=self.table, size=[row_bytes, count, 1, 1], tmem=desc))
        self.table = (self.table + 1) % 8
        return desc

    def mma(self, tile=0, col_block=0, c_zero=True):
        sparse = dict(sparse=True, meta=self.meta) if self.meta is not None else {}
        return cm.Mma(a_fmt=FORMAT_CODES[self.a_fmt], b_fmt=FORMAT_CODES[self.b_fmt], k=self.k,
                      n=self.n, col_block=col_block, tile=tile, c_zero=c_zero, a=self.a,
                      b=self.b, scale_a=self.scale_a, scale_b=self.scale_b, **sparse)


def operand_stride(row_chunks):
    """Row stride and swizzle that keep 64 rows conflict-free."""
    stride = max(2, 1 << (row_chunks - 1).bit_length())
    if stride <= 64:
        return stride, stride.bit_length() - 1
    stride = -(-row_chunks // 64) * 64
    return stride + (64 if (stride // 64) % 2 == 0 else 0), cm.SWZ_64


# RUNNING
def run(engine, *commands):
    for command in commands:
        engine.submit(command)
    engine.run()
    assert engine.error_log == [], engine.error_log


def region(engine, tile, col_block, n):
    return engine.acc[tile, :, col_block * 8:col_block * 8 + n]


def special_codes(rng, fmt, shape):
    """Random codes over the whole encoding, specials included."""
    if fmt == "tf32":
        exponent = rng.integers(100, 156, shape)
        exponent = np.where(rng.random(shape) < 0.05, rng.choice([0, 255], shape), exponent)
        return ((rng.integers(0, 2, shape) << 31) | (exponent << 23)
                | rng.integers(0, 1 << 23, shape)).astype(np.int64)
    width = {"fp16": 16, "bf16": 16, "fp4": 4}.get(fmt, 8)
    return rng.integers(0, 1 << width, shape).astype(np.int64)
