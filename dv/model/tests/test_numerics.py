import random
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from model import formats
from model.formats import bf16_bits, decode, decode_fields, fp16_bits, fp32_bits
from model.numerics import (
    FLOAT_FORMATS, PRODUCTS, SCALE_BLOCK, WINDOW_BITS, SparseIndexError, collect_terms,
    error_bound, evaluate,
    exact_rounded, exact_step, fp32_round, fp32_value, fused_step, sparse_dense, sparse_select,
    step_emax, tf32_round)
from model.stimulus import pack, random_step

NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
ONE = 0x3F800000

E4M3_NAN = 0x7F
E5M2_INF = 0x7C
FP4_ONE = 0x2


def zeros(fmt):
    return [0] * PRODUCTS[fmt]


def step(fmt, pairs, c=0, a_scales=None, b_scales=None, b_fmt=None):
    """Step of fmt whose first products are the given (a, b) codes, the rest zero."""
    a, b = zeros(fmt), zeros(fmt)
    for index, (x, y) in enumerate(pairs):
        a[index], b[index] = x, y
    return fused_step(fmt, b_fmt or fmt, a, b, c, a_scales, b_scales)


# FORMAT DECODE
@pytest.mark.parametrize("fmt", ["fp16", "bf16", "e4m3", "e5m2", "fp4"])
def test_decode_table_matches_fields(fmt):
    width = formats.FORMATS[fmt].bits
    for code in range(1 << width):
        table, fields = formats.decode_table(fmt)[code], decode_fields(fmt, code)
        assert (table.cls, table.sign) == (fields.cls, fields.sign), hex(code)
        if table.cls == formats.FINITE:
            assert table.value() == fields.value(), hex(code)
            assert table.norm_exp == fields.norm_exp, hex(code)


def test_decode_special_codes():
    assert decode("e4m3", 0x7F).cls == formats.NAN
    assert decode("e4m3", 0xFF).cls == formats.NAN
    assert decode("e4m3", 0x7E).value() == 448
    assert decode("e4m3", 0x01).value() == Fraction(1, 512)
    assert decode("e5m2", 0x7C).cls == formats.INF
    assert decode("e5m2", 0x7D).cls == formats.NAN
    assert decode("e5m2", 0x7B).value() == 57344
    assert [decode("fp4", code).value() for code in range(8)] == [
        0, Fraction(1, 2), 1, Fraction(3, 2), 2, 3, 4, 6]
    assert decode("fp4", 0x8).cls == formats.ZERO and decode("fp4", 0x8).sign == 1
    assert decode("fp16", 0x0001).value() == Fraction(1, 2**24)
    assert decode("int8", 0x80) == -128
    assert formats.decode_e8m0(0xFF) is None
    assert formats.decode_e8m0(0) == -127


@pytest.mark.parametrize("fmt", ["fp16", "bf16", "e4m3", "e5m2", "fp4"])
def test_round_trip_every_code(fmt):
    info = formats.FORMATS[fmt]
    for code in range(1 << info.bits):
        d = decode(fmt, code)
        if d.cls == formats.FINITE:
            assert formats.round_scaled(d.sign, d.mant, d.exp, fmt) == code, hex(code)


def test_fp32_round_against_numpy():
    rng = random.Random(11)
    for _ in range(20000):
        value = rng.choice([rng.uniform(-1, 1), rng.gauss(0, 1e30)]) * 2.0 ** rng.randint(-160, 130)
        with np.errstate(over="ignore"):
            expected = int(np.array([value], dtype=np.float64).astype(np.float32).view(np.uint32)[0])
        assert fp32_round(Fraction(value)) == expected, value


def test_fp32_round_ties_and_limits():
    one = Fraction(1)
    assert fp32_round(one + Fraction(1, 2**24)) == ONE
    assert fp32_round(one + Fraction(3, 2**24)) == ONE + 2
    assert fp32_round(Fraction(1, 2**150)) == 0
    assert fp32_round(Fraction(3, 2**151)) == 1
    assert fp32_round(-Fraction(1, 2**149)) == 0x80000001
    assert fp32_round(Fraction(2**128 - 2**103)) == POS_INF
    assert fp32_round(Fraction(2**128 - 2**104 - 1)) == 0x7F7FFFFF
    assert fp32_round("nan") == NAN and fp32_round("-inf") == NEG_INF


