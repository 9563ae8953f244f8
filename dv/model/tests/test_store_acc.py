import ml_dtypes
import numpy as np
import pytest

from model import commands as cm
from model.engine import OUT_NAMES, Engine, GlobalMemory
from model.numerics import epilogue

FULL_BUILD = dict(built_formats=set(cm.FMT_NAMES), sparse_built=True, epilogue_raw_only=False)
OUT_DTYPES = {cm.OUT_FP32: np.float32, cm.OUT_FP16: np.float16, cm.OUT_BF16: ml_dtypes.bfloat16,
              cm.OUT_E4M3: ml_dtypes.float8_e4m3fn, cm.OUT_E5M2: ml_dtypes.float8_e5m2}
OUT_ESIZE = {cm.OUT_RAW: cm.ESZ_4, cm.OUT_FP32: cm.ESZ_4, cm.OUT_FP16: cm.ESZ_2,
             cm.OUT_BF16: cm.ESZ_2, cm.OUT_E4M3: cm.ESZ_1, cm.OUT_E5M2: cm.ESZ_1}
OUT_ADDRESS = 0x4000_0000
AMAX_ADDRESS = 0x5000_0000
SCALE_CHUNK = 0x2000
BIAS_CHUNK = 0x2100


def engine_with_tile(words, tile=0, col_block=0, scales=None, biases=None):
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    n = words.shape[1]
    engine.acc[tile, :, col_block * 8:col_block * 8 + n] = words
    engine.acc_defined[tile, :, col_block * 8:col_block * 8 + n] = True
    for chunk, vector in ((SCALE_CHUNK, scales), (BIAS_CHUNK, biases)):
        if vector is not None:
            engine.tmem.write(chunk, np.asarray(vector, "<u4").view(np.uint8), cm.SWZ_NONE)
    return engine


