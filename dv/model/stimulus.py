"""Random operands for fused steps with exponents spread over a chosen number of binades."""

import ml_dtypes
import numpy as np

from .formats import FORMATS, to_float
from .numerics import PRODUCTS, SCALE_BLOCK, tf32_round

# normalized exponent range of one operand, subnormals included
EXP_RANGE = {
    "fp16": (-24, 15),
    "bf16": (-133, 127),
    "tf32": (-136, 126),
    "e4m3": (-9, 8),
    "e5m2": (-16, 15),
    "fp4": (-1, 2),
}
# operand tops for wide formats stay clear of FP32 overflow and deep underflow
TOP_LIMIT = {"bf16": (-60, 55), "tf32": (-60, 55)}
FP32_EXP_RANGE = (-149, 127)


def element(rng, fmt, exp, sign):
    """Random code of fmt whose magnitude lies in [2^exp, 2^(exp+1))."""
    info = FORMATS[fmt]
    frac_bits = info.frac_bits
    if fmt == "tf32":
        # FP32 bits with random low bits, so the TF32 rounding in opc is exercised
        return _fp32(rng, exp, sign)
    while True:
        if exp >= info.emin:
            code = ((exp + info.bias) << frac_bits) | rng.getrandbits(frac_bits)
        else:
            position = exp - (info.emin - frac_bits)
            code = (1 << position) | rng.getrandbits(position) if position else 1
        code |= sign << (info.bits - 1)
        if not (fmt == "e4m3" and (code & 0x7F) == 0x7F):
            return code


def _fp32(rng, exp, sign):
    exp = min(max(exp, FP32_EXP_RANGE[0]), FP32_EXP_RANGE[1])
    if exp >= -126:
        return (sign << 31) | ((exp + 127) << 23) | rng.getrandbits(23)
    position = exp + 149
    return (sign << 31) | (1 << position) | (rng.getrandbits(position) if position else 0)


def fp32_word(rng, exp, zero_rate=0.0):
    """Random FP32 accumulator word with magnitude in [2^exp, 2^(exp+1))."""
    sign = rng.getrandbits(1)
    if rng.random() < zero_rate:
        return sign << 31
    return _fp32(rng, exp, sign)


def choose_top(rng, fmt, half_spread):
    """Largest operand exponent of a row, so that [top - half_spread + 1, top] fits the format."""
    low, high = TOP_LIMIT.get(fmt, EXP_RANGE[fmt])
    low = max(low, EXP_RANGE[fmt][0] + half_spread - 1)
    return rng.randint(low, high) if low <= high else high


def operand_row(rng, fmt, count, top, half_spread, zero_rate=0.03):
    """count codes of fmt with exponents drawn from [top - half_spread + 1, top]."""
    low = max(EXP_RANGE[fmt][0], top - half_spread + 1)
    row = []
    for _ in range(count):
        sign = rng.getrandbits(1)
        if rng.random() < zero_rate:
            row.append(sign << (31 if fmt == "tf32" else FORMATS[fmt].bits - 1))
        else:
            row.append(element(rng, fmt, rng.randint(low, top), sign))
    return row