def test_tf32_round():
    assert tf32_round(0x3F801000) == 0x3F800000  # tie to even
    assert tf32_round(0x3F803000) == 0x3F804000
    assert tf32_round(0x3F801001) == 0x3F802000
    assert tf32_round(0x7F7FF000) == POS_INF
    assert tf32_round(0xFF7FFFFF) == NEG_INF
    assert tf32_round(0x7FC00001) == 0x7FC00001
    assert tf32_round(0x00001000) == 0
    assert tf32_round(0x00003000) == 0x00004000
    rng = random.Random(12)
    for _ in range(20000):
        bits = rng.getrandbits(32)
        if (bits & 0x7F800000) == 0x7F800000:
            continue
        expected = formats.round_fraction(fp32_value(bits), "tf32")
        assert tf32_round(bits) == expected, hex(bits)


# WORKED EXAMPLES
def test_subnormal_products_normalized_exponent():
    tiny = 0x0001  # 2^-24
    a, b = zeros("fp16"), zeros("fp16")
    a[0], b[0] = tiny, tiny
    a[1], b[1] = tiny | 0x8000, tiny
    c = fp32_bits(2.0**-80)
    assert step_emax("fp16", "fp16", a, b, c) == -48
    assert fused_step("fp16", "fp16", a, b, c) == 0x17800000
    assert exact_step("fp16", "fp16", a, b, c) == Fraction(1, 2**80)


def test_normal_product_exponent_ignores_carry():
    a, b = zeros("fp16"), zeros("fp16")
    a[0], b[0] = fp16_bits(1.5), fp16_bits(1.5)
    a[1], b[1] = fp16_bits(2.0**-12), fp16_bits(2.0**-11)
    c = fp32_bits(2.0**-48)
    assert step_emax("fp16", "fp16", a, b, c) == 0
    # 2.25 + 2^-23 is a tie that C = 2^-48 breaks upward, so C must stay in the window
    assert fused_step("fp16", "fp16", a, b, c) == 0x40100001
    assert fused_step("fp16", "fp16", a, b, 0) == 0x40100000


def test_fp4_masking_matches_per_product_alignment():
    a, b = zeros("fp4"), zeros("fp4")
    a[0] = b[0] = FP4_ONE
    for index in range(SCALE_BLOCK, 2 * SCALE_BLOCK):
        a[index] = b[index] = FP4_ONE
    scales_a, scales_b = [127 - 4, 127 - 29], [127, 127]
    c = 0x49800000  # 2^20
    assert step_emax("fp4", "fp4", a, b, c, scales_a, scales_b) == 20
    assert fused_step("fp4", "fp4", a, b, c, scales_a, scales_b) == 0x49800000
    # exact block sums would have kept 32 * 2^-29 and rounded up
    assert exact_rounded("fp4", "fp4", a, b, c, scales_a, scales_b) == 0x49800001


def test_term_below_window_is_dropped():
    # C = 1, a tie at 2^-24 and a product at 2^-60 below the window
    pairs = [(bf16_bits(2.0**-12), bf16_bits(2.0**-12)), (bf16_bits(2.0**-30), bf16_bits(2.0**-30))]
    assert step("bf16", pairs, ONE) == ONE
    a, b = zeros("bf16"), zeros("bf16")
    for index, (x, y) in enumerate(pairs):
        a[index], b[index] = x, y
    assert exact_rounded("bf16", "bf16", a, b, ONE) == ONE + 1
    error = fp32_value(ONE + 1) - fp32_value(ONE)
    assert Fraction(1, 2**24) < error
    result_error = abs(fp32_value(ONE) - exact_step("bf16", "bf16", a, b, ONE))
    assert result_error <= error_bound("bf16", "bf16", a, b, ONE)


def test_truncation_toward_zero_is_sign_symmetric():
    # -1 + 2^-60: the small term truncates to zero, never to -2^-48
    pairs = [(bf16_bits(2.0**-30), bf16_bits(2.0**-30))]
    assert step("bf16", pairs, 0xBF800000) == 0xBF800000
    pairs = [(bf16_bits(-(2.0**-30)), bf16_bits(2.0**-30))]
    assert step("bf16", pairs, ONE) == ONE


def test_round_to_nearest_even_ties():
    half_ulp = (fp16_bits(2.0**-12), fp16_bits(2.0**-12))
    assert step("fp16", [half_ulp], ONE) == ONE
    assert step("fp16", [half_ulp], ONE + 1) == ONE + 2
    assert step("fp16", [half_ulp, (fp16_bits(2.0**-14), fp16_bits(2.0**-14))], ONE) == ONE + 1


