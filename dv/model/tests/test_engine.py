import copy

import ml_dtypes
import numpy as np
import pytest

from model import commands as cm
from model.engine import (BUILT_FORMATS, PAGE_BYTES, AxiFaults, Engine, GlobalMemory, ModelError, TileMemory, box_rows,
                          conflict_free, fused_block, physical_chunk, swizzle_bank)
from model.numerics import fused_step


# HELPERS
def fp16(values):
    return np.asarray(values, dtype=np.float64).astype(np.float16).view(np.uint16)


def place(memory, address, codes, row_stride):
    raw = np.ascontiguousarray(codes).view(np.uint8).reshape(codes.shape[0], -1)
    for row in range(raw.shape[0]):
        memory.write(address + row * row_stride, raw[row])


def operand_stride(k):
    chunks = max(2, k * 2 // 16)
    stride = 1 << (chunks - 1).bit_length()
    return stride, stride.bit_length() - 1


def stage(engine, memory, codes, address, tmem_base, table_index, bar=None):
    """TENSOR and LOAD of a K-major FP16 operand; returns its tile-memory descriptor."""
    rows, k = codes.shape
    place(memory, address, codes, k * 2)
    engine.submit(cm.Tensor(index=table_index, esize=cm.ESZ_2, base=address,
                            extent=[k, rows, 1, 1], stride=[k * 2, k * 2 * rows, k * 2 * rows]))
    stride, swizzle = operand_stride(k)
    desc = cm.TmemDesc(tmem_base, stride, swizzle)
    load = cm.Load(tensor=table_index, size=[k, rows, 1, 1], tmem=desc)
    if bar is not None:
        load.arrive(bar)
    engine.submit(load)
    return desc


def store_acc(engine, address, tile, col_block, n, table_index=0):
    engine.submit(cm.Tensor(index=table_index, esize=cm.ESZ_4, base=address, extent=[n, 64, 1, 1],
                            stride=[n * 4, n * 4 * 64, n * 4 * 64], qsel=cm.Q_STORE))
    engine.submit(cm.StoreAcc(tensor=table_index, tile=tile, col_block=col_block, n=n))


def read_matrix(memory, address, rows, cols):
    return memory.read(address, rows * cols * 4).view(np.float32).reshape(rows, cols)


# ENCODING
@pytest.mark.parametrize("command", [
    cm.Nop(qsel=cm.Q_STORE, irq=True).wait(31, 1).arrive(17),
    cm.Tensor(index=5, esize=cm.ESZ_4, base=0xAB_CDEF_0120, extent=[0xFFFFF, 3, 2, 1],
              stride=[0x10, 0xFFFF_FFFF0, 0x20]),
    cm.Load(tensor=7, start=[-16, 5, -(1 << 20), (1 << 20) - 1], size=[4095, 1, 2, 3],
            tmem=cm.TmemDesc(0x3FFF, 17, cm.SWZ_64)).arrive(2),
    cm.Store(tensor=1, start=[0, 0, 0, 0], size=[8, 8, 1, 1], tmem=cm.TmemDesc(5, 6, cm.SWZ_2)),
    cm.Mma(a_fmt=cm.FMT_E4M3, b_fmt=cm.FMT_E5M2, k=0xFFF0, n=256, col_block=31, tile=1,
           c_zero=False, sparse=True, a=cm.TmemDesc(1, 2, 3), b=cm.TmemDesc(4, 5, 6),
           meta=cm.TmemDesc(7, 8, 1), scale_a=cm.TmemDesc(9, 10, 2),
           scale_b=cm.TmemDesc(0x3FFF, 0x3FFF, 5)).wait(3, 0),
    cm.StoreAcc(tensor=2, start=[3, -2, 0, 1], tile=1, col_block=5, n=8, out_fmt=cm.OUT_E5M2,
                relu=True, scale_en=True, bias_en=True, scale_base=0x1234, bias_base=0x2345,
                amax_en=True, amax_tensor=6, amax_start=[-1, 2, 3, 4]),
    cm.BarrierInit(bar=31, arrivals=0xFFFF, bytes=0xFFFF_FFFF, qsel=cm.Q_MMA),
])
def test_encode_decode_round_trip(command):
    word = command.encode()
    assert word < 1 << 256
    assert cm.same(cm.decode(word), command)


def test_header_bits():
    word = cm.Nop(qsel=cm.Q_MMA, irq=True).wait(0b10101, 1).arrive(0b01110).encode()
    assert word & 0xF == cm.OP_NOP
    assert (word >> 4) & 3 == cm.Q_MMA
    assert (word >> 6) & 1 == 1
    assert (word >> 7) & 1 == 1
    assert (word >> 8) & 0x1F == 0b10101
    assert (word >> 13) & 1 == 1
    assert (word >> 14) & 1 == 1
    assert (word >> 15) & 0x1F == 0b01110


def test_payload_field_positions():
    # MMA: a_fmt [34:32], b_fmt [37:35], k [53:38], n_blocks_m1 [58:54], col_block [63:59]
    word = cm.Mma(a_fmt=cm.FMT_BF16, b_fmt=cm.FMT_BF16, k=0x1234, n=16, col_block=3, tile=1,
                  c_zero=True).encode()
    assert (word >> 32) & 7 == cm.FMT_BF16
    assert (word >> 38) & 0xFFFF == 0x1234
    assert (word >> 54) & 0x1F == 1
    assert (word >> 59) & 0x1F == 3
    assert (word >> 64) & 1 == 1
    assert (word >> 65) & 1 == 1
    # copy: tensor [34:32], start0 [55:35], size0 [151:140], tmem base [195:182]
    word = cm.Load(tensor=6, start=[-1, 0, 0, 0], size=[9, 1, 1, 1],
                   tmem=cm.TmemDesc(0x155, 0, 0)).encode()
    assert (word >> 32) & 7 == 6
    assert (word >> 35) & 0x1FFFFF == 0x1FFFFF
    assert (word >> 119) & 0xFFF == 9
    assert (word >> 167) & 0x3FFF == 0x155
    # tensor: base in 16-byte units at [75:40]
    word = cm.Tensor(index=1, esize=cm.ESZ_2, base=0x1230).encode()
    assert (word >> 35) & 3 == cm.ESZ_2
    assert (word >> 40) & ((1 << 36) - 1) == 0x123


def test_routing():
    assert cm.Load().queue() == cm.Q_LOAD
    assert cm.Mma().queue() == cm.Q_MMA
    assert cm.StoreAcc().queue() == cm.Q_STORE
    assert cm.Nop(qsel=cm.Q_STORE).queue() == cm.Q_STORE
    assert cm.RawCommand(raw_opcode=9, qsel=cm.Q_RSVD).queue() == cm.Q_LOAD


# SWIZZLE AND TILE MEMORY
def test_swizzle_matches_package_function():
    for chunk in range(0, 16384, 37):
        in_line, line = chunk & 63, (chunk >> 6) & 63
        for mode in range(7):
            mask = (1 << mode) - 1
            assert swizzle_bank(chunk, mode) == in_line ^ (line & mask)
    assert physical_chunk(64 * 3 + 5, cm.SWZ_4) == 64 * 3 + (5 ^ 3)


def test_swizzled_rows_are_conflict_free():
    # 64 rows at stride S with mode S hit 64 distinct banks in each chunk column
    for stride in (2, 4, 8, 16, 32, 64, 192):
        mode = cm.SWZ_64 if stride > 32 else stride.bit_length() - 1
        assert conflict_free(cm.TmemDesc(0, stride, mode), stride)
        for column in range(min(stride, 4)):
            banks = {swizzle_bank(row * stride + column, mode) for row in range(64)}
            if stride >= 64:
                assert len(banks) == 64
    assert not conflict_free(cm.TmemDesc(2, 4, cm.SWZ_4), 4)
    assert not conflict_free(cm.TmemDesc(0, 128, cm.SWZ_64), 4)
    assert not conflict_free(cm.TmemDesc(0, 8, cm.SWZ_8), 9)


def test_tile_memory_swizzle_is_a_permutation_within_a_line():
    tmem = TileMemory()
    data = np.arange(64 * 16, dtype=np.uint16).astype(np.uint8)
    tmem.write(128, data, cm.SWZ_16)
    assert np.array_equal(tmem.read(128, 64, cm.SWZ_16), data)
    plain = tmem.read(128, 64, cm.SWZ_NONE).reshape(64, 16)
    for chunk in range(64):
        assert np.array_equal(plain[swizzle_bank(128 + chunk, cm.SWZ_16)],
                              data.reshape(64, 16)[chunk])
    with pytest.raises(ModelError):
        tmem.read(0, 1, cm.SWZ_NONE)


# BOX WALKER
def test_box_rows_edge_fill_and_order():
    memory = GlobalMemory()
    engine = Engine(memory)
    entry_cmd = cm.Tensor(index=0, esize=cm.ESZ_2, base=0x1000, extent=[16, 3, 2, 1],
                          stride=[64, 256, 512])
    engine.submit(entry_cmd)
    engine.run()
    entry = engine.tables[0][0]
    rows = box_rows(entry, [-8, -1, 1, 0], [16, 4, 2, 1])
    assert [index for index, _, _ in rows] == list(range(8))
    # dim1 -1 is outside, dim2 2 is outside
    assert rows[0][2] is None and rows[4][2] is None and rows[5][2] is None
    assert rows[1][1] == (8, 16) and rows[1][2] == 0x1000 + 256
    assert rows[3][2] == 0x1000 + 2 * 64 + 256


def test_load_places_rows_with_zero_fill():
    memory = GlobalMemory()
    source = np.arange(1, 16 * 4 + 1, dtype=np.uint16).reshape(4, 16)
    place(memory, 0x2000, source, 32)
    engine = Engine(memory)
    engine.submit(cm.Tensor(index=2, esize=cm.ESZ_2, base=0x2000, extent=[16, 4, 1, 1],
                            stride=[32, 128, 128]))
    desc = cm.TmemDesc(100, 3, cm.SWZ_NONE)
    engine.submit(cm.BarrierInit(bar=4, arrivals=1, bytes=6 * 24 * 2))
    engine.submit(cm.Load(tensor=2, start=[-8, 1, 0, 0], size=[24, 6, 1, 1], tmem=desc).arrive(4))
    engine.run()
    assert engine.retirements[0][-1].status == "done"
    assert engine.barriers[4].phase == 1
    for row in range(6):
        data = engine.tmem.read(100 + 3 * row, 3, cm.SWZ_NONE).view(np.uint16)
        expected = np.zeros(24, np.uint16)
        if row + 1 < 4:
            expected[8:24] = source[row + 1]
        assert np.array_equal(data, expected), row


def test_two_faulted_writes_leave_a_byte_undefined():
    memory = GlobalMemory()
    memory.write(0x5000, np.full(4, 1, np.uint8))
    memory.write_maybe(0x5000, np.full(4, 2, np.uint8))
    memory.write_maybe(0x5002, np.full(2, 3, np.uint8))
    seen = GlobalMemory()
    seen.write(0x5000, np.array([2, 1, 2, 9], np.uint8))
    # bytes 2 and 3 may hold a 2 or a 3, so they take any value, and byte 1 keeps its two
    assert memory.compare(seen) == []
    seen.write(0x5001, np.array([9], np.uint8))
    assert memory.compare(seen) == [(0x5001, 1, 9)]


def test_exact_write_defines_bytes_again():
    memory = GlobalMemory()
    memory.write(0x5000, np.full(8, 1, np.uint8))
    memory.write_maybe(0x5000, np.full(8, 2, np.uint8))
    memory.mark_unknown(0x5004, 4)
    memory.write(0x5002, np.full(4, 7, np.uint8))
    seen = GlobalMemory()
    seen.write(0x5000, np.array([2, 1, 7, 7, 7, 7, 9, 2], np.uint8))
    assert memory.compare(seen) == []
    seen.write(0x5002, np.array([2, 1, 9], np.uint8))
    assert memory.compare(seen) == [(0x5002, 7, 2), (0x5003, 7, 1), (0x5004, 7, 9)]

    # a later fault opens the byte again
    memory.write_maybe(0x5002, np.array([2], np.uint8))
    assert memory.compare(seen) == [(0x5003, 7, 1), (0x5004, 7, 9)]


def test_store_writes_only_in_bounds_bytes():
    memory = GlobalMemory()
    memory.write(0x4000, np.full(512, 0xEE, np.uint8))
    engine = Engine(memory)
    engine.tmem.write(0, np.arange(256, dtype=np.uint8), cm.SWZ_NONE)
    engine.submit(cm.Tensor(index=0, esize=cm.ESZ_1, base=0x4000, extent=[48, 2, 1, 1],
                            stride=[64, 128, 128], qsel=cm.Q_STORE))
    engine.submit(cm.Store(tensor=0, start=[32, 1, 0, 0], size=[32, 2, 1, 1],
                           tmem=cm.TmemDesc(0, 2, cm.SWZ_NONE)))
    engine.run()
    out = memory.read(0x4000, 256)
    assert (out[:64 + 32] == 0xEE).all()
    assert np.array_equal(out[64 + 32:64 + 48], np.arange(16, dtype=np.uint8))
    assert (out[64 + 48:] == 0xEE).all()
    assert engine.footprints[(cm.Q_STORE, 1)] == [(0x4000 + 96, 0x4000 + 112)]


def test_row_past_2_40_continues_at_address_0():
    top = 1 << 40
    row = np.arange(1, 129, dtype=np.uint8)
    memory = GlobalMemory()
    memory.write(top - 64, row[:64])
    memory.write(0, row[64:])
    assert np.array_equal(memory.read(top - 64, 128), row)

    # LOAD from 2^40 - 64, STORE to 2^40 - 32
    engine = Engine(memory)
    engine.submit(cm.Tensor(index=0, esize=cm.ESZ_4, base=top - 64, extent=[32, 1, 1, 1],
                            stride=[128, 128, 128]))
    engine.submit(cm.Load(tensor=0, size=[32, 1, 1, 1], tmem=cm.TmemDesc(0, 8, cm.SWZ_NONE)))
    engine.submit(cm.Tensor(index=0, esize=cm.ESZ_4, base=top - 32, extent=[32, 1, 1, 1],
                            stride=[128, 128, 128], qsel=cm.Q_STORE))
    engine.submit(cm.Store(tensor=0, size=[32, 1, 1, 1], tmem=cm.TmemDesc(0, 8, cm.SWZ_NONE)))
    engine.run()
    assert engine.error_log == []
    assert np.array_equal(engine.tmem.read(0, 8, cm.SWZ_NONE), row)
    assert engine.footprints[(cm.Q_LOAD, 1)] == [(0, 64), (top - 64, top)]
    assert engine.footprints[(cm.Q_STORE, 1)] == [(0, 96), (top - 32, top)]
    assert np.array_equal(memory.read(top - 32, 32), row[:32])
    assert np.array_equal(memory.read(0, 96), row[32:])
    assert max(memory.pages) < top // PAGE_BYTES

    # an error on the bytes past 2^40 is found at their address
    faults = AxiFaults(reads=[(0x20, 0x30, 2)])
    assert faults.read_error(top - 64, top + 64) == (2, 0x20)
    engine = Engine(memory, faults=faults)
    engine.submit(cm.Tensor(index=0, esize=cm.ESZ_4, base=top - 64, extent=[32, 1, 1, 1],
                            stride=[128, 128, 128]))
    engine.submit(cm.Load(tensor=0, size=[32, 1, 1, 1], tmem=cm.TmemDesc(0, 8, cm.SWZ_NONE)))
    engine.run()
    assert [(e.err, e.detail) for e in engine.error_log] == [(cm.ERR_AXI_SLVERR, 0x20)]


# BARRIERS AND QUEUES
def test_barrier_phase_needs_arrivals_and_bytes():
    engine = Engine()
    engine.submit(cm.BarrierInit(bar=1, arrivals=2, bytes=0))
    engine.submit(cm.Nop().arrive(1))
    engine.run()
    assert engine.barriers[1].phase == 0 and engine.barriers[1].arrivals_left == 1
    engine.submit(cm.Nop(qsel=cm.Q_STORE).arrive(1))
    engine.run()
    assert engine.barriers[1].phase == 1 and engine.barriers[1].arrivals_left == 2


def test_barrier_errors_fault_the_arriving_command():
    engine = Engine()
    engine.submit(cm.Nop(qsel=cm.Q_MMA).arrive(3))
    engine.submit(cm.Nop(qsel=cm.Q_MMA))
    engine.submit(cm.BarrierInit(bar=5, arrivals=1, bytes=64, qsel=cm.Q_STORE))
    engine.submit(cm.Nop(qsel=cm.Q_STORE).arrive(5))
    engine.submit(cm.Nop(qsel=cm.Q_STORE).arrive(5))
    engine.submit(cm.BarrierInit(bar=6, arrivals=0))
    engine.run()
    assert [(r.status, r.err) for r in engine.retirements[cm.Q_MMA]] == [
        ("fault", cm.ERR_BAR_UNINIT), ("cancel", cm.ERR_CANCELLED)]
    assert [(r.status, r.err) for r in engine.retirements[cm.Q_STORE]] == [
        ("done", 0), ("done", 0), ("fault", cm.ERR_BAR_COUNT)]
    assert sorted((e.queue, e.seq, e.err, e.detail) for e in engine.error_log) == [
        (cm.Q_LOAD, 0, cm.ERR_BAR_INIT, 0), (cm.Q_MMA, 0, cm.ERR_BAR_UNINIT, 3),
        (cm.Q_STORE, 2, cm.ERR_BAR_COUNT, 5)]
    assert engine.halted == [True, True, True]
    engine.submit(cm.Nop(qsel=cm.Q_MMA))
    assert engine.retirements[cm.Q_MMA][-1].status == "cancel"
    engine.clear_halt(cm.Q_MMA)
    engine.submit(cm.Nop(qsel=cm.Q_MMA))
    engine.run()
    assert engine.retirements[cm.Q_MMA][-1].status == "done"


def test_wait_and_watchdog():
    engine = Engine()
    engine.submit(cm.BarrierInit(bar=2, arrivals=1))
    engine.submit(cm.Nop(qsel=cm.Q_MMA).wait(2, 0))
    engine.submit(cm.Nop(qsel=cm.Q_MMA))
    engine.submit(cm.Nop(qsel=cm.Q_STORE).wait(7, 0))
    engine.run()
    assert engine.blocked() == [cm.Q_MMA, cm.Q_STORE]
    engine.submit(cm.Nop().arrive(2))
    engine.run()
    assert engine.blocked() == [cm.Q_STORE]
    engine.settle()
    assert [(e.queue, e.err, e.detail) for e in engine.error_log] == [
        (cm.Q_STORE, cm.ERR_WATCHDOG, 7)]
    assert engine.retired_counts() == engine.accepted


def test_decode_errors():
    engine = Engine(en_sparse=False)
    engine.submit(cm.Tensor(index=0, esize=3, extent=[16, 1, 1, 1]))
    engine.submit(cm.Load(tensor=0, size=[16, 1, 1, 1]))
    cases = [
        (cm.Tensor(index=1, esize=cm.ESZ_2, extent=[12, 4, 1, 1], qsel=cm.Q_STORE),
         cm.Store(tensor=1, size=[8, 1, 1, 1]), cm.ERR_ALIGN),
        (cm.Tensor(index=1, esize=cm.ESZ_2, extent=[16, 4, 1, 1], qsel=cm.Q_STORE),
         cm.Store(tensor=1, size=[8, 0, 1, 1]), cm.ERR_BOX),
        (cm.Tensor(index=1, esize=cm.ESZ_2, extent=[16, 4, 1, 1], qsel=cm.Q_STORE),
         cm.Store(tensor=1, size=[8, 2, 1, 1], tmem=cm.TmemDesc(16383, 1, 0)), cm.ERR_TMEM_RANGE),
        (cm.Tensor(index=1, esize=cm.ESZ_2, extent=[16, 4, 1, 1], qsel=cm.Q_STORE),
         cm.StoreAcc(tensor=1), cm.ERR_FORMAT),
        (cm.Tensor(index=1, esize=cm.ESZ_4, extent=[16, 4, 1, 1], qsel=cm.Q_STORE),
         cm.StoreAcc(tensor=1, col_block=31, n=16), cm.ERR_SHAPE),
    ]
    expected = []
    for tensor, command, err in cases:
        engine.clear_halt(cm.Q_STORE)
        engine.submit(tensor)
        engine.submit(command)
        engine.run()
        expected.append(err)
    mma_cases = [
        (cm.Mma(a_fmt=cm.FMT_FP16, b_fmt=cm.FMT_BF16), cm.ERR_FORMAT),
        (cm.Mma(a_fmt=cm.FMT_RSVD, b_fmt=cm.FMT_RSVD), cm.ERR_FORMAT),
        (cm.Mma(k=24), cm.ERR_SHAPE),
        (cm.Mma(k=0), cm.ERR_SHAPE),
        (cm.Mma(n=16, col_block=31), cm.ERR_SHAPE),
        (cm.Mma(k=32, sparse=True, a=cm.TmemDesc(0, 2, 1), b=cm.TmemDesc(0, 2, 1)),
         cm.ERR_FEATURE),
        (cm.Mma(k=16, a=cm.TmemDesc(16380, 2, 1), b=cm.TmemDesc(0, 2, 1)), cm.ERR_TMEM_RANGE),
        (cm.Mma(k=16, a=cm.TmemDesc(0, 2, 1), b=cm.TmemDesc(0, 3, 1)), cm.ERR_ALIGN),
        (cm.Mma(k=32, a=cm.TmemDesc(0, 2, 1), b=cm.TmemDesc(0, 2, 1)), cm.ERR_ALIGN),
    ]
    for command, err in mma_cases:
        engine.clear_halt(cm.Q_MMA)
        engine.submit(command)
        engine.run()
        expected.append(err)
    engine.submit(cm.RawCommand(raw_opcode=12, qsel=cm.Q_RSVD))
    engine.run()
    got = [e.err for e in engine.error_log]
    assert got[0] == cm.ERR_FORMAT
    assert got[1:len(expected) + 1] == expected[:15]
    assert engine.error_overflow == len(expected) + 2 - 16


# FEATURES NOT BUILT YET
OPERAND_A = cm.TmemDesc(0, 4, cm.SWZ_4)
OPERAND_B = cm.TmemDesc(4096, 4, cm.SWZ_4)
FP4_SCALES = dict(scale_a=cm.TmemDesc(8192, 1, cm.SWZ_NONE),
                  scale_b=cm.TmemDesc(8320, 1, cm.SWZ_NONE))
META = cm.TmemDesc(12288, 1, cm.SWZ_NONE)
FULL_BUILD = dict(built_formats=set(cm.FMT_NAMES), sparse_built=True, epilogue_raw_only=False)
# the ERR_FEATURE rule is checked with the smallest built set, whatever the switches say
UNBUILT = dict(built_formats={cm.FMT_FP16, cm.FMT_BF16}, sparse_built=False,
               epilogue_raw_only=True)


def dispatch_error(engine, command):
    """Error code and detail that one command faults with at dispatch, after a halt clear."""
    queue = command.queue()
    engine.clear_halt(queue)
    logged = len(engine.error_history)
    engine.submit(command)
    engine.run()
    if len(engine.error_history) == logged:
        return cm.ERR_NONE, 0
    record = engine.error_history[-1]
    return record.err, record.detail


def store_acc_tables(engine):
    for index, esize in ((0, cm.ESZ_4), (1, cm.ESZ_2), (2, cm.ESZ_1)):
        engine.submit(cm.Tensor(index=index, esize=esize, base=0x20000, extent=[256, 64, 1, 1],
                                stride=[1024, 65536, 65536], qsel=cm.Q_STORE))


@pytest.mark.parametrize("a_fmt,b_fmt,k,sparse", [
    (cm.FMT_TF32, cm.FMT_TF32, 8, False),
    (cm.FMT_E4M3, cm.FMT_E4M3, 32, False),
    (cm.FMT_E5M2, cm.FMT_E5M2, 32, False),
    (cm.FMT_E4M3, cm.FMT_E5M2, 32, False),
    (cm.FMT_INT8, cm.FMT_INT8, 32, False),
    (cm.FMT_FP4, cm.FMT_FP4, 64, False),
    (cm.FMT_FP16, cm.FMT_FP16, 32, True),
    (cm.FMT_BF16, cm.FMT_BF16, 32, True),
])
def test_mma_not_built_faults_with_feature(a_fmt, b_fmt, k, sparse):
    engine = Engine(**UNBUILT)
    scales = FP4_SCALES if a_fmt == cm.FMT_FP4 else {}
    command = cm.Mma(a_fmt=a_fmt, b_fmt=b_fmt, k=k, sparse=sparse, a=OPERAND_A, b=OPERAND_B,
                     meta=META, **scales)
    assert dispatch_error(engine, command) == (cm.ERR_FEATURE, 0)
    assert [r.status for r in engine.retirements[cm.Q_MMA]] == ["fault"]
    assert not engine.acc_defined.any()
    full = Engine(**FULL_BUILD)
    assert full._validate(cm.Q_MMA, command) == (cm.ERR_NONE, 0)


def test_mma_built_formats_still_run():
    assert {cm.FMT_FP16, cm.FMT_BF16} <= BUILT_FORMATS
    for fmt in (cm.FMT_FP16, cm.FMT_BF16):
        command = cm.Mma(a_fmt=fmt, b_fmt=fmt, k=32, a=OPERAND_A, b=OPERAND_B)
        assert Engine(**UNBUILT)._validate(cm.Q_MMA, command) == (cm.ERR_NONE, 0)


def test_mma_feature_rule_order():
    engine = Engine(**UNBUILT)
    cases = [
        # format and shape come first
        (cm.Mma(a_fmt=cm.FMT_INT8, b_fmt=cm.FMT_E4M3, k=32, a=OPERAND_A, b=OPERAND_B),
         cm.ERR_FORMAT),
        (cm.Mma(a_fmt=cm.FMT_TF32, b_fmt=cm.FMT_TF32, k=12, a=OPERAND_A, b=OPERAND_B),
         cm.ERR_SHAPE),
        (cm.Mma(a_fmt=cm.FMT_E5M2, b_fmt=cm.FMT_E5M2, k=32, n=16, col_block=31, a=OPERAND_A,
                b=OPERAND_B), cm.ERR_SHAPE),
        (cm.Mma(k=16, sparse=True, a=OPERAND_A, b=OPERAND_B), cm.ERR_SHAPE),
        # then the feature, ahead of tile memory range and alignment
        (cm.Mma(a_fmt=cm.FMT_INT8, b_fmt=cm.FMT_INT8, k=32, a=cm.TmemDesc(16380, 4, cm.SWZ_4),
                b=OPERAND_B), cm.ERR_FEATURE),
        (cm.Mma(a_fmt=cm.FMT_E4M3, b_fmt=cm.FMT_E4M3, k=32, a=cm.TmemDesc(0, 3, cm.SWZ_NONE),
                b=OPERAND_B), cm.ERR_FEATURE),
        (cm.Mma(k=32, sparse=True, a=cm.TmemDesc(2, 4, cm.SWZ_4), b=OPERAND_B), cm.ERR_FEATURE),
        # built formats still reach the later rules
        (cm.Mma(k=32, a=cm.TmemDesc(16380, 4, cm.SWZ_4), b=OPERAND_B), cm.ERR_TMEM_RANGE),
        (cm.Mma(k=32, a=cm.TmemDesc(0, 3, cm.SWZ_NONE), b=OPERAND_B), cm.ERR_ALIGN),
    ]
    assert [dispatch_error(engine, command)[0] for command, _ in cases] == [
        err for _, err in cases]
    full = Engine(**FULL_BUILD)
    assert full._validate(cm.Q_MMA, cases[4][0])[0] == cm.ERR_TMEM_RANGE
    assert full._validate(cm.Q_MMA, cases[5][0])[0] == cm.ERR_ALIGN
    assert full._validate(cm.Q_MMA, cases[6][0])[0] == cm.ERR_ALIGN


def test_reduced_builds_keep_their_feature_faults():
    fp4 = cm.Mma(a_fmt=cm.FMT_FP4, b_fmt=cm.FMT_FP4, k=64, a=OPERAND_A, b=OPERAND_B,
                 **FP4_SCALES)
    sparse = cm.Mma(k=32, sparse=True, a=OPERAND_A, b=OPERAND_B)
    assert Engine(en_fp4=False, **FULL_BUILD)._validate(cm.Q_MMA, fp4)[0] == cm.ERR_FEATURE
    assert Engine(en_sparse=False, **FULL_BUILD)._validate(cm.Q_MMA, sparse)[0] == cm.ERR_FEATURE
    engine = Engine(en_fp8_out=False, **FULL_BUILD)
    store_acc_tables(engine)
    engine.run()
    fp8 = cm.StoreAcc(tensor=2, out_fmt=cm.OUT_E4M3)
    assert engine._validate(cm.Q_STORE, fp8)[0] == cm.ERR_FEATURE


@pytest.mark.parametrize("fields", [
    dict(tensor=0, out_fmt=cm.OUT_FP32),
    dict(tensor=1, out_fmt=cm.OUT_FP16),
    dict(tensor=1, out_fmt=cm.OUT_BF16),
    dict(tensor=2, out_fmt=cm.OUT_E4M3),
    dict(tensor=2, out_fmt=cm.OUT_E5M2),
    dict(tensor=0, relu=True),
    dict(tensor=0, scale_en=True, scale_base=0x100),
    dict(tensor=0, bias_en=True, bias_base=0x200),
    dict(tensor=0, amax_en=True, amax_tensor=0),
])
def test_store_acc_arithmetic_faults_with_feature(fields):
    engine = Engine(**UNBUILT)
    store_acc_tables(engine)
    command = cm.StoreAcc(n=8, **fields)
    assert dispatch_error(engine, command) == (cm.ERR_FEATURE, 0)
    assert engine.footprints == {}
    full = Engine(**FULL_BUILD)
    store_acc_tables(full)
    full.run()
    assert full._validate(cm.Q_STORE, command) == (cm.ERR_NONE, 0)


def test_store_acc_feature_rule_order():
    engine = Engine(**UNBUILT)
    store_acc_tables(engine)
    cases = [
        (cm.StoreAcc(tensor=0, out_fmt=6, relu=True), cm.ERR_FORMAT),
        (cm.StoreAcc(tensor=0, out_fmt=cm.OUT_FP16), cm.ERR_FORMAT),
        (cm.StoreAcc(tensor=1, relu=True), cm.ERR_FORMAT),
        (cm.StoreAcc(tensor=0, n=16, col_block=31, scale_en=True), cm.ERR_SHAPE),
        (cm.StoreAcc(tensor=0, amax_en=True, amax_tensor=1), cm.ERR_FEATURE),
    ]
    assert [dispatch_error(engine, command)[0] for command, _ in cases] == [
        err for _, err in cases]
    assert engine._validate(cm.Q_STORE, cm.StoreAcc(tensor=0)) == (cm.ERR_NONE, 0)
    full = Engine(**FULL_BUILD)
    store_acc_tables(full)
    full.run()
    assert full._validate(cm.Q_STORE, cases[4][0])[0] == cm.ERR_FORMAT


def test_feature_fault_cancels_younger_commands():
    engine = Engine(**UNBUILT)
    engine.submit(cm.BarrierInit(bar=3, arrivals=1, qsel=cm.Q_MMA))
    engine.submit(cm.Mma(a_fmt=cm.FMT_INT8, b_fmt=cm.FMT_INT8, k=32, a=OPERAND_A,
                         b=OPERAND_B).arrive(3))
    engine.submit(cm.Nop(qsel=cm.Q_MMA).arrive(3))
    engine.run()
    assert [(r.status, r.err) for r in engine.retirements[cm.Q_MMA]] == [
        ("done", 0), ("fault", cm.ERR_FEATURE), ("cancel", cm.ERR_CANCELLED)]
    assert [(e.queue, e.seq, e.opcode, e.err, e.detail) for e in engine.error_log] == [
        (cm.Q_MMA, 1, cm.OP_MMA, cm.ERR_FEATURE, 0)]
    assert engine.barriers[3].arrivals_left == 1 and engine.barriers[3].phase == 0
    assert engine.halted == [False, True, False]


def test_store_acc_element_aligned_start_is_legal():
    engine = Engine(**UNBUILT)
    engine.acc[0, :, 40:48] = np.arange(64 * 8, dtype=np.uint32).reshape(64, 8)
    engine.acc_defined[0, :, 40:48] = True
    engine.submit(cm.Tensor(index=3, esize=cm.ESZ_4, base=0x8000, extent=[20, 60, 1, 1],
                            stride=[96, 96 * 60, 96 * 60], qsel=cm.Q_STORE))
    engine.submit(cm.StoreAcc(tensor=3, start=[3, -2, 0, 0], tile=0, col_block=5, n=8))
    engine.run()
    assert engine.error_log == []
    row = engine.memory.read(0x8000, 96).view(np.uint32)
    assert np.array_equal(row[3:11], np.arange(16, 24, dtype=np.uint32))
    assert engine.footprints[(cm.Q_STORE, 1)][0] == (0x8000 + 12, 0x8000 + 44)


def test_load_axi_error_faults_and_undefines():
    faults = AxiFaults(reads=[(0x1040, 0x1050, 2)])
    memory = GlobalMemory()
    engine = Engine(memory, faults=faults)
    codes = fp16(np.ones((64, 32)))
    stage(engine, memory, codes, 0x1000, 0, 0)
    stage(engine, memory, codes, 0x9000, 512, 1)
    engine.run()
    assert [(e.err, e.detail) for e in engine.error_log] == [(cm.ERR_AXI_SLVERR, 0x1040)]
    assert [r.status for r in engine.retirements[0]] == ["done", "fault", "cancel", "cancel"]
    with pytest.raises(ModelError):
        engine.tmem.read(512, 4, cm.SWZ_4)


# HALTED QUEUES
HALT_OPERAND = fp16(np.arange(64 * 16).reshape(64, 16) % 7)
FAULT_TMEM = cm.TmemDesc(1024, 2, cm.SWZ_2)


def store_entry(index, esize, base, n_bytes=32):
    return cm.Tensor(index=index, esize=esize, base=base,
                     extent=[n_bytes // cm.ESIZE_BYTES[esize], 64, 1, 1],
                     stride=[n_bytes, 2048, 2048], qsel=cm.Q_STORE)


def halt_scene():
    """Tile memory rows, an accumulator region, three store entries and their boxes, all
    defined; the fault source is load entry 1 and store entry 1."""
    memory = GlobalMemory()
    engine = Engine(memory)
    desc = stage(engine, memory, HALT_OPERAND, 0x1000, 0, 0)
    stage(engine, memory, HALT_OPERAND, 0x2000, 512, 1)
    engine.submit(cm.Mma(k=16, n=8, tile=1, col_block=2, a=desc, b=desc))
    for index, base in ((0, 0x8000), (1, 0xB000)):
        memory.write(base, np.full(2048, 0x5A, np.uint8))
        engine.submit(store_entry(index, cm.ESZ_2, base))
    engine.submit(store_entry(2, cm.ESZ_4, 0xD000))
    engine.run()
    assert engine.error_log == []
    return engine, desc


def faulting_command(kind, queue, desc):
    if kind == "decode":
        return {cm.Q_LOAD: cm.Load(tensor=1, size=[16, 0, 1, 1], tmem=FAULT_TMEM),
                cm.Q_MMA: cm.Mma(k=24, a=desc, b=desc),
                cm.Q_STORE: cm.Store(tensor=1, size=[16, 0, 1, 1], tmem=desc)}[queue]
    if kind == "watchdog":
        return cm.Nop(qsel=queue).wait(9, 0)
    if kind == "barrier":
        return cm.Nop(qsel=queue).arrive(9)
    if queue == cm.Q_LOAD:
        return cm.Load(tensor=1, size=[16, 64, 1, 1], tmem=FAULT_TMEM)
    return cm.Store(tensor=1, size=[16, 64, 1, 1], tmem=desc)


def younger_commands(queue, desc):
    """A TENSOR that moves entry 0, commands that write every destination, a BARRIER_INIT."""
    if queue == cm.Q_LOAD:
        return [cm.Tensor(index=0, esize=cm.ESZ_1, base=0x9000, extent=[16, 64, 1, 1],
                          stride=[16, 1024, 1024]),
                cm.Load(tensor=0, size=[16, 64, 1, 1], tmem=desc),
                cm.BarrierInit(bar=7, arrivals=1)]
    if queue == cm.Q_MMA:
        return [cm.Mma(k=16, n=8, tile=1, col_block=2, c_zero=False, a=desc, b=desc),
                cm.BarrierInit(bar=8, arrivals=1, qsel=cm.Q_MMA)]
    return [store_entry(0, cm.ESZ_2, 0xA000),
            cm.Store(tensor=0, size=[16, 64, 1, 1], tmem=desc),
            cm.StoreAcc(tensor=2, tile=1, col_block=2, n=8),
            cm.BarrierInit(bar=10, arrivals=1, qsel=cm.Q_STORE)]


def fault(engine, kind, queue, desc, behind=()):
    """Submit the faulting command and the commands queued behind it, and run them; returns
    the sequence numbers of the commands behind."""
    if kind == "axi" and queue == cm.Q_LOAD:
        engine.faults.reads.append((0x2400, 0x2410, 2))
    if kind == "axi" and queue == cm.Q_STORE:
        engine.faults.writes.append((0xB400, 0xB410, 3))
    _, seq = engine.submit(faulting_command(kind, queue, desc))
    for command in behind:
        engine.submit(command)
    engine.run()
    if kind == "watchdog":
        engine.expire_watchdogs()
    record = engine.error_history[-1]
    assert (record.queue, record.seq) == (queue, seq) and engine.halted[queue], record
    return range(seq + 1, seq + 1 + len(behind))


def submit_run(engine, commands):
    seqs = [engine.submit(command)[1] for command in commands]
    engine.run()
    return seqs


def effects(engine):
    """Everything a command can write, comparable with ==."""
    memory = engine.memory
    return dict(
        tmem=(engine.tmem.data.tobytes(), engine.tmem.defined.tobytes()),
        acc=(engine.acc.tobytes(), engine.acc_defined.tobytes()),
        memory=({n: page.tobytes() for n, page in memory.pages.items()},
                {n: mask.tobytes() for n, mask in memory.unknown.items()},
                {n: (v.tobytes(), m.tobytes()) for n, (v, m) in memory.alternate.items()}),
        tables=copy.deepcopy(engine.tables), choices=copy.deepcopy(engine.entry_choices),
        barriers=copy.deepcopy(engine.barriers), footprints=dict(engine.footprints))


def changed(before, engine):
    after = effects(engine)
    return [name for name in before if before[name] != after[name]]


def assert_partly_written(engine, queue, seqs, desc):
    """The younger commands count as started: every destination is left uncertain."""
    commands = {seq: engine.commands[(queue, seq)] for seq in seqs}
    for seq, command in commands.items():
        if command.opcode in (cm.OP_LOAD, cm.OP_STORE, cm.OP_STORE_ACC):
            assert (queue, seq) in engine.footprints, f"{command.name()} has no footprint"
    if queue == cm.Q_LOAD:
        assert len(engine.entry_choices[(0, 0)]) == 2
        with pytest.raises(ModelError):
            engine.tmem.read(desc.base, 2, desc.swizzle)
        # either entry's box may have been read
        [load] = [seq for seq, command in commands.items() if command.opcode == cm.OP_LOAD]
        assert engine.footprints[(queue, load)] == [(0x1000, 0x1800), (0x9000, 0x9400)]
    elif queue == cm.Q_MMA:
        assert not engine.acc_defined[1, :, 16:24].any()
    else:
        assert len(engine.entry_choices[(1, 0)]) == 2
        assert engine.memory.unknown[0xA000 // PAGE_BYTES][:2048].all()
        assert engine.memory.unknown[0xD000 // PAGE_BYTES][:2048].all()
    assert not any(barrier.initialized for barrier in engine.barriers)


EARLY = [("decode", queue) for queue in range(3)] + [("watchdog", queue) for queue in range(3)]
LATE = [("axi", cm.Q_LOAD), ("axi", cm.Q_STORE)] + [("barrier", queue) for queue in range(3)]


def statuses(engine, queue, seqs):
    status = {r.seq: r.status for r in engine.retirements[queue]}
    return {status.get(seq) for seq in seqs}


def runs_after_halt_clear(engine, queue, desc):
    engine.clear_halt(queue)
    seqs = submit_run(engine, younger_commands(queue, desc))
    return statuses(engine, queue, seqs) == {"done"}


@pytest.mark.parametrize("kind,queue", EARLY)
@pytest.mark.parametrize("queued", [True, False], ids=["queued", "after"])
def test_commands_behind_an_early_fault_have_no_effect(kind, queue, queued):
    """A decode error or watchdog expiry stops dispatch before any younger command starts."""
    engine, desc = halt_scene()
    before = effects(engine)
    younger = younger_commands(queue, desc)
    if queued:
        seqs = fault(engine, kind, queue, desc, behind=younger)
    else:
        fault(engine, kind, queue, desc)
        seqs = submit_run(engine, younger)
    assert statuses(engine, queue, seqs) == {"cancel"}
    assert changed(before, engine) == []
    assert runs_after_halt_clear(engine, queue, desc)


@pytest.mark.parametrize("kind,queue", LATE)
@pytest.mark.parametrize("queued", [True, False], ids=["queued", "before_seen"])
def test_commands_behind_a_late_fault_are_partly_written(kind, queue, queued):
    """Queued behind a late fault, or submitted before its halt is seen, a command may have
    started before the engine halted."""
    engine, desc = halt_scene()
    younger = younger_commands(queue, desc)
    if queued:
        seqs = fault(engine, kind, queue, desc, behind=younger)
    else:
        fault(engine, kind, queue, desc)
        seqs = submit_run(engine, younger)
    assert statuses(engine, queue, seqs) == {"cancel"}
    assert_partly_written(engine, queue, seqs, desc)


@pytest.mark.parametrize("kind,queue", LATE)
def test_commands_after_a_seen_halt_have_no_effect(kind, queue):
    engine, desc = halt_scene()
    fault(engine, kind, queue, desc)
    engine.halt_seen(queue)
    before = effects(engine)
    seqs = submit_run(engine, younger_commands(queue, desc))
    assert statuses(engine, queue, seqs) == {"cancel"}
    assert changed(before, engine) == []
    assert runs_after_halt_clear(engine, queue, desc)


def test_store_acc_after_halt_clear_reads_the_region_before_the_fault():
    engine, desc = halt_scene()
    region = engine.acc[1, :, 16:24].copy()
    fault(engine, "barrier", cm.Q_MMA, desc)
    engine.halt_seen(cm.Q_MMA)
    submit_run(engine, younger_commands(cm.Q_MMA, desc)[:1])
    engine.clear_halt(cm.Q_MMA)
    engine.clear_halt(cm.Q_STORE)
    store_acc(engine, 0xE000, 1, 2, 8, table_index=3)
    engine.run()
    assert engine.retirements[cm.Q_STORE][-1].status == "done"
    assert np.array_equal(engine.memory.read(0xE000, 64 * 32).view("<u4").reshape(64, 8),
                          region)


def test_halt_clear_ends_the_uncertain_window():
    engine, desc = halt_scene()
    fault(engine, "axi", cm.Q_LOAD, desc)
    engine.clear_halt(cm.Q_LOAD)
    engine.faults.reads.clear()
    seqs = submit_run(engine, younger_commands(cm.Q_LOAD, desc))
    assert statuses(engine, cm.Q_LOAD, seqs) == {"done"}
    assert (0, 0) not in engine.entry_choices


def test_store_after_halt_clear_defines_the_faulted_box():
    engine, desc = halt_scene()
    fault(engine, "axi", cm.Q_STORE, desc)
    faulted = engine.tmem.read(desc.base, 64 * desc.stride, desc.swizzle).copy()
    engine.clear_halt(cm.Q_STORE)
    engine.faults.writes.clear()
    fresh = np.arange(1024).astype(np.uint8) ^ 0xC3
    engine.tmem.write(2048, fresh, cm.SWZ_NONE)
    seqs = submit_run(engine, [cm.Store(tensor=1, size=[16, 32, 1, 1],
                                        tmem=cm.TmemDesc(2048, 2, cm.SWZ_NONE))])
    assert statuses(engine, cm.Q_STORE, seqs) == {"done"}

    # faulted data rejected under the later box
    seen = engine.memory.copy()
    assert engine.memory.compare(seen) == []
    seen.write(0xB000, faulted[:1024])
    differing = int((faulted[:1024] != fresh).sum())
    assert differing > 0 and len(engine.memory.compare(seen, limit=2048)) == differing

    # beyond the later box either value still passes
    seen = engine.memory.copy()
    seen.write(0xB400, faulted[1024:2048])
    assert engine.memory.compare(seen) == []


# YOUNGER MMAS AFTER A BARRIER ERROR
def chained(desc):
    return cm.Mma(k=16, n=8, tile=1, col_block=2, c_zero=False, a=desc, b=desc)


def cut_scene():
    """Two chained MMAs on the halt scene's region behind an MMA-queue barrier error, and the
    region before them, after one and after both, as a fault-free run leaves it."""
    engine, desc = halt_scene()
    clean, _ = halt_scene()
    results = [clean.acc[1, :, 16:24].copy()]
    for _ in range(2):
        submit_run(clean, [chained(desc)])
        results.append(clean.acc[1, :, 16:24].copy())
    fault(engine, "barrier", cm.Q_MMA, desc, behind=[chained(desc), chained(desc)])
    return engine, results


def region_after(results, cut):
    """The region after the first cut steps, eight one-block steps per MMA."""
    mma, blocks = divmod(cut, 8)
    region = results[mma].copy()
    if mma < 2:
        region[:8 * blocks] = results[mma + 1][:8 * blocks]
    return region


@pytest.mark.parametrize("cut", [0, 3, 8, 13, 16])
def test_younger_mmas_after_a_barrier_error_resolve_to_one_cut(cut):
    engine, results = cut_scene()
    assert not engine.acc_defined[1, :, 16:24].any()
    region = region_after(results, cut)
    assert engine.resolve_cut([(1, 16, region)]) == [cut]
    assert engine.acc_defined[1, :, 16:24].all()
    assert np.array_equal(engine.acc[1, :, 16:24], region)


def test_a_region_that_no_cut_explains_is_reported():
    engine, results = cut_scene()
    region = results[0].copy()
    region[24:32] = results[1][24:32]  # the fourth step written, the first three not
    assert engine.resolve_cut([(1, 16, region)]) == []


def test_cut_holds_across_read_backs():
    engine, results = cut_scene()
    region = region_after(results, 5)
    assert engine.resolve_cut([(1, 16, region[:, :4])]) == [5]
    # rows written by steps 1 to 5 read back later must agree with the same cut
    assert engine.resolve_cut([(1, 20, region_after(results, 6)[:, 4:])]) == []


def test_store_acc_of_a_cut_region_leaves_its_bytes_to_the_read_back():
    engine, results = cut_scene()
    engine.halt_seen(cm.Q_MMA)
    store_acc(engine, 0xE000, 1, 2, 8, table_index=3)
    engine.run()
    assert engine.retirements[cm.Q_STORE][-1].status == "done"
    assert engine.memory.unknown[0xE000 // PAGE_BYTES][:64 * 32].all()
    assert engine.resolve_cut([(1, 16, results[2])]) == [16]


def test_mma_sent_after_a_seen_halt_adds_no_steps():
    engine, results = cut_scene()
    engine.halt_seen(cm.Q_MMA)
    submit_run(engine, [chained(cm.TmemDesc(0, 2, cm.SWZ_2))])
    assert len(engine.cut_steps) == 16
    assert engine.resolve_cut([(1, 16, results[0])]) == [0]


# MMA
def run_mma(k, n, fmt=cm.FMT_FP16, chained=1, fast=True, seed=0, integer=False):
    rng = np.random.default_rng(seed)
    dtype = np.float16 if fmt == cm.FMT_FP16 else ml_dtypes.bfloat16
    if integer:
        a = rng.integers(-4, 5, (64, k)).astype(np.float64)
        b = rng.integers(-4, 5, (n, k)).astype(np.float64)
    else:
        a = rng.standard_normal((64, k)) * np.exp2(rng.integers(-4, 4, (64, k)))
        b = rng.standard_normal((n, k)) * np.exp2(rng.integers(-4, 4, (n, k)))
    a_codes = a.astype(dtype).view(np.uint16)
    b_codes = b.astype(dtype).view(np.uint16)
    memory = GlobalMemory()
    engine = Engine(memory, fast=fast)
    a_desc = stage(engine, memory, a_codes, 0x10000, 0, 0)
    b_desc = stage(engine, memory, b_codes, 0x40000, 64 * a_desc.stride, 1)
    for index in range(chained):
        engine.submit(cm.Mma(a_fmt=fmt, b_fmt=fmt, k=k, n=n, col_block=2, tile=1,
                             c_zero=index == 0, a=a_desc, b=b_desc))
    store_acc(engine, 0x80000, 1, 2, n)
    engine.run()
    assert engine.error_log == []
    out = read_matrix(memory, 0x80000, 64, n)
    return out, a_codes.view(dtype).astype(np.float64), b_codes.view(dtype).astype(np.float64)


@pytest.mark.parametrize("fmt", [cm.FMT_FP16, cm.FMT_BF16])
def test_mma_exact_against_float64_matmul(fmt):
    out, a, b = run_mma(128, 24, fmt, chained=2, integer=True)
    assert np.array_equal(out.astype(np.float64), 2 * (a @ b.T))


def test_mma_close_to_float64_matmul():
    out, a, b = run_mma(64, 16, seed=3)
    reference = a @ b.T
    assert np.allclose(out, reference, rtol=2e-6, atol=1e-6 * np.abs(reference).max())


def test_mma_vector_path_matches_fused_step():
    fast, _, _ = run_mma(32, 8, seed=5)
    slow, _, _ = run_mma(32, 8, seed=5, fast=False)
    assert np.array_equal(fast.view(np.uint32), slow.view(np.uint32))


def special_heavy_codes(rng, fmt, shape):
    """Codes over a wide exponent spread with zeros, subnormals, infinities and NaNs mixed in."""
    if fmt in ("fp16", "bf16"):
        bits = 16
        exp_bits = 5 if fmt == "fp16" else 8
        frac_bits = bits - 1 - exp_bits
        top = (1 << exp_bits) - 1
        exponent = rng.integers(0, top + 1, shape)
        exponent = np.where(rng.random(shape) < 0.8, rng.integers(top // 2 - 6, top // 2 + 7,
                                                                  shape), exponent)
        frac = rng.integers(0, 1 << frac_bits, shape)
        sign = rng.integers(0, 2, shape)
        codes = (sign << (bits - 1)) | (exponent << frac_bits) | frac
        codes = np.where(rng.random(shape) < 0.05, sign << (bits - 1), codes)
        return codes.astype(np.int64)
    return rng.integers(0, 256, shape).astype(np.int64)


@pytest.mark.parametrize("a_fmt,b_fmt", [("fp16", "fp16"), ("bf16", "bf16"), ("e4m3", "e4m3"),
                                         ("e5m2", "e5m2"), ("e4m3", "e5m2"), ("int8", "int8")])
def test_fused_block_matches_fused_step(a_fmt, b_fmt):
    rng = np.random.default_rng(7)
    products = 16 if a_fmt in ("fp16", "bf16") else 32
    mismatches = []
    for trial in range(6):
        a = special_heavy_codes(rng, a_fmt, (8, products))
        b = special_heavy_codes(rng, b_fmt, (8, products))
        c = rng.integers(0, 1 << 32, (8, 8)).astype(np.uint32)
        if trial % 2:
            exponent = rng.integers(100, 156, (8, 8)).astype(np.uint32)
            c = (c & 0x807FFFFF) | (exponent << 23)
        if trial == 5:
            c[:] = np.uint32(0x80000000)
            a[:4] = np.int64(1 << (15 if a_fmt in ("fp16", "bf16") else 7))
        out = fused_block(a_fmt, b_fmt, a, b, c)
        for row in range(8):
            for col in range(8):
                want = fused_step(a_fmt, b_fmt, [int(x) for x in a[row]],
                                  [int(x) for x in b[col]], int(c[row, col]))
                if want != int(out[row, col]):
                    mismatches.append((trial, row, col, hex(want), hex(int(out[row, col]))))
    assert mismatches == []


def test_mma_reads_undefined_accumulator():
    memory = GlobalMemory()
    engine = Engine(memory)
    codes = fp16(np.ones((64, 16)))
    a_desc = stage(engine, memory, codes, 0x1000, 0, 0)
    engine.submit(cm.Mma(k=16, n=8, c_zero=False, a=a_desc, b=a_desc))
    with pytest.raises(ModelError):
        engine.run()


def test_tensor_behind_a_late_fault_leaves_either_entry():
    faults = AxiFaults(reads=[(0x1040, 0x1050, 2)])
    memory = GlobalMemory()
    engine = Engine(memory, faults=faults)
    codes = fp16(np.ones((64, 32)))
    place(memory, 0x1000, codes, 64)
    engine.submit(cm.Tensor(index=4, esize=cm.ESZ_2, base=0x9000, extent=[32, 64, 1, 1],
                            stride=[64, 4096, 4096]))
    engine.submit(cm.Tensor(index=3, esize=cm.ESZ_2, base=0x1000, extent=[32, 64, 1, 1],
                            stride=[64, 4096, 4096]))
    engine.submit(cm.Load(tensor=3, size=[32, 64, 1, 1], tmem=cm.TmemDesc(0, 4, cm.SWZ_4)))
    engine.submit(cm.Tensor(index=4, esize=cm.ESZ_1, base=0x13000000, extent=[64, 64, 1, 1],
                            stride=[64, 4096, 4096]))
    engine.submit(cm.Load(tensor=4, size=[64, 16, 1, 1], tmem=cm.TmemDesc(512, 4, cm.SWZ_4)))
    engine.run()
    assert [r.status for r in engine.retirements[0]] == ["done", "done", "fault", "cancel",
                                                         "cancel"]
    # the cancelled LOAD may have read the box of the old or of the new entry 4
    footprint = engine.footprints[(cm.Q_LOAD, 4)]
    assert footprint == [(0x9000, 0x9400), (0x13000000, 0x13000400)]
    # after HALT_CLEAR the entry is unknown until a TENSOR writes it again
    engine.clear_halt(cm.Q_LOAD)
    engine.submit(cm.Load(tensor=4, size=[64, 16, 1, 1], tmem=cm.TmemDesc(512, 4, cm.SWZ_4)))
    with pytest.raises(ModelError):
        engine.run()
    engine.queues[cm.Q_LOAD].clear()
    engine.submit(cm.Tensor(index=4, esize=cm.ESZ_1, base=0x2000, extent=[64, 16, 1, 1],
                            stride=[64, 1024, 1024]))
    engine.submit(cm.Load(tensor=4, size=[64, 16, 1, 1], tmem=cm.TmemDesc(512, 4, cm.SWZ_4)))
    engine.run()
    assert engine.retirements[0][-1].status == "done"


def test_tensor_behind_a_waiting_command_is_not_taken():
    engine = Engine(faults=AxiFaults(reads=[(0x1000, 0x1010, 3)]))
    engine.submit(cm.Tensor(index=3, esize=cm.ESZ_2, base=0x1000, extent=[32, 64, 1, 1],
                            stride=[64, 4096, 4096]))
    engine.submit(cm.Load(tensor=3, size=[32, 64, 1, 1], tmem=cm.TmemDesc(0, 4, cm.SWZ_4)))
    engine.submit(cm.Nop().wait(9, 0))
    engine.submit(cm.Tensor(index=4, esize=cm.ESZ_1, base=0x5000, extent=[64, 1, 1, 1]))
    engine.run()
    assert engine.entry_choices == {}


def test_interrupt_status():
    engine = Engine()
    engine.submit(cm.Nop(irq=True))
    engine.run()
    assert engine.irq_status == (1 << 1) | (1 << 4)
    engine.clear_irq(0x7F)
    engine.submit(cm.BarrierInit(bar=1, arrivals=1, qsel=cm.Q_MMA))
    engine.submit(cm.Nop(qsel=cm.Q_MMA, irq=True).wait(1, 0))
    engine.run()
    assert engine.irq_status == 0  # the MMA queue waits
    engine.submit(cm.Nop(qsel=cm.Q_STORE, irq=True).arrive(9))  # uninitialized barrier
    engine.submit(cm.Nop(qsel=cm.Q_STORE, irq=True))  # cancelled behind the fault
    engine.run()
    assert engine.irq_status == 1 | (1 << 3) | (1 << 6)
    engine.clear_irq(1)
    engine.submit(cm.Nop().arrive(1))
    engine.run()
    assert engine.irq_status == (1 << 2) | (1 << 3) | (1 << 4) | (1 << 5) | (1 << 6)
