import random
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest
import softfloatpy as sf

from model.formats import FORMATS, decode, round_fraction
from model.numerics import abs_max, convert, epilogue, fma_fp32, int32_to_fp32, relu

NAN = 0x7FC00000
SAMPLES = 30000


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF


def fp32_sample(rng):
    """FP32 bits biased toward zeros, subnormals, infinities, NaNs and the ends of the range."""
    kind = rng.random()
    sign = rng.getrandbits(1) << 31
    if kind < 0.05:
        return sign | rng.choice([0, 0x7F800000, 0x7FC00000, 0x7F800001, 0x7F7FFFFF, 0x00800000])
    if kind < 0.15:
        return sign | rng.getrandbits(23)
    if kind < 0.30:
        return sign | (rng.randint(1, 254) << 23) | rng.choice([0, 0x7FFFFF, 0x400000, 0x1000, 0xFFF])
    return rng.getrandbits(32)


# FMA
def test_fma_against_softfloat():
    rng = random.Random(21)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for index in range(SAMPLES):
        a, b = fp32_sample(rng), fp32_sample(rng)
        if index % 3 == 0:
            # C near -(a * b) makes cancellation and exact zeros likely
            c = bits_of(sf.f32_mul(f32(a), f32(b))) ^ 0x80000000
            c ^= rng.choice([0, 1, 2, 0x10])
        else:
            c = fp32_sample(rng)
        expected = bits_of(sf.f32_mul_add(f32(a), f32(b), f32(c)))
        got = fma_fp32(a, b, c)
        if is_nan32(expected):
            assert got == NAN, (hex(a), hex(b), hex(c))
        else:
            assert got == expected, (hex(a), hex(b), hex(c), hex(expected))


def test_fma_zero_signs():
    assert fma_fp32(0x80000000, 0x3F800000, 0x80000000) == 0x80000000
    assert fma_fp32(0x80000000, 0x3F800000, 0x00000000) == 0
    assert fma_fp32(0x3F800000, 0x3F800000, 0xBF800000) == 0
    assert fma_fp32(0x7F800000, 0x00000000, 0x3F800000) == NAN


# CONVERSIONS
@pytest.mark.parametrize("out_fmt,to_soft,nan_code", [
    ("fp16", sf.f32_to_f16, 0x7E00),
    ("bf16", sf.f32_to_bf16, 0x7FC0),
])
def test_convert_16_bit_against_softfloat(out_fmt, to_soft, nan_code):
    rng = random.Random(22)
    for _ in range(SAMPLES):
        bits = fp32_sample(rng)
        expected = bits_of(to_soft(f32(bits)))
        got = convert(bits, out_fmt)
        if is_nan32(bits):
            assert got == nan_code
        else:
            assert got == expected, (hex(bits), hex(expected), hex(got))


@pytest.mark.parametrize("out_fmt,dtype,largest,nan_code", [
    ("e4m3", ml_dtypes.float8_e4m3fn, 448.0, 0x7F),
    ("e5m2", ml_dtypes.float8_e5m2, 57344.0, 0x7E),
])
def test_convert_fp8(out_fmt, dtype, largest, nan_code):
    """In range against ml-dtypes; past the largest value and for infinities, saturation."""
    # softfloat has no FP8 formats, so ml-dtypes is the independent reference here
    rng = random.Random(23)
    for _ in range(SAMPLES):
        bits = fp32_sample(rng) if rng.random() < 0.5 else (
            rng.getrandbits(1) << 31 | rng.randint(100, 145) << 23 | rng.getrandbits(23))
        value = np.array([bits], dtype=np.uint32).view(np.float32)
        got = convert(bits, out_fmt)
        sign = bits >> 31
        if is_nan32(bits):
            assert got == nan_code
        elif abs(float(value[0])) >= largest:
            assert got == (sign << 7) | (0x7E if out_fmt == "e4m3" else 0x7B), hex(bits)
        else:
            with np.errstate(over="ignore", invalid="ignore"):
                reference = value.astype(dtype)
            expected = int(reference.view(np.uint8)[0])
            if np.isnan(float(reference[0])) or np.isinf(float(reference[0])):
                # ml-dtypes overflows where RNE rounds up past the largest value
                expected = (sign << 7) | (0x7E if out_fmt == "e4m3" else 0x7B)
            assert got == expected, (hex(bits), hex(expected), hex(got))


