"""Bit-accurate arithmetic of the dot unit and the epilogue."""

from dataclasses import dataclass, field
from fractions import Fraction

from .formats import (
    FINITE, FP32_NAN, INF, NAN, ZERO, Decoded, canonical_nan, decode, decode_e8m0,
    infinity, largest, round_fraction, round_scaled)

# STEP SHAPE
WINDOW_BITS = 48
SCALE_BLOCK = 32
PRODUCTS = {
    "fp16": 16,
    "bf16": 16,
    "tf32": 8,
    "e4m3": 32,
    "e5m2": 32,
    "int8": 32,
    "fp4": 64,
}
FLOAT_FORMATS = ("fp16", "bf16", "tf32", "e4m3", "e5m2", "fp4")
FP8_FORMATS = ("e4m3", "e5m2")
OUT_FORMATS = ("fp32", "fp16", "bf16", "e4m3", "e5m2")

MASK32 = 0xFFFFFFFF


class SparseIndexError(ValueError):
    """Two values of one 2:4 group name the same index."""


# OPERAND PREPARATION
def tf32_round(bits):
    """Round FP32 bits to 10 fraction bits (RNE). Overflow gives infinity, NaN stays NaN."""
    bits &= MASK32
    if (bits & 0x7F800000) == 0x7F800000:
        return bits
    lsb = (bits >> 13) & 1
    return ((bits + 0x0FFF + lsb) & 0xFFFFE000) & MASK32


def check_formats(a_fmt, b_fmt):
    if a_fmt in FP8_FORMATS and b_fmt in FP8_FORMATS:
        return
    if a_fmt != b_fmt or a_fmt not in PRODUCTS:
        raise ValueError(f"unsupported format pair {a_fmt}/{b_fmt}")


def _scaled(element, scale_exp):
    if element.cls != FINITE or scale_exp is None:
        return element
    return Decoded(FINITE, element.sign, element.mant, element.exp + scale_exp)


