// Formal harness for Store ordering in the write tags, over the whole 40-bit address space.
module ywm_tdma_write_tags_formal
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                burst_valid_i,
    input burst_t              burst_i,
    input logic   [NumCtx-1:0] ctx_killed_i,
    input logic   [NumCtx-1:0] ctx_acc_i,
    input logic                aw_ready_i,
    input logic                b_valid_i,
    input axi_b_t              b_i,
    input logic                wb_pop_i,
    input logic                rb_ready_i
);

  `include "ywm_assert.svh"

  // PROOF SIZES
  localparam int unsigned ProofTags = 4;
  localparam int unsigned TagWidth = $clog2(ProofTags);

  // Ranges are formed in 48 bits, well past the 41 bits that an end of 2^40 needs, so that
  // no sum the harness forms can wrap.
  localparam int unsigned WideWidth = 48;
  localparam logic [WideWidth-1:0] AddressSpaceEnd = WideWidth'(1) << AxiAddrWidth;

  typedef logic [WideWidth-1:0] wide_t;

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);
`endif

  // DESIGN
  logic burst_ready, aw_valid, b_ready;
  axi_ax_t aw;
  logic wb_empty, rb_empty;
  wburst_t wb_head;
  burst_t  rb_head;
  logic b_ok, fault;
  logic [CtxWidth-1:0] b_ctx;
  logic [10:0] b_bytes;
  err_e fault_err;
  logic [AxiAddrWidth-1:0] fault_addr;
  logic busy;
  logic [NumCtx-1:0] ctx_staged, ctx_tagged;

  ywm_tdma_write_tags #(
      .NumTags(ProofTags)
  ) u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid_i),
      .burst_ready_o(burst_ready),
      .burst_i      (burst_i),
      .ctx_killed_i (ctx_killed_i),
      .ctx_acc_i    (ctx_acc_i),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (aw_ready_i),
      .aw_o         (aw),
      .b_valid_i    (b_valid_i),
      .b_ready_o    (b_ready),
      .b_i          (b_i),
      .wb_empty_o   (wb_empty),
      .wb_pop_i     (wb_pop_i),
      .wb_head_o    (wb_head),
      .rb_empty_o   (rb_empty),
      .rb_ready_i   (rb_ready_i),
      .rb_head_o    (rb_head),
      .b_ok_o       (b_ok),
      .b_ctx_o      (b_ctx),
      .b_bytes_o    (b_bytes),
      .fault_o      (fault),
      .fault_err_o  (fault_err),
      .fault_addr_o (fault_addr),
      .busy_o       (busy),
      .ctx_staged_o (ctx_staged),
      .ctx_tagged_o (ctx_tagged)
  );

  // BURST RULES
  // A burst has 1 to 16 beats of 16 or 64 bytes, and the bytes AXI assigns to it lie in one
  // 4 KiB page. It writes one or more of them, from its address on.
  function automatic logic burst_ok(input burst_t burst);
    wide_t first, span_end, page_end, data_end;
    first = wide_t'(burst.addr) & (burst.wide ? ~wide_t'(63) : ~wide_t'(15));
    span_end = first + ((wide_t'(burst.len) + 1) << (burst.wide ? 6 : 4));
    page_end = (wide_t'(burst.addr) & ~wide_t'(4095)) + wide_t'(4096);
    data_end = wide_t'(burst.addr) + wide_t'(burst.bytes);
    return (burst.bytes != '0) && (span_end <= page_end) && (data_end <= span_end);
  endfunction

  function automatic logic overlap(input wide_t lo_a, input wide_t end_a, input wide_t lo_b,
                                   input wide_t end_b);
    return (lo_a < end_b) && (lo_b < end_a);
  endfunction

  // STAGED BURST
  // The burst that the AW stage took last, until it leaves the stage
  logic staged_q;
  logic [CtxWidth-1:0] staged_ctx_q;
  logic [AxiAddrWidth-1:0] staged_addr_q;
  logic [10:0] staged_bytes_q;
  wide_t staged_lo, staged_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= 1'b0;
      staged_ctx_q <= '0;
      staged_addr_q <= '0;
      staged_bytes_q <= '0;
    end else if (burst_ready) begin
      staged_q <= burst_valid_i;
      staged_ctx_q <= burst_i.ctx;
      staged_addr_q <= burst_i.addr;
      staged_bytes_q <= burst_i.bytes;
    end
  end

  assign staged_lo  = wide_t'(staged_addr_q);
  assign staged_end = wide_t'(staged_addr_q) + wide_t'(staged_bytes_q);

  // OPEN BURSTS
  // Write bursts whose AW has been accepted and whose B response has not arrived
  logic [ProofTags-1:0] open_q;
  logic [ProofTags-1:0][AxiAddrWidth-1:0] open_addr_q;
  logic [ProofTags-1:0][10:0] open_bytes_q;
  wide_t [ProofTags-1:0] open_lo, open_end;
  logic aw_fire;
  logic [TagWidth-1:0] aw_tag, b_tag;

  assign aw_fire = aw_valid && aw_ready_i;
  assign aw_tag  = aw.id[TagWidth-1:0];
  assign b_tag   = b_i.id[TagWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_addr_q <= '0;
      open_bytes_q <= '0;
    end else begin
      if (b_valid_i) open_q[b_tag] <= 1'b0;
      if (aw_fire) begin
        open_q[aw_tag] <= 1'b1;
        open_addr_q[aw_tag] <= aw.addr;
        open_bytes_q[aw_tag] <= staged_bytes_q;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < ProofTags; t++) begin
      open_lo[t]  = wide_t'(open_addr_q[t]);
      open_end[t] = wide_t'(open_addr_q[t]) + wide_t'(open_bytes_q[t]);
    end
  end

  // OVERLAPS
  // Those of the AW on the port and of the staged burst, against every open burst
  wide_t aw_end;
  logic aw_overlap, staged_overlap, staged_top_overlap, aw_touch;

  assign aw_end = wide_t'(aw.addr) + wide_t'(staged_bytes_q);

  always_comb begin
    aw_overlap = 1'b0;
    staged_overlap = 1'b0;
    staged_top_overlap = 1'b0;
    aw_touch = 1'b0;
    for (int t = 0; t < ProofTags; t++) begin
      if (open_q[t] && overlap(wide_t'(aw.addr), aw_end, open_lo[t], open_end[t]))
        aw_overlap = 1'b1;
      if (open_q[t] && overlap(staged_lo, staged_end, open_lo[t], open_end[t])) begin
        staged_overlap = 1'b1;
        if (open_end[t] == AddressSpaceEnd) staged_top_overlap = 1'b1;
      end
      if (open_q[t] && (open_end[t] == wide_t'(aw.addr) || open_lo[t] == aw_end)) aw_touch = 1'b1;
    end
  end

  // AW ISSUE BOUND
  // The stage registers its checks, so a staged burst that stays in the stage while it
  // overlaps no open burst, a tag is free and both burst queues have room is presented in the
  // next cycle, unless its context is killed then.
  logic issue_due_q, staged_clear;

  assign staged_clear = staged_q && !burst_ready && !staged_overlap && (open_q != '1)
                        && !u_tags.wb_full && (ctx_acc_i[staged_ctx_q] || !u_tags.rb_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_due_q <= 1'b0;
    else issue_due_q <= staged_clear;
  end

  // A burst held behind an open burst that ends at 2^40, for the covers
  logic held_top_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_top_q <= 1'b0;
    else if (burst_ready) held_top_q <= 1'b0;
    else if (staged_q && staged_top_overlap) held_top_q <= 1'b1;
  end

  // ENVIRONMENT
  // B only for an open burst, and pops only of a queue that holds a burst
  logic inputs_ok;

  assign inputs_ok = (!burst_valid_i || burst_ok(burst_i))
                     && (!b_valid_i || (b_i.id < AxiIdWidth'(ProofTags) && open_q[b_tag]))
                     && (!wb_pop_i || !wb_empty);

  // PROPERTIES
  logic aw_staged_ok, aw_tag_ok, aw_order_ok, issue_ok;

  assign aw_staged_ok = !aw_valid || (staged_q && aw.addr == staged_addr_q);
  assign aw_tag_ok = !aw_valid || (aw.id < AxiIdWidth'(ProofTags) && !open_q[aw_tag]);
  assign aw_order_ok = !aw_valid || !aw_overlap;
  assign issue_ok = !issue_due_q || ctx_killed_i[staged_ctx_q] || aw_valid;

  // INVARIANTS
  // The AW stage and the tags hold what the harness recorded for the same bursts.
  logic stage_ok, tags_ok;

  always_comb begin
    stage_ok = (u_tags.aw_valid_q == staged_q) && (32'(u_tags.aw_tag_q) < ProofTags);
    if (staged_q) begin
      stage_ok = stage_ok && (u_tags.aw_burst_q.ctx == staged_ctx_q)
                 && (u_tags.aw_burst_q.addr == staged_addr_q)
                 && (u_tags.aw_burst_q.bytes == staged_bytes_q)
                 && (wide_t'(u_tags.aw_hi_q) == staged_end);
    end
    if (u_tags.aw_valid_q && u_tags.aw_clear_q) begin
      stage_ok = stage_ok && !open_q[u_tags.aw_tag_q[TagWidth-1:0]];
    end
    tags_ok = 1'b1;
    for (int t = 0; t < ProofTags; t++) begin
      tags_ok = tags_ok && (u_tags.tag_q[t].valid == open_q[t]);
      if (open_q[t]) begin
        tags_ok = tags_ok && (u_tags.tag_q[t].lo == open_addr_q[t])
                  && (u_tags.tag_q[t].bytes == open_bytes_q[t])
                  && (wide_t'(u_tags.tag_q[t].hi) == open_end[t]);
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (inputs_ok);
      assert (aw_staged_ok);
      assert (aw_tag_ok);
      assert (aw_order_ok);
      assert (issue_ok);
      assert (stage_ok);
      assert (tags_ok);
      cover (aw_valid && aw_end == AddressSpaceEnd && open_q != '0);
      cover (aw_valid && held_top_q);
      cover (aw_valid && aw_touch);
    end
  end
`endif

  // In simulation the assumptions are checks of the driver.
`ifdef YWM_ASSERTS_ON
  input_rules: assume property (@(posedge clk_i) disable iff (!rst_ni) inputs_ok);
`endif
  `YWM_ASSERT(aw_carries_staged, aw_staged_ok)
  `YWM_ASSERT(aw_takes_free_tag, aw_tag_ok)
  `YWM_ASSERT(aw_after_overlap_b, aw_order_ok)
  `YWM_ASSERT(aw_issue_bound, issue_ok)
  `YWM_ASSERT(stage_matches, stage_ok)
  `YWM_ASSERT(tags_match, tags_ok)

endmodule