def test_convert_fp8_edges():
    assert convert(0x43E80000, "e4m3") == 0x7E  # 464, a tie that would need the NaN code
    assert convert(0x43F00000, "e4m3") == 0x7E  # 480
    assert convert(0xFF800000, "e4m3") == 0xFE
    assert convert(0x7F800000, "e5m2") == 0x7B
    assert convert(0x47700000, "e5m2") == 0x7B  # 61440 ties toward 65536 and saturates
    assert convert(0x3B000000, "e4m3") == 0x01  # 2^-9, smallest subnormal
    assert convert(0x3A800000, "e4m3") == 0x00  # 2^-10 ties to zero
    assert convert(0xBA800001, "e4m3") == 0x81
    assert convert(0x80000000, "e5m2") == 0x80
    assert convert(0xFFC00000, "fp16") == 0x7E00
    assert convert(0x12345678, "fp32") == 0x12345678
    assert convert(0x7F800001, "fp32") == NAN


def test_int32_to_fp32_against_softfloat():
    rng = random.Random(24)
    values = [0, 1, -1, 2**31 - 1, -2**31, 2**24 + 1, 2**24 + 3, -(2**25 + 2)]
    values += [rng.randint(-2**31, 2**31 - 1) for _ in range(SAMPLES)]
    values += [rng.choice([-1, 1]) * rng.getrandbits(rng.randint(1, 31)) for _ in range(SAMPLES)]
    for value in values:
        expected = bits_of(sf.i32_to_f32(sf.Int32.from_int(value)))
        assert int32_to_fp32(value & 0xFFFFFFFF) == expected, value


# RELU AND ABSOLUTE MAXIMUM
def test_relu():
    assert relu(0x3F800000) == 0x3F800000
    assert relu(0xBF800000) == 0
    assert relu(0x80000000) == 0
    assert relu(0xFF800000) == 0
    assert relu(0x7F800000) == 0x7F800000
    assert relu(0xFFC00001) == NAN


def test_abs_max():
    assert abs_max([]) == 0
    assert abs_max([0x80000000]) == 0
    assert abs_max([0x3F800000, 0xC0000000, 0x00000001]) == 0x40000000
    assert abs_max([0xFF800000, 0x3F800000]) == 0x7F800000
    assert abs_max([0x3F800000, 0x7FC00000, 0xFF800000]) == NAN
    rng = random.Random(25)
    for _ in range(200):
        words = [rng.getrandbits(32) & 0xFF7FFFFF for _ in range(64)]
        largest = max(abs(float(decode("fp32", w).value())) for w in words)
        assert float(decode("fp32", abs_max(words)).value()) == largest


# EPILOGUE CHAIN
def test_disabled_scale_and_bias_pass_every_value():
    rng = random.Random(26)
    for _ in range(5000):
        bits = fp32_sample(rng)
        out, seen = epilogue(bits)
        assert out == (NAN if is_nan32(bits) else bits)
        assert seen == out


def test_epilogue_chain():
    # 3 * 2 - 7 = -1, ReLU gives +0, and the absolute maximum sees +0
    assert epilogue(0x40400000, 0x40000000, 0xC0E00000, relu_en=True, out_fmt="fp16") == (0, 0)
    assert epilogue(0x40400000, 0x40000000, 0xC0E00000, out_fmt="bf16") == (0xBF80, 0xBF800000)
    assert epilogue(0xFFFFFFFF, out_fmt="fp32", int_acc=True) == (0xBF800000, 0xBF800000)
    assert epilogue(0x7FFFFFFF, 0x47000000, None, out_fmt="e4m3", int_acc=True)[0] == 0x7E


# SOFTFLOAT REFERENCES
FP8_LIMITS = {"e4m3": (3, -6, 0x7E, 0x7F, ml_dtypes.float8_e4m3fn),
              "e5m2": (2, -14, 0x7B, 0x7E, ml_dtypes.float8_e5m2)}
SOFT_16 = {"fp16": (sf.f32_to_f16, 0x7E00), "bf16": (sf.f32_to_bf16, 0x7FC0)}


