import numpy as np
import pytest

from model import commands as cm
from model import stimulus as st
from model.engine import Engine, GlobalMemory, first_duplicate, select_b
from model.numerics import fused_step, sparse_select

from mma_jobs import FULL_BUILD, Job, region, run, special_codes

PAIRS = [("fp16", "fp16"), ("bf16", "bf16"), ("tf32", "tf32"), ("e4m3", "e4m3"),
         ("e5m2", "e5m2"), ("e4m3", "e5m2"), ("e5m2", "e4m3"), ("int8", "int8"), ("fp4", "fp4")]
SPARSE_SLICES = {"fp16": 32, "bf16": 32, "tf32": 16, "e4m3": 64, "e5m2": 64, "int8": 64,
                 "fp4": 128}
ONE = {"fp16": 0x3C00, "bf16": 0x3F80, "tf32": 0x3F800000, "e4m3": 0x38, "e5m2": 0x3C,
       "int8": 1, "fp4": 0x2}


# HELPERS
def scaled_values(fmt, codes, scales):
    values = st.codes_to_values(fmt, codes)
    if scales is None:
        return values
    return values * np.exp2(np.repeat(scales, 32, axis=1) - 127.0)


def with_duplicate(positions, row, group):
    positions = positions.copy()
    positions[row, 2 * group + 1] = positions[row, 2 * group]
    return positions


# LAYOUT
def test_metadata_bits_pick_b_elements():
    """Group 0 at positions 1 and 3 (nibble 0xD), group 1 at 2 and 0 (nibble 0x2) in FP16."""
    positions = np.tile([0, 1, 2, 3] * 4, (64, 1))
    positions[5, 0:4] = [1, 3, 2, 0]
    meta = st.meta_bytes(positions)
    assert meta[5, 0] == 0x2D
    assert meta[0, 0] == 0xE4

    a_codes = np.zeros((64, 16), np.int64)
    a_codes[5, 0:4] = st.values_to_codes("fp16", [1.0, 2.0, 4.0, 8.0])
    b_codes = np.zeros((8, 32), np.int64)
    b_codes[3, 0:8] = st.values_to_codes("fp16", [2.0 ** i for i in range(8)])
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "fp16", "fp16", a_codes, b_codes, positions=positions)
    run(engine, job.mma())
    # 1 * 2^1 + 2 * 2^3 + 4 * 2^6 + 8 * 2^4
    assert engine.acc[0, 5, 3] == np.float32(2 + 16 + 256 + 128).view(np.uint32)
    assert (np.delete(engine.acc[0, :, :8].ravel(), 5 * 8 + 3) == 0).all()


def test_sparse_a_row_holds_half_of_k():
    """K = 64 sparse FP16: A rows are 64 bytes (4 chunks), B rows 128 bytes, meta one chunk."""
    rng = np.random.default_rng(60)
    a_codes = st.exact_codes(rng, "fp16", (64, 32))
    positions = st.sparse_positions(rng, 64, 64)
    b_codes = st.exact_codes(rng, "fp16", (8, 64))
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "fp16", "fp16", a_codes, b_codes, positions=positions)
    assert (job.a.stride, job.b.stride, job.meta.stride) == (4, 8, 1)
    run(engine, job.mma())
    assert engine.acc_defined[0, :, :8].all()


