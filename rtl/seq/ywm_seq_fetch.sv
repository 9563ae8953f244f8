// Operand fetch sequencers turning MMA passes into bank-resolved tile-memory reads.
module ywm_seq_fetch
  import ywm_pkg::*;
#(
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    localparam int unsigned MmaRows = AccRows,
    localparam int unsigned Parts = 6,  // four chunk columns, scales and metadata
    localparam int unsigned PartWidth = 3,
    localparam int unsigned Slots = 2  // next B blocks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic flush_next_i,

    // MMAS UNDER FETCH
    // Only the formats, sparse, the tmem descriptors and the block count are used for fetching.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  mma_a_valid_i,
    input  mma_req_t              mma_a_i,
    input  logic     [KWidth-1:0] passes_a_m1_i,
    output logic                  mma_a_fetched_o,
    input  logic                  mma_b_valid_i,
    input  mma_req_t              mma_b_i,
    input  logic     [KWidth-1:0] passes_b_m1_i,
    output logic                  mma_b_fetched_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // TILE MEMORY OPERAND PORT
    output tmem_op_req_t                 op_req_o,
    input  logic         [TmemBanks-1:0] op_reserved_i,  // banks held for aged tmem lanes
    input  logic                         op_rsp_valid_i,

    // OPERAND BUFFERS
    input  logic [    Parts-1:0]                a_granted_i,
    input  logic [    Parts-1:0]                a_granted_next_i,
    input  logic                                a_load_i,
    input  logic                                a_load_due_i,
    input  logic                                b_load_i,
    output logic                                gnt_o,
    output logic                                gnt_b_o,
    output logic [PartWidth-1:0]                gnt_part_o,
    output logic                                gnt_slot_o,
    output logic [  MmaRows-1:0][BankWidth-1:0] gnt_map_o,         // bank of each row
    output logic                                ret_o,
    output logic                                ret_b_o,
    output logic [PartWidth-1:0]                ret_part_o,
    output logic                                ret_last_o,        // last part of its unit
    output logic                                ret_slot_o,
    output logic                                idle_o
);

  `include "ywm_assert.svh"

  localparam logic [PartWidth-1:0] PartCol0 = 3'd0;
  localparam logic [PartWidth-1:0] PartCol1 = 3'd1;
  localparam logic [PartWidth-1:0] PartCol2 = 3'd2;
  localparam logic [PartWidth-1:0] PartCol3 = 3'd3;
  localparam logic [PartWidth-1:0] PartScale = 3'd4;
  localparam logic [PartWidth-1:0] PartMeta = 3'd5;
  localparam int unsigned UnitWidth = $clog2(Slots + 1);

  // A scale chunk holds 16 bytes, so eight dense FP4 passes (two bytes each)
  // or four sparse ones (four bytes each) share it.
  function automatic logic scale_chunk_starts(input logic sparse, input logic [2:0] pass);
    return sparse ? (pass[1:0] == '0) : (pass[2:0] == '0);
  endfunction

  // A SEQUENCER
  // An A unit is the two chunk columns of the pass, then the metadata chunk
  // of a sparse A, then the scale chunk of FP4 when the pass starts a new
  // one. The scale chunk goes last because it can bypass the next buffer.
  logic [PartWidth-1:0] a_part_q;
  logic [   KWidth-1:0] a_pass_q;
  logic                 a_busy_q;  // a unit holds the next A buffer
  logic                 a_sparse;
  logic                 a_scale_due;
  logic                 a_last_part;
  logic                 a_last_pass;
  logic [PartWidth-1:0] a_part_next;
  logic                 a_select;
  logic                 a_may;
  logic                 take_a;

  assign a_sparse = EnSparse && mma_a_i.sparse;
  assign a_scale_due = EnFp4 && (mma_a_i.a_fmt == FMT_FP4) && scale_chunk_starts(
      a_sparse, a_pass_q[2:0]
  );
  assign a_last_pass = a_pass_q == passes_a_m1_i;

  always_comb begin
    a_part_next = a_part_q + 1'b1;
    a_last_part = 1'b0;
    unique case (a_part_q)
      PartCol1: begin
        a_part_next = a_sparse ? PartMeta : PartScale;
        a_last_part = !a_sparse && !a_scale_due;
      end
      PartMeta: begin
        a_part_next = PartScale;
        a_last_part = !a_scale_due;
      end
      PartScale: a_last_part = 1'b1;
      default:   a_part_next = a_part_q + 1'b1;
    endcase
  end

  // B SEQUENCER
  // A B unit is the chunk columns of one block (two, or four when sparse),
  // then its scale chunk. At N = 8 the block's scale chunk is fetched only
  // when the pass starts a new one, since the current one is kept.
  logic [     PartWidth-1:0] b_part_q;
  logic [ ColBlockWidth-1:0] b_col_block_q;
  logic [        KWidth-1:0] b_pass_q;
  logic [ChunkAddrWidth-1:0] b_offset_q;  // col_block * 8 * b.stride
  logic [ChunkAddrWidth-1:0] b_scale_offset_q;  // col_block * 8 * scale_b.stride
  logic [     UnitWidth-1:0] b_units_q;  // units holding a next B slot
  logic                      b_slot_q;
  logic                      b_sparse;
  logic                      b_scale_due;
  logic                      b_last_part;
  logic                      b_last_col_block;
  logic                      b_last_pass;
  logic [     PartWidth-1:0] b_part_next;
  logic                      b_may;
  logic                      take_b;

  assign b_sparse = EnSparse && mma_b_i.sparse;
  assign b_scale_due = EnFp4 && (mma_b_i.a_fmt == FMT_FP4)
      && ((mma_b_i.n_blocks_m1 != '0) || scale_chunk_starts(
      b_sparse, b_pass_q[2:0]
  ));
  assign b_last_col_block = b_col_block_q == mma_b_i.n_blocks_m1;
  assign b_last_pass = b_pass_q == passes_b_m1_i;

  always_comb begin
    b_part_next = b_part_q + 1'b1;
    b_last_part = 1'b0;
    unique case (b_part_q)
      PartCol1: begin
        b_part_next = b_sparse ? PartCol2 : PartScale;
        b_last_part = !b_sparse && !b_scale_due;
      end
      PartCol3: begin
        b_part_next = PartScale;
        b_last_part = !b_scale_due;
      end
      PartScale: b_last_part = 1'b1;
      default:   b_part_next = b_part_q + 1'b1;
    endcase
  end

  // ARBITRATION
  // A unit starts into a free next A buffer, or in the cycle that buffer is
  // loaded, and then keeps the port until its last part. B units fill two
  // slots ahead whenever A leaves the port.
  //
  // In a cycle where the next A buffer may be loaded, the A unit is selected
  // and starts only if the load happens. The cycle is lost to B if it does
  // not, which happens only while the array waits. Starting in the load cycle
  // gives a four-read A unit at N = 8 one cycle to spare, so a denial of the
  // read presented just before it does not delay the next pass.
  logic f1_load;

  assign a_select = mma_a_valid_i && !flush_i
      && ((a_part_q != PartCol0) || !a_busy_q || a_load_due_i);
  assign a_may = mma_a_valid_i && !flush_i && ((a_part_q != PartCol0) || !a_busy_q || a_load_i);
  assign b_may = mma_b_valid_i && !flush_i
      && ((b_part_q != PartCol0) || (b_units_q < UnitWidth'(Slots)));
  assign take_a = f1_load && a_select && a_may;
  assign take_b = f1_load && !a_select && b_may;
  assign mma_a_fetched_o = take_a && a_last_part && a_last_pass;
  assign mma_b_fetched_o = take_b && b_last_part && b_last_col_block && b_last_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_part_q <= PartCol0;
      a_pass_q <= '0;
      a_busy_q <= 1'b0;
    end else if (flush_i) begin
      a_part_q <= PartCol0;
      a_pass_q <= '0;
      a_busy_q <= 1'b0;
    end else begin
      if (take_a && (a_part_q == PartCol0)) begin
        a_busy_q <= 1'b1;
      end else if (a_load_i) begin
        a_busy_q <= 1'b0;
      end
      if (take_a) begin
        if (!a_last_part) begin
          a_part_q <= a_part_next;
        end else begin
          a_part_q <= PartCol0;
          a_pass_q <= a_last_pass ? '0 : a_pass_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_part_q <= PartCol0;
      b_col_block_q <= '0;
      b_pass_q <= '0;
      b_offset_q <= '0;
      b_scale_offset_q <= '0;
      b_units_q <= '0;
      b_slot_q <= 1'b0;
    end else if (flush_i) begin
      b_part_q <= PartCol0;
      b_col_block_q <= '0;
      b_pass_q <= '0;
      b_offset_q <= '0;
      b_scale_offset_q <= '0;
      b_units_q <= '0;
      b_slot_q <= 1'b0;
    end else begin
      b_units_q <= b_units_q + UnitWidth'(take_b && (b_part_q == PartCol0)) - UnitWidth'(b_load_i);
      if (take_b) begin
        if (!b_last_part) begin
          b_part_q <= b_part_next;
        end else begin
          b_part_q <= PartCol0;
          b_slot_q <= !b_slot_q;
          if (!b_last_col_block) begin
            b_col_block_q <= b_col_block_q + 1'b1;
            b_offset_q <= b_offset_q + (mma_b_i.b.stride << 3);
            b_scale_offset_q <= b_scale_offset_q + (mma_b_i.scale_b.stride << 3);
          end else begin
            b_col_block_q <= '0;
            b_offset_q <= '0;
            b_scale_offset_q <= '0;
            b_pass_q <= b_last_pass ? '0 : b_pass_q + 1'b1;
          end
        end
      end
    end
  end

  // ROW ADDRESSES
  // A metadata chunk holds 128 bits, so it serves 128 / slice passes.
  logic                                              unit_b;
  logic       [     PartWidth-1:0]                   part;
  logic                                              last_part;
  logic       [ChunkAddrWidth-1:0]                   pass_chunks;
  tmem_desc_t                                        desc;
  logic       [ChunkAddrWidth-1:0]                   unit_offset;
  logic       [ChunkAddrWidth-1:0]                   column;
  logic       [ChunkAddrWidth-1:0]                   row_base;
  logic       [       MmaRows-1:0][   BankWidth-1:0] row_bank;
  logic       [       MmaRows-1:0][BankRowWidth-1:0] row_line;
  logic       [     BankWidth-1:0]                   line_step;
  logic       [     BankWidth-1:0]                   line_step_inverse;

  assign unit_b = !a_select;
  assign part = unit_b ? b_part_q : a_part_q;
  assign last_part = unit_b ? b_last_part : a_last_part;
  assign pass_chunks = ChunkAddrWidth'(unit_b ? b_pass_q : a_pass_q);

  always_comb begin
    desc = mma_a_i.a;
    unit_offset = '0;
    if (unit_b) begin
      desc = (part == PartScale) ? mma_b_i.scale_b : mma_b_i.b;
      unit_offset = (part == PartScale) ? b_scale_offset_q : b_offset_q;
    end else if (part == PartScale) begin
      desc = mma_a_i.scale_a;
    end else if (part == PartMeta) begin
      desc = mma_a_i.meta;
    end

    if (part == PartScale) begin
      column = (unit_b ? b_sparse : a_sparse) ? pass_chunks >> 2 : pass_chunks >> 3;
    end else if (part == PartMeta) begin
      unique case (mma_a_i.a_fmt)
        FMT_FP16, FMT_BF16: column = pass_chunks >> 2;
        FMT_TF32:           column = pass_chunks >> 3;
        FMT_FP4:            column = pass_chunks;
        default:            column = pass_chunks >> 1;
      endcase
    end else if (unit_b && b_sparse) begin
      column = {pass_chunks[ChunkAddrWidth-3:0], part[1:0]};
    end else begin
      column = {pass_chunks[ChunkAddrWidth-2:0], part[0]};
    end
  end

  assign row_base = desc.base + unit_offset + column;

  // A stride of 64 * m chunks, m odd, moves the line by m per row. Its
  // inverse modulo 64 takes one Newton step from m, which is its own inverse
  // modulo 8.
  assign line_step = desc.stride[2*BankWidth-1:BankWidth];
  assign line_step_inverse = line_step * (BankWidth'(2) - line_step * line_step);

  always_comb begin
    for (int unsigned row = 0; row < MmaRows; row++) begin
      logic [ChunkAddrWidth-1:0] chunk;
      chunk = row_base + ChunkAddrWidth'(row) * desc.stride;
      row_bank[row] = swizzle_bank(chunk, desc.swizzle);
      row_line[row] = swizzle_row(chunk);
    end
  end

  // STAGE 1
  logic                                        f1_valid_q;
  logic                                        f1_b_q;
  logic [     PartWidth-1:0]                   f1_part_q;
  logic                                        f1_last_q;
  logic                                        f1_slot_q;
  logic [       MmaRows-1:0][   BankWidth-1:0] f1_bank_q;
  logic [       MmaRows-1:0][BankRowWidth-1:0] f1_line_q;  // for the checks only
  logic [ChunkAddrWidth-1:0]                   f1_base_q;
  logic [ChunkAddrWidth-1:0]                   f1_stride_q;
  logic [     BankWidth-1:0]                   f1_inverse_q;
  logic                                        f1_move;
  logic                                        f2_free;
  logic                                        take;

  assign take = take_a || take_b;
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
      f1_b_q <= unit_b;
      f1_part_q <= part;
      f1_last_q <= last_part;
      f1_slot_q <= b_slot_q;
      f1_bank_q <= row_bank;
      f1_line_q <= row_line;
      f1_base_q <= row_base;
      f1_stride_q <= desc.stride;
      f1_inverse_q <= line_step_inverse;
    end
  end

  // BANK LINES
  // Every bank works out its own line from the descriptor rule instead of
  // searching the rows. With a stride S = 2^j below 64, a line holds 64 / S
  // rows, and a bank's lower j bits are the column XOR the line, over S lines
  // or S + 1 when the first is entered part way. With S = 64 * m (m odd), every
  // row keeps the chunk of row 0 and the line moves by m per row. A B block
  // takes rows 0 to 7, found by the row itself at a wide stride, because
  // offsets there wrap around tmem.
  logic [     TmemBanks-1:0]                   scatter_en;
  logic [     TmemBanks-1:0][BankRowWidth-1:0] scatter_row;
  logic                                        wide;
  logic [     BankWidth-1:0]                   column_mask;
  logic [     BankWidth-1:0]                   first_column;
  logic [     BankWidth-1:0]                   first_upper;
  logic [ChunkAddrWidth-1:0]                   block_span;

  assign wide = f1_stride_q[BankWidth-1:0] == '0;
  assign column_mask = f1_stride_q[BankWidth-1:0] - 1'b1;
  assign first_column = f1_base_q[BankWidth-1:0] & column_mask;
  assign first_upper = f1_base_q[BankWidth-1:0] & ~column_mask;
  assign block_span = f1_stride_q << 3;  // strides below 64 only

  for (genvar bank = 0; bank < TmemBanks; bank++) begin : g_bank_line
    localparam logic [BankWidth-1:0] Bank = BankWidth'(bank);

    logic [     BankWidth-1:0] row;
    logic [     BankWidth-1:0] lines_on;
    logic                      wrap;
    logic [  BankRowWidth-1:0] line;
    logic [     BankWidth-1:0] low;
    logic [ChunkAddrWidth-1:0] offset;

    always_comb begin
      row = BankWidth'(((Bank ^ f1_base_q[BankWidth-1:0]) - f1_base_q[2*BankWidth-1:BankWidth])
          * f1_inverse_q);
      lines_on = (((Bank & column_mask) ^ first_column) - f1_base_q[2*BankWidth-1:BankWidth])
          & column_mask;
      wrap = (lines_on == '0) && ((Bank & ~column_mask) < first_upper);
      if (wide) begin
        line = swizzle_row(f1_base_q) +
            BankRowWidth'(row * f1_stride_q[ChunkAddrWidth-1:BankWidth]);
        low = f1_base_q[BankWidth-1:0];
      end else begin
        line = swizzle_row(f1_base_q) + BankRowWidth'(lines_on) +
            (wrap ? BankRowWidth'(f1_stride_q) : '0);
        low = (Bank & ~column_mask) | first_column;
      end
      offset = {line, low} - f1_base_q;
    end

    assign scatter_en[bank] = !f1_b_q
        || (wide ? (row < BankWidth'(BlockCols)) : (offset < block_span));
    assign scatter_row[bank] = line;
  end

  // STAGE 2
  logic                                   f2_valid_q;
  logic                                   f2_b_q;
  logic [PartWidth-1:0]                   f2_part_q;
  logic                                   f2_last_q;
  logic                                   f2_slot_q;
  logic [TmemBanks-1:0]                   f2_en_q;
  logic [TmemBanks-1:0][BankRowWidth-1:0] f2_row_q;
  logic [  MmaRows-1:0][   BankWidth-1:0] f2_map_q;
  logic                                   presented_q;
  logic                                   target_busy;
  logic                                   present;
  logic                                   blocked;
  logic                                   gnt;

  // An A request goes out only into an empty part of the next buffer. A B
  // unit owns its slot from its first part on. Once presented, a request is
  // held until granted, even through a flush. The request valid is a flop
  // that applies this rule to the next cycle, so tmem sees no logic of this
  // unit before its arbitration.
  logic                                   present_q;
  logic                                   present_next;
  logic                                   f2_valid_next;
  logic                                   f2_b_next;
  logic [PartWidth-1:0]                   f2_part_next;

  assign target_busy = !f2_b_q && a_granted_i[f2_part_q];
  assign present = present_q;
  assign blocked = (f2_en_q & op_reserved_i) != '0;
  assign gnt = present && !blocked;
  assign f2_free = !f2_valid_q || gnt;

  always_comb begin
    f2_valid_next = f2_valid_q;
    if (f1_move) begin
      f2_valid_next = 1'b1;
    end else if (gnt || (flush_i && !present)) begin
      f2_valid_next = 1'b0;
    end
    f2_b_next = f1_move ? f1_b_q : f2_b_q;
    f2_part_next = f1_move ? f1_part_q : f2_part_q;
    present_next = f2_valid_next && ((present && blocked)
        || (!flush_next_i && !(!f2_b_next && a_granted_next_i[f2_part_next])));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q  <= 1'b0;
      presented_q <= 1'b0;
      present_q   <= 1'b0;
    end else begin
      f2_valid_q  <= f2_valid_next;
      presented_q <= present && blocked;
      present_q   <= present_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_move) begin
      f2_b_q <= f1_b_q;
      f2_part_q <= f1_part_q;
      f2_last_q <= f1_last_q;
      f2_slot_q <= f1_slot_q;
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
  assign gnt_slot_o = f2_slot_q;
  assign gnt_map_o = f2_map_q;

  // RETURN PIPE
  logic [TmemReadLatency-1:0]                ret_valid_q;
  logic [TmemReadLatency-1:0]                ret_b_q;
  logic [TmemReadLatency-1:0][PartWidth-1:0] ret_part_q;
  logic [TmemReadLatency-1:0]                ret_last_q;
  logic [TmemReadLatency-1:0]                ret_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
      ret_b_q <= '0;
      ret_part_q <= '0;
      ret_last_q <= '0;
      ret_slot_q <= '0;
    end else begin
      ret_valid_q <= {ret_valid_q[TmemReadLatency-2:0], gnt};
      ret_b_q <= {ret_b_q[TmemReadLatency-2:0], f2_b_q};
      ret_part_q <= {ret_part_q[TmemReadLatency-2:0], f2_part_q};
      ret_last_q <= {ret_last_q[TmemReadLatency-2:0], f2_last_q};
      ret_slot_q <= {ret_slot_q[TmemReadLatency-2:0], f2_slot_q};
    end
  end

  assign ret_o = ret_valid_q[TmemReadLatency-1];
  assign ret_b_o = ret_b_q[TmemReadLatency-1];
  assign ret_part_o = ret_part_q[TmemReadLatency-1];
  assign ret_last_o = ret_last_q[TmemReadLatency-1];
  assign ret_slot_o = ret_slot_q[TmemReadLatency-1];
  assign idle_o = !present && (ret_valid_q == '0);

  // CHECKS
  // Every row of a request reads its own line.
  logic [MmaRows-1:0][BankRowWidth-1:0] f2_line_q;
  logic                                 rows_on_own_lines;

  always_ff @(posedge clk_i) begin
    if (f1_move) begin
      f2_line_q <= f1_line_q;
    end
  end

  always_comb begin
    rows_on_own_lines = 1'b1;
    for (int unsigned row = 0; row < MmaRows; row++) begin
      if ((!f2_b_q || (row < BlockCols)) && (!f2_en_q[f2_map_q[row]]
          || (f2_row_q[f2_map_q[row]] != f2_line_q[row]))) begin
        rows_on_own_lines = 1'b0;
      end
    end
  end

  `YWM_STATIC_ASSERT(tmem_latency_at_least_two, TmemReadLatency >= 2)
  `YWM_STATIC_ASSERT(two_b_slots, Slots == 2)
  `YWM_ASSERT_HANDSHAKE(op_req_hs, op_req_o.valid, gnt, op_req_o)
  `YWM_ASSERT(op_rsp_when_expected, op_rsp_valid_i == ret_o)
  `YWM_ASSERT(op_req_conflict_free, op_req_o.valid |-> $countones(op_req_o.bank_en)
                                    == (f2_b_q ? BlockCols : MmaRows))
  `YWM_ASSERT(op_req_rows_on_own_lines, op_req_o.valid |-> rows_on_own_lines)
  `YWM_ASSERT(op_req_into_empty_part, (op_req_o.valid && !presented_q) |-> !target_busy)
  `YWM_ASSERT(present_follows_hold_rule,
              present_q == (f2_valid_q && (presented_q || (!flush_i && !target_busy))))
  `YWM_ASSERT(part_in_range, op_req_o.valid |-> f2_part_q < PartWidth'(Parts))
  `YWM_ASSERT(b_units_bounded, b_units_q <= UnitWidth'(Slots))
  `YWM_ASSERT(a_load_of_busy, a_load_i |-> a_busy_q || flush_i)
  `YWM_ASSERT(a_load_foreseen, a_load_i |-> a_load_due_i)
  `YWM_ASSERT_KNOWN(op_req_valid_known, op_req_o.valid)

  if (!EnFp4) begin : g_no_scale_check
    `YWM_ASSERT(no_scale_part, op_req_o.valid |-> (f2_part_q != PartScale))
  end

  if (!EnSparse) begin : g_no_sparse_check
    `YWM_ASSERT(no_sparse_part,
                op_req_o.valid |-> !(f2_part_q inside {PartCol2, PartCol3, PartMeta}))
  end

endmodule