def soft_fp8(bits, out_fmt):
    """FP32 to FP8 with the rounding done by softfloat.

    Adding 2^(q+23) with the value's sign leaves a sum whose FP32 ulp is 2^q, the FP8
    quantum of the value's binade, so softfloat's addition rounds the value to FP8
    precision with RNE and the subtraction is exact.
    """
    frac_bits, emin, largest, nan_code, dtype = FP8_LIMITS[out_fmt]
    sign = bits >> 31
    if is_nan32(bits):
        return nan_code
    if (bits & 0x7FFFFFFF) == 0x7F800000:
        return (sign << 7) | largest
    if not bits & 0x7FFFFFFF:
        return sign << 7
    value = decode("fp32", bits).value()
    lead = abs(value).numerator.bit_length() - abs(value).denominator.bit_length()
    if abs(value) < Fraction(2) ** lead:
        lead -= 1
    quantum = max(lead, emin) - frac_bits
    if quantum + 23 > 127:
        return (sign << 7) | largest
    offset = (sign << 31) | ((quantum + 23 + 127) << 23)
    rounded = sf.f32_sub(sf.f32_add(f32(bits), f32(offset)), f32(offset))
    rounded_bits = bits_of(rounded)
    magnitude = np.array([rounded_bits & 0x7FFFFFFF], dtype=np.uint32).view(np.float32)[0]
    if float(magnitude) > float(np.array(largest, np.uint8).view(dtype)):
        return (sign << 7) | largest
    return (sign << 7) | int(magnitude.astype(dtype).view(np.uint8))


def soft_convert(bits, out_fmt):
    if out_fmt == "fp32":
        return NAN if is_nan32(bits) else bits
    if out_fmt in SOFT_16:
        to_soft, nan_code = SOFT_16[out_fmt]
        return nan_code if is_nan32(bits) else bits_of(to_soft(f32(bits)))
    return soft_fp8(bits, out_fmt)


