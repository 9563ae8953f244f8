// Command validation pipeline ahead of the dispatch stage of one queue.
module ywm_cmd_decode
  import ywm_pkg::*;
#(
    parameter queue_e Queue = Q_LOAD,
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    parameter bit EnFp8Out = 1'b1
) (
    input  logic         clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         rst_ni,        // assertions only
    /* verilator lint_on UNUSEDSIGNAL */
    input  cmd_t         stage1_cmd_i,
    input  logic         stage2_en_i,
    input  cmd_t         stage2_cmd_i,
    input  logic         stage3_en_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t         stage3_cmd_i,  // payload only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         head_en_i,
    output err_e         pre_err_o,     // final unless the command needs a tensor entry
    output logic   [2:0] copy_align_o,  // box misaligned, per element size code
    output logic         copy_box_o,
    output logic   [2:0] copy_range_o,  // tmem range exceeded, per element size code
    output logic   [2:0] copy_huge_o,   // box of 4 GiB or more, per element size code
    output esize_e       acc_esize_o,   // element size the output format needs
    output logic         acc_format_o,
    output logic         acc_shape_o,
    output logic         acc_range_o,   // scale or bias vector past the end of tmem
    output logic         acc_feature_o
);

  `include "ywm_assert.svh"

  localparam int unsigned SpanWidth = 32;
  localparam logic [SpanWidth-1:0] TmemChunks = SpanWidth'(TmemBytes / ChunkBytes);
  localparam logic [15:0] SizeSaturation = 16'h8000;

  // Kinds held besides NOP, TENSOR and BARRIER_INIT
  localparam bit HasCopy = Queue == Q_LOAD || Queue == Q_STORE;
  localparam bit HasMma = Queue == Q_MMA;
  localparam bit HasAcc = Queue == Q_STORE;

  // Element size shift of a format, as log2 of bits over 128.
  function automatic logic [2:0] chunk_shift(input fmt_e fmt);
    logic [2:0] shift;
    unique case (fmt)
      FMT_FP16, FMT_BF16: shift = 3'd3;
      FMT_TF32: shift = 3'd2;
      FMT_FP4: shift = 3'd5;
      default: shift = 3'd4;
    endcase
    return shift;
  endfunction

  // log2 of the K slice of a format.
  function automatic logic [2:0] slice_shift(input fmt_e fmt);
    logic [2:0] shift;
    unique case (fmt)
      FMT_FP16, FMT_BF16: shift = 3'd4;
      FMT_TF32: shift = 3'd3;
      FMT_FP4: shift = 3'd6;
      default: shift = 3'd5;
    endcase
    return shift;
  endfunction

  function automatic logic conflict_free(input tmem_desc_t desc,
                                         input logic [ChunkAddrWidth:0] row_chunks);
    logic pow2_ok;
    logic wide_ok;
    pow2_ok = 1'b0;
    for (int j = 1; j <= 6; j++) begin
      if (32'(desc.stride) == (32'd1 << j) && 32'(desc.swizzle) == j &&
          (32'(desc.base) & ((32'd1 << j) - 1)) == 0) begin
        pow2_ok = 1'b1;
      end
    end
    wide_ok = desc.stride[5:0] == '0 && desc.stride[6] && desc.swizzle == SWZ_64;
    return (pow2_ok || wide_ok) && (row_chunks <= {1'b0, desc.stride});
  endfunction

  // A scale or metadata row of one chunk may also sit in consecutive unswizzled chunks.
  function automatic logic side_conflict_free(input tmem_desc_t desc,
                                              input logic [ChunkAddrWidth:0] row_chunks);
    return conflict_free(desc, row_chunks) ||
        (desc.stride == ChunkAddrWidth'(1) && desc.swizzle == SWZ_NONE && row_chunks == 15'd1);
  endfunction

  // Queue that the command port gives a command
  function automatic queue_e route(input opcode_e opcode, input queue_e qsel);
    queue_e queue;
    unique case (opcode)
      OP_LOAD: queue = Q_LOAD;
      OP_MMA: queue = Q_MMA;
      OP_STORE, OP_STORE_ACC: queue = Q_STORE;
      default: queue = qsel == Q_RSVD ? Q_LOAD : qsel;
    endcase
    return queue;
  endfunction

  // Nothing here is reset. The queue reads a stage only while its valid bit is
  // set, and the head outputs only while its dispatch stage holds a command.

  // HEADER AND BARRIER_INIT
  // Payload views: each check reads only the fields of its own command kind.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_hdr_t hdr1;
  bar_init_payload_t init1;
  /* verilator lint_on UNUSEDSIGNAL */
  err_e hdr_err1;

  assign hdr1  = stage1_cmd_i.hdr;
  assign init1 = bar_init_payload_t'(stage1_cmd_i.payload);

  // NOP, TENSOR and BARRIER_INIT reach a queue only under its own qsel, and
  // qsel 3 reaches only the load queue, so each queue keeps one qsel check.
  always_comb begin
    if (!(hdr1.opcode inside {OP_NOP, OP_LOAD, OP_TENSOR, OP_MMA, OP_STORE, OP_STORE_ACC,
                              OP_BARRIER_INIT})) begin
      hdr_err1 = ERR_OPCODE;
    end else if (Queue == Q_LOAD && hdr1.qsel == Q_RSVD &&
                 hdr1.opcode inside {OP_NOP, OP_TENSOR, OP_BARRIER_INIT}) begin
      hdr_err1 = ERR_QUEUE;
    end else if (HasMma && hdr1.opcode == OP_TENSOR) begin
      hdr_err1 = ERR_QUEUE;
    end else begin
      hdr_err1 = ERR_NONE;
    end
  end

  err_e hdr_err2_q;
  logic init_bad2_q;

  always_ff @(posedge clk_i) begin
    if (stage2_en_i) begin
      hdr_err2_q  <= hdr_err1;
      init_bad2_q <= init1.arrivals == '0;
    end
  end

  err_e mma_err2;
  err_e pre_err2;

  always_comb begin
    pre_err2 = hdr_err2_q;
    if (hdr_err2_q == ERR_NONE) begin
      if (HasMma && stage2_cmd_i.hdr.opcode == OP_MMA) pre_err2 = mma_err2;
      else if (stage2_cmd_i.hdr.opcode == OP_BARRIER_INIT && init_bad2_q) pre_err2 = ERR_BAR_INIT;
    end
  end

  err_e pre_err3_q;

  always_ff @(posedge clk_i) begin
    if (stage3_en_i) pre_err3_q <= pre_err2;
    if (head_en_i) pre_err_o <= pre_err3_q;
  end

  // LOAD AND STORE
  if (HasCopy) begin : g_copy
    /* verilator lint_off UNUSEDSIGNAL */
    copy_payload_t copy1;
    copy_payload_t copy2;
    copy_payload_t copy3;
    /* verilator lint_on UNUSEDSIGNAL */

    assign copy1 = copy_payload_t'(stage1_cmd_i.payload);
    assign copy2 = copy_payload_t'(stage2_cmd_i.payload);
    assign copy3 = copy_payload_t'(stage3_cmd_i.payload);

    // Stage 1: rows and stride, saturated above the tmem size
    logic [23:0] size12_full;
    logic [25:0] size3_stride_full;
    logic [15:0] size12_sat;
    logic [15:0] size3_stride_sat;

    assign size12_full = copy1.box_size[1] * copy1.box_size[2];
    assign size3_stride_full = copy1.box_size[3] * copy1.tmem.stride;
    assign size12_sat = (size12_full > 24'(SizeSaturation)) ? SizeSaturation : size12_full[15:0];
    assign size3_stride_sat = (size3_stride_full > 26'(SizeSaturation)) ? SizeSaturation :
        size3_stride_full[15:0];

    // Stage 1: box size toward the 4 GiB limit
    logic [23:0] box01_1;
    logic [23:0] box23_1;

    assign box01_1 = copy1.box_size[0] * copy1.box_size[1];
    assign box23_1 = copy1.box_size[2] * copy1.box_size[3];

    logic [15:0] size12_q;
    logic [15:0] size3_stride_q;
    logic [23:0] box01_2_q;
    logic [23:0] box23_2_q;

    always_ff @(posedge clk_i) begin
      if (stage2_en_i) begin
        size12_q <= size12_sat;
        size3_stride_q <= size3_stride_sat;
        box01_2_q <= box01_1;
        box23_2_q <= box23_1;
      end
    end

    // Stage 2: row span, alignment, empty box
    logic [31:0] copy_prod2;
    logic [2:0] copy_align2;
    logic copy_box2;
    logic [35:0] box_low2;
    logic [35:0] box_high2;

    always_comb begin
      copy_prod2 = size12_q * size3_stride_q;

      copy_align2[ESZ_1] = copy2.box_size[0][3:0] != '0 || copy2.box_start[0][3:0] != '0;
      copy_align2[ESZ_2] = copy2.box_size[0][2:0] != '0 || copy2.box_start[0][2:0] != '0;
      copy_align2[ESZ_4] = copy2.box_size[0][1:0] != '0 || copy2.box_start[0][1:0] != '0;
      copy_box2 = 1'b0;
      for (int d = 0; d < NumDims; d++) begin
        if (copy2.box_size[d] == '0) copy_box2 = 1'b1;
      end

      box_low2  = box01_2_q * box23_2_q[11:0];
      box_high2 = box01_2_q * box23_2_q[23:12];
    end

    logic [31:0] copy_prod3_q;
    logic [2:0] copy_align3_q;
    logic copy_box3_q;
    logic [35:0] box_low3_q;
    logic [35:0] box_high3_q;

    always_ff @(posedge clk_i) begin
      if (stage3_en_i) begin
        copy_prod3_q <= copy_prod2;
        copy_align3_q <= copy_align2;
        copy_box3_q <= copy_box2;
        box_low3_q <= box_low2;
        box_high3_q <= box_high2;
      end
    end

    // Stage 3: tmem range and box bytes per element size
    logic [ 2:0] copy_range3;
    /* verilator lint_off UNUSEDSIGNAL */  // only the bits from 2^30 up decide
    logic [47:0] box_elements3;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ 2:0] copy_huge3;

    // Box bytes are 2^32 or more once the element count reaches 2^(32 - log2 e).
    assign box_elements3 = 48'(box_low3_q) + {box_high3_q, 12'h000};
    assign copy_huge3[ESZ_1] = box_elements3[47:32] != '0;
    assign copy_huge3[ESZ_2] = box_elements3[47:31] != '0;
    assign copy_huge3[ESZ_4] = box_elements3[47:30] != '0;

    always_comb begin
      logic [SpanWidth-1:0] start_end;
      logic [SpanWidth-1:0] limit;
      start_end = SpanWidth'(copy3.tmem.base) + copy_prod3_q;
      limit = TmemChunks + SpanWidth'(copy3.tmem.stride);
      copy_range3 = '0;
      copy_range3[ESZ_1] = start_end + SpanWidth'(copy3.box_size[0] >> 4) > limit;
      copy_range3[ESZ_2] = start_end + SpanWidth'(copy3.box_size[0] >> 3) > limit;
      copy_range3[ESZ_4] = start_end + SpanWidth'(copy3.box_size[0] >> 2) > limit;
    end

    always_ff @(posedge clk_i) begin
      if (head_en_i) begin
        copy_align_o <= copy_align3_q;
        copy_box_o   <= copy_box3_q;
        copy_range_o <= copy_range3;
        copy_huge_o  <= copy_huge3;
      end
    end
  end else begin : g_no_copy
    assign copy_align_o = '0;
    assign copy_box_o   = 1'b0;
    assign copy_range_o = '0;
    assign copy_huge_o  = '0;
  end

  // MMA
  if (HasMma) begin : g_mma
    /* verilator lint_off UNUSEDSIGNAL */
    mma_payload_t mma1;
    mma_payload_t mma2;
    /* verilator lint_on UNUSEDSIGNAL */

    assign mma1 = mma_payload_t'(stage1_cmd_i.payload);
    assign mma2 = mma_payload_t'(stage2_cmd_i.payload);

    // Stage 1: shape, format and B spans
    logic mma_format_bad1;
    logic mma_k_bad1;
    logic mma_n_bad1;
    logic mma_feature_bad1;
    logic [2:0] k_shift1;
    logic [21:0] b_span1;
    logic [21:0] scale_b_span1;

    always_comb begin
      mma_format_bad1 = mma1.a_fmt == FMT_RSVD || mma1.b_fmt == FMT_RSVD ||
          !(mma1.a_fmt == mma1.b_fmt ||
            (mma1.a_fmt == FMT_E4M3 && mma1.b_fmt == FMT_E5M2) ||
            (mma1.a_fmt == FMT_E5M2 && mma1.b_fmt == FMT_E4M3)) ||
          ((mma1.a_fmt == FMT_FP4 || mma1.b_fmt == FMT_FP4) &&
           (mma1.scale_a.stride == '0 || mma1.scale_b.stride == '0));
      k_shift1 = slice_shift(mma1.a_fmt) + 3'(mma1.sparse);
      mma_k_bad1 = mma1.k == '0 || (mma1.k & ((16'd1 << k_shift1) - 16'd1)) != '0;
      mma_n_bad1 = ({1'b0, mma1.col_block} + {1'b0, mma1.n_blocks_m1}) > 6'd31;
      mma_feature_bad1 = (mma1.sparse && !EnSparse) ||
          ((mma1.a_fmt == FMT_FP4 || mma1.b_fmt == FMT_FP4) && !EnFp4);
      b_span1 = {mma1.n_blocks_m1, 3'b111} * mma1.b.stride;
      scale_b_span1 = {mma1.n_blocks_m1, 3'b111} * mma1.scale_b.stride;
    end

    logic mma_format_bad2_q;
    logic mma_k_bad2_q;
    logic mma_n_bad2_q;
    logic mma_feature_bad2_q;
    logic [21:0] b_span2_q;
    logic [21:0] scale_b_span2_q;

    always_ff @(posedge clk_i) begin
      if (stage2_en_i) begin
        mma_format_bad2_q <= mma_format_bad1;
        mma_k_bad2_q <= mma_k_bad1;
        mma_n_bad2_q <= mma_n_bad1;
        mma_feature_bad2_q <= mma_feature_bad1;
        b_span2_q <= b_span1;
        scale_b_span2_q <= scale_b_span1;
      end
    end

    // Stage 2: operand ends and bank conflicts
    logic [ChunkAddrWidth:0] a_row_chunks2;
    logic [ChunkAddrWidth:0] b_row_chunks2;
    logic [SpanWidth-1:0] a_end2;
    logic [SpanWidth-1:0] b_end2;
    logic [ChunkAddrWidth:0] scale_row_chunks2;
    logic [SpanWidth-1:0] scale_a_end2;
    logic [SpanWidth-1:0] scale_b_end2;
    logic mma_fp4_2;
    logic mma_sparse2;
    logic [ChunkAddrWidth:0] meta_row_chunks2;
    logic [SpanWidth-1:0] meta_end2;
    logic mma_range_bad2;
    logic mma_conflict2;

    always_comb begin
      a_row_chunks2 = 15'(mma2.k >> (chunk_shift(mma2.a_fmt) + 3'(mma2.sparse)));
      b_row_chunks2 = 15'(mma2.k >> chunk_shift(mma2.b_fmt));
      a_end2 = SpanWidth'(mma2.a.base) + (SpanWidth'(mma2.a.stride) << 6) -
          SpanWidth'(mma2.a.stride) + SpanWidth'(a_row_chunks2);
      b_end2 = SpanWidth'(mma2.b.base) + SpanWidth'(b_span2_q) + SpanWidth'(b_row_chunks2);

      // FP4 block scales, one byte per 32 elements of K
      mma_fp4_2 = EnFp4 && mma2.a_fmt == FMT_FP4;
      scale_row_chunks2 = 15'((17'(mma2.k) + 17'd511) >> 9);
      scale_a_end2 = SpanWidth'(mma2.scale_a.base) + (SpanWidth'(mma2.scale_a.stride) << 6) -
          SpanWidth'(mma2.scale_a.stride) + SpanWidth'(scale_row_chunks2);
      scale_b_end2 = SpanWidth'(mma2.scale_b.base) + SpanWidth'(scale_b_span2_q) +
          SpanWidth'(scale_row_chunks2);

      // 2:4 metadata, four bits per group of four K positions
      mma_sparse2 = EnSparse && mma2.sparse;
      meta_row_chunks2 = 15'((17'(mma2.k) + 17'd127) >> 7);
      meta_end2 = SpanWidth'(mma2.meta.base) + (SpanWidth'(mma2.meta.stride) << 6) -
          SpanWidth'(mma2.meta.stride) + SpanWidth'(meta_row_chunks2);

      mma_range_bad2 = a_end2 > TmemChunks || b_end2 > TmemChunks ||
          (mma_fp4_2 && (scale_a_end2 > TmemChunks || scale_b_end2 > TmemChunks)) ||
          (mma_sparse2 && meta_end2 > TmemChunks);
      mma_conflict2 = !conflict_free(mma2.a, a_row_chunks2) || !conflict_free(mma2.b, b_row_chunks2)
          || (mma_fp4_2 && (!side_conflict_free(mma2.scale_a, scale_row_chunks2) ||
                            !side_conflict_free(mma2.scale_b, scale_row_chunks2))) ||
          (mma_sparse2 && !side_conflict_free(mma2.meta, meta_row_chunks2));
    end

    always_comb begin
      if (mma_format_bad2_q) mma_err2 = ERR_FORMAT;
      else if (mma_k_bad2_q || mma_n_bad2_q) mma_err2 = ERR_SHAPE;
      else if (mma_feature_bad2_q) mma_err2 = ERR_FEATURE;
      else if (mma_range_bad2) mma_err2 = ERR_TMEM_RANGE;
      else if (mma_conflict2) mma_err2 = ERR_ALIGN;
      else mma_err2 = ERR_NONE;
    end
  end else begin : g_no_mma
    assign mma_err2 = ERR_NONE;
  end

  // STORE_ACC
  if (HasAcc) begin : g_acc
    /* verilator lint_off UNUSEDSIGNAL */
    store_acc_payload_t acc1;
    store_acc_payload_t acc2;
    /* verilator lint_on UNUSEDSIGNAL */

    assign acc1 = store_acc_payload_t'(stage1_cmd_i.payload);
    assign acc2 = store_acc_payload_t'(stage2_cmd_i.payload);

    // Stage 1: output format
    logic   acc_format1;
    logic   acc_feature1;
    esize_e acc_esize1;

    always_comb begin
      acc_format1  = 1'b0;
      acc_feature1 = 1'b0;
      unique case (acc1.out_fmt)
        OUT_RAW, OUT_FP32:  acc_esize1 = ESZ_4;
        OUT_FP16, OUT_BF16: acc_esize1 = ESZ_2;
        OUT_E4M3, OUT_E5M2: begin
          acc_esize1   = ESZ_1;
          acc_feature1 = !EnFp8Out;
        end
        default: begin
          acc_esize1  = ESZ_4;
          acc_format1 = 1'b1;
        end
      endcase
    end

    logic   acc_format2_q;
    logic   acc_feature2_q;
    esize_e acc_esize2_q;

    always_ff @(posedge clk_i) begin
      if (stage2_en_i) begin
        acc_format2_q  <= acc_format1;
        acc_feature2_q <= acc_feature1;
        acc_esize2_q   <= acc_esize1;
      end
    end

    // Stage 2: shape and vector range
    logic acc_shape2;
    logic acc_range2;

    assign acc_shape2 = ({1'b0, acc2.col_block} + {1'b0, acc2.n_blocks_m1}) > 6'd31;

    // A vector holds N words, N/4 chunks, and is read only in the arithmetic modes.
    always_comb begin
      logic [ChunkAddrWidth:0] vector_chunks;
      vector_chunks = 15'({acc2.n_blocks_m1, 1'b1}) + 15'd1;
      acc_range2 = acc2.out_fmt != OUT_RAW &&
          ((acc2.scale_en && 15'(acc2.scale_base) + vector_chunks > 15'(TmemChunks)) ||
           (acc2.bias_en && 15'(acc2.bias_base) + vector_chunks > 15'(TmemChunks)));
    end

    esize_e acc_esize3_q;
    logic   acc_format3_q;
    logic   acc_shape3_q;
    logic   acc_range3_q;
    logic   acc_feature3_q;

    always_ff @(posedge clk_i) begin
      if (stage3_en_i) begin
        acc_esize3_q   <= acc_esize2_q;
        acc_format3_q  <= acc_format2_q;
        acc_shape3_q   <= acc_shape2;
        acc_range3_q   <= acc_range2;
        acc_feature3_q <= acc_feature2_q;
      end
      if (head_en_i) begin
        acc_esize_o   <= acc_esize3_q;
        acc_format_o  <= acc_format3_q;
        acc_shape_o   <= acc_shape3_q;
        acc_range_o   <= acc_range3_q;
        acc_feature_o <= acc_feature3_q;
      end
    end
  end else begin : g_no_acc
    assign acc_esize_o   = ESZ_4;
    assign acc_format_o  = 1'b0;
    assign acc_shape_o   = 1'b0;
    assign acc_range_o   = 1'b0;
    assign acc_feature_o = 1'b0;
  end

  // CHECKS
  // The checks above are built for the kinds of this queue only.
  `YWM_ASSERT(own_kinds_only, stage2_en_i |-> route(hdr1.opcode, hdr1.qsel) == Queue)

endmodule
