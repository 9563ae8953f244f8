import numpy as np
import pytest

from model import commands as cm
from model import stimulus as st
from model.engine import Engine, GlobalMemory, fused_block
from model.numerics import fused_step

from mma_jobs import FULL_BUILD, Job, region, run, special_codes

PAIRS = [("tf32", "tf32"), ("e4m3", "e4m3"), ("e5m2", "e5m2"), ("e4m3", "e5m2"),
         ("e5m2", "e4m3"), ("int8", "int8"), ("fp4", "fp4")]
SLICES = {"tf32": 8, "e4m3": 32, "e5m2": 32, "int8": 32, "fp4": 64}


# HELPERS
def random_scales(rng, rows, k, low=117, high=137):
    return rng.integers(low, high, size=(rows, k // 32))


# MMA RESULTS
@pytest.mark.parametrize("a_fmt,b_fmt", PAIRS)
def test_mma_exact_against_float64_matmul(a_fmt, b_fmt):
    """Two chained MMAs (C zero, then C from acc) over four slices equal 2 A B^T in float64."""
    rng = np.random.default_rng(50)
    k, n = 4 * SLICES[a_fmt], 24
    a_codes = st.exact_codes(rng, a_fmt, (64, k))
    b_codes = st.exact_codes(rng, b_fmt, (n, k))
    scales = {}
    if a_fmt == "fp4":
        scales = dict(a_scales=random_scales(rng, 64, k, 124, 130),
                      b_scales=random_scales(rng, n, k, 124, 130))
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, a_fmt, b_fmt, a_codes, b_codes, **scales)
    run(engine, job.mma(tile=1, col_block=5), job.mma(tile=1, col_block=5, c_zero=False))

    a = st.codes_to_values(a_fmt, a_codes)
    b = st.codes_to_values(b_fmt, b_codes)
    if scales:
        a = a * np.exp2(np.repeat(scales["a_scales"], 32, axis=1) - 127.0)
        b = b * np.exp2(np.repeat(scales["b_scales"], 32, axis=1) - 127.0)
    expected = 2 * (a @ b.T)
    words = region(engine, 1, 5, n)
    if a_fmt == "int8":
        assert np.array_equal(words.view(np.int32).astype(np.float64), expected)
    else:
        assert np.array_equal(words.view(np.float32).astype(np.float64), expected)


@pytest.mark.parametrize("a_fmt,b_fmt", PAIRS)
def test_mma_vector_path_matches_scalar_steps(a_fmt, b_fmt):
    """Random codes with specials: the block path equals fused_step over every element."""
    rng = np.random.default_rng(51)
    k, n = 2 * SLICES[a_fmt], 8
    a_codes = special_codes(rng, a_fmt, (64, k))
    b_codes = special_codes(rng, b_fmt, (n, k))
    scales = {}
    if a_fmt == "fp4":
        a_scales = random_scales(rng, 64, k, 100, 150)
        a_scales[5, 1] = 0xFF
        scales = dict(a_scales=a_scales, b_scales=random_scales(rng, n, k, 100, 150))
    results = []
    for fast in (True, False):
        engine = Engine(GlobalMemory(), fast=fast, **FULL_BUILD)
        job = Job(engine, a_fmt, b_fmt, a_codes, b_codes, **scales)
        run(engine, job.mma(tile=0, col_block=2))
        results.append(region(engine, 0, 2, n).copy())
    assert np.array_equal(results[0], results[1])
    if a_fmt == "fp4":
        assert (results[0][5] == 0x7FC00000).all()


def test_int8_wraps_in_the_accumulator():
    rng = np.random.default_rng(52)
    k, n = 64, 16
    a_codes = rng.integers(0, 256, (64, k))
    b_codes = rng.integers(0, 256, (n, k))
    a_codes[0], b_codes[0] = 0x80, 0x80  # 64 * 16384 added to 0x7FFFFFFF
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "int8", "int8", a_codes, b_codes)
    engine.acc[0, :, 0:n] = rng.integers(0, 1 << 32, (64, n), dtype=np.uint32)
    engine.acc[0, 0, 0] = 0x7FFFFFFF
    engine.acc_defined[0, :, 0:n] = True
    c = engine.acc[0, :, 0:n].view(np.int32).astype(np.int64)
    run(engine, job.mma(c_zero=False))
    a = st.codes_to_values("int8", a_codes).astype(np.int64)
    b = st.codes_to_values("int8", b_codes).astype(np.int64)
    expected = ((a @ b.T + c) & 0xFFFFFFFF).astype(np.uint32)
    assert np.array_equal(engine.acc[0, :, 0:n], expected)
    assert engine.acc[0, 0, 0] == (0x7FFFFFFF + 64 * 16384) & 0xFFFFFFFF


