import random

import ml_dtypes
import numpy as np
import pytest
import softfloatpy as sf

from model.formats import decode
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
