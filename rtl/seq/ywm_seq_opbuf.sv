// Operand registers of the A slice, the B blocks, metadata and FP4 scales feeding the array steps.
module ywm_seq_opbuf
  import ywm_pkg::*;
#(
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4 = 1'b1,
    localparam int unsigned MmaRows = AccRows,
    localparam int unsigned Halves = 2,
    localparam int unsigned Parts = 6,
    localparam int unsigned PartWidth = 3,
    localparam int unsigned Slots = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // FETCH EVENTS
    input  logic                                 gnt_i,
    input  logic                                 gnt_b_i,
    input  logic [PartWidth-1:0]                 gnt_part_i,
    input  logic                                 gnt_slot_i,
    input  logic [  MmaRows-1:0][ BankWidth-1:0] gnt_map_i,
    input  logic                                 ret_i,
    input  logic                                 ret_b_i,
    input  logic [PartWidth-1:0]                 ret_part_i,
    input  logic                                 ret_last_i,
    input  logic                                 ret_slot_i,
    input  logic [TmemBanks-1:0][ChunkWidth-1:0] ret_data_i,
    output logic [    Parts-1:0]                 a_granted_o,
    output logic [    Parts-1:0]                 a_granted_next_o,
    output logic                                 a_load_o,
    output logic                                 a_load_due_o,
    output logic                                 b_load_o,

    // ISSUE
    output logic                                     a_valid_o,
    output logic                                     b_valid_o,
    input  logic                                     take_a_i,
    input  logic                                     take_b_i,
    input  logic                                     pass_end_i,
    input  logic [RowBlockWidth-1:0]                 row_block_i,
    output logic [    BlockRows-1:0][  StepBits-1:0] step_a_o,
    output logic [    BlockCols-1:0][2*StepBits-1:0] step_b_o,
    output logic [    BlockRows-1:0][  MetaBits-1:0] step_meta_o,
    output logic [    BlockRows-1:0][ ScaleBits-1:0] step_scale_a_o,  // bytes of the pass
    output logic [    BlockCols-1:0][ChunkWidth-1:0] step_scale_b_o   // whole scale chunk
);

  `include "ywm_assert.svh"

  localparam logic [PartWidth-1:0] PartScale = 3'd4;
  localparam logic [PartWidth-1:0] PartMeta = 3'd5;
  localparam int unsigned Columns = EnSparse ? 4 : 2;  // chunk columns of a B block
  localparam int unsigned ColumnWidth = EnSparse ? 2 : 1;

  `YWM_STATIC_ASSERT(slice_is_two_chunks, Halves * ChunkWidth == StepBits)
  `YWM_STATIC_ASSERT(slice_rows_one_per_bank, MmaRows == TmemBanks)
  `YWM_STATIC_ASSERT(two_b_slots, Slots == 2)

  // Scale bytes of a pass within its chunk: four for a sparse step, two for a
  // dense one.
  function automatic logic [ScaleBits-1:0] scales_of_pass(
      input logic sparse, input logic [2:0] pass, input logic [ChunkWidth-1:0] chunk);
    if (sparse) begin
      return 32'(chunk >> (32 * pass[1:0]));
    end
    return ScaleBits'(16'(chunk >> (16 * pass)));
  endfunction

  // NEXT A SLICE
  // The A slice is kept in bank order with the bank of each row beside it,
  // so rows are picked when a step is formed rather than on arrival.
  logic [      Parts-1:0]                                                next_a_granted_q;
  logic                                                                  next_a_full_q;
  logic [     Halves-1:0][TmemBanks-1:0][ChunkWidth-1:0]                 next_a_q;
  logic [      Parts-1:0][  MmaRows-1:0][ BankWidth-1:0]                 next_a_map_q;

  // NEXT B BLOCKS
  // Two slots, written and read in turn.
  logic [      Slots-1:0]                                                next_b_full_q;
  logic [      Slots-1:0][  Columns-1:0][ BlockCols-1:0][ChunkWidth-1:0] next_b_q;
  logic [      Slots-1:0][    Parts-1:0][ BlockCols-1:0][ BankWidth-1:0] next_b_map_q;
  logic                                                                  read_slot_q;

  // CURRENT
  logic                                                                  cur_a_valid_q;
  logic [     Halves-1:0][TmemBanks-1:0][ChunkWidth-1:0]                 cur_a_q;
  logic [      Parts-1:0][  MmaRows-1:0][ BankWidth-1:0]                 cur_a_map_q;
  logic                                                                  cur_b_valid_q;
  logic [    Columns-1:0][BlockCols-1:0][ChunkWidth-1:0]                 cur_b_q;

  // ARRIVAL
  // The last part of a unit completes it. A scale chunk is short enough to
  // be loaded straight from the return into the current registers, which
  // saves the cycle that an A unit of four reads at N = 8 has no room for.
  logic                                                                  ret_a;
  logic                                                                  ret_b;
  logic                                                                  ret_scale;
  logic                                                                  ret_column;
  logic [ColumnWidth-1:0]                                                ret_column_index;
  logic                                                                  a_bypass;
  logic                                                                  b_bypass;
  logic                                                                  load_a;
  logic                                                                  load_b;
  logic                                                                  b_done;

  assign ret_a = ret_i && !ret_b_i;
  assign ret_b = ret_i && ret_b_i;
  assign ret_scale = ret_part_i == PartScale;
  assign ret_column = ret_part_i < PartWidth'(Columns);
  assign ret_column_index = ret_part_i[ColumnWidth-1:0];
  assign a_bypass = ret_a && ret_last_i && ret_scale;
  assign b_bypass = ret_b && ret_last_i && ret_scale && (ret_slot_i == read_slot_q);
  assign load_a = (next_a_full_q || a_bypass) && (!cur_a_valid_q || take_a_i) && !flush_i;
  assign load_b = (next_b_full_q[read_slot_q] || b_bypass) && (!cur_b_valid_q || take_b_i)
      && !flush_i;
  assign b_done = ret_b && ret_last_i && !(load_b && b_bypass);

  // B RETURN ROWS
  // The chunk columns and the scale chunk of a B block share one row
  // multiplexer, because a return carries one part only.
  logic [BlockCols-1:0][ChunkWidth-1:0] ret_b_rows;

  always_comb begin
    for (int unsigned col = 0; col < BlockCols; col++) begin
      ret_b_rows[col] = ret_data_i[next_b_map_q[ret_slot_i][ret_part_i][col]];
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_a_granted_q <= '0;
      next_a_full_q <= 1'b0;
      next_b_full_q <= '0;
      read_slot_q <= 1'b0;
      cur_a_valid_q <= 1'b0;
      cur_b_valid_q <= 1'b0;
    end else if (flush_i) begin
      next_a_granted_q <= '0;
      next_a_full_q <= 1'b0;
      next_b_full_q <= '0;
      read_slot_q <= 1'b0;
      cur_a_valid_q <= 1'b0;
      cur_b_valid_q <= 1'b0;
    end else begin
      if (load_a) begin
        next_a_granted_q <= '0;
        next_a_full_q <= 1'b0;
      end else begin
        if (gnt_i && !gnt_b_i) begin
          next_a_granted_q[gnt_part_i] <= 1'b1;
        end
        if (ret_a && ret_last_i) begin
          next_a_full_q <= 1'b1;
        end
      end
      if (load_b) begin
        next_b_full_q[read_slot_q] <= 1'b0;
        read_slot_q <= !read_slot_q;
      end
      if (b_done) begin
        next_b_full_q[ret_slot_i] <= 1'b1;
      end
      if (load_a) begin
        cur_a_valid_q <= 1'b1;
      end else if (take_a_i) begin
        cur_a_valid_q <= 1'b0;
      end
      if (load_b) begin
        cur_b_valid_q <= 1'b1;
      end else if (take_b_i) begin
        cur_b_valid_q <= 1'b0;
      end
    end
  end

  // CAPTURE
  always_ff @(posedge clk_i) begin
    if (gnt_i && !gnt_b_i) begin
      next_a_map_q[gnt_part_i] <= gnt_map_i;
    end
    if (gnt_i && gnt_b_i) begin
      next_b_map_q[gnt_slot_i][gnt_part_i] <= gnt_map_i[BlockCols-1:0];
    end
    if (ret_a && (ret_part_i < PartWidth'(Halves))) begin
      next_a_q[ret_part_i[0]] <= ret_data_i;
    end
    if (ret_b && ret_column) begin
      next_b_q[ret_slot_i][ret_column_index] <= ret_b_rows;
    end
    if (load_a) begin
      cur_a_q <= next_a_q;
      cur_a_map_q <= next_a_map_q;
    end
    if (load_b) begin
      cur_b_q <= next_b_q[read_slot_q];
    end
  end

  // STEP OPERANDS
  always_comb begin
    for (int unsigned row = 0; row < BlockRows; row++) begin
      logic [$clog2(MmaRows)-1:0] slice_row;
      slice_row = {row_block_i, 3'(row)};
      for (int unsigned half = 0; half < Halves; half++) begin
        step_a_o[row][half*ChunkWidth+:ChunkWidth] = cur_a_q[half][cur_a_map_q[half][slice_row]];
      end
    end
    step_b_o = '0;
    for (int unsigned col = 0; col < BlockCols; col++) begin
      for (int unsigned column = 0; column < Columns; column++) begin
        step_b_o[col][column*ChunkWidth+:ChunkWidth] = cur_b_q[column][col];
      end
    end
  end

  // METADATA
  // The whole chunk of each row is kept, and the issue stage picks the bits
  // of the pass for the eight rows of a step only.
  if (EnSparse) begin : g_meta
    logic [TmemBanks-1:0][ChunkWidth-1:0] next_meta_q;
    logic [TmemBanks-1:0][ChunkWidth-1:0] cur_meta_q;

    always_ff @(posedge clk_i) begin
      if (ret_a && (ret_part_i == PartMeta)) begin
        next_meta_q <= ret_data_i;
      end
      if (load_a) begin
        cur_meta_q <= next_meta_q;
      end
    end

    always_comb begin
      for (int unsigned row = 0; row < BlockRows; row++) begin
        logic [$clog2(MmaRows)-1:0] slice_row;
        slice_row = {row_block_i, 3'(row)};
        step_meta_o[row] = MetaBits'(cur_meta_q[cur_a_map_q[PartMeta][slice_row]]);
      end
    end
  end else begin : g_no_meta
    // verilator lint_off UNUSEDSIGNAL
    logic unused_meta_map;
    assign unused_meta_map = ^cur_a_map_q[PartMeta];
    // verilator lint_on UNUSEDSIGNAL

    assign step_meta_o = '0;
  end

  // SCALES
  // Four sparse or eight dense passes share a scale chunk. Whole chunks are
  // kept for B. For A the chunk is kept once, in bank order, and the bytes of
  // a pass are picked from it when the pass's slice is loaded, so only those
  // go through the row multiplexer. A unit without a scale part leaves the
  // chunk in place, and the scale map of the next A buffer then still belongs
  // to it. The chunk of the next group cannot arrive before the last pass of
  // the current one is loaded, because its unit starts only into a free next
  // buffer.
  if (EnFp4) begin : g_scales
    logic [TmemBanks-1:0][ChunkWidth-1:0]                 a_chunk_q;
    logic                                                 a_chunk_fresh_q;  // no pass loaded yet
    logic [          2:0]                                 a_chunk_pass_q;
    logic [          2:0]                                 a_load_pass;
    logic [TmemBanks-1:0][ChunkWidth-1:0]                 a_load_chunk;
    logic                                                 a_load_sparse;
    logic [TmemBanks-1:0][ ScaleBits-1:0]                 cur_a_scale_q;
    logic [    Slots-1:0]                                 next_b_scaled_q;
    logic [    Slots-1:0][ BlockCols-1:0][ChunkWidth-1:0] next_b_scale_q;
    logic [BlockCols-1:0][ChunkWidth-1:0]                 cur_b_scale_q;

    // A unit carries a metadata part exactly when its MMA is sparse.
    assign a_load_sparse = next_a_granted_q[PartMeta];
    assign a_load_chunk  = a_bypass ? ret_data_i : a_chunk_q;
    assign a_load_pass   = (a_bypass || a_chunk_fresh_q) ? 3'd0 : a_chunk_pass_q + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_chunk_fresh_q <= 1'b0;
        a_chunk_pass_q  <= '0;
        next_b_scaled_q <= '0;
      end else if (flush_i) begin
        a_chunk_fresh_q <= 1'b0;
        a_chunk_pass_q  <= '0;
        next_b_scaled_q <= '0;
      end else begin
        if (load_a) begin
          a_chunk_fresh_q <= 1'b0;
          a_chunk_pass_q  <= a_load_pass;
        end else if (ret_a && ret_scale) begin
          a_chunk_fresh_q <= 1'b1;
        end
        if (load_b) begin
          next_b_scaled_q[read_slot_q] <= 1'b0;
        end
        if (ret_b && ret_scale && !(load_b && b_bypass)) begin
          next_b_scaled_q[ret_slot_i] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (ret_a && ret_scale) begin
        a_chunk_q <= ret_data_i;
      end
      if (load_a) begin
        for (int unsigned bank = 0; bank < TmemBanks; bank++) begin
          cur_a_scale_q[bank] <= scales_of_pass(a_load_sparse, a_load_pass, a_load_chunk[bank]);
        end
      end
      if (ret_b && ret_scale) begin
        next_b_scale_q[ret_slot_i] <= ret_b_rows;
      end
      if (load_b && b_bypass) begin
        cur_b_scale_q <= ret_b_rows;
      end else if (load_b && next_b_scaled_q[read_slot_q]) begin
        cur_b_scale_q <= next_b_scale_q[read_slot_q];
      end
    end

    always_comb begin
      for (int unsigned row = 0; row < BlockRows; row++) begin
        logic [$clog2(MmaRows)-1:0] slice_row;
        slice_row = {row_block_i, 3'(row)};
        step_scale_a_o[row] = cur_a_scale_q[cur_a_map_q[PartScale][slice_row]];
      end
      step_scale_b_o = cur_b_scale_q;
    end
  end else begin : g_no_scales
    // verilator lint_off UNUSEDSIGNAL
    logic unused_scale_map;
    assign unused_scale_map = ^cur_a_map_q[PartScale];
    // verilator lint_on UNUSEDSIGNAL

    assign step_scale_a_o   = '0;
    assign step_scale_b_o   = '0;
  end

  assign a_granted_o = next_a_granted_q;

  // The fetch stage presents its next request from a flop, so it needs the
  // granted parts as they will be in the next cycle.
  always_comb begin
    a_granted_next_o = next_a_granted_q;
    if (flush_i || load_a) begin
      a_granted_next_o = '0;
    end else if (gnt_i && !gnt_b_i) begin
      a_granted_next_o[gnt_part_i] = 1'b1;
    end
  end
  assign a_load_o = load_a;
  assign b_load_o = load_b;
  assign a_valid_o = cur_a_valid_q;
  assign b_valid_o = cur_b_valid_q;

  // Tell the fetch stage from registers alone whether the next A slice can be
  // loaded in this cycle. The step's own fire depends on the acc ready, and
  // it must reach the fetch stage as an enable, not through its row addresses.
  assign a_load_due_o = (next_a_full_q || a_bypass) && !flush_i
      && (!cur_a_valid_q || (pass_end_i && cur_b_valid_q));

  // CHECKS
  `YWM_ASSERT(a_grant_into_free_part, (gnt_i && !gnt_b_i) |-> !next_a_granted_q[gnt_part_i])
  `YWM_ASSERT(a_return_was_granted, (ret_a && !flush_i) |-> next_a_granted_q[ret_part_i])
  `YWM_ASSERT(a_unit_complete,
              (ret_a && ret_last_i && !flush_i) |-> (next_a_granted_q[0] && next_a_granted_q[1]))
  `YWM_ASSERT(no_a_return_into_full, (ret_a && !flush_i) |-> !next_a_full_q)
  `YWM_ASSERT(no_b_return_into_full, (ret_b && !flush_i) |-> !next_b_full_q[ret_slot_i])
  `YWM_ASSERT(take_a_of_valid, take_a_i |-> cur_a_valid_q)
  `YWM_ASSERT(take_b_of_valid, take_b_i |-> cur_b_valid_q)

endmodule