def test_int8_c_zero_is_integer_zero():
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    zeros = np.zeros((64, 32), np.int64)
    job = Job(engine, "int8", "int8", zeros, zeros[:8])
    engine.acc[0, :, 0:8] = 0x80000000
    engine.acc_defined[0, :, 0:8] = True
    run(engine, job.mma(c_zero=True))
    assert (engine.acc[0, :, 0:8] == 0).all()


def test_tf32_operands_are_rounded_before_the_step():
    # 1 + 2^-11 + 2^-20 rounds up to 1 + 2^-10 as TF32, and 1 + 2^-11 ties down to 1
    a_codes = np.zeros((64, 8), np.int64)
    b_codes = np.zeros((8, 8), np.int64)
    a_codes[0, 0] = 0x3F801008
    a_codes[1, 0] = 0x3F801000
    b_codes[:, 0] = 0x3F800000
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "tf32", "tf32", a_codes, b_codes)
    run(engine, job.mma())
    assert engine.acc[0, 0, 0] == 0x3F802000
    assert engine.acc[0, 1, 0] == 0x3F800000


def test_fp4_block_sum_case_through_the_mma():
    """C = 2^20, one product 2^-4 in block 0 and 32 products 2^-29 in block 1 give 0x49800000."""
    a_codes = np.zeros((64, 64), np.int64)
    b_codes = np.zeros((8, 64), np.int64)
    a_codes[3, 0] = b_codes[6, 0] = 0x2
    a_codes[3, 32:64] = b_codes[6, 32:64] = 0x2
    a_scales = np.full((64, 2), 127)
    a_scales[3] = [127 - 4, 127 - 29]
    b_scales = np.full((8, 2), 127)
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "fp4", "fp4", a_codes, b_codes, a_scales, b_scales)
    engine.acc[1, :, 8:16] = 0x49800000
    engine.acc_defined[1, :, 8:16] = True
    run(engine, job.mma(tile=1, col_block=1, c_zero=False))
    assert engine.acc[1, 3, 8 + 6] == 0x49800000
    assert (engine.acc[1, :, 8:16] == 0x49800000).all()


def test_fp4_even_element_in_low_nibble():
    a_codes = np.zeros((64, 64), np.int64)
    b_codes = np.zeros((8, 64), np.int64)
    a_codes[0, 0], a_codes[0, 1] = 0x2, 0x7  # 1 and 6
    b_codes[0, 0], b_codes[0, 1] = 0x4, 0x2  # 2 and 1
    packed = st.operand_bytes("fp4", a_codes)
    assert packed[0, 0] == 0x72
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "fp4", "fp4", a_codes, b_codes, np.full((64, 1), 127),
              np.full((8, 1), 127))
    run(engine, job.mma())
    assert engine.acc[0, 0, 0] == 0x41000000  # 1 * 2 + 6 * 1


def test_fused_block_fp4_matches_fused_step():
    rng = np.random.default_rng(53)
    a = rng.integers(0, 16, (8, 64))
    b = rng.integers(0, 16, (8, 64))
    a_scales = rng.integers(90, 160, (8, 2))
    b_scales = rng.integers(90, 160, (8, 2))
    b_scales[2, 0] = 0xFF
    c = rng.integers(0, 1 << 32, (8, 8), dtype=np.uint32)
    out = fused_block("fp4", "fp4", a, b, c, a_scales, b_scales)
    for row in range(8):
        for col in range(8):
            want = fused_step("fp4", "fp4", [int(x) for x in a[row]], [int(x) for x in b[col]],
                              int(c[row, col]), [int(x) for x in a_scales[row]],
                              [int(x) for x in b_scales[col]])
            assert int(out[row, col]) == want, (row, col)


# VALIDATION
OPERAND_A = cm.TmemDesc(0, 4, cm.SWZ_4)
OPERAND_B = cm.TmemDesc(4096, 4, cm.SWZ_4)


def fp4_mma(k=64, n=8, scale_a=cm.TmemDesc(8192, 1, 0), scale_b=cm.TmemDesc(8320, 1, 0),
            a=OPERAND_A, b=OPERAND_B):
    return cm.Mma(a_fmt=cm.FMT_FP4, b_fmt=cm.FMT_FP4, k=k, n=n, a=a, b=b, scale_a=scale_a,
                  scale_b=scale_b)