# SPECIALS
@pytest.mark.parametrize("fmt", FLOAT_FORMATS)
def test_nan_accumulator(fmt):
    assert fused_step(fmt, fmt, zeros(fmt), zeros(fmt), 0xFFC12345) == NAN


def test_nan_inputs():
    assert step("fp16", [(0x7E00, 0x3C00)]) == NAN
    assert step("fp16", [(0x0000, 0xFC01)]) == NAN
    assert step("bf16", [(0x7F81, 0x3F80)], POS_INF) == NAN
    assert step("tf32", [(0x7FC00000, ONE)]) == NAN
    assert step("e4m3", [(E4M3_NAN, 0x38)]) == NAN
    assert step("e4m3", [(0xFF, 0x00)]) == NAN
    assert step("e5m2", [(0x7F, 0x3C)]) == NAN


def test_inf_times_zero_and_opposite_infinities():
    assert step("fp16", [(0x7C00, 0x0000)]) == NAN
    assert step("fp16", [(0x8000, 0xFC00)], ONE) == NAN
    assert step("fp16", [(0x7C00, 0x3C00), (0xFC00, 0x3C00)]) == NAN
    assert step("fp16", [(0x7C00, 0x3C00)], NEG_INF) == NAN
    assert step("bf16", [(0x7F80, 0xBF80), (0x7F80, 0xBF80)], NEG_INF) == NEG_INF


def test_infinity_with_finite_terms():
    assert step("fp16", [(0x7C00, 0x3C00), (0x7BFF, 0x7BFF)], 0xFF7FFFFF) == POS_INF
    assert step("fp16", [(0x7C00, 0xBC00), (0x3C00, 0x3C00)], ONE) == NEG_INF
    assert step("fp16", [(0x3C00, 0x3C00)], POS_INF) == POS_INF
    assert step("e5m2", [(E5M2_INF, 0x3C)]) == POS_INF
    assert step("tf32", [(0x7F7FF000, 0x40000000)]) == POS_INF


def test_mixed_fp8_specials():
    # E4M3 has no infinity, so E5M2 infinity times E4M3 zero is the only invalid product
    assert fused_step("e4m3", "e5m2", [0x00] + [0] * 31, [E5M2_INF] + [0] * 31, 0) == NAN
    assert fused_step("e4m3", "e5m2", [0x7E] + [0] * 31, [E5M2_INF] + [0] * 31, 0) == POS_INF
    assert fused_step("e5m2", "e4m3", [E5M2_INF] + [0] * 31, [0xFE] + [0] * 31, 0) == NEG_INF
    assert fused_step("e4m3", "e5m2", [E4M3_NAN] + [0] * 31, [E5M2_INF] + [0] * 31, 0) == NAN
    assert fused_step("e4m3", "e5m2", [0x7E] + [0] * 31, [0x7B] + [0] * 31, 0) == fp32_bits(448.0 * 57344)


def test_nan_scale():
    a, b = zeros("fp4"), zeros("fp4")
    assert fused_step("fp4", "fp4", a, b, ONE, [127, 0xFF], [127, 127]) == NAN
    assert fused_step("fp4", "fp4", a, b, ONE, [127, 127], [0xFF, 127]) == NAN


def test_overflow_to_infinity():
    big = (0x7BFF, 0x7BFF)  # 65504^2
    # the largest FP32 value plus half its ulp is a tie that rounds up to infinity
    assert step("bf16", [(bf16_bits(2.0**52), bf16_bits(2.0**51))], 0x7F7FFFFF) == POS_INF
    assert step("bf16", [(bf16_bits(2.0**52), bf16_bits(-(2.0**51)))], 0xFF7FFFFF) == NEG_INF
    assert step("bf16", [(bf16_bits(2.0**52), bf16_bits(2.0**50))], 0x7F7FFFFF) == 0x7F7FFFFF
    assert step("bf16", [(0x7F7F, 0x7F7F)]) == POS_INF
    assert step("bf16", [(0xFF7F, 0x7F7F)]) == NEG_INF
    assert step("fp16", [big] * 16) == fp32_bits(16.0 * 65504 * 65504)


def test_subnormal_results():
    assert step("bf16", [(0x0080, 0x0080)]) == 0  # 2^-252 rounds to zero
    assert step("bf16", [(bf16_bits(2.0**-75), bf16_bits(2.0**-74))]) == 1
    assert step("bf16", [(bf16_bits(2.0**-75), bf16_bits(2.0**-75))]) == 0  # tie to even zero
    assert step("bf16", [(bf16_bits(2.0**-75), bf16_bits(-(2.0**-75)))], 0x80000001) == 0x80000002
    assert step("bf16", [(bf16_bits(1.5 * 2.0**-75), bf16_bits(2.0**-74))]) == 2
    assert step("fp16", [], 0x00000003) == 0x00000003


