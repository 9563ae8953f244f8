"""Command routing, validation and request contents, written from the interface rules."""

from cmd_fields import (BARRIER_INIT, E4M3, E5M2, FMT_RSVD, FP4, LOAD, MMA, NOP, OUT_E4M3, OUT_E5M2,
                        OUT_RAW, Q_LOAD, Q_MMA, Q_RSVD, Q_STORE, STORE, STORE_ACC, TENSOR, header,
                        payload)

TMEM_CHUNKS = 16384
ESIZE_BYTES = {0: 1, 1: 2, 2: 4}
FORMAT_BITS = {0: 16, 1: 16, 2: 32, 3: 8, 4: 8, 5: 8, 6: 4}
FORMAT_SLICE = {0: 16, 1: 16, 2: 8, 3: 32, 4: 32, 5: 32, 6: 64}
OUT_ESIZE = {0: 2, 1: 2, 2: 1, 3: 1, 4: 0, 5: 0}


def route(beat):
    hdr = header(beat)
    if hdr["opcode"] == LOAD:
        return Q_LOAD
    if hdr["opcode"] == MMA:
        return Q_MMA
    if hdr["opcode"] in (STORE, STORE_ACC):
        return Q_STORE
    return Q_LOAD if hdr["qsel"] == Q_RSVD else hdr["qsel"]


def empty_tables():
    entry = {"esize": 0, "base": 0, "extent0": 0, "extent1": 0, "extent2": 0, "extent3": 0,
             "stride1": 0, "stride2": 0, "stride3": 0}
    return {Q_LOAD: [dict(entry) for _ in range(8)], Q_STORE: [dict(entry) for _ in range(8)]}


def tensor_entry(fields):
    return {key: fields[key] for key in ("esize", "base", "extent0", "extent1", "extent2",
                                         "extent3", "stride1", "stride2", "stride3")}


def signed(value, bits=21):
    return value - (1 << bits) if value >> (bits - 1) else value


