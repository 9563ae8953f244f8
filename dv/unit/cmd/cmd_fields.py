"""Bit layouts of the command beat and the engine requests, packed most significant field first."""

NOP, LOAD, TENSOR, MMA, STORE, STORE_ACC, BARRIER_INIT = range(7)
Q_LOAD, Q_MMA, Q_STORE, Q_RSVD = range(4)
FP16, BF16, TF32, E4M3, E5M2, INT8, FP4, FMT_RSVD = range(8)
OUT_RAW, OUT_FP32, OUT_FP16, OUT_BF16, OUT_E4M3, OUT_E5M2 = range(6)
ESZ_1, ESZ_2, ESZ_4 = range(3)
SWZ_NONE, SWZ_2, SWZ_4, SWZ_8, SWZ_16, SWZ_32, SWZ_64 = range(7)

ERR = {
    "NONE": 0, "OPCODE": 1, "QUEUE": 2, "ALIGN": 3, "TMEM_RANGE": 4, "FORMAT": 5,
    "SHAPE": 6, "FEATURE": 7, "BOX": 8, "BAR_INIT": 9, "AXI_SLVERR": 10,
    "AXI_DECERR": 11, "SPARSE_IDX": 12, "BAR_UNINIT": 13, "BAR_COUNT": 14,
    "BAR_BYTES": 15, "WATCHDOG": 16, "CANCELLED": 17,
}


def array(name, count, width, low=0):
    """Packed array [count-1+low:low], highest index first."""
    return [(f"{name}{i}", width) for i in range(count - 1 + low, low - 1, -1)]


HDR = [("rsvd", 12), ("arrive_bar", 5), ("arrive_en", 1), ("wait_parity", 1),
       ("wait_bar", 5), ("wait_en", 1), ("irq", 1), ("qsel", 2), ("opcode", 4)]
TMEM = [("swizzle", 3), ("stride", 14), ("base", 14)]
TENSOR_PAYLOAD = ([("rsvd_hi", 4)] + array("stride", 3, 32, low=1) + array("extent", 4, 20)
                  + [("base", 36), ("rsvd_lo", 3), ("esize", 2), ("index", 3)])
COPY_PAYLOAD = ([("rsvd", 58), ("tmem", TMEM)] + array("box_size", 4, 12)
                + array("box_start", 4, 21) + [("tensor", 3)])
MMA_PAYLOAD = [("rsvd", 34), ("scale_b", TMEM), ("scale_a", TMEM), ("meta", TMEM), ("b", TMEM),
               ("a", TMEM), ("sparse", 1), ("c_zero", 1), ("tile", 1), ("col_block", 5),
               ("n_blocks_m1", 5), ("k", 16), ("b_fmt", 3), ("a_fmt", 3)]
ACC_PAYLOAD = ([("rsvd", 3), ("acc_int", 1)] + array("amax_start", 4, 21)
               + [("amax_tensor", 3), ("amax_en", 1), ("bias_base", 14), ("scale_base", 14),
                  ("bias_en", 1), ("scale_en", 1), ("relu", 1), ("out_fmt", 3),
                  ("n_blocks_m1", 5), ("col_block", 5), ("tile", 1)]
               + array("box_start", 4, 21) + [("tensor", 3)])
INIT_PAYLOAD = [("rsvd", 171), ("bytes", 32), ("arrivals", 16), ("bar", 5)]
PAYLOADS = {LOAD: COPY_PAYLOAD, STORE: COPY_PAYLOAD, TENSOR: TENSOR_PAYLOAD, MMA: MMA_PAYLOAD,
            STORE_ACC: ACC_PAYLOAD, BARRIER_INIT: INIT_PAYLOAD}

TENSOR_DESC = [("esize", 2), ("base", 36)] + array("extent", 4, 20) + array("stride", 3, 32, low=1)
BOX = array("start", 4, 21) + array("size", 4, 12)
LOAD_REQ = [("slot", 5), ("tensor", TENSOR_DESC), ("box", BOX), ("tmem", TMEM)]
EPI = [("tile", 1), ("col_block", 5), ("n_blocks_m1", 5), ("out_fmt", 3), ("relu", 1),
       ("scale_en", 1), ("bias_en", 1), ("scale_base", 14), ("bias_base", 14), ("amax_en", 1),
       ("acc_int", 1)]
STORE_REQ = ([("slot", 5), ("from_acc", 1), ("tensor", TENSOR_DESC), ("box", BOX), ("tmem", TMEM),
              ("epi", EPI), ("amax_tensor", TENSOR_DESC)] + array("amax_start", 4, 21))
MMA_REQ = [("slot", 5), ("a_fmt", 3), ("b_fmt", 3), ("k", 16), ("n_blocks_m1", 5),
           ("col_block", 5), ("tile", 1), ("c_zero", 1), ("sparse", 1), ("a", TMEM), ("b", TMEM),
           ("meta", TMEM), ("scale_a", TMEM), ("scale_b", TMEM)]
DONE = [("valid", 1), ("slot", 5), ("err", 5), ("addr", 40), ("bytes", 32)]
ARRIVE = [("valid", 1), ("bar", 5), ("bytes", 32)]


def width(layout):
    return sum(w if isinstance(w, int) else width(w) for _, w in layout)


def pack(layout, values):
    """Pack a dict (nested for sub-structs, missing fields zero) into an integer."""
    result = 0
    for name, w in layout:
        if isinstance(w, int):
            value = values.get(name, 0)
            assert 0 <= value < (1 << w), f"{name}={value} does not fit {w} bits"
            result = (result << w) | value
        else:
            result = (result << width(w)) | pack(w, values.get(name, {}))
    return result


def unpack(layout, value):
    fields = {}
    shift = width(layout)
    for name, w in layout:
        size = w if isinstance(w, int) else width(w)
        shift -= size
        part = (value >> shift) & ((1 << size) - 1)
        fields[name] = part if isinstance(w, int) else unpack(w, part)
    return fields


def command(opcode, payload=None, qsel=0, irq=0, wait=None, arrive=None):
    """One 256-bit beat. wait is (barrier, parity), arrive a barrier index."""
    hdr = {"opcode": opcode, "qsel": qsel, "irq": irq}
    if wait is not None:
        hdr.update(wait_en=1, wait_bar=wait[0], wait_parity=wait[1])
    if arrive is not None:
        hdr.update(arrive_en=1, arrive_bar=arrive)
    body = pack(PAYLOADS[opcode], payload or {}) if opcode in PAYLOADS else 0
    return (body << 32) | pack(HDR, hdr)


def header(beat):
    return unpack(HDR, beat & 0xFFFFFFFF)


def payload(beat):
    opcode = beat & 0xF
    return unpack(PAYLOADS[opcode], beat >> 32)


def signed21(value):
    return value & ((1 << 21) - 1)