def store(engine, out_fmt, n, extent=(None, 64), start=(0, 0), amax=None, **fields):
    """STORE_ACC into a dense output tensor; amax is (start, extent) of the amax tensor."""
    width = engine_bytes(out_fmt)
    columns = extent[0] or n
    row_bytes = columns * width
    engine.submit(cm.Tensor(index=3, esize=OUT_ESIZE[out_fmt], base=OUT_ADDRESS,
                            extent=[columns, extent[1], 1, 1],
                            stride=[-(-row_bytes // 16) * 16] * 3, qsel=cm.Q_STORE))
    command = cm.StoreAcc(tensor=3, start=[start[0], start[1], 0, 0], n=n, out_fmt=out_fmt,
                          scale_base=SCALE_CHUNK, bias_base=BIAS_CHUNK, **fields)
    if amax is not None:
        amax_start, amax_extent = amax
        engine.submit(cm.Tensor(index=5, esize=cm.ESZ_4, base=AMAX_ADDRESS,
                                extent=[amax_extent, 1, 1, 1], stride=[0, 0, 0],
                                qsel=cm.Q_STORE))
        command.amax_en, command.amax_tensor = True, 5
        command.amax_start = [amax_start, 0, 0, 0]
    engine.submit(command)
    engine.run()
    return -(-row_bytes // 16) * 16


def engine_bytes(out_fmt):
    return cm.ESIZE_BYTES[OUT_ESIZE[out_fmt]]


def stored(engine, out_fmt, row_stride, rows, columns):
    width = engine_bytes(out_fmt)
    dtype = {4: "<u4", 2: "<u2", 1: "u1"}[width]
    return np.stack([engine.memory.read(OUT_ADDRESS + row * row_stride, columns * width)
                     .view(dtype) for row in range(rows)])


def amax_word(engine):
    return int(engine.memory.read(AMAX_ADDRESS, 4).view("<u4")[0])


# ARITHMETIC MODES
@pytest.mark.parametrize("out_fmt", list(OUT_DTYPES))
@pytest.mark.parametrize("acc_int", [False, True])
def test_every_element_follows_the_word_epilogue(out_fmt, acc_int):
    rng = np.random.default_rng(60 + out_fmt)
    n = 24
    words = rng.integers(0, 1 << 32, (64, n), dtype=np.uint32)
    if not acc_int:
        exponent = rng.integers(90, 150, (64, n)).astype(np.uint32)
        words = (words & 0x807FFFFF) | (exponent << 23)
        words[0, :4] = [0x7FC00000, 0xFF800000, 0x80000000, 0x00000001]
    scales = rng.integers(0, 1 << 32, n, dtype=np.uint32) & 0xBFFFFFFF
    biases = rng.integers(0, 1 << 32, n, dtype=np.uint32) & 0xBFFFFFFF
    for relu in (False, True):
        engine = engine_with_tile(words, scales=scales, biases=biases)
        stride = store(engine, out_fmt, n, relu=relu, scale_en=True, bias_en=True,
                       acc_int=acc_int, amax=(0, 1))
        assert engine.error_log == []
        seen = stored(engine, out_fmt, stride, 64, n)
        values = []
        for row in range(64):
            for column in range(n):
                out, value = epilogue(int(words[row, column]), int(scales[column]),
                                      int(biases[column]), relu, OUT_NAMES[out_fmt], acc_int)
                assert int(seen[row, column]) == out, (row, column)
                values.append(value)
        nan = any((v & 0x7FFFFFFF) > 0x7F800000 for v in values)
        assert amax_word(engine) == (0x7FC00000 if nan else max(v & 0x7FFFFFFF for v in values))


@pytest.mark.parametrize("out_fmt", list(OUT_DTYPES))
def test_exact_values_against_numpy(out_fmt):
    """Small integers, power-of-two scales and integer biases keep the fma exact, so NumPy
    casts give the expected bytes."""
    rng = np.random.default_rng(70 + out_fmt)
    n = 32
    acc = rng.integers(-40, 41, (64, n)).astype(np.float32)
    scale = np.exp2(rng.integers(-3, 3, n)).astype(np.float32)
    bias = rng.integers(-20, 21, n).astype(np.float32)
    engine = engine_with_tile(acc.view(np.uint32), scales=scale.view(np.uint32),
                              biases=bias.view(np.uint32))
    stride = store(engine, out_fmt, n, relu=True, scale_en=True, bias_en=True)
    value = acc.astype(np.float64) * scale + bias
    value = np.where(np.signbit(value), 0.0, value)
    dtype = OUT_DTYPES[out_fmt]
    want = value.astype(np.float32).astype(dtype)
    seen = stored(engine, out_fmt, stride, 64, n).view(dtype)
    assert np.array_equal(seen.astype(np.float64), want.astype(np.float64))


def test_int32_words_convert_with_rounding():
    words = np.zeros((64, 8), np.uint32)
    words[0, :4] = [0x7FFFFFFF, 0x80000000, 0x01000001, 0xFEFFFFFF]
    engine = engine_with_tile(words)
    stride = store(engine, cm.OUT_FP32, 8, acc_int=True)
    seen = stored(engine, cm.OUT_FP32, stride, 1, 4)
    assert seen[0].tolist() == [0x4F000000, 0xCF000000, 0x4B800000, 0xCB800000]


def test_raw_words_pass_unchanged():
    rng = np.random.default_rng(71)
    words = rng.integers(0, 1 << 32, (64, 16), dtype=np.uint32)
    for acc_int in (False, True):
        engine = engine_with_tile(words)
        stride = store(engine, cm.OUT_RAW, 16, acc_int=acc_int)
        assert np.array_equal(stored(engine, cm.OUT_RAW, stride, 64, 16), words)


# EDGES AND THE ABSOLUTE MAXIMUM
def test_edge_tile_keeps_outside_values_out_of_the_maximum():
    words = np.full((64, 16), 0x3F800000, np.uint32)  # 1.0
    words[10, 15] = 0x47000000  # 32768, in a column past the tensor
    words[60, 3] = 0xC6000000  # -8192, in a row past the tensor
    words[20, 2] = 0xC0400000  # -3, the largest in bounds
    engine = engine_with_tile(words)
    stride = store(engine, cm.OUT_FP16, 16, extent=(14, 50), amax=(0, 1))
    assert amax_word(engine) == 0x40400000
    seen = stored(engine, cm.OUT_FP16, stride, 50, 14)
    assert seen[20, 2] == 0xC200 and seen[10, 13] == 0x3C00
    # nothing beyond column 14 of a row nor below row 50 is written
    assert (engine.memory.read(OUT_ADDRESS + 14 * 2, stride - 28) == 0).all()
    assert (engine.memory.read(OUT_ADDRESS + 50 * stride, 64) == 0).all()


def test_box_hanging_over_the_start():
    words = np.arange(64 * 8, dtype=np.float32).reshape(64, 8).view(np.uint32)
    engine = engine_with_tile(words)
    stride = store(engine, cm.OUT_FP32, 8, extent=(8, 64), start=(-3, -5), amax=(0, 1))
    seen = stored(engine, cm.OUT_FP32, stride, 59, 5).view(np.float32)
    assert np.array_equal(seen, words.view(np.float32)[5:, 3:])
    assert amax_word(engine) == int(np.float32(63 * 8 + 7).view(np.uint32))


def test_amax_nan_empty_and_out_of_bounds():
    words = np.full((64, 8), 0x3F800000, np.uint32)
    words[7, 7] = 0xFFC00001
    engine = engine_with_tile(words)
    store(engine, cm.OUT_BF16, 8, amax=(0, 1))
    assert amax_word(engine) == 0x7FC00000

    engine = engine_with_tile(words)
    store(engine, cm.OUT_BF16, 8, start=(0, 64), amax=(0, 1))
    assert amax_word(engine) == 0  # no element in bounds
    assert engine.footprints[(cm.Q_STORE, 2)] == [(AMAX_ADDRESS, AMAX_ADDRESS + 4)]

    engine = engine_with_tile(words)
    engine.memory.write(AMAX_ADDRESS, np.full(4, 0xEE, np.uint8))
    store(engine, cm.OUT_BF16, 8, amax=(1, 1))  # amax element outside its tensor
    assert engine.error_log == []
    assert amax_word(engine) == 0xEEEEEEEE


def test_amax_after_relu_and_over_the_tile_box():
    words = np.full((64, 8), 0xC1000000, np.uint32)  # -8, cleared by ReLU
    words[3, 4] = 0x40000000
    engine = engine_with_tile(words)
    store(engine, cm.OUT_E4M3, 8, relu=True, amax=(0, 1))
    assert amax_word(engine) == 0x40000000
    # an amax element inside the tile's own box is written after the tile
    engine = engine_with_tile(words)
    engine.submit(cm.Tensor(index=3, esize=cm.ESZ_4, base=OUT_ADDRESS, extent=[8, 64, 1, 1],
                            stride=[32, 32, 32], qsel=cm.Q_STORE))
    engine.submit(cm.StoreAcc(tensor=3, n=8, out_fmt=cm.OUT_FP32, relu=True, amax_en=True,
                              amax_tensor=3, amax_start=[0, 0, 0, 0]))
    engine.run()
    assert int(engine.memory.read(OUT_ADDRESS, 4).view("<u4")[0]) == 0x40000000


def test_amax_entry_must_hold_words():
    engine = engine_with_tile(np.zeros((64, 8), np.uint32))
    engine.submit(cm.Tensor(index=1, esize=cm.ESZ_2, qsel=cm.Q_STORE))
    engine.submit(cm.Tensor(index=2, esize=cm.ESZ_4, extent=[8, 64, 1, 1], qsel=cm.Q_STORE))
    engine.submit(cm.StoreAcc(tensor=2, n=8, amax_en=True, amax_tensor=1))
    engine.run()
    assert [(e.err, e.seq) for e in engine.error_log] == [(cm.ERR_FORMAT, 2)]


def test_vectors_past_the_end_of_tile_memory():
    engine = engine_with_tile(np.zeros((64, 32), np.uint32))
    engine.submit(cm.Tensor(index=2, esize=cm.ESZ_2, extent=[32, 64, 1, 1], qsel=cm.Q_STORE))
    engine.submit(cm.Tensor(index=1, esize=cm.ESZ_4, extent=[32, 64, 1, 1], qsel=cm.Q_STORE))
    engine.run()
    last = 16384 - 8  # room for 32 words

    def rule(**fields):
        command = cm.StoreAcc(n=32, **{"tensor": 2, "out_fmt": cm.OUT_FP16, **fields})
        return engine._validate(cm.Q_STORE, command)[0]

    assert rule(scale_en=True, scale_base=last) == cm.ERR_NONE
    assert rule(scale_en=True, scale_base=last + 1) == cm.ERR_TMEM_RANGE
    assert rule(bias_en=True, bias_base=last + 1) == cm.ERR_TMEM_RANGE
    assert rule(scale_base=last + 1, bias_base=last + 1) == cm.ERR_NONE
    # raw mode ignores scale and bias
    assert rule(tensor=1, out_fmt=cm.OUT_RAW, scale_en=True, scale_base=16383) == cm.ERR_NONE
    # the amax element size rule comes first
    assert rule(scale_en=True, scale_base=16383, amax_en=True, amax_tensor=2) == cm.ERR_FORMAT
