"""Element formats of the engine: decode to exact integers and round back to bits."""

from dataclasses import dataclass, field
from fractions import Fraction

import ml_dtypes
import numpy as np

# CLASSES
ZERO = "zero"
FINITE = "finite"
INF = "inf"
NAN = "nan"


@dataclass(frozen=True)
class Format:
    name: str
    bits: int
    exp_bits: int
    frac_bits: int
    bias: int
    ieee_specials: bool  # all-ones exponent is infinity or NaN
    nan_code: int | None  # canonical NaN without its sign, None if the format has no NaN
    max_code: int  # largest finite magnitude

    @property
    def emin(self):
        return 1 - self.bias


def _ieee(name, exp_bits, frac_bits):
    bits = 1 + exp_bits + frac_bits
    exp_all = (1 << exp_bits) - 1
    return Format(
        name=name,
        bits=bits,
        exp_bits=exp_bits,
        frac_bits=frac_bits,
        bias=(1 << (exp_bits - 1)) - 1,
        ieee_specials=True,
        nan_code=(exp_all << frac_bits) | (1 << (frac_bits - 1)),
        max_code=((exp_all - 1) << frac_bits) | ((1 << frac_bits) - 1),
    )


FP32 = _ieee("fp32", 8, 23)
FP16 = _ieee("fp16", 5, 10)
BF16 = _ieee("bf16", 8, 7)
E5M2 = _ieee("e5m2", 5, 2)
# E4M3 spends only S.1111.111 on NaN, so S.1111.110 (448) is its largest value.
E4M3 = Format("e4m3", 8, 4, 3, 7, False, 0x7F, 0x7E)
FP4 = Format("fp4", 4, 2, 1, 1, False, None, 0x7)
# TF32 travels as FP32 bits whose low 13 fraction bits are zero.
TF32 = Format("tf32", 32, 8, 10, 127, True, 0x7FC00000, 0x7F7FE000)

FORMATS = {f.name: f for f in (FP32, FP16, BF16, E5M2, E4M3, FP4, TF32)}

FP32_NAN = 0x7FC00000
FP32_POS_INF = 0x7F800000
FP32_NEG_INF = 0xFF800000


@dataclass(frozen=True)
class Decoded:
    """Value (-1)^sign * mant * 2^exp for finite values, mant >= 0."""
    cls: str
    sign: int
    mant: int = 0
    exp: int = 0

    @property
    def is_zero(self):
        return self.cls == ZERO

    @property
    def is_finite(self):
        return self.cls in (ZERO, FINITE)

    norm_exp: int = field(init=False, compare=False)  # exponent of the leading one

    def __post_init__(self):
        object.__setattr__(self, "norm_exp", self.exp + self.mant.bit_length() - 1)

    def value(self):
        if not self.is_finite:
            raise ValueError(f"{self.cls} has no finite value")
        magnitude = Fraction(self.mant) * Fraction(2) ** self.exp
        return -magnitude if self.sign else magnitude


# FIELD DECODE
def decode_fields(fmt, code):
    """Decode by the bit fields alone (FP32, TF32 and the reference for the tables)."""
    fmt = FORMATS[fmt] if isinstance(fmt, str) else fmt
    width = 32 if fmt is TF32 else fmt.bits
    code &= (1 << width) - 1
    sign = code >> (width - 1)
    frac_bits = 23 if fmt is TF32 else fmt.frac_bits
    exp_field = (code >> frac_bits) & ((1 << fmt.exp_bits) - 1)
    frac = code & ((1 << frac_bits) - 1)
    exp_all = (1 << fmt.exp_bits) - 1

    if fmt.ieee_specials and exp_field == exp_all:
        return Decoded(NAN if frac else INF, sign)
    if fmt is E4M3 and exp_field == exp_all and frac == (1 << frac_bits) - 1:
        return Decoded(NAN, sign)
    if exp_field == 0 and frac == 0:
        return Decoded(ZERO, sign)

    if exp_field == 0:
        return Decoded(FINITE, sign, frac, fmt.emin - frac_bits)
    return Decoded(FINITE, sign, (1 << frac_bits) | frac, exp_field - fmt.bias - frac_bits)


# TABLE DECODE
_ML_TYPES = {
    "fp16": np.float16,
    "bf16": ml_dtypes.bfloat16,
    "e4m3": ml_dtypes.float8_e4m3fn,
    "e5m2": ml_dtypes.float8_e5m2,
    "fp4": ml_dtypes.float4_e2m1fn,
}
_TABLES = {}


def _from_float(value, sign):
    if np.isnan(value):
        return Decoded(NAN, sign)
    if np.isinf(value):
        return Decoded(INF, sign)
    if value == 0.0:
        return Decoded(ZERO, sign)
    numerator, denominator = abs(float(value)).as_integer_ratio()
    shift = denominator.bit_length() - 1
    return Decoded(FINITE, sign, numerator, -shift)


