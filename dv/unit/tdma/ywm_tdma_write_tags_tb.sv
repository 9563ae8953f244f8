// Random write bursts for the Store ordering harness, within the assumptions of its proof.
module ywm_tdma_write_tags_tb
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] aw_count_o,
    output logic [31:0] top_count_o,          // AWs ending at 2^40
    output logic [31:0] held_count_o,         // cycles a staged burst waited on an overlap
    output logic [31:0] top_release_count_o,  // AWs held behind a burst ending at 2^40
    output logic [31:0] touch_count_o,        // AWs next to an open burst
    output logic [31:0] b_count_o
);

  localparam int unsigned Tags = 4;
  localparam int unsigned TagWidth = 2;
  localparam logic [AxiAddrWidth-1:0] TopPage = {{(AxiAddrWidth - 12) {1'b1}}, 12'h000};

  // The harness stays in reset until the first reset of the test, because its state and
  // the clock are random before it, and its checks would see them.
  logic reset_seen, harness_rst_n;

  initial reset_seen = 1'b0;
  always @(posedge clk_i) if (!rst_ni) reset_seen <= 1'b1;
  assign harness_rst_n = rst_ni && reset_seen;

  logic burst_valid, aw_ready, b_valid, wb_pop, rb_ready;
  burst_t burst;
  logic [NumCtx-1:0] ctx_killed_q, ctx_acc_q;
  axi_b_t b;

  ywm_tdma_write_tags_formal u_harness (
      .clk_i        (clk_i),
      .rst_ni       (harness_rst_n),
      .burst_valid_i(burst_valid),
      .burst_i      (burst),
      .ctx_killed_i (ctx_killed_q),
      .ctx_acc_i    (ctx_acc_q),
      .aw_ready_i   (aw_ready),
      .b_valid_i    (b_valid),
      .b_i          (b),
      .wb_pop_i     (wb_pop),
      .rb_ready_i   (rb_ready)
  );

  // RANDOM BITS OF THE CYCLE
  logic [31:0] coin_q, port_q;

  always_ff @(posedge clk_i) begin
    coin_q <= $urandom;
    port_q <= $urandom;
  end

  // BURSTS
  // Most bursts lie in the last 256 bytes of the top page or of page 0, or continue where the
  // burst before ended, so that they overlap or meet often. The rest lie anywhere.
  function automatic burst_t random_burst(input longint unsigned last_end);
    burst_t next;
    longint unsigned page, addr, beat, first, beats, span_end, room;
    next = '0;
    case ($urandom_range(5))
      0, 1: addr = longint'(TopPage) + 64'($urandom_range(4095, 3840));
      2: addr = 64'($urandom_range(4095, 3840));
      3: addr = {$urandom, $urandom} & ((64'd1 << AxiAddrWidth) - 1);
      default: addr = last_end & ((64'd1 << AxiAddrWidth) - 1);
    endcase
    page = addr & ~64'hfff;
    next.wide = 1'($urandom_range(1));
    beat = next.wide ? 64 : 16;
    first = addr & ~(beat - 1);
    beats = (page + 4096 - first) / beat;
    if (beats > 16) beats = 16;
    if ($urandom_range(1) != 0) beats = 64'($urandom_range(int'(beats), 1));
    span_end = first + beats * beat;
    room = span_end - addr;
    next.ctx = CtxWidth'($urandom);
    next.addr = AxiAddrWidth'(addr);
    next.len = 4'(beats - 1);
    next.bytes = 11'(($urandom_range(1) != 0) ? room : 64'($urandom_range(int'(room), 1)));
    next.tchunk = ChunkAddrWidth'($urandom);
    return next;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid <= 1'b0;
      burst <= '0;
    end else if (!burst_valid || u_harness.burst_ready) begin
      burst_valid <= port_q[1:0] != 2'd0;
      burst <= random_burst(64'(burst.addr) + 64'(burst.bytes));
    end
  end

  // CONTEXT FLAGS
  // A context is killed now and then for a short while, and STORE_ACC contexts change slowly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_killed_q <= '0;
      ctx_acc_q <= '0;
    end else begin
      if (coin_q[31:25] == '0) ctx_killed_q[coin_q[24:23]] <= 1'b1;
      if (coin_q[22:20] == '0) ctx_killed_q[coin_q[19:18]] <= 1'b0;
      if (coin_q[17:13] == '0) ctx_acc_q[coin_q[12:11]] <= !ctx_acc_q[coin_q[12:11]];
    end
  end

  // AXI SUBORDINATE
  // A B response for a random open burst now and then
  logic [TagWidth-1:0] b_pick;
  logic b_found;

  always_comb begin
    b_pick  = '0;
    b_found = 1'b0;
    for (int k = 0; k < Tags; k++) begin
      logic [TagWidth-1:0] tag;
      tag = port_q[10:9] + TagWidth'(k);
      if (!b_found && u_harness.open_q[tag]) begin
        b_pick  = tag;
        b_found = 1'b1;
      end
    end
    b_valid = b_found && port_q[8:6] < 3'd3;
    b = '0;
    b.id = AxiIdWidth'(b_pick);
    if (port_q[5:3] == '0) b.resp = AxiRespSlvErr;
  end

  assign aw_ready = port_q[2];

  // BURST QUEUES
  assign wb_pop   = !u_harness.wb_empty && port_q[11];
  assign rb_ready = port_q[12];

  // RESULTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_o <= '0;
      top_count_o <= '0;
      held_count_o <= '0;
      top_release_count_o <= '0;
      touch_count_o <= '0;
      b_count_o <= '0;
    end else begin
      if (u_harness.aw_fire) begin
        aw_count_o <= aw_count_o + 1'b1;
        if (u_harness.aw_end == u_harness.AddressSpaceEnd) top_count_o <= top_count_o + 1'b1;
        if (u_harness.held_top_q) top_release_count_o <= top_release_count_o + 1'b1;
        if (u_harness.aw_touch) touch_count_o <= touch_count_o + 1'b1;
      end
      if (u_harness.staged_q && u_harness.staged_overlap) held_count_o <= held_count_o + 1'b1;
      if (b_valid) b_count_o <= b_count_o + 1'b1;
    end
  end

endmodule
