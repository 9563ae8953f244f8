// Write tags, AW issue and B responses of the store engine.
module ywm_tdma_write_tags
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
#(
    parameter int unsigned NumTags = NumWriteTags,
    parameter int unsigned BurstQueueDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                burst_valid_i,
    output logic                burst_ready_o,
    input  burst_t              burst_i,
    input  logic   [NumCtx-1:0] ctx_killed_i,
    input  logic   [NumCtx-1:0] ctx_acc_i,

    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_ax_t aw_o,
    input  logic    b_valid_i,
    output logic    b_ready_o,
    input  axi_b_t  b_i,

    output logic    wb_empty_o,
    input  logic    wb_pop_i,
    output wburst_t wb_head_o,
    output logic    rb_empty_o,
    input  logic    rb_ready_i,
    output burst_t  rb_head_o,

    output logic                    b_ok_o,
    output logic [    CtxWidth-1:0] b_ctx_o,
    output logic [            10:0] b_bytes_o,
    output logic                    fault_o,
    output err_e                    fault_err_o,
    output logic [AxiAddrWidth-1:0] fault_addr_o,

    output logic              busy_o,
    output logic [NumCtx-1:0] ctx_staged_o,  // context of the burst waiting for AW
    output logic [NumCtx-1:0] ctx_tagged_o   // contexts with an open write tag
);

  `include "ywm_assert.svh"

  typedef struct packed {
    logic valid;
    logic [CtxWidth-1:0] ctx;
    logic [AxiAddrWidth-1:0] lo;
    logic [AxiEndWidth-1:0] hi;
    logic [10:0] bytes;
  } write_tag_t;

  // FREE TAG
  write_tag_t [NumTags-1:0] tag_q;
  logic [NumTags-1:0] tag_busy, tag_overlap;
  logic [WriteTagWidth-1:0] free_tag;
  logic tag_available;

  always_comb begin
    free_tag = '0;
    tag_available = 1'b0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      tag_busy[t] = tag_q[t].valid;
      if (!tag_q[t].valid) begin
        free_tag = WriteTagWidth'(t);
        tag_available = 1'b1;
      end
    end
  end

  // AW STAGE
  burst_t aw_burst_q;
  logic aw_valid_q, aw_shown_q, aw_acc, aw_killed, aw_phantom, aw_drop, aw_free, aw_fire;
  logic [  AxiEndWidth-1:0] aw_hi_q;
  logic [WriteTagWidth-1:0] aw_tag_q;
  logic aw_ok, aw_clear_q;
  logic wb_push, wb_full, rb_push, rb_full;

  assign aw_acc = ctx_acc_i[aw_burst_q.ctx];
  assign aw_killed = aw_valid_q && !aw_shown_q && ctx_killed_i[aw_burst_q.ctx];

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      tag_overlap[t] = tag_q[t].valid && (AxiEndWidth'(aw_burst_q.addr) < tag_q[t].hi)
                       && (AxiEndWidth'(tag_q[t].lo) < aw_hi_q);
    end
  end

  assign aw_phantom = aw_killed && aw_acc && !wb_full;
  assign aw_drop = aw_killed && !aw_acc;
  // The checks are registered to keep the AW port off the overlap comparators. They can only
  // stay true once met, because this stage is the only one that allocates tags and fills the queues.
  assign aw_ok = !(|tag_overlap) && tag_available && !wb_full && (aw_acc || !rb_full);
  assign aw_valid_o = aw_valid_q && aw_clear_q && !aw_killed;
  assign aw_fire = aw_valid_o && aw_ready_i;
  assign aw_free = !aw_valid_q || aw_fire || aw_phantom || aw_drop;
  assign burst_ready_o = aw_free;
  assign wb_push = aw_fire || aw_phantom;
  assign rb_push = aw_fire && !aw_acc;

  always_comb begin
    aw_o = '0;
    aw_o.id = AxiIdWidth'(aw_tag_q);
    aw_o.addr = aw_burst_q.addr;
    aw_o.len = 8'(aw_burst_q.len);
    aw_o.size = aw_burst_q.wide ? AxiSizeWide : AxiSizeNarrow;
    aw_o.burst = AxiBurstIncr;
    aw_o.cache = AxiCacheValue;
    aw_o.prot = AxiProtValue;
    aw_o.qos = AxiQosValue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_shown_q <= 1'b0;
      aw_burst_q <= '0;
      aw_tag_q   <= '0;
      aw_hi_q    <= '0;
      aw_clear_q <= 1'b0;
    end else begin
      if (!aw_valid_o) aw_tag_q <= free_tag;
      aw_clear_q <= aw_valid_q && !aw_free && aw_ok;
      if (aw_free) begin
        aw_valid_q <= 1'b0;
        aw_shown_q <= 1'b0;
      end else if (aw_valid_o) begin
        aw_shown_q <= 1'b1;
      end
      if (burst_valid_i && burst_ready_o) begin
        aw_valid_q <= 1'b1;
        aw_burst_q <= burst_i;
        aw_hi_q <= AxiEndWidth'(burst_i.addr) + AxiEndWidth'(burst_i.bytes);
      end
    end
  end

  // BURST QUEUES
  // Every burst that leaves the stage owes W beats, and a STORE burst also owes tile-memory reads.
  wburst_t wb_in, wb_next_unused;
  burst_t rb_next_unused;
  logic wb_two_unused, rb_two_unused;
  logic [$clog2(BurstQueueDepth+1)-1:0] wb_count_unused, rb_count_unused;

  always_comb begin
    wb_in.ctx = aw_burst_q.ctx;
    wb_in.len = aw_burst_q.len;
    wb_in.from_acc = aw_acc;
    wb_in.phantom = !aw_fire;
  end

  ywm_tdma_fifo #(
      .Depth (BurstQueueDepth),
      .data_t(wburst_t)
  ) u_wbursts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wb_push),
      .data_i (wb_in),
      .pop_i  (wb_pop_i),
      .data_o (wb_head_o),
      .next_o (wb_next_unused),
      .empty_o(wb_empty_o),
      .full_o (wb_full),
      .two_o  (wb_two_unused),
      .count_o(wb_count_unused)
  );

  ywm_tdma_fifo #(
      .Depth (BurstQueueDepth),
      .data_t(burst_t)
  ) u_rbursts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rb_push),
      .data_i (aw_burst_q),
      .pop_i  (!rb_empty_o && rb_ready_i),
      .data_o (rb_head_o),
      .next_o (rb_next_unused),
      .empty_o(rb_empty_o),
      .full_o (rb_full),
      .two_o  (rb_two_unused),
      .count_o(rb_count_unused)
  );

  // B RESPONSES
  /* verilator lint_off UNUSEDSIGNAL */  // the upper bound serves the overlap check
  write_tag_t b_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  assign b_ready_o = 1'b1;
  assign b_tag = tag_q[b_i.id[WriteTagWidth-1:0]];
  assign b_ok_o = b_valid_i && !b_i.resp[1];
  assign b_ctx_o = b_tag.ctx;
  assign b_bytes_o = b_tag.bytes;
  assign fault_o = b_valid_i && b_i.resp[1] && !ctx_killed_i[b_tag.ctx];
  assign fault_err_o = (b_i.resp == AxiRespDecErr) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
  assign fault_addr_o = b_tag.lo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      if (b_valid_i) tag_q[b_i.id[WriteTagWidth-1:0]].valid <= 1'b0;
      if (aw_fire) begin
        tag_q[aw_tag_q].valid <= 1'b1;
        tag_q[aw_tag_q].ctx <= aw_burst_q.ctx;
        tag_q[aw_tag_q].lo <= aw_burst_q.addr;
        tag_q[aw_tag_q].hi <= aw_hi_q;
        tag_q[aw_tag_q].bytes <= aw_burst_q.bytes;
      end
    end
  end

  // STATUS
  assign busy_o = aw_valid_q || (tag_busy != '0);

  always_comb begin
    ctx_staged_o = '0;
    ctx_tagged_o = '0;
    if (aw_valid_q) ctx_staged_o[aw_burst_q.ctx] = 1'b1;
    for (int t = 0; t < NumTags; t++) begin
      if (tag_q[t].valid) ctx_tagged_o[tag_q[t].ctx] = 1'b1;
    end
  end

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(aw_hs, aw_valid_o, aw_ready_i, aw_o)
  `YWM_ASSERT(b_tag_known, b_valid_i |-> tag_q[b_i.id[WriteTagWidth-1:0]].valid)
  `YWM_ASSERT(b_id_in_range, b_valid_i |-> (32'(b_i.id) < NumTags))
  `YWM_ASSERT(aw_len_max, aw_valid_o |-> (aw_o.len <= 8'd15))
  `YWM_ASSERT(
      aw_no_page_cross,
      aw_valid_o |-> ({1'b0, aw_o.addr[11:0]} + ((13'(aw_o.len) + 13'd1) << aw_o.size) - ((aw_o.size == AxiSizeWide) ? 13'(aw_o.addr[5:0]) : 13'(aw_o.addr[3:0]))) <= 13'd4096)
  `YWM_ASSERT(aw_no_overlap, aw_valid_o |-> (tag_overlap == '0))
  `YWM_ASSERT(tag_alloc_free, aw_fire |-> !tag_q[aw_tag_q].valid)
  `YWM_ASSERT(aw_id_in_range, aw_valid_o |-> (32'(aw_o.id) < NumTags))
  `YWM_ASSERT(wb_push_room, wb_push |-> !wb_full)
  `YWM_ASSERT(rb_push_room, rb_push |-> !rb_full)
  `YWM_STATIC_ASSERT(tags_fit_id, (NumTags >= 2) && (NumTags <= (1 << WriteTagWidth)))

endmodule