def fp4_row(rng, count, top, half_spread, zero_rate=0.03):
    """FP4 codes and E8M0 scales; the block scales carry the spread."""
    codes = [0 if rng.random() < zero_rate else rng.getrandbits(4) for _ in range(count)]
    scales = []
    for _ in range((count + SCALE_BLOCK - 1) // SCALE_BLOCK):
        scale_exp = rng.randint(top - half_spread + 4, top - 2)
        scales.append(min(max(scale_exp, -127), 127) + 127)
    return codes, scales


def random_step(rng, a_fmt, b_fmt=None, spread=40, zero_rate=0.03):
    """(a, b, c, a_scales, b_scales) of one step with term exponents over about spread binades."""
    b_fmt = b_fmt or a_fmt
    count = PRODUCTS[a_fmt]
    if a_fmt == "int8":
        a = [rng.getrandbits(8) for _ in range(count)]
        b = [rng.getrandbits(8) for _ in range(count)]
        return a, b, rng.getrandbits(32), None, None

    half = spread // 2
    if a_fmt == "fp4":
        top_a, top_b = rng.randint(-40, 40), rng.randint(-40, 40)
        a, a_scales = fp4_row(rng, count, top_a, half, zero_rate)
        b, b_scales = fp4_row(rng, count, top_b, half, zero_rate)
    else:
        top_a, top_b = choose_top(rng, a_fmt, half), choose_top(rng, b_fmt, half)
        a = operand_row(rng, a_fmt, count, top_a, half, zero_rate)
        b = operand_row(rng, b_fmt, count, top_b, half, zero_rate)
        a_scales = b_scales = None
    c = fp32_word(rng, top_a + top_b - rng.randrange(spread) + 1, zero_rate)
    return a, b, c, a_scales, b_scales


def pack(codes, width):
    """Codes packed into one integer, element 0 in the low bits."""
    word = 0
    for index, code in enumerate(codes):
        word |= (code & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def element_width(fmt):
    if fmt in ("tf32", "fp32"):
        return 32
    return 8 if fmt == "int8" else FORMATS[fmt].bits


# EXACT OPERANDS
EXACT_VALUES = {
    "fp16": [float(v) for v in range(-16, 17)],
    "bf16": [float(v) for v in range(-16, 17)],
    "tf32": [float(v) for v in range(-16, 17)],
    "e4m3": [float(v) for v in range(-16, 17)],
    "e5m2": [-8.0, -6.0, -4.0, -3.0, -2.0, -1.0, 0.0, 1.0, 2.0, 3.0, 4.0, 6.0, 8.0],
    "fp4": [-6.0, -4.0, -3.0, -2.0, -1.0, 0.0, 1.0, 2.0, 3.0, 4.0, 6.0],
    "int8": [float(v) for v in range(-128, 128)],
}


def exact_codes(rng, fmt, shape):
    """Codes of small values whose products and sums FP32 holds exactly (numpy Generator)."""
    values = rng.choice(EXACT_VALUES[fmt], size=shape)
    return values_to_codes(fmt, values)


def values_to_codes(fmt, values):
    values = np.asarray(values, dtype=np.float64)
    if fmt == "int8":
        return values.astype(np.int64) & 0xFF
    if fmt == "tf32":
        return values.astype(np.float32).view(np.uint32).astype(np.int64)
    dtype = {"fp16": np.float16, "bf16": ml_dtypes.bfloat16, "e4m3": ml_dtypes.float8_e4m3fn,
             "e5m2": ml_dtypes.float8_e5m2, "fp4": ml_dtypes.float4_e2m1fn}[fmt]
    codes = values.astype(dtype).view(np.uint16 if fmt in ("fp16", "bf16") else np.uint8)
    return codes.astype(np.int64) & (0xF if fmt == "fp4" else 0xFFFF)


def codes_to_values(fmt, codes):
    """float64 values of element codes, TF32 after its rounding to 10 fraction bits."""
    codes = np.asarray(codes, dtype=np.int64)
    if fmt == "int8":
        return np.where(codes >= 128, codes - 256, codes).astype(np.float64)
    if fmt == "tf32":
        bits = np.array([tf32_round(int(code)) for code in codes.ravel()], dtype=np.uint32)
        return bits.view(np.float32).astype(np.float64).reshape(codes.shape)
    return np.vectorize(lambda code: to_float(fmt, int(code)), otypes=[np.float64])(codes)


def operand_bytes(fmt, codes):
    """Rows of K element codes as tile-memory bytes: little endian, two FP4 elements per
    byte with the even element in bits 3:0."""
    codes = np.asarray(codes, dtype=np.int64)
    if fmt == "fp4":
        return ((codes[:, 0::2] & 0xF) | ((codes[:, 1::2] & 0xF) << 4)).astype(np.uint8)
    width = element_width(fmt) // 8
    dtype = {1: np.uint8, 2: "<u2", 4: "<u4"}[width]
    return np.ascontiguousarray(codes.astype(dtype)).view(np.uint8).reshape(codes.shape[0], -1)


def scale_bytes(scales):
    """E8M0 scale rows (rows, K/32) padded to whole 16-byte chunks."""
    scales = np.asarray(scales, dtype=np.uint8)
    width = -(-scales.shape[1] // 16) * 16
    out = np.zeros((scales.shape[0], width), dtype=np.uint8)
    out[:, :scales.shape[1]] = scales
    return out


# 2:4 SPARSITY
PAIRS_OF_FOUR = [(first, second) for first in range(4) for second in range(4) if first != second]


def sparse_positions(rng, rows, k):
    """Legal 2:4 positions of rows of K logical elements, shape (rows, K/2), either order."""
    choice = rng.integers(0, len(PAIRS_OF_FOUR), size=(rows, k // 4))
    return np.asarray(PAIRS_OF_FOUR, dtype=np.int64)[choice].reshape(rows, k // 2)


def meta_bytes(positions):
    """Metadata rows padded to whole chunks: stored element i at bits 2i+1:2i of the row."""
    positions = np.asarray(positions, dtype=np.int64)
    rows, count = positions.shape
    quads = positions.reshape(rows, count // 4, 4)
    packed = quads[:, :, 0] | (quads[:, :, 1] << 2) | (quads[:, :, 2] << 4) | (quads[:, :, 3] << 6)
    width = -(-packed.shape[1] // 16) * 16
    out = np.zeros((rows, width), dtype=np.uint8)
    out[:, :packed.shape[1]] = packed
    return out


def dense_from_sparse(values, positions):
    """Logical rows of a sparse A: stored element 2g+j at 4g + its position, zero elsewhere."""
    values = np.asarray(values)
    rows, count = values.shape
    dense = np.zeros((rows, 2 * count), dtype=values.dtype)
    columns = 4 * (np.arange(count) // 2) + np.asarray(positions)
    np.put_along_axis(dense, columns, values, axis=1)
    return dense