@pytest.mark.parametrize("first,second", [(i, j) for i in range(4) for j in range(4)])
def test_every_index_pattern(first, second):
    """Each ordered pair of positions, in every group of a two-pass FP16 MMA."""
    rng = np.random.default_rng(61 + 4 * first + second)
    k = 64
    positions = np.tile([first, second], (64, k // 4))
    a_codes = st.exact_codes(rng, "fp16", (64, k // 2))
    b_codes = st.exact_codes(rng, "fp16", (8, k))
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "fp16", "fp16", a_codes, b_codes, positions=positions)
    engine.submit(job.mma())
    engine.run()
    if first == second:
        assert [(e.err, e.detail) for e in engine.error_log] == [(cm.ERR_SPARSE_IDX, 0)]
        return
    assert engine.error_log == []
    a = st.dense_from_sparse(st.codes_to_values("fp16", a_codes), positions)
    expected = a @ st.codes_to_values("fp16", b_codes).T
    assert np.array_equal(region(engine, 0, 0, 8).view(np.float32), expected)


def test_select_b_against_sparse_select():
    rng = np.random.default_rng(62)
    b_slice = rng.integers(0, 1 << 16, (8, 32))
    positions = st.sparse_positions(rng, 4, 32)
    selected = select_b(b_slice, positions)
    for row in range(4):
        for col in range(8):
            _, want = sparse_select([0] * 16, [int(p) for p in positions[row]],
                                    [int(x) for x in b_slice[col]])
            assert list(selected[row, col]) == want


# RESULTS
@pytest.mark.parametrize("a_fmt,b_fmt", PAIRS)
def test_sparse_mma_against_float64_matmul(a_fmt, b_fmt):
    """Two chained sparse MMAs over three passes equal 2 A B^T with A expanded to dense."""
    rng = np.random.default_rng(63)
    k, n = 3 * SPARSE_SLICES[a_fmt], 24
    a_codes = st.exact_codes(rng, a_fmt, (64, k // 2))
    positions = st.sparse_positions(rng, 64, k)
    b_codes = st.exact_codes(rng, b_fmt, (n, k))
    a_scales = b_scales = None
    if a_fmt == "fp4":
        a_scales = rng.integers(124, 130, (64, k // 32))
        b_scales = rng.integers(124, 130, (n, k // 32))
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, a_fmt, b_fmt, a_codes, b_codes, a_scales, b_scales, positions=positions)
    run(engine, job.mma(tile=1, col_block=3), job.mma(tile=1, col_block=3, c_zero=False))

    a_dense = st.dense_from_sparse(a_codes, positions)
    a = scaled_values(a_fmt, a_dense, a_scales)
    b = scaled_values(b_fmt, b_codes, b_scales)
    expected = 2 * (a @ b.T)
    words = region(engine, 1, 3, n)
    if a_fmt == "int8":
        assert np.array_equal(words.view(np.int32).astype(np.float64), expected)
    else:
        assert np.array_equal(words.view(np.float32).astype(np.float64), expected)


@pytest.mark.parametrize("a_fmt,b_fmt", PAIRS)
def test_sparse_mma_matches_scalar_steps(a_fmt, b_fmt):
    """Random codes with specials, also at the unselected B positions, against fused_step."""
    rng = np.random.default_rng(64)
    slice_k, n = SPARSE_SLICES[a_fmt], 8
    k = 2 * slice_k
    a_codes = special_codes(rng, a_fmt, (64, k // 2))
    positions = st.sparse_positions(rng, 64, k)
    b_codes = special_codes(rng, b_fmt, (n, k))
    a_scales = b_scales = None
    if a_fmt == "fp4":
        a_scales = rng.integers(100, 150, (64, k // 32))
        b_scales = rng.integers(100, 150, (n, k // 32))
        a_scales[9, 6] = 0xFF
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, a_fmt, b_fmt, a_codes, b_codes, a_scales, b_scales, positions=positions)
    engine.acc[0, :, 16:24] = rng.integers(0, 1 << 32, (64, n), dtype=np.uint32)
    engine.acc_defined[0, :, 16:24] = True
    acc = engine.acc[0, :, 16:24].copy()
    run(engine, job.mma(col_block=2, c_zero=False))

    stored = slice_k // 2
    for row in range(64):
        for col in range(n):
            word = int(acc[row, col])
            for step in range(2):
                a_part = [int(x) for x in a_codes[row, step * stored:(step + 1) * stored]]
                meta = [int(p) for p in positions[row, step * stored:(step + 1) * stored]]
                b_part = [int(x) for x in b_codes[col, step * slice_k:(step + 1) * slice_k]]
                _, chosen = sparse_select(a_part, meta, b_part)
                scales = (None, None)
                if a_scales is not None:
                    scales = ([int(s) for s in a_scales[row, 4 * step:4 * step + 4]],
                              [int(s) for s in b_scales[col, 4 * step:4 * step + 4]])
                word = fused_step(a_fmt, b_fmt, a_part, chosen, word, *scales)
            assert engine.acc[0, row, 16 + col] == word, (row, col)
    if a_fmt == "fp4":
        assert (engine.acc[0, 9, 16:24] == 0x7FC00000).all()


def test_sparse_fp4_scale_of_logical_position():
    """A stored value in logical block 3 takes scale byte 3, though it is stored element 48."""
    a_codes = np.zeros((64, 64), np.int64)
    positions = np.tile([0, 1], (64, 32))
    positions[0, 48:50] = [3, 2]  # group 24: logical 98 and 99
    a_codes[0, 48] = ONE["fp4"]
    b_codes = np.zeros((8, 128), np.int64)
    b_codes[0, 99] = ONE["fp4"]
    b_codes[0, 98] = 0x4  # 2.0, not selected by element 48
    a_scales = np.full((64, 4), 127)
    a_scales[0] = [120, 121, 122, 130]
    b_scales = np.full((8, 4), 127)
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job = Job(engine, "fp4", "fp4", a_codes, b_codes, a_scales, b_scales, positions=positions)
    run(engine, job.mma())
    assert engine.acc[0, 0, 0] == 0x41000000  # 2^(130 - 127)


# DUPLICATE INDICES
def test_first_duplicate_order():
    positions = st.sparse_positions(np.random.default_rng(65), 64, 256)
    assert first_duplicate(positions, 16) is None
    later = with_duplicate(positions, 2, 50)  # pass 6, at 8 groups a pass
    assert first_duplicate(later, 16) == (6, 2, 50)
    both = with_duplicate(with_duplicate(later, 40, 20), 33, 23)
    # pass 2 holds groups 16 to 23; rows 33 and 40 have one there, row 33 is lower
    assert first_duplicate(both, 16) == (2, 33, 23)
    lower_group = with_duplicate(both, 33, 17)
    assert first_duplicate(lower_group, 16) == (2, 33, 17)
    earlier_pass = with_duplicate(lower_group, 63, 1)
    assert first_duplicate(earlier_pass, 16) == (0, 63, 1)


def faulting_job(rng, engine, a_fmt, k, n, duplicates, scales=False, **place):
    a_codes = st.exact_codes(rng, a_fmt, (64, k // 2))
    positions = st.sparse_positions(rng, 64, k)
    for row, group in duplicates:
        positions = with_duplicate(positions, row, group)
    b_codes = st.exact_codes(rng, a_fmt, (n, k))
    a_scales = b_scales = None
    if scales:
        a_scales = rng.integers(124, 130, (64, k // 32))
        b_scales = rng.integers(124, 130, (n, k // 32))
    job = Job(engine, a_fmt, a_fmt, a_codes, b_codes, a_scales, b_scales,
              positions=positions, **place)
    a = scaled_values(a_fmt, st.dense_from_sparse(a_codes, positions), a_scales)
    b = scaled_values(a_fmt, b_codes, b_scales)
    return job, a, b


def after_passes(a, b, c, passes, slice_k):
    """float64 result after the first passes, where no duplicate falls."""
    return c + a[:, :passes * slice_k] @ b[:, :passes * slice_k].T


@pytest.mark.parametrize("a_fmt,duplicates,c_zero,pass_number,row,group", [
    # pass 1 first; row 20 is the lowest with a duplicate there, group 11 its lowest
    ("fp16", [(40, 8), (20, 12), (20, 11), (3, 17)], False, 1, 20, 11),
    ("fp16", [(40, 8), (20, 12), (20, 11), (3, 17)], True, 1, 20, 11),
    # pass 0, row block 2 of the first column block is reached
    ("fp16", [(17, 5), (60, 2)], True, 0, 17, 5),
    ("fp16", [(17, 5), (60, 2)], False, 0, 17, 5),
    # the very first step faults
    ("fp16", [(0, 7)], True, 0, 0, 7),
    ("e4m3", [(63, 40), (9, 33)], False, 2, 9, 33),
    ("int8", [(30, 20)], False, 1, 30, 20),
    ("fp4", [(50, 70), (58, 64)], True, 2, 50, 70),
])
def test_duplicate_partial_update(a_fmt, duplicates, c_zero, pass_number, row, group):
    rng = np.random.default_rng(66)
    slice_k = SPARSE_SLICES[a_fmt]
    k, n, tile, col_block = 4 * slice_k, 24, 1, 2
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job, a, b = faulting_job(rng, engine, a_fmt, k, n, duplicates, scales=a_fmt == "fp4")
    old_values = rng.integers(-1000, 1000, (64, n)).astype(np.float64)
    if a_fmt == "int8":
        old = old_values.astype(np.int32).view(np.uint32)
    else:
        old = old_values.astype(np.float32).view(np.uint32)
    engine.acc[tile, :, 16:16 + n] = old
    engine.acc_defined[tile, :, 16:16 + n] = True
    engine.submit(job.mma(tile=tile, col_block=col_block, c_zero=c_zero))
    engine.run()

    assert [(e.err, e.detail) for e in engine.error_log] == [
        (cm.ERR_SPARSE_IDX, (row << 16) | group)]
    assert [r.status for r in engine.retirements[cm.Q_MMA]] == ["fault"]
    c = np.zeros_like(old_values) if c_zero else old_values
    expected = after_passes(a, b, c, pass_number, slice_k)
    if pass_number == 0 and c_zero:
        expected = old_values.copy()
    done_rows = 8 * (row // 8)
    expected[:done_rows, :8] = after_passes(a, b, c, pass_number + 1, slice_k)[:done_rows, :8]
    words = region(engine, tile, col_block, n)
    seen = words.view(np.int32 if a_fmt == "int8" else np.float32).astype(np.float64)
    assert np.array_equal(seen, expected)
    assert engine.acc_defined[tile, :, 16:16 + n].all()


def test_duplicate_on_first_step_leaves_unwritten_region_undefined():
    rng = np.random.default_rng(67)
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job, _, _ = faulting_job(rng, engine, "bf16", 64, 16, [(12, 0)])
    engine.submit(job.mma(c_zero=True))
    engine.run()
    assert engine.error_log[0].detail == (12 << 16)
    assert engine.acc_defined[0, :8, :8].all()
    assert not engine.acc_defined[0, 8:, :8].any()
    assert not engine.acc_defined[0, :, 8:16].any()


def test_younger_commands_after_duplicate():
    """The MMA queue halts and younger MMAs write nothing, while the store queue drains."""
    rng = np.random.default_rng(68)
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job, a, b = faulting_job(rng, engine, "fp16", 64, 8, [(5, 9)])
    clean, _, _ = faulting_job(rng, engine, "fp16", 64, 8, [], first_chunk=4096,
                               first_address=0x100_0000)
    run(engine, clean.mma(tile=0, col_block=4))
    before = engine.acc[0, :, 32:40].copy()
    engine.submit(job.mma(tile=1))
    engine.submit(clean.mma(tile=0, col_block=4, c_zero=False))
    engine.submit(cm.Tensor(index=7, esize=cm.ESZ_4, base=0x900000, extent=[8, 64, 1, 1],
                            stride=[32, 2048, 2048], qsel=cm.Q_STORE))
    engine.submit(cm.StoreAcc(tensor=7, tile=0, col_block=4, n=8))
    engine.run()

    assert [(e.err, e.detail) for e in engine.error_log] == [
        (cm.ERR_SPARSE_IDX, (5 << 16) | 9)]
    assert [r.status for r in engine.retirements[cm.Q_MMA]] == ["done", "fault", "cancel"]
    assert [r.status for r in engine.retirements[cm.Q_STORE]] == ["done", "done"]
    assert engine.acc_defined[0, :, 32:40].all()
    assert np.array_equal(engine.acc[0, :, 32:40], before)
    stored = engine.memory.read(0x900000, 64 * 32).view("<u4").reshape(64, 8)
    assert np.array_equal(stored, before)


def test_mma_submitted_after_duplicate_writes_nothing():
    rng = np.random.default_rng(69)
    engine = Engine(GlobalMemory(), **FULL_BUILD)
    job, _, _ = faulting_job(rng, engine, "fp16", 64, 8, [(5, 9)])
    clean, _, _ = faulting_job(rng, engine, "fp16", 64, 8, [], first_chunk=4096,
                               first_address=0x100_0000)
    run(engine, clean.mma(tile=1, col_block=2))
    engine.submit(job.mma(tile=1, col_block=2, c_zero=False))
    engine.run()
    assert engine.error_log[-1].err == cm.ERR_SPARSE_IDX
    written = engine.acc[1, :, 16:24].copy()
    engine.submit(clean.mma(tile=1, col_block=2, c_zero=False))
    engine.run()
    assert [r.status for r in engine.retirements[cm.Q_MMA]] == ["done", "fault", "cancel"]
    assert engine.acc_defined[1, :, 16:24].all()
    assert np.array_equal(engine.acc[1, :, 16:24], written)


# VALIDATION
OPERAND_A = cm.TmemDesc(0, 4, cm.SWZ_4)
OPERAND_B = cm.TmemDesc(4096, 8, cm.SWZ_8)


def sparse_mma(k=64, meta=cm.TmemDesc(8192, 1, cm.SWZ_NONE), a=OPERAND_A, b=OPERAND_B):
    return cm.Mma(k=k, sparse=True, a=a, b=b, meta=meta)


def validate(command, **build):
    engine = Engine(**{**FULL_BUILD, **build})
    return engine._validate(command.queue(), command)[0]


def test_metadata_descriptor_rules():
    wide = dict(a=cm.TmemDesc(0, 16, cm.SWZ_16), b=cm.TmemDesc(4096, 32, cm.SWZ_32))
    cases = [
        (sparse_mma(), cm.ERR_NONE),
        (sparse_mma(meta=cm.TmemDesc(8193, 1, cm.SWZ_NONE)), cm.ERR_NONE),
        (sparse_mma(meta=cm.TmemDesc(16384 - 64, 1, 0)), cm.ERR_NONE),
        (sparse_mma(meta=cm.TmemDesc(16384 - 63, 1, 0)), cm.ERR_TMEM_RANGE),
        (sparse_mma(meta=cm.TmemDesc(16384 - 128, 2, cm.SWZ_2)), cm.ERR_NONE),
        (sparse_mma(meta=cm.TmemDesc(16384 - 126, 2, cm.SWZ_2)), cm.ERR_TMEM_RANGE),
        (sparse_mma(meta=cm.TmemDesc(8192, 2, cm.SWZ_2)), cm.ERR_NONE),
        (sparse_mma(meta=cm.TmemDesc(8193, 2, cm.SWZ_2)), cm.ERR_ALIGN),
        (sparse_mma(meta=cm.TmemDesc(8192, 2, cm.SWZ_NONE)), cm.ERR_ALIGN),
        (sparse_mma(meta=cm.TmemDesc(8192, 1, cm.SWZ_2)), cm.ERR_ALIGN),
        (sparse_mma(meta=cm.TmemDesc(8192, 3, cm.SWZ_NONE)), cm.ERR_ALIGN),
        (sparse_mma(meta=cm.TmemDesc(8192, 0, cm.SWZ_NONE)), cm.ERR_ALIGN),
        (sparse_mma(meta=cm.TmemDesc(0, 192, cm.SWZ_64)), cm.ERR_NONE),
        # K = 256 takes two chunks per metadata row, so stride 1 no longer holds a row
        (sparse_mma(k=256, meta=cm.TmemDesc(8192, 1, 0), **wide), cm.ERR_ALIGN),
        (sparse_mma(k=256, meta=cm.TmemDesc(12288, 2, cm.SWZ_2), **wide), cm.ERR_NONE),
        (sparse_mma(k=128, meta=cm.TmemDesc(8192, 1, 0), **wide), cm.ERR_NONE),
        # the range rule comes ahead of the conflict-free rule
        (sparse_mma(meta=cm.TmemDesc(16383, 3, 0)), cm.ERR_TMEM_RANGE),
        # shape is checked on the doubled slice before the descriptor
        (sparse_mma(k=16, meta=cm.TmemDesc(16383, 3, 0)), cm.ERR_SHAPE),
    ]
    assert [validate(command) for command, _ in cases] == [err for _, err in cases]


def test_metadata_descriptor_ignored_when_dense():
    dense = cm.Mma(k=64, a=cm.TmemDesc(0, 8, cm.SWZ_8), b=OPERAND_B,
                   meta=cm.TmemDesc(16383, 3, 5))
    assert validate(dense) == cm.ERR_NONE


def test_sparse_a_descriptor_uses_half_rows():
    # sparse FP16 K = 128: A rows are 128 bytes (8 chunks) against B rows of 16 chunks
    a8 = cm.TmemDesc(0, 8, cm.SWZ_8)
    b16 = cm.TmemDesc(4096, 16, cm.SWZ_16)
    assert validate(sparse_mma(k=128, a=a8, b=b16)) == cm.ERR_NONE
    assert validate(sparse_mma(k=128, a=a8, b=a8)) == cm.ERR_ALIGN
    assert validate(sparse_mma(k=128, a=cm.TmemDesc(16384 - 63 * 8 - 7, 8, 0), b=b16)) == (
        cm.ERR_TMEM_RANGE)


def test_sparse_faults_with_feature_while_unbuilt():
    unbuilt = dict(FULL_BUILD, sparse_built=False)
    assert validate(sparse_mma(), **unbuilt) == cm.ERR_FEATURE
    assert validate(sparse_mma(meta=cm.TmemDesc(16383, 3, 0)), **unbuilt) == cm.ERR_FEATURE
    assert validate(sparse_mma(), en_sparse=False) == cm.ERR_FEATURE