def conflict_free(desc, row_chunks):
    stride, mode, base = desc["stride"], desc["swizzle"], desc["base"]
    power = any(stride == 1 << j and mode == j and base % stride == 0 for j in range(1, 7))
    wide = stride > 0 and stride % 64 == 0 and (stride // 64) % 2 == 1 and mode == 6
    return (power or wide) and row_chunks <= stride


def side_conflict_free(desc, row_chunks):
    """Scale and metadata descriptors: the A/B rule, or one-chunk rows in consecutive chunks."""
    return conflict_free(desc, row_chunks) or (
        desc["stride"] == 1 and desc["swizzle"] == 0 and row_chunks == 1)


def in_tmem(desc, rows, row_chunks):
    return desc["base"] + (rows - 1) * desc["stride"] + row_chunks <= TMEM_CHUNKS


def validate(beat, tables, build):
    """Decode error name of a command at dispatch, or NONE."""
    hdr = header(beat)
    opcode, qsel = hdr["opcode"], hdr["qsel"]
    if opcode > BARRIER_INIT:
        return "OPCODE"
    if opcode in (NOP, TENSOR, BARRIER_INIT) and qsel == Q_RSVD:
        return "QUEUE"
    if opcode == TENSOR and qsel == Q_MMA:
        return "QUEUE"
    fields = payload(beat) if opcode != NOP else {}

    if opcode in (LOAD, STORE):
        entry = tables[route(beat)][fields["tensor"]]
        if entry["esize"] == 3:
            return "FORMAT"
        size = ESIZE_BYTES[entry["esize"]]
        if (entry["extent0"] * size) % 16 or (fields["box_size0"] * size) % 16 \
                or (signed(fields["box_start0"]) * size) % 16:
            return "ALIGN"
        sizes = [fields[f"box_size{d}"] for d in range(4)]
        if 0 in sizes or sizes[0] * sizes[1] * sizes[2] * sizes[3] * size >= 1 << 32:
            return "BOX"
        rows = sizes[1] * sizes[2] * sizes[3]
        tmem = fields["tmem"]
        if tmem["base"] + (rows - 1) * tmem["stride"] + sizes[0] * size // 16 > TMEM_CHUNKS:
            return "TMEM_RANGE"
        return "NONE"

    if opcode == STORE_ACC:
        table = tables[Q_STORE]
        out = fields["out_fmt"]
        if out not in OUT_ESIZE or table[fields["tensor"]]["esize"] != OUT_ESIZE[out]:
            return "FORMAT"
        if fields["col_block"] * 8 + (fields["n_blocks_m1"] + 1) * 8 > 256:
            return "SHAPE"
        if out in (OUT_E4M3, OUT_E5M2) and not build["EnFp8Out"]:
            return "FEATURE"
        if fields["amax_en"] and table[fields["amax_tensor"]]["esize"] != 2:
            return "FORMAT"
        chunks = (fields["n_blocks_m1"] + 1) * 8 // 4
        if out != OUT_RAW and any(fields[f"{v}_en"] and fields[f"{v}_base"] + chunks > TMEM_CHUNKS
                                  for v in ("scale", "bias")):
            return "TMEM_RANGE"
        return "NONE"

    if opcode == MMA:
        a, b = fields["a_fmt"], fields["b_fmt"]
        if FMT_RSVD in (a, b) or not (a == b or {a, b} == {E4M3, E5M2}):
            return "FORMAT"
        if FP4 in (a, b) and 0 in (fields["scale_a"]["stride"], fields["scale_b"]["stride"]):
            return "FORMAT"
        k, n = fields["k"], (fields["n_blocks_m1"] + 1) * 8
        slice_k = FORMAT_SLICE[a] * (2 if fields["sparse"] else 1)
        if k == 0 or k % slice_k or fields["col_block"] * 8 + n > 256:
            return "SHAPE"
        if (fields["sparse"] and not build["EnSparse"]) or (FP4 in (a, b) and not build["EnFp4"]):
            return "FEATURE"
        a_chunks = k * FORMAT_BITS[a] // 8 // (2 if fields["sparse"] else 1) // 16
        b_chunks = k * FORMAT_BITS[b] // 8 // 16
        scale_chunks = -(-k // 512)
        meta_chunks = -(-k // 128)
        fp4, sparse = a == FP4, fields["sparse"]
        if not in_tmem(fields["a"], 64, a_chunks) or not in_tmem(fields["b"], n, b_chunks):
            return "TMEM_RANGE"
        if fp4 and not (in_tmem(fields["scale_a"], 64, scale_chunks)
                        and in_tmem(fields["scale_b"], n, scale_chunks)):
            return "TMEM_RANGE"
        if sparse and not in_tmem(fields["meta"], 64, meta_chunks):
            return "TMEM_RANGE"
        if not conflict_free(fields["a"], a_chunks) or not conflict_free(fields["b"], b_chunks):
            return "ALIGN"
        if fp4 and not (side_conflict_free(fields["scale_a"], scale_chunks)
                        and side_conflict_free(fields["scale_b"], scale_chunks)):
            return "ALIGN"
        if sparse and not side_conflict_free(fields["meta"], meta_chunks):
            return "ALIGN"
        return "NONE"

    if opcode == BARRIER_INIT and fields["arrivals"] == 0:
        return "BAR_INIT"
    return "NONE"


def load_bytes(beat, tables):
    fields = payload(beat)
    entry = tables[Q_LOAD][fields["tensor"]]
    count = ESIZE_BYTES.get(entry["esize"], 0)
    for d in range(4):
        count *= fields[f"box_size{d}"]
    return count


def expected_request(beat, tables, slot):
    """Engine request of a dispatched LOAD, STORE, STORE_ACC or MMA."""
    opcode = header(beat)["opcode"]
    fields = payload(beat)
    if opcode == MMA:
        request = {key: fields[key] for key in ("a_fmt", "b_fmt", "k", "n_blocks_m1", "col_block",
                                                "tile", "c_zero", "sparse", "a", "b", "meta",
                                                "scale_a", "scale_b")}
        request["slot"] = slot
        return request
    box_start = {f"start{d}": fields[f"box_start{d}"] for d in range(4)}
    zero_tensor = {key: 0 for key in tables[Q_LOAD][0]}
    if opcode == LOAD:
        return {"slot": slot, "tensor": tables[Q_LOAD][fields["tensor"]],
                "box": {**box_start, **{f"size{d}": fields[f"box_size{d}"] for d in range(4)}},
                "tmem": fields["tmem"]}
    request = {"slot": slot, "from_acc": int(opcode == STORE_ACC),
               "tensor": tables[Q_STORE][fields["tensor"]]}
    if opcode == STORE:
        request.update(box={**box_start, **{f"size{d}": fields[f"box_size{d}"] for d in range(4)}},
                       tmem=fields["tmem"],
                       epi={key: 0 for key in ("tile", "col_block", "n_blocks_m1", "out_fmt",
                                               "relu", "scale_en", "bias_en", "scale_base",
                                               "bias_base", "amax_en", "acc_int")},
                       amax_tensor=zero_tensor,
                       **{f"amax_start{d}": 0 for d in range(4)})
    else:
        n = (fields["n_blocks_m1"] + 1) * 8
        request.update(box={**box_start, "size0": n, "size1": 64, "size2": 1, "size3": 1},
                       tmem={"swizzle": 0, "stride": 0, "base": 0},
                       epi={key: fields[key] for key in ("tile", "col_block", "n_blocks_m1",
                                                         "out_fmt", "relu", "scale_en", "bias_en",
                                                         "scale_base", "bias_base", "amax_en",
                                                         "acc_int")},
                       amax_tensor=tables[Q_STORE][fields["amax_tensor"]],
                       **{f"amax_start{d}": fields[f"amax_start{d}"] for d in range(4)})
    return request
