// Zero-fill generator that writes out-of-bounds row pieces four chunks at a time.
module ywm_tdma_fill
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  fill_t                  fill_i,
    output logic                   full_o,
    input  logic      [NumCtx-1:0] killed_i,
    output logic                   req_valid_o,
    input  logic                   req_take_i,
    output chunk_wr_t              req_o,
    output logic                   busy_o
);

  `include "ywm_assert.svh"

  localparam int unsigned FillDepth = 4;

  fill_t fill_head, fill_next_unused;
  logic fill_empty, fill_pop, fill_two_unused;
  logic [$clog2(FillDepth+1)-1:0] fill_count_unused;
  logic fill_cur_valid_q, fill_on_tail_q;
  fill_t fill_cur_q;
  logic [2:0] fill_take;

  ywm_tdma_fifo #(
      .Depth (FillDepth),
      .data_t(fill_t)
  ) u_fill_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (fill_i),
      .pop_i  (fill_pop),
      .data_o (fill_head),
      .next_o (fill_next_unused),
      .empty_o(fill_empty),
      .full_o (full_o),
      .two_o  (fill_two_unused),
      .count_o(fill_count_unused)
  );

  assign fill_pop = !fill_empty && !fill_cur_valid_q;
  assign req_valid_o = fill_cur_valid_q && !killed_i[fill_cur_q.ctx];
  assign fill_take = (fill_cur_q.lead_count > ChunkCountWidth'(4)) ? 3'd4
                     : 3'(fill_cur_q.lead_count);

  always_comb begin
    req_o = '0;
    req_o.ctx = fill_cur_q.ctx;
    for (int l = 0; l < DmaLanes; l++) begin
      req_o.en[l] = (3'(l) < fill_take);
      req_o.chunk[l] = fill_cur_q.lead_chunk + ChunkAddrWidth'(l);
    end
  end

  // The current piece is kept in the lead fields; the tail piece moves there when the lead is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_cur_valid_q <= 1'b0;
      fill_on_tail_q <= 1'b0;
      fill_cur_q <= '0;
    end else if (fill_pop) begin
      fill_cur_valid_q <= 1'b1;
      fill_cur_q <= fill_head;
      fill_on_tail_q <= 1'b0;
      if (fill_head.lead_count == '0) begin
        fill_cur_q.lead_chunk <= fill_head.tail_chunk;
        fill_cur_q.lead_count <= fill_head.tail_count;
        fill_on_tail_q <= 1'b1;
      end
    end else if (fill_cur_valid_q && killed_i[fill_cur_q.ctx]) begin
      fill_cur_valid_q <= 1'b0;
    end else if (req_take_i) begin
      if (fill_cur_q.lead_count > ChunkCountWidth'(4)) begin
        fill_cur_q.lead_chunk <= fill_cur_q.lead_chunk + ChunkAddrWidth'(4);
        fill_cur_q.lead_count <= fill_cur_q.lead_count - ChunkCountWidth'(4);
      end else if (!fill_on_tail_q && (fill_cur_q.tail_count != '0)) begin
        fill_cur_q.lead_chunk <= fill_cur_q.tail_chunk;
        fill_cur_q.lead_count <= fill_cur_q.tail_count;
        fill_on_tail_q <= 1'b1;
      end else begin
        fill_cur_valid_q <= 1'b0;
      end
    end
  end

  assign busy_o = !fill_empty || fill_cur_valid_q;

  // CHECKS
  `YWM_ASSERT(take_only_offered, req_take_i |-> req_valid_o)
  `YWM_ASSERT(piece_not_empty, fill_cur_valid_q |-> (fill_cur_q.lead_count != '0))

endmodule
