// Double-buffered A slice and B block registers feeding the array steps.
module ywm_seq_opbuf
  import ywm_pkg::*;
#(
    localparam int unsigned MmaRows = AccRows,
    localparam int unsigned Halves  = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // FETCH EVENTS
    input  logic                                 gnt_i,
    input  logic                                 gnt_b_i,
    input  logic                                 gnt_half_i,
    input  logic [  MmaRows-1:0][ BankWidth-1:0] gnt_map_i,
    input  logic                                 ret_i,
    input  logic                                 ret_b_i,
    input  logic                                 ret_half_i,
    input  logic [TmemBanks-1:0][ChunkWidth-1:0] ret_data_i,
    output logic [   Halves-1:0]                 a_granted_o,
    output logic [   Halves-1:0]                 b_granted_o,

    // ISSUE
    output logic                                   a_valid_o,
    output logic                                   b_valid_o,
    input  logic                                   take_a_i,
    input  logic                                   take_b_i,
    input  logic [RowBlockWidth-1:0]               row_block_i,
    output logic [    BlockRows-1:0][StepBits-1:0] step_a_o,
    output logic [    BlockCols-1:0][StepBits-1:0] step_b_o
);

  `include "ywm_assert.svh"

  `YWM_STATIC_ASSERT(slice_is_two_chunks, Halves * ChunkWidth == StepBits)
  `YWM_STATIC_ASSERT(slice_rows_one_per_bank, MmaRows == TmemBanks)

  // NEXT A SLICE
  // The A slice is kept in bank order with the bank of each row beside it,
  // so rows are picked when a step is formed rather than on arrival.
  logic [Halves-1:0]                                next_a_granted_q;
  logic [Halves-1:0]                                next_a_arrived_q;
  logic [Halves-1:0][TmemBanks-1:0][ChunkWidth-1:0] next_a_q;
  logic [Halves-1:0][  MmaRows-1:0][ BankWidth-1:0] next_a_map_q;
  logic                                             load_a;

  // NEXT B BLOCK
  logic [Halves-1:0]                                next_b_granted_q;
  logic [Halves-1:0]                                next_b_arrived_q;
  logic [Halves-1:0][BlockCols-1:0][ChunkWidth-1:0] next_b_q;
  logic [Halves-1:0][BlockCols-1:0][ BankWidth-1:0] next_b_map_q;
  logic                                             load_b;

  // CURRENT
  logic                                             cur_a_valid_q;
  logic [Halves-1:0][TmemBanks-1:0][ChunkWidth-1:0] cur_a_q;
  logic [Halves-1:0][  MmaRows-1:0][ BankWidth-1:0] cur_a_map_q;
  logic                                             cur_b_valid_q;
  logic [Halves-1:0][BlockCols-1:0][ChunkWidth-1:0] cur_b_q;

  assign load_a = (&next_a_arrived_q) && (!cur_a_valid_q || take_a_i) && !flush_i;
  assign load_b = (&next_b_arrived_q) && (!cur_b_valid_q || take_b_i) && !flush_i;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_a_granted_q <= '0;
      next_a_arrived_q <= '0;
      next_b_granted_q <= '0;
      next_b_arrived_q <= '0;
      cur_a_valid_q <= 1'b0;
      cur_b_valid_q <= 1'b0;
    end else if (flush_i) begin
      next_a_granted_q <= '0;
      next_a_arrived_q <= '0;
      next_b_granted_q <= '0;
      next_b_arrived_q <= '0;
      cur_a_valid_q <= 1'b0;
      cur_b_valid_q <= 1'b0;
    end else begin
      if (load_a) begin
        next_a_granted_q <= '0;
        next_a_arrived_q <= '0;
      end else begin
        if (gnt_i && !gnt_b_i) begin
          next_a_granted_q[gnt_half_i] <= 1'b1;
        end
        if (ret_i && !ret_b_i) begin
          next_a_arrived_q[ret_half_i] <= 1'b1;
        end
      end
      if (load_b) begin
        next_b_granted_q <= '0;
        next_b_arrived_q <= '0;
      end else begin
        if (gnt_i && gnt_b_i) begin
          next_b_granted_q[gnt_half_i] <= 1'b1;
        end
        if (ret_i && ret_b_i) begin
          next_b_arrived_q[ret_half_i] <= 1'b1;
        end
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
      next_a_map_q[gnt_half_i] <= gnt_map_i;
    end
    if (gnt_i && gnt_b_i) begin
      next_b_map_q[gnt_half_i] <= gnt_map_i[BlockCols-1:0];
    end
    if (ret_i && !ret_b_i) begin
      next_a_q[ret_half_i] <= ret_data_i;
    end
    if (ret_i && ret_b_i) begin
      for (int unsigned col = 0; col < BlockCols; col++) begin
        next_b_q[ret_half_i][col] <= ret_data_i[next_b_map_q[ret_half_i][col]];
      end
    end
    if (load_a) begin
      cur_a_q <= next_a_q;
      cur_a_map_q <= next_a_map_q;
    end
    if (load_b) begin
      cur_b_q <= next_b_q;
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
    for (int unsigned col = 0; col < BlockCols; col++) begin
      for (int unsigned half = 0; half < Halves; half++) begin
        step_b_o[col][half*ChunkWidth+:ChunkWidth] = cur_b_q[half][col];
      end
    end
  end

  assign a_granted_o = next_a_granted_q;
  assign b_granted_o = next_b_granted_q;
  assign a_valid_o   = cur_a_valid_q;
  assign b_valid_o   = cur_b_valid_q;

  // CHECKS
  `YWM_ASSERT(a_grant_into_free_half, (gnt_i && !gnt_b_i) |-> !next_a_granted_q[gnt_half_i])
  `YWM_ASSERT(b_grant_into_free_half, (gnt_i && gnt_b_i) |-> !next_b_granted_q[gnt_half_i])
  `YWM_ASSERT(a_return_was_granted,
              (ret_i && !ret_b_i && !flush_i) |-> next_a_granted_q[ret_half_i])
  `YWM_ASSERT(b_return_was_granted, (ret_i && ret_b_i && !flush_i) |-> next_b_granted_q[ret_half_i])
  `YWM_ASSERT(take_a_of_valid, take_a_i |-> cur_a_valid_q)
  `YWM_ASSERT(take_b_of_valid, take_b_i |-> cur_b_valid_q)

endmodule
