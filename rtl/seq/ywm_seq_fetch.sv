// Operand fetch sequencer turning MMA passes into bank-resolved tile-memory reads.
module ywm_seq_fetch
  import ywm_pkg::*;
#(
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    localparam int unsigned MmaRows = AccRows,
    localparam int unsigned Parts = 6,  // four chunk columns, scales and metadata
    localparam int unsigned PartWidth = 3,
    localparam int unsigned PairWidth = 3  // scale byte pair within a chunk
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // MMA UNDER FETCH
    input  logic                  mma_valid_i,
    // Only the formats, the tmem descriptors and the block count are used for fetching.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mma_req_t              mma_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [KWidth-1:0] passes_m1_i,
    output logic                  mma_fetched_o,

    // TILE MEMORY OPERAND PORT
    output tmem_op_req_t op_req_o,
    input  logic         op_gnt_i,
    input  logic         op_rsp_valid_i,

    // OPERAND BUFFERS
    input  logic [    Parts-1:0]                a_granted_i,
    input  logic [    Parts-1:0]                b_granted_i,
    output logic                                gnt_o,
    output logic                                gnt_b_o,
    output logic [PartWidth-1:0]                gnt_part_o,
    output logic [  MmaRows-1:0][BankWidth-1:0] gnt_map_o,    // bank of each row
    output logic                                ret_o,
    output logic                                ret_b_o,
    output logic [PartWidth-1:0]                ret_part_o,
    output logic                                ret_last_o,   // last part of its unit
    output logic [PairWidth-1:0]                ret_pair_o,
    output logic                                idle_o
);

  `include "ywm_assert.svh"

  localparam logic [PartWidth-1:0] PartCol0 = 3'd0;
  localparam logic [PartWidth-1:0] PartCol1 = 3'd1;
  localparam logic [PartWidth-1:0] PartCol2 = 3'd2;
  localparam logic [PartWidth-1:0] PartCol3 = 3'd3;
  localparam logic [PartWidth-1:0] PartScale = 3'd4;
  localparam logic [PartWidth-1:0] PartMeta = 3'd5;

  // SEQUENCER
  // Order of requests: per pass the A unit, then the unit of every B block.
  // A unit is the chunk columns of its rows (two, or four for a sparse B
  // block), then the metadata chunk of a sparse A, then the scale chunk of
  // FP4. The scale chunk goes last because it bypasses the next buffer.
  logic                      unit_b_q;
  logic [     PartWidth-1:0] part_q;
  logic [ ColBlockWidth-1:0] col_block_q;
  logic [        KWidth-1:0] pass_q;
  logic [ChunkAddrWidth-1:0] b_offset_q;  // col_block * 8 * b.stride
  logic [ChunkAddrWidth-1:0] b_scale_offset_q;  // col_block * 8 * scale_b.stride
  logic                      scaled;
  logic                      sparse;
  logic                      last_part;
  logic [     PartWidth-1:0] part_next;
  logic                      f1_load;
  logic                      take;
  logic                      last_col_block;
  logic                      last_pass;

  assign scaled = EnFp4 && (mma_i.a_fmt == FMT_FP4);
  assign sparse = EnSparse && mma_i.sparse;

  always_comb begin
    part_next = part_q + 1'b1;
    last_part = 1'b0;
    unique case (part_q)
      PartCol1: begin
        part_next = (sparse && unit_b_q) ? PartCol2 : sparse ? PartMeta : PartScale;
        last_part = !sparse && !scaled;
      end
      PartCol3, PartMeta: begin
        part_next = PartScale;
        last_part = !scaled;
      end
      PartScale: last_part = 1'b1;
      default:   part_next = part_q + 1'b1;
    endcase
  end

  assign take = mma_valid_i && !flush_i && f1_load;
  assign last_col_block = col_block_q == mma_i.n_blocks_m1;
  assign last_pass = pass_q == passes_m1_i;
  assign mma_fetched_o = take && unit_b_q && last_part && last_col_block && last_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_b_q <= 1'b0;
      part_q <= PartCol0;
      col_block_q <= '0;
      pass_q <= '0;
      b_offset_q <= '0;
      b_scale_offset_q <= '0;
    end else if (flush_i) begin
      unit_b_q <= 1'b0;
      part_q <= PartCol0;
      col_block_q <= '0;
      pass_q <= '0;
      b_offset_q <= '0;
      b_scale_offset_q <= '0;
    end else if (take) begin
      if (!last_part) begin
        part_q <= part_next;
      end else begin
        part_q <= PartCol0;
        if (!unit_b_q) begin
          unit_b_q <= 1'b1;
        end else if (!last_col_block) begin
          col_block_q <= col_block_q + 1'b1;
          b_offset_q <= b_offset_q + (mma_i.b.stride << 3);
          b_scale_offset_q <= b_scale_offset_q + (mma_i.scale_b.stride << 3);
        end else begin
          unit_b_q <= 1'b0;
          col_block_q <= '0;
          b_offset_q <= '0;
          b_scale_offset_q <= '0;
          pass_q <= last_pass ? '0 : pass_q + 1'b1;
        end
      end
    end
  end

  // ROW ADDRESSES
  // A scale chunk holds 16 bytes, so eight dense FP4 passes (two bytes each)
  // or four sparse ones (four bytes each) share it. A metadata chunk holds
  // 128 bits, so it serves 128 / slice passes.
  tmem_desc_t desc;
  logic [ChunkAddrWidth-1:0] unit_offset;
  logic [ChunkAddrWidth-1:0] column;
  logic [ChunkAddrWidth-1:0] pass_chunks;
  logic [ChunkAddrWidth-1:0] row_base;
  logic [MmaRows-1:0][BankWidth-1:0] row_bank;
  logic [MmaRows-1:0][BankRowWidth-1:0] row_line;
  logic [PairWidth-1:0] pair;

  assign pass_chunks = ChunkAddrWidth'(pass_q);

  always_comb begin
    desc = mma_i.a;
    unit_offset = '0;
    if (part_q == PartScale) begin
      desc = unit_b_q ? mma_i.scale_b : mma_i.scale_a;
      unit_offset = unit_b_q ? b_scale_offset_q : '0;
    end else if (part_q == PartMeta) begin
      desc = mma_i.meta;
    end else if (unit_b_q) begin
      desc = mma_i.b;
      unit_offset = b_offset_q;
    end

    if (part_q == PartScale) begin
      column = sparse ? pass_chunks >> 2 : pass_chunks >> 3;
    end else if (part_q == PartMeta) begin
      unique case (mma_i.a_fmt)
        FMT_FP16, FMT_BF16: column = pass_chunks >> 2;
        FMT_TF32:           column = pass_chunks >> 3;
        FMT_FP4:            column = pass_chunks;
        default:            column = pass_chunks >> 1;
      endcase
    end else if (sparse && unit_b_q) begin
      column = {pass_chunks[ChunkAddrWidth-3:0], part_q[1:0]};
    end else begin
      column = {pass_chunks[ChunkAddrWidth-2:0], part_q[0]};
    end
  end

  assign pair = sparse ? {pass_q[PairWidth-2:0], 1'b0} : pass_q[PairWidth-1:0];

  assign row_base = desc.base + unit_offset + column;

  always_comb begin
    for (int unsigned row = 0; row < MmaRows; row++) begin
      logic [ChunkAddrWidth-1:0] chunk;
      chunk = row_base + ChunkAddrWidth'(row) * desc.stride;
      row_bank[row] = swizzle_bank(chunk, desc.swizzle);
      row_line[row] = swizzle_row(chunk);
    end
  end

  // STAGE 1
  logic                                   f1_valid_q;
  logic                                   f1_b_q;
  logic [PartWidth-1:0]                   f1_part_q;
  logic                                   f1_last_q;
  logic [PairWidth-1:0]                   f1_pair_q;
  logic [  MmaRows-1:0][   BankWidth-1:0] f1_bank_q;
  logic [  MmaRows-1:0][BankRowWidth-1:0] f1_line_q;
  logic                                   f1_move;
  logic                                   f2_free;

  assign f1_move = f1_valid_q && f2_free && !flush_i;
  assign f1_load = !f1_valid_q || f1_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else if (flush_i) begin
      f1_valid_q <= 1'b0;
    end else if (f1_load) begin
      f1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      f1_b_q <= unit_b_q;
      f1_part_q <= part_q;
      f1_last_q <= last_part;
      f1_pair_q <= pair;
      f1_bank_q <= row_bank;
      f1_line_q <= row_line;
    end
  end

  // BANK SCATTER
  // A B block uses rows 0 to 7 only.
  logic [TmemBanks-1:0] scatter_en;
  logic [TmemBanks-1:0][BankRowWidth-1:0] scatter_row;

  for (genvar bank = 0; bank < TmemBanks; bank++) begin : g_scatter
    logic                    bank_en;
    logic [BankRowWidth-1:0] bank_line;

    always_comb begin
      bank_en   = 1'b0;
      bank_line = '0;
      for (int unsigned row = 0; row < MmaRows; row++) begin
        if ((!f1_b_q || row < BlockCols) && (f1_bank_q[row] == BankWidth'(bank))) begin
          bank_en   = 1'b1;
          bank_line = bank_line | f1_line_q[row];
        end
      end
    end

    assign scatter_en[bank]  = bank_en;
    assign scatter_row[bank] = bank_line;
  end

  // STAGE 2
  logic                                   f2_valid_q;
  logic                                   f2_b_q;
  logic [PartWidth-1:0]                   f2_part_q;
  logic                                   f2_last_q;
  logic [PairWidth-1:0]                   f2_pair_q;
  logic [TmemBanks-1:0]                   f2_en_q;
  logic [TmemBanks-1:0][BankRowWidth-1:0] f2_row_q;
  logic [  MmaRows-1:0][   BankWidth-1:0] f2_map_q;
  logic                                   presented_q;
  logic                                   target_busy;
  logic                                   present;
  logic                                   gnt;

  // A request goes out only into an empty part of the next buffer, and once
  // presented it is held until granted, even through a flush.
  assign target_busy = f2_b_q ? b_granted_i[f2_part_q] : a_granted_i[f2_part_q];
  assign present = f2_valid_q && (presented_q || (!flush_i && !target_busy));
  assign gnt = present && op_gnt_i;
  assign f2_free = !f2_valid_q || gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q  <= 1'b0;
      presented_q <= 1'b0;
    end else begin
      presented_q <= present && !op_gnt_i;
      if (f1_move) begin
        f2_valid_q <= 1'b1;
      end else if (gnt || (flush_i && !present)) begin
        f2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_move) begin
      f2_b_q <= f1_b_q;
      f2_part_q <= f1_part_q;
      f2_last_q <= f1_last_q;
      f2_pair_q <= f1_pair_q;
      f2_en_q <= scatter_en;
      f2_row_q <= scatter_row;
      f2_map_q <= f1_bank_q;
    end
  end

  assign op_req_o.valid = present;
  assign op_req_o.bank_en = f2_en_q;
  assign op_req_o.row = f2_row_q;

  assign gnt_o = gnt;
  assign gnt_b_o = f2_b_q;
  assign gnt_part_o = f2_part_q;
  assign gnt_map_o = f2_map_q;

  // RETURN PIPE
  logic [TmemReadLatency-1:0]                ret_valid_q;
  logic [TmemReadLatency-1:0]                ret_b_q;
  logic [TmemReadLatency-1:0][PartWidth-1:0] ret_part_q;
  logic [TmemReadLatency-1:0]                ret_last_q;
  logic [TmemReadLatency-1:0][PairWidth-1:0] ret_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
      ret_b_q <= '0;
      ret_part_q <= '0;
      ret_last_q <= '0;
      ret_pair_q <= '0;
    end else begin
      ret_valid_q <= {ret_valid_q[TmemReadLatency-2:0], gnt};
      ret_b_q <= {ret_b_q[TmemReadLatency-2:0], f2_b_q};
      ret_part_q <= {ret_part_q[TmemReadLatency-2:0], f2_part_q};
      ret_last_q <= {ret_last_q[TmemReadLatency-2:0], f2_last_q};
      ret_pair_q <= {ret_pair_q[TmemReadLatency-2:0], f2_pair_q};
    end
  end

  assign ret_o = ret_valid_q[TmemReadLatency-1];
  assign ret_b_o = ret_b_q[TmemReadLatency-1];
  assign ret_part_o = ret_part_q[TmemReadLatency-1];
  assign ret_last_o = ret_last_q[TmemReadLatency-1];
  assign ret_pair_o = ret_pair_q[TmemReadLatency-1];
  assign idle_o = !present && (ret_valid_q == '0);

  // CHECKS
  `YWM_STATIC_ASSERT(tmem_latency_at_least_two, TmemReadLatency >= 2)
  `YWM_STATIC_ASSERT(pair_fills_chunk, (1 << PairWidth) * 2 * 8 == ChunkWidth)
  `YWM_ASSERT_HANDSHAKE(op_req_hs, op_req_o.valid, op_gnt_i, op_req_o)
  `YWM_ASSERT(op_rsp_when_expected, op_rsp_valid_i == ret_o)
  `YWM_ASSERT(op_req_conflict_free, op_req_o.valid |-> $countones(op_req_o.bank_en)
                                    == (f2_b_q ? BlockCols : MmaRows))
  `YWM_ASSERT(op_req_into_empty_part, (op_req_o.valid && !presented_q) |-> !target_busy)
  `YWM_ASSERT(part_in_range, op_req_o.valid |-> f2_part_q < PartWidth'(Parts))
  `YWM_ASSERT_KNOWN(op_req_valid_known, op_req_o.valid)

  if (!EnFp4) begin : g_no_scale_check
    `YWM_ASSERT(no_scale_part, op_req_o.valid |-> (f2_part_q != PartScale))
  end

  if (!EnSparse) begin : g_no_sparse_check
    `YWM_ASSERT(no_sparse_part,
                op_req_o.valid |-> !(f2_part_q inside {PartCol2, PartCol3, PartMeta}))
  end

endmodule