def fp32_of(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


OUT_FORMATS = ["fp32", "fp16", "bf16", "e4m3", "e5m2"]
# smallest subnormal exponent and fraction bits of each output format
SUBNORMAL = {"fp32": (-149, 23), "fp16": (-24, 10), "bf16": (-133, 7), "e4m3": (-9, 3),
             "e5m2": (-16, 2)}


def subnormal_probes(out_fmt):
    """FP32 values over an output format's subnormal range: every subnormal, the midpoints
    between neighbours (ties), their neighbours one FP32 ulp away, and the edges at zero
    and at the smallest normal."""
    low, frac_bits = SUBNORMAL[out_fmt]
    step = Fraction(2) ** low
    values = []
    top = (1 << frac_bits) + 2
    counts = range(top) if top < 300 else [*range(40), *range(top - 40, top)]
    for count in counts:
        for offset in (Fraction(0), step / 2, step / 4, 3 * step / 4):
            values.append(count * step + offset)
    probes = set()
    for value in values:
        if value == 0 or value < Fraction(2) ** -149:
            continue
        bits = round_fraction(value, "fp32")
        for neighbour in (bits - 1, bits, bits + 1):
            if 0 < neighbour < 0x7F800000:
                probes.add(neighbour)
                probes.add(neighbour | 0x80000000)
    return sorted(probes)


@pytest.mark.parametrize("out_fmt", OUT_FORMATS)
def test_convert_against_softfloat(out_fmt):
    rng = random.Random(30 + OUT_FORMATS.index(out_fmt))
    for _ in range(SAMPLES):
        bits = fp32_sample(rng)
        assert convert(bits, out_fmt) == soft_convert(bits, out_fmt), hex(bits)


@pytest.mark.parametrize("out_fmt", OUT_FORMATS)
def test_convert_subnormal_range(out_fmt):
    probes = subnormal_probes(out_fmt)
    assert len(probes) > 40
    for bits in probes:
        assert convert(bits, out_fmt) == soft_convert(bits, out_fmt), hex(bits)


@pytest.mark.parametrize("out_fmt", ["fp16", "bf16", "e4m3", "e5m2"])
def test_convert_ties_to_even(out_fmt):
    """Exact midpoints between neighbouring output values round to the even code."""
    rng = random.Random(40)
    info = FORMATS[out_fmt]
    checked = 0
    for _ in range(3000):
        code = rng.randrange(1, info.max_code)
        low, high = decode(out_fmt, code).value(), decode(out_fmt, code + 1).value()
        middle = (low + high) / 2
        bits = round_fraction(middle, "fp32")
        if decode("fp32", bits).value() != middle:
            continue
        want = code if code % 2 == 0 else code + 1
        assert convert(bits, out_fmt) == want, (out_fmt, hex(code))
        assert convert(bits | 0x80000000, out_fmt) == want | (1 << (info.bits - 1))
        assert soft_convert(bits, out_fmt) == want
        checked += 1
    assert checked > 1000


def test_convert_overflow_and_specials():
    # FP16: 65520 is the tie between 65504 and the first value past it, which is infinity
    assert convert(fp32_of(65520.0), "fp16") == 0x7C00
    assert convert(fp32_of(65519.0), "fp16") == 0x7BFF
    assert convert(0x7F7FFFFF, "bf16") == 0x7F80
    assert convert(0xFF7F7FFF, "bf16") == 0xFF7F
    assert convert(0xFF800000, "fp16") == 0xFC00
    assert convert(0x7F800000, "bf16") == 0x7F80
    assert convert(0xFF800000, "fp32") == 0xFF800000
    # FP8 saturates at the largest finite value, infinity included
    assert convert(fp32_of(463.9), "e4m3") == 0x7E
    assert convert(fp32_of(1e30), "e4m3") == 0x7E
    assert convert(fp32_of(-1e30), "e5m2") == 0xFB
    assert convert(fp32_of(61439.0), "e5m2") == 0x7B
    assert convert(0xFF800000, "e5m2") == 0xFB
    for nan in (0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFFFFFFF):
        assert [convert(nan, fmt) for fmt in OUT_FORMATS] == [NAN, 0x7E00, 0x7FC0, 0x7F, 0x7E]


# FMA ROUNDING
def exact_fma(a, b, c):
    """a * b + c of finite FP32 bits computed in fractions and rounded once."""
    value = decode("fp32", a).value() * decode("fp32", b).value() + decode("fp32", c).value()
    if value == 0:
        product_sign = (a ^ b) >> 31
        return 0x80000000 if product_sign and c >> 31 else 0
    return round_fraction(value, "fp32")


def test_fma_single_rounding_against_fractions():
    rng = random.Random(27)
    double_rounding_seen = 0
    for index in range(SAMPLES):
        a, b = fp32_sample(rng), fp32_sample(rng)
        if index % 2:
            # C close to -(a * b) leaves a result far below the product's ulp
            c = bits_of(sf.f32_mul(f32(a), f32(b))) ^ 0x80000000 ^ rng.choice([0, 1, 3])
        else:
            c = fp32_sample(rng)
        if any((x & 0x7F800000) == 0x7F800000 for x in (a, b, c)):
            continue
        want = exact_fma(a, b, c)
        assert fma_fp32(a, b, c) == want, (hex(a), hex(b), hex(c))
        twice = bits_of(sf.f32_add(sf.f32_mul(f32(a), f32(b)), f32(c)))
        double_rounding_seen += (twice & 0x7FFFFFFF) != (want & 0x7FFFFFFF)
    assert double_rounding_seen > 100


def test_fma_single_rounding_directed():
    # (1 + 2^-12)^2 - 1 = 2^-11 + 2^-24: a separate product rounding would lose 2^-24
    one_plus = fp32_of(1 + 2.0**-12)
    assert fma_fp32(one_plus, one_plus, 0xBF800000) == fp32_of(2.0**-11 + 2.0**-24)
    # a product below the smallest subnormal still lifts a tie in the sum
    assert fma_fp32(0x00000001, 0x3F000001, 0x80000000) == 1
    assert fma_fp32(0x00000001, 0x3F000000, 0x00000000) == 0
    assert fma_fp32(0x7F7FFFFF, 0x40000000, 0xFF7FFFFF) == 0x7F7FFFFF
    assert fma_fp32(0x7F7FFFFF, 0x3F800001, 0x00000000) == 0x7F800000


# WHOLE CHAIN
def soft_epilogue(acc, scale, bias, relu_en, out_fmt, int_acc):
    value = bits_of(sf.i32_to_f32(sf.Int32.from_int(acc - (1 << 32) if acc >> 31 else acc))) \
        if int_acc else acc
    scale = 0x3F800000 if scale is None else scale
    bias = 0x80000000 if bias is None else bias
    value = bits_of(sf.f32_mul_add(f32(value), f32(scale), f32(bias)))
    if is_nan32(value):
        value = NAN
    elif relu_en and value >> 31:
        value = 0
    return soft_convert(value, out_fmt), value


def test_epilogue_chain_against_softfloat():
    rng = random.Random(28)
    for index in range(SAMPLES):
        int_acc = index % 4 == 0
        acc = rng.getrandbits(32) if int_acc else fp32_sample(rng)
        scale = None if index % 5 == 1 else fp32_sample(rng)
        bias = None if index % 7 == 2 else fp32_sample(rng)
        relu_en = bool(index & 8)
        out_fmt = OUT_FORMATS[index % len(OUT_FORMATS)]
        want = soft_epilogue(acc, scale, bias, relu_en, out_fmt, int_acc)
        got = epilogue(acc, scale, bias, relu_en, out_fmt, int_acc)
        assert got == want, (hex(acc), scale, bias, relu_en, out_fmt, int_acc)