def _operands(fmt, codes, scales):
    """Decoded operands of one side, with TF32 rounding and FP4 block scales applied.

    The scales split the elements into equal runs: 32 elements each for a dense step, and 16
    selected values each for a sparse FP4 step, whose four scale blocks cover 128 K positions.
    Returns the list and whether a NaN scale was seen.
    """
    if fmt == "tf32":
        return [decode("tf32", tf32_round(code)) for code in codes], False
    if fmt != "fp4":
        return [decode(fmt, code) for code in codes], False

    if scales is None:
        scales = [127] * max(1, len(codes) // SCALE_BLOCK)
    if not scales or len(codes) % len(scales):
        raise ValueError(f"{len(scales)} scales do not divide {len(codes)} fp4 elements")
    block = len(codes) // len(scales)
    exps = [decode_e8m0(scale) for scale in scales]
    nan_scale = any(e is None for e in exps)
    out = [_scaled(decode("fp4", code), exps[index // block]) for index, code in enumerate(codes)]
    return out, nan_scale


@dataclass
class Terms:
    """The terms of one fused step after the special cases are sorted out."""
    nan: bool = False
    inf_signs: set = field(default_factory=set)
    finite: list = field(default_factory=list)  # (sign, mant, exp, term exponent)
    zero_signs: list = field(default_factory=list)

    @property
    def special(self):
        if self.nan or len(self.inf_signs) > 1:
            return "nan"
        if self.inf_signs:
            return "-inf" if 1 in self.inf_signs else "+inf"
        return None


def collect_terms(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    check_formats(a_fmt, b_fmt)
    if len(a) != len(b):
        raise ValueError("a and b differ in length")
    a_ops, a_nan_scale = _operands(a_fmt, a, a_scales)
    b_ops, b_nan_scale = _operands(b_fmt, b, b_scales)
    terms = Terms(nan=a_nan_scale or b_nan_scale)

    for x, y in zip(a_ops, b_ops):
        _add_product(terms, x, y)
    _add_acc(terms, c)
    return terms


def _add_product(terms, x, y):
    sign = x.sign ^ y.sign
    if x.cls == NAN or y.cls == NAN:
        terms.nan = True
    elif x.cls == INF or y.cls == INF:
        if x.cls == ZERO or y.cls == ZERO:
            terms.nan = True
        else:
            terms.inf_signs.add(sign)
    elif x.cls == ZERO or y.cls == ZERO:
        terms.zero_signs.append(sign)
    else:
        terms.finite.append((sign, x.mant * y.mant, x.exp + y.exp, x.norm_exp + y.norm_exp))


def _add_acc(terms, c):
    acc = decode("fp32", c)
    if acc.cls == NAN:
        terms.nan = True
    elif acc.cls == INF:
        terms.inf_signs.add(acc.sign)
    elif acc.cls == ZERO:
        terms.zero_signs.append(acc.sign)
    else:
        terms.finite.append((acc.sign, acc.mant, acc.exp, acc.norm_exp))


def _zero_result(terms):
    return 0x80000000 if all(terms.zero_signs) else 0


def _int8_step(a, b, c):
    total = sum(decode("int8", x) * decode("int8", y) for x, y in zip(a, b))
    return (total + (c & MASK32)) & MASK32


# FUSED STEP
def step_emax(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    """Largest term exponent of the step, None without a finite non-zero term or when special."""
    if a_fmt == "int8":
        return None
    terms = collect_terms(a_fmt, b_fmt, a, b, c, a_scales, b_scales)
    if terms.special or not terms.finite:
        return None
    return max(term[3] for term in terms.finite)


def window_sum(terms):
    """Sum of the terms truncated toward zero at 2^(emax-48), as (integer, weight exponent)."""
    emax = max(term[3] for term in terms.finite)
    lsb = emax - WINDOW_BITS
    total = 0
    for sign, mant, exp, _ in terms.finite:
        shift = exp - lsb
        magnitude = mant << shift if shift >= 0 else mant >> -shift
        total += -magnitude if sign else magnitude
    return total, lsb


def fused_step(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    """FP32 bits of one fused step (INT32 bits for int8)."""
    if a_fmt == "int8" or b_fmt == "int8":
        check_formats(a_fmt, b_fmt)
        return _int8_step(a, b, c)
    terms = collect_terms(a_fmt, b_fmt, a, b, c, a_scales, b_scales)
    special = terms.special
    if special == "nan":
        return FP32_NAN
    if special:
        return infinity("fp32", 1 if special == "-inf" else 0)
    if not terms.finite:
        return _zero_result(terms)

    total, lsb = window_sum(terms)
    if total == 0:
        return 0
    sign = 1 if total < 0 else 0
    return round_scaled(sign, abs(total), lsb, "fp32")


def exact_step(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    """Exact value of the step as a Fraction, or 'nan', '+inf', '-inf'."""
    if a_fmt == "int8" or b_fmt == "int8":
        check_formats(a_fmt, b_fmt)
        acc = c & MASK32
        acc = acc - (1 << 32) if acc >> 31 else acc
        return Fraction(sum(decode("int8", x) * decode("int8", y) for x, y in zip(a, b)) + acc)
    terms = collect_terms(a_fmt, b_fmt, a, b, c, a_scales, b_scales)
    if terms.special:
        return terms.special
    if not terms.finite:
        return Fraction(0)
    low = min(term[2] for term in terms.finite)
    total = sum((-mant if sign else mant) << (exp - low) for sign, mant, exp, _ in terms.finite)
    return Fraction(total) * Fraction(2) ** low


def exact_rounded(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    """The exact step rounded once to FP32, with the step's rules for specials and zeros."""
    return evaluate(a_fmt, b_fmt, a, b, c, a_scales, b_scales)[1]


def evaluate(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    """(fused_step bits, exact sum rounded once to FP32, emax) of a floating-point step."""
    terms = collect_terms(a_fmt, b_fmt, a, b, c, a_scales, b_scales)
    special = terms.special
    if special == "nan":
        return FP32_NAN, FP32_NAN, None
    if special:
        bits = infinity("fp32", 1 if special == "-inf" else 0)
        return bits, bits, None
    if not terms.finite:
        bits = _zero_result(terms)
        return bits, bits, None

    total, lsb = window_sum(terms)
    fused = round_scaled(1 if total < 0 else 0, abs(total), lsb, "fp32") if total else 0
    low = min(term[2] for term in terms.finite)
    exact = sum((-mant if sign else mant) << (exp - low) for sign, mant, exp, _ in terms.finite)
    rounded = round_scaled(1 if exact < 0 else 0, abs(exact), low, "fp32") if exact else 0
    return fused, rounded, max(term[3] for term in terms.finite)


def ulp_fp32(bits):
    """Spacing of FP32 values at the binade of bits (2^-149 for zero and subnormals)."""
    exp_field = (bits >> 23) & 0xFF
    return Fraction(2) ** (max(exp_field, 1) - 127 - 23)


def error_bound(a_fmt, b_fmt, a, b, c, a_scales=None, b_scales=None):
    """(terms + 1) * 2^(emax-48) plus half an ulp of the result; terms = products + 1.

    Returns None when the step's result is special (NaN or infinity).
    """
    result = fused_step(a_fmt, b_fmt, a, b, c, a_scales, b_scales)
    if a_fmt == "int8":
        return Fraction(0)
    if (result & 0x7F800000) == 0x7F800000:
        return None
    half_ulp = ulp_fp32(result) / 2
    emax = step_emax(a_fmt, b_fmt, a, b, c, a_scales, b_scales)
    if emax is None:
        return half_ulp
    terms = PRODUCTS[a_fmt] + 1
    return (terms + 1) * Fraction(2) ** (emax - WINDOW_BITS) + half_ulp


def fp32_value(bits):
    """Exact value of finite FP32 bits."""
    return decode("fp32", bits).value()


# SPARSITY
def unpack_meta(meta, count):
    """Indices of a packed metadata word, value i at bits [2i+1:2i]."""
    if isinstance(meta, int):
        return [(meta >> (2 * i)) & 3 for i in range(count)]
    return list(meta)


def sparse_select(a_values, meta, b):
    """B elements picked by A's 2:4 metadata: value i of group g uses B element 4g + index.

    Returns (a_values, selected B); raises SparseIndexError on equal indices in a group.
    """
    indices = unpack_meta(meta, len(a_values))
    if len(indices) != len(a_values) or len(b) != 2 * len(a_values):
        raise ValueError("sparse operand sizes do not match")
    selected = []
    for i, index in enumerate(indices):
        group = i // 2
        if i % 2 and indices[i - 1] == index:
            raise SparseIndexError(f"group {group} repeats index {index}")
        selected.append(b[4 * group + index])
    return list(a_values), selected


def sparse_dense(a_values, meta):
    """Dense A of a sparse row (zeros at the unnamed positions), for checks."""
    indices = unpack_meta(meta, len(a_values))
    dense = [0] * (2 * len(a_values))
    for i, index in enumerate(indices):
        dense[4 * (i // 2) + index] = a_values[i]
    return dense


# ROUNDING TO FP32
def fp32_round(value):
    """FP32 bits of an exact value (RNE, subnormals kept, overflow to infinity)."""
    if isinstance(value, str):
        return FP32_NAN if value == "nan" else infinity("fp32", 1 if value == "-inf" else 0)
    return round_fraction(value, "fp32")


# EPILOGUE
def fma_fp32(a, b, c):
    """a * b + c on FP32 bits with one rounding (RNE)."""
    terms = Terms()
    _add_product(terms, decode("fp32", a), decode("fp32", b))
    _add_acc(terms, c)

    special = terms.special
    if special == "nan":
        return FP32_NAN
    if special:
        return infinity("fp32", 1 if special == "-inf" else 0)
    if not terms.finite:
        return _zero_result(terms)
    low = min(term[2] for term in terms.finite)
    total = sum((-mant if sign else mant) << (exp - low) for sign, mant, exp, _ in terms.finite)
    if total == 0:
        return 0
    return round_scaled(1 if total < 0 else 0, abs(total), low, "fp32")


def relu(bits):
    """Negative values and -0 become +0; NaN stays the canonical NaN."""
    bits &= MASK32
    if (bits & 0x7F800000) == 0x7F800000 and bits & 0x007FFFFF:
        return FP32_NAN
    return 0 if bits >> 31 else bits


def convert(bits, out_fmt):
    """FP32 bits to an output format with RNE; FP8 saturates, NaN gives the format's NaN."""
    if out_fmt not in OUT_FORMATS:
        raise ValueError(f"unknown output format {out_fmt}")
    value = decode("fp32", bits)
    saturate = out_fmt in FP8_FORMATS
    if value.cls == NAN:
        return canonical_nan(out_fmt)
    if value.cls == INF:
        if saturate:
            return largest(out_fmt, value.sign)
        return infinity(out_fmt, value.sign)
    if value.cls == ZERO:
        return round_scaled(value.sign, 0, 0, out_fmt)
    return round_scaled(value.sign, value.mant, value.exp, out_fmt, saturate=saturate)


def int32_to_fp32(bits):
    """INT32 bits to FP32 bits (RNE)."""
    bits &= MASK32
    value = bits - (1 << 32) if bits >> 31 else bits
    if value == 0:
        return 0
    return round_scaled(1 if value < 0 else 0, abs(value), 0, "fp32")


def abs_max(values):
    """Largest magnitude of FP32 words as FP32 bits, NaN if any word is NaN, +0 when empty."""
    best = 0
    for bits in values:
        bits &= MASK32
        if (bits & 0x7F800000) == 0x7F800000 and bits & 0x007FFFFF:
            return FP32_NAN
        best = max(best, bits & 0x7FFFFFFF)
    return best


def epilogue(acc, scale=None, bias=None, relu_en=False, out_fmt="fp32", int_acc=False):
    """One accumulator word through scale, bias, ReLU and conversion.

    A disabled scale is 1.0 and a disabled bias is -0.0, which leaves every value,
    -0 included, unchanged. Returns (output bits, FP32 value seen by the absolute maximum).
    """
    value = int32_to_fp32(acc) if int_acc else acc & MASK32
    value = fma_fp32(value, 0x3F800000 if scale is None else scale,
                     0x80000000 if bias is None else bias)
    if relu_en:
        value = relu(value)
    return convert(value, out_fmt), value