# ZEROS
def test_zero_signs():
    neg = [(0x8000, 0x0000)] * 16
    assert step("fp16", neg, 0x80000000) == 0x80000000
    assert step("fp16", neg, 0x00000000) == 0x00000000  # C = zero flag is +0
    assert step("fp16", [(0x8000, 0x8000)] * 16, 0x80000000) == 0
    assert step("fp16", [(0x0000, 0x8000)] * 15 + [(0x8000, 0x8000)], 0x80000000) == 0
    assert step("fp16", [(0x3C00, 0x3C00)], 0xBF800000) == 0
    assert step("fp16", [(0x3C00, 0x3C00), (0xBC00, 0x3C00)], 0x80000000) == 0
    assert step("fp16", [(0x0001, 0x0001), (0x8001, 0x0001)], 0x80000000) == 0
    assert step("fp4", [(0x8, 0x0)] * 64, 0x80000000, [127, 127], [127, 127]) == 0x80000000


# INT8
def test_int8_wraps():
    assert step("int8", [(0x80, 0x80)] * 32, 0x7FFFFFFF) == (0x7FFFFFFF + 32 * 16384) & 0xFFFFFFFF
    assert step("int8", [(0x80, 0x7F)] * 32, 0x80000000) == (0x80000000 - 32 * 128 * 127) & 0xFFFFFFFF
    rng = random.Random(13)
    for _ in range(2000):
        a, b, c, _, _ = random_step(rng, "int8")
        a_int = np.array(a, dtype=np.uint8).view(np.int8).astype(np.int64)
        b_int = np.array(b, dtype=np.uint8).view(np.int8).astype(np.int64)
        c_int = c - (1 << 32) if c >> 31 else c
        expected = int(a_int @ b_int + c_int) & 0xFFFFFFFF
        assert fused_step("int8", "int8", a, b, c) == expected