def decode_table(fmt):
    """Decoded value of every code of a narrow format, through ml-dtypes."""
    if fmt not in _TABLES:
        fmt_info = FORMATS[fmt]
        codes = np.arange(1 << fmt_info.bits, dtype=np.uint16 if fmt_info.bits == 16 else np.uint8)
        # ml-dtypes keeps a 4-bit value in the low nibble of a byte
        with np.errstate(invalid="ignore"):
            values = codes.view(_ML_TYPES[fmt]).astype(np.float64)
        sign_bit = fmt_info.bits - 1
        _TABLES[fmt] = [_from_float(values[c], (c >> sign_bit) & 1) for c in range(len(codes))]
    return _TABLES[fmt]


def decode(fmt, code):
    """Decode a bit pattern of any element format (TF32 as FP32 bits, already rounded)."""
    if fmt in ("fp32", "tf32"):
        return decode_fields(fmt, code)
    if fmt == "int8":
        code &= 0xFF
        return code - 256 if code & 0x80 else code
    return decode_table(fmt)[code & ((1 << FORMATS[fmt].bits) - 1)]


def decode_e8m0(code):
    """Exponent of an E8M0 scale byte, or None for the NaN code 0xFF."""
    code &= 0xFF
    return None if code == 0xFF else code - 127


def to_float(fmt, code):
    """Python float of a code (NaN and infinities included), for printing and NumPy checks."""
    d = decode(fmt, code)
    if fmt == "int8":
        return float(d)
    if d.cls == NAN:
        return float("nan")
    if d.cls == INF:
        return float("-inf") if d.sign else float("inf")
    if d.cls == ZERO:
        return -0.0 if d.sign else 0.0
    return float(d.value())


# ROUNDING
def round_scaled(sign, mant, exp, fmt, saturate=False):
    """Round (-1)^sign * mant * 2^exp (mant >= 0) to fmt with round to nearest even.

    Overflow gives infinity, or the largest finite value when saturate is set or
    the format has no infinity. Subnormal results are kept.
    """
    fmt = FORMATS[fmt] if isinstance(fmt, str) else fmt
    width = 32 if fmt is TF32 else fmt.bits
    sign_bit = sign << (width - 1)
    if mant == 0:
        return sign_bit

    # quantum of the result's binade, never below the subnormal step
    lead = exp + mant.bit_length() - 1
    quantum = max(lead, fmt.emin) - fmt.frac_bits
    shift = quantum - exp
    if shift <= 0:
        rounded = mant << -shift
    else:
        rounded = mant >> shift
        remainder = mant - (rounded << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and rounded & 1):
            rounded += 1

    # pack; adding the significand with its leading one carries a rounding
    # overflow into the exponent field and leaves subnormals as they are
    field = ((quantum + fmt.frac_bits + fmt.bias - 1) << fmt.frac_bits) + rounded

    if fmt is TF32:
        field <<= 13
    max_code = fmt.max_code
    if field > max_code:
        if saturate or not fmt.ieee_specials:
            field = max_code
        else:
            field = ((1 << fmt.exp_bits) - 1) << (23 if fmt is TF32 else fmt.frac_bits)
    return sign_bit | field


def round_fraction(value, fmt, saturate=False):
    """Round an exact rational to fmt (round to nearest even)."""
    value = Fraction(value)
    sign = 1 if value < 0 else 0
    magnitude = -value if sign else value
    if magnitude == 0:
        return 0
    fmt_info = FORMATS[fmt] if isinstance(fmt, str) else fmt

    # scale so that the integer part carries two bits more than the result needs
    numerator, denominator = magnitude.numerator, magnitude.denominator
    lead = numerator.bit_length() - denominator.bit_length()
    if (numerator << max(0, -lead)) < (denominator << max(0, lead)):
        lead -= 1
    quantum = max(lead, fmt_info.emin) - fmt_info.frac_bits - 2
    if quantum >= 0:
        whole, remainder = divmod(numerator, denominator << quantum)
    else:
        whole, remainder = divmod(numerator << -quantum, denominator)
    sticky = 1 if remainder else 0
    return round_scaled(sign, (whole << 1) | sticky, quantum - 1, fmt_info, saturate)


def canonical_nan(fmt):
    fmt_info = FORMATS[fmt]
    return fmt_info.nan_code


def infinity(fmt, sign):
    fmt_info = FORMATS[fmt]
    width = 32 if fmt_info is TF32 else fmt_info.bits
    return (sign << (width - 1)) | (((1 << fmt_info.exp_bits) - 1) << (
        23 if fmt_info is TF32 else fmt_info.frac_bits))


def largest(fmt, sign):
    """Largest finite value of fmt with the given sign."""
    fmt_info = FORMATS[fmt]
    width = 32 if fmt_info is TF32 else fmt_info.bits
    return (sign << (width - 1)) | fmt_info.max_code


def fp32_bits(value):
    """FP32 bits of a Python float that FP32 holds exactly."""
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def fp16_bits(value):
    return int(np.array(value, dtype=np.float16).view(np.uint16))


def bf16_bits(value):
    return int(np.array(value, dtype=ml_dtypes.bfloat16).view(np.uint16))
