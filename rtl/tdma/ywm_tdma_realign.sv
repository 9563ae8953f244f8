// Realigner that shifts epilogue row beats onto AXI byte lanes for STORE_ACC.
module ywm_tdma_realign
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                row_valid_i,
    output logic                row_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // bursts carry the addresses
    input  row_t                row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                row_done_o,     // last row of a command consumed
    output logic [CtxWidth-1:0] row_done_ctx_o,

    input  logic      epi_valid_i,
    output logic      epi_ready_o,
    input  epi_beat_t epi_i,

    output logic   beat_valid_o,
    input  logic   beat_ready_i,
    output axi_w_t beat_o,
    output logic   busy_o
);

  `include "ywm_assert.svh"

  localparam int unsigned RowDepth = 4;
  localparam int unsigned LaneBytes = AxiStrbWidth;

  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic in;
    logic last;
    logic amax;
    logic [5:0] offset;  // byte lane of row byte 0
    logic [4:0] epi_beats;
    logic [4:0] out_beats;
    logic [15:0] lo;  // in-bounds bytes counted from the aligned row start
    logic [15:0] hi;
  } row_desc_t;

  row_desc_t desc_in, desc, desc_next_unused;
  logic desc_empty, desc_full, desc_pop, desc_two_unused;
  logic [$clog2(RowDepth+1)-1:0] desc_count_unused;

  always_comb begin
    logic [15:0] span;
    desc_in.ctx = row_i.ctx;
    desc_in.in = row_i.in;
    desc_in.last = row_i.last;
    desc_in.amax = row_i.amax;
    desc_in.offset = row_i.row_addr[5:0];
    desc_in.epi_beats = 5'((16'(row_i.row_bytes) + 16'd63) >> 6);
    span = 16'(row_i.row_addr[5:0]) + 16'(row_i.row_bytes);
    desc_in.out_beats = 5'((span + 16'd63) >> 6);
    desc_in.lo = 16'(row_i.row_addr[5:0]) + 16'(row_i.lead);
    desc_in.hi = desc_in.lo + 16'(row_i.in_bytes);
  end

  assign row_ready_o = !desc_full;

  ywm_tdma_fifo #(
      .Depth (RowDepth),
      .data_t(row_desc_t)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (row_valid_i && row_ready_o),
      .data_i (desc_in),
      .pop_i  (desc_pop),
      .data_o (desc),
      .next_o (desc_next_unused),
      .empty_o(desc_empty),
      .full_o (desc_full),
      .two_o  (desc_two_unused),
      .count_o(desc_count_unused)
  );

  // EPILOGUE BEAT BUFFER
  // The ready to epi comes from the count register alone, so that it never follows WREADY
  // within the cycle. A beat passes the empty buffer in its own cycle, and two entries hold
  // what epi sends before it sees the ready fall.
  localparam int unsigned BeatDepth = 2;

  /* verilator lint_off UNUSEDSIGNAL */  // byte count follows from the row length
  epi_beat_t epi_head, epi_held;
  /* verilator lint_on UNUSEDSIGNAL */
  epi_beat_t epi_next_unused;
  logic epi_empty, epi_full, epi_avail, epi_take, epi_two_unused;
  logic [$clog2(BeatDepth+1)-1:0] epi_count_unused;

  assign epi_ready_o = !epi_full;
  assign epi_avail = !epi_empty || epi_valid_i;
  assign epi_head = epi_empty ? epi_i : epi_held;

  ywm_tdma_fifo #(
      .Depth (BeatDepth),
      .data_t(epi_beat_t)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (epi_valid_i && epi_ready_o && !(epi_empty && epi_take)),
      .data_i (epi_i),
      .pop_i  (epi_take && !epi_empty),
      .data_o (epi_held),
      .next_o (epi_next_unused),
      .empty_o(epi_empty),
      .full_o (epi_full),
      .two_o  (epi_two_unused),
      .count_o(epi_count_unused)
  );

  // STEP THROUGH OUTPUT BEATS
  logic [4:0] beat_q;
  logic [AxiDataWidth-1:0] prev_q, cur;
  logic need_epi, emit, step;
  logic [15:0] lane_base;
  /* verilator lint_off UNUSEDSIGNAL */  // upper half is shifted out
  logic [2*AxiDataWidth-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */

  assign need_epi = (beat_q < desc.epi_beats);
  assign lane_base = 16'(beat_q) << 6;
  assign emit = desc.in && (lane_base + 16'(LaneBytes) > desc.lo) && (lane_base < desc.hi);
  assign step = !desc_empty && (!need_epi || epi_avail) && (!emit || beat_ready_i);
  assign epi_take = step && need_epi;
  assign desc_pop = step && (beat_q == desc.out_beats - 1'b1);
  assign row_done_o = desc_pop && desc.last;
  assign row_done_ctx_o = desc.ctx;

  assign cur = need_epi ? epi_head.data : '0;
  assign window = {cur, prev_q} >> (10'(7'd64 - 7'(desc.offset)) << 3);

  always_comb begin
    beat_o.data = window[AxiDataWidth-1:0];
    for (int l = 0; l < LaneBytes; l++) begin
      beat_o.strb[l] = (lane_base + 16'(l) >= desc.lo) && (lane_base + 16'(l) < desc.hi);
    end
    beat_o.last = 1'b0;
  end
  assign beat_valid_o = !desc_empty && emit && (!need_epi || epi_avail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      prev_q <= '0;
    end else if (step) begin
      prev_q <= desc_pop ? '0 : cur;
      beat_q <= desc_pop ? '0 : beat_q + 1'b1;
    end
  end

  assign busy_o = !desc_empty || !epi_empty;

  // CHECKS
  `YWM_ASSERT(epi_row_last, epi_take |-> (epi_head.row_last == (beat_q == desc.epi_beats - 1'b1)))
  `YWM_ASSERT(epi_amax_row, epi_take |-> (epi_head.amax == desc.amax))
  `YWM_ASSERT_HANDSHAKE(epi_beat_hs, epi_valid_i, epi_ready_o, epi_i)
  `YWM_ASSERT(out_beats_cover, !desc_empty |-> (desc.out_beats >= desc.epi_beats))

endmodule