def validate(command, **build):
    engine = Engine(**{**FULL_BUILD, **build})
    return engine._validate(command.queue(), command)[0]


def test_fp4_scale_descriptor_rules():
    wide = dict(a=cm.TmemDesc(0, 32, cm.SWZ_32), b=cm.TmemDesc(4096, 32, cm.SWZ_32))
    cases = [
        (fp4_mma(), cm.ERR_NONE),
        (fp4_mma(scale_a=cm.TmemDesc(8193, 1, cm.SWZ_NONE)), cm.ERR_NONE),
        (fp4_mma(scale_b=cm.TmemDesc(0, 0, 0)), cm.ERR_FORMAT),
        # a missing scale is a format fault, ahead of the shape rules
        (fp4_mma(k=32, scale_a=cm.TmemDesc(0, 0, 0)), cm.ERR_FORMAT),
        (fp4_mma(k=32), cm.ERR_SHAPE),
        (fp4_mma(scale_a=cm.TmemDesc(16384 - 64, 1, 0)), cm.ERR_NONE),
        (fp4_mma(scale_a=cm.TmemDesc(16384 - 63, 1, 0)), cm.ERR_TMEM_RANGE),
        (fp4_mma(n=16, scale_b=cm.TmemDesc(16384 - 32, 2, cm.SWZ_2)), cm.ERR_NONE),
        (fp4_mma(n=16, scale_b=cm.TmemDesc(16384 - 30, 2, cm.SWZ_2)), cm.ERR_TMEM_RANGE),
        (fp4_mma(scale_a=cm.TmemDesc(8192, 2, cm.SWZ_2)), cm.ERR_NONE),
        (fp4_mma(scale_a=cm.TmemDesc(8193, 2, cm.SWZ_2)), cm.ERR_ALIGN),
        (fp4_mma(scale_a=cm.TmemDesc(8192, 2, cm.SWZ_NONE)), cm.ERR_ALIGN),
        (fp4_mma(scale_b=cm.TmemDesc(8192, 1, cm.SWZ_2)), cm.ERR_ALIGN),
        (fp4_mma(scale_b=cm.TmemDesc(8192, 3, cm.SWZ_NONE)), cm.ERR_ALIGN),
        (fp4_mma(scale_b=cm.TmemDesc(8192, 192, cm.SWZ_64)), cm.ERR_NONE),
        # K = 1024 needs two chunks per scale row, so stride 1 no longer holds a row
        (fp4_mma(k=1024, scale_a=cm.TmemDesc(8192, 1, 0), **wide), cm.ERR_ALIGN),
        (fp4_mma(k=1024, scale_a=cm.TmemDesc(8192, 2, cm.SWZ_2), scale_b=cm.TmemDesc(
            12288, 2, cm.SWZ_2), **wide), cm.ERR_NONE),
    ]
    assert [validate(command) for command, _ in cases] == [err for _, err in cases]
    assert validate(fp4_mma(), en_fp4=False) == cm.ERR_FEATURE
    assert validate(fp4_mma(scale_a=cm.TmemDesc(0, 0, 0)), en_fp4=False) == cm.ERR_FORMAT
    # the scale descriptors mean nothing to other formats
    other = cm.Mma(a_fmt=cm.FMT_E4M3, b_fmt=cm.FMT_E4M3, k=32, a=OPERAND_A, b=OPERAND_B,
                   scale_a=cm.TmemDesc(16383, 0, 7))
    assert validate(other) == cm.ERR_NONE


def test_largest_legal_box():
    engine = Engine()
    for index, esize in ((0, cm.ESZ_1), (1, cm.ESZ_4)):
        engine.submit(cm.Tensor(index=index, esize=esize, extent=[64, 64, 64, 64]))
    engine.run()

    def box(size, tensor=0):
        return engine._validate(cm.Q_LOAD, cm.Load(tensor=tensor, size=size,
                                                   tmem=cm.TmemDesc(0, 0, 0)))[0]

    assert box([4080, 4095, 257, 1]) == cm.ERR_NONE  # 2^32 - 1,114,096 bytes
    assert box([4080, 4095, 258, 1]) == cm.ERR_BOX
    assert box([1024, 1024, 1024, 1], tensor=1) == cm.ERR_BOX  # exactly 2^32 bytes
    assert box([1024, 1024, 1023, 1], tensor=1) == cm.ERR_NONE
    assert box([16, 1, 0, 1]) == cm.ERR_BOX
