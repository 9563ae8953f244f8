// Flop-based FIFO with the two oldest entries visible.
module ywm_tdma_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input data_t data_i,
    input logic pop_i,
    output data_t data_o,
    output data_t next_o,  // entry behind the head
    output logic empty_o,
    output logic full_o,
    output logic two_o,  // at least two entries
    output logic [$clog2(Depth+1)-1:0] count_o
);

  `include "ywm_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  data_t [Depth-1:0] mem_q;
  logic [PtrWidth-1:0] rd_ptr_q, wr_ptr_q, rd_next;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] advance(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) mem_q[wr_ptr_q] <= data_i;
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) wr_ptr_q <= advance(wr_ptr_q);
      if (pop_i) rd_ptr_q <= advance(rd_ptr_q);
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  assign rd_next = advance(rd_ptr_q);
  assign data_o  = mem_q[rd_ptr_q];
  assign next_o  = mem_q[rd_next];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign two_o   = (count_q >= CountWidth'(2));
  assign count_o = count_q;

  // CHECKS
  `YWM_ASSERT(no_overflow, push_i |-> !full_o || pop_i)
  `YWM_ASSERT(no_underflow, pop_i |-> !empty_o)
  `YWM_STATIC_ASSERT(depth_at_least_two, Depth >= 2)

endmodule