# SPARSITY
def test_sparse_select():
    b = list(range(100, 132))
    values = list(range(16))
    meta = [0, 2, 1, 3, 3, 0, 0, 1] * 2
    _, chosen = sparse_select(values, meta, b)
    assert chosen[:4] == [100, 102, 105, 107]
    packed = sum(index << (2 * i) for i, index in enumerate(meta))
    assert sparse_select(values, packed, b)[1] == chosen
    dense = sparse_dense(values, meta)
    assert [dense[4 * (i // 2) + meta[i]] for i in range(16)] == values
    with pytest.raises(SparseIndexError):
        sparse_select(values, [1, 1] + meta[2:], b)


def test_sparse_step_equals_dense_step():
    rng = random.Random(14)
    for _ in range(200):
        a, b, c, _, _ = random_step(rng, "fp16")
        b_full = b + [rng.getrandbits(16) & 0x7BFF for _ in range(16)]
        meta = []
        for _ in range(8):
            meta += sorted(rng.sample(range(4), 2))
        _, chosen = sparse_select(a, meta, b_full)
        dense = sparse_dense(a, meta)
        assert fused_step("fp16", "fp16", a, chosen, c) == fused_step("fp16", "fp16", dense, b_full, c)


def test_sparse_fp4_scales_follow_k_positions():
    rng = random.Random(17)
    for _ in range(200):
        a_dense_codes, b, c, scales_a, scales_b = random_step(rng, "fp4")
        a = a_dense_codes
        b_full = b + [rng.getrandbits(4) for _ in range(64)]
        scales_a = scales_a + [rng.randint(100, 140) for _ in range(2)]
        scales_b = scales_b + [rng.randint(100, 140) for _ in range(2)]
        meta = []
        for _ in range(32):
            meta += rng.sample(range(4), 2)
        _, chosen = sparse_select(a, meta, b_full)
        dense = sparse_dense(a, meta)
        assert fused_step("fp4", "fp4", a, chosen, c, scales_a, scales_b) == fused_step(
            "fp4", "fp4", dense, b_full, c, scales_a, scales_b)


# FP4 BLOCK SUMS
def test_fp4_block_sums_equal_per_product_alignment():
    """Mask each product below 2^(emax-48), sum each scale block exactly, then align the block sums."""
    rng = random.Random(15)
    for _ in range(2000):
        a, b, c, scales_a, scales_b = random_step(rng, "fp4", spread=rng.choice([20, 40, 60]))
        emax = step_emax("fp4", "fp4", a, b, c, scales_a, scales_b)
        if emax is None:
            continue
        lsb = emax - WINDOW_BITS
        total = Fraction(0)
        for block in range(2):
            block_sum = Fraction(0)
            scale = Fraction(2) ** (scales_a[block] + scales_b[block] - 254)
            for index in range(block * SCALE_BLOCK, (block + 1) * SCALE_BLOCK):
                product = decode("fp4", a[index]).value() * decode("fp4", b[index]).value() * scale
                masked = int(abs(product) / Fraction(2) ** lsb)
                block_sum += (masked if product > 0 else -masked)
            total += block_sum * Fraction(2) ** lsb
        acc = fp32_value(c)
        acc_units = int(abs(acc) / Fraction(2) ** lsb)
        total += (acc_units if acc > 0 else -acc_units) * Fraction(2) ** lsb
        expected = fp32_round(total) if total else 0
        assert fused_step("fp4", "fp4", a, b, c, scales_a, scales_b) == expected


# NUMPY CROSS-CHECK
def _codes(fmt, values):
    if fmt == "fp16":
        return [int(x) for x in np.asarray(values, dtype=np.float16).view(np.uint16)]
    if fmt == "bf16":
        return [int(x) for x in np.asarray(values, dtype=ml_dtypes.bfloat16).view(np.uint16)]
    if fmt == "tf32":
        return [int(x) for x in np.asarray(values, dtype=np.float32).view(np.uint32)]
    dtype = {"e4m3": ml_dtypes.float8_e4m3fn, "e5m2": ml_dtypes.float8_e5m2,
             "fp4": ml_dtypes.float4_e2m1fn}[fmt]
    return [int(x) & (0xF if fmt == "fp4" else 0xFF) for x in np.asarray(values, dtype=dtype).view(np.uint8)]


@pytest.mark.parametrize("fmt", FLOAT_FORMATS)
def test_matmul_against_numpy(fmt):
    """Chained steps over K equal a float64 matmul where every partial sum is exact in FP32."""
    rng = np.random.default_rng(16)
    slice_k = PRODUCTS[fmt]
    k = 4 * slice_k
    choices = {"fp4": [-6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6], "e4m3": list(range(-16, 17)),
               "e5m2": [-8, -6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 8]}.get(fmt, list(range(-16, 17)))
    a = rng.choice(choices, size=(8, k)).astype(np.float64)
    b = rng.choice(choices, size=(k, 8)).astype(np.float64)
    c = rng.integers(-1000, 1000, size=(8, 8)).astype(np.float64)
    scale = 2.0 ** rng.integers(-3, 4, size=(8, 1))
    a = a * scale  # rows at different binades stay exact
    expected = a @ b + c

    for row in range(8):
        for col in range(8):
            acc = fp32_bits(c[row, col])
            for start in range(0, k, slice_k):
                a_codes = _codes(fmt, a[row, start:start + slice_k])
                b_codes = _codes(fmt, b[start:start + slice_k, col])
                scales = [127] * (slice_k // SCALE_BLOCK) if fmt == "fp4" else None
                if fmt == "fp4":
                    # FP4 elements cannot hold the row scale, so it moves into the E8M0 scales
                    exp = int(np.log2(scale[row, 0]))
                    a_codes = _codes(fmt, a[row, start:start + slice_k] / scale[row, 0])
                    acc = fused_step(fmt, fmt, a_codes, b_codes, acc, [127 + exp] * len(scales), scales)
                else:
                    acc = fused_step(fmt, fmt, a_codes, b_codes, acc)
            assert fp32_value(acc) == Fraction(expected[row, col]), (row, col)


# ACCURACY
ACCURACY_STEPS = 100_000


@pytest.mark.parametrize("fmt", FLOAT_FORMATS)
def test_accuracy(fmt):
    """Random steps against the exact sum rounded once: 99.9% correctly rounded, none past the bound."""
    rng = random.Random(1000 + FLOAT_FORMATS.index(fmt))
    misses, beyond = [], []
    for _ in range(ACCURACY_STEPS):
        a, b, c, scales_a, scales_b = random_step(rng, fmt)
        fused, rounded, _ = evaluate(fmt, fmt, a, b, c, scales_a, scales_b)
        if fused == rounded:
            continue
        misses.append((a, b, c, scales_a, scales_b, fused, rounded))
        exact = exact_step(fmt, fmt, a, b, c, scales_a, scales_b)
        bound = error_bound(fmt, fmt, a, b, c, scales_a, scales_b)
        if isinstance(exact, str) or bound is None or abs(fp32_value(fused) - exact) > bound:
            beyond.append(misses[-1])
    for a, b, c, scales_a, scales_b, fused, rounded in misses:
        print(f"{fmt} miss: a={pack(a, 32):#x} b={pack(b, 32):#x} c={c:#010x} "
              f"scales={scales_a}/{scales_b} got {fused:#010x} exact {rounded:#010x}")
    rate = 1 - len(misses) / ACCURACY_STEPS
    print(f"{fmt}: {ACCURACY_STEPS} steps, {len(misses)} not correctly rounded ({rate:.5%}), "
          f"{len(beyond)} beyond the bound")
    assert rate >= 0.999
    assert not beyond


def test_accuracy_check_sees_a_miss():
    """The window drops a term that decides a tie, which the accuracy check must count as a miss."""
    a, b = zeros("bf16"), zeros("bf16")
    a[0], b[0] = bf16_bits(2.0**-12), bf16_bits(2.0**-12)
    a[1], b[1] = bf16_bits(2.0**-30), bf16_bits(2.0**-30)
    fused, rounded, emax = evaluate("bf16", "bf16", a, b, ONE)
    assert (fused, rounded, emax) == (ONE, ONE + 1, 0)
    bound = error_bound("bf16", "bf16", a, b, ONE)
    assert bound == 18 * Fraction(1, 2**48) + Fraction(1, 2**24)


# EXACT SUMS
STEP_PAIRS = [("fp16", "fp16"), ("bf16", "bf16"), ("tf32", "tf32"), ("e4m3", "e4m3"),
              ("e5m2", "e5m2"), ("e4m3", "e5m2"), ("e5m2", "e4m3"), ("fp4", "fp4")]


def mixed_step(rng, a_fmt, b_fmt, spread):
    a, _, c, scales_a, scales_b = random_step(rng, a_fmt, spread=spread)
    _, b, _, _, scales_b = random_step(rng, b_fmt, spread=spread)
    return a, b, c, scales_a, scales_b


@pytest.mark.parametrize("a_fmt,b_fmt", STEP_PAIRS)
def test_fused_step_equals_exact_sum_inside_the_window(a_fmt, b_fmt):
    """When no term has bits below 2^(emax-48) the step is the exact sum rounded once."""
    rng = random.Random(2000 + STEP_PAIRS.index((a_fmt, b_fmt)))
    inside = 0
    for _ in range(3000):
        spread = rng.choice([12, 16] if a_fmt == "fp4" else [4, 8, 12])
        a, b, c, scales_a, scales_b = mixed_step(rng, a_fmt, b_fmt, spread)
        terms = collect_terms(a_fmt, b_fmt, a, b, c, scales_a, scales_b)
        if terms.special or not terms.finite:
            continue
        emax = max(term[3] for term in terms.finite)
        lowest = min(exp + (mant & -mant).bit_length() - 1 for _, mant, exp, _ in terms.finite)
        if lowest < emax - WINDOW_BITS:
            continue
        inside += 1
        fused, rounded, _ = evaluate(a_fmt, b_fmt, a, b, c, scales_a, scales_b)
        assert fused == rounded, (a, b, hex(c), scales_a, scales_b)
        exact = exact_step(a_fmt, b_fmt, a, b, c, scales_a, scales_b)
        assert fused == (fp32_round(exact) if exact else 0)
    assert inside > 1000


@pytest.mark.parametrize("a_fmt,b_fmt", [("e4m3", "e5m2"), ("e5m2", "e4m3")])
def test_mixed_fp8_within_the_bound(a_fmt, b_fmt):
    rng = random.Random(2100 + (a_fmt == "e5m2"))
    misses = 0
    for _ in range(20000):
        a, b, c, _, _ = mixed_step(rng, a_fmt, b_fmt, 40)
        fused, rounded, _ = evaluate(a_fmt, b_fmt, a, b, c)
        if fused == rounded:
            continue
        misses += 1
        exact = exact_step(a_fmt, b_fmt, a, b, c)
        bound = error_bound(a_fmt, b_fmt, a, b, c)
        assert not isinstance(exact, str) and bound is not None
        assert abs(fp32_value(fused) - exact) <= bound
    assert misses <= 20


def test_int8_documented_wrap():
    assert step("int8", [(0x80, 0x80)] * 32, 0x7FFFFFFF) == 0x8007FFFF
