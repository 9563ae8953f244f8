// Formal harness for the LOAD progress bound under a fair AXI subordinate and tile memory.
module ywm_tdma_load_progress_formal
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid_i,
    input load_req_t                req_i,
    input logic                     abort_i,
    input logic      [DmaLanes-1:0] tmem_wr_rdy_i,
    input logic      [DmaLanes-1:0] tmem_wr_done_i,
    input logic                     ar_ready_i,
    input logic                     r_valid_i,
    input axi_r_t                   r_i
);

  `include "ywm_assert.svh"

  // PROOF SIZES
  localparam int unsigned ProofTags = 2;
  localparam int unsigned MaxRowBytes = 64;  // a box of one row
  localparam int unsigned MaxLoads = 2;  // LOADs in the engine at once

  // FAIRNESS BOUNDS
  // An AR is accepted within ArBound cycles of its first presentation, and the RLAST beat of
  // every read burst is taken within RBound cycles with RREADY high after its AR handshake.
  // A presented lane is accepted within LaneBound cycles, and tile memory reports every
  // write it holds done in the next cycle.
  localparam int unsigned ArBound = 2;
  localparam int unsigned RBound = 6;
  localparam int unsigned LaneBound = 2;

  // PROGRESS BOUNDS
  // Cycles from the first cycle a LOAD is the head, that cycle included, by which its row
  // has left the walker, its bytes the merge register and the cutter, its last AR has been
  // accepted and every one of its read bursts has ended, and by which it has retired.
  localparam int unsigned WalkBound = 13;
  localparam int unsigned CutBound = 17;
  localparam int unsigned AddrBound = 19;
  localparam int unsigned BurstBound = 26;
  localparam int unsigned HeadBound = 55;
  localparam int unsigned WaitWidth = 8;

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);
`endif

  // DESIGN
  logic req_ready;
  done_t done;
  tmem_wr_req_t tmem_wr_req;
  logic ar_valid, r_ready;
  axi_ax_t ar;

  ywm_tdma_load #(
      .NumTags(ProofTags)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready),
      .req_i         (req_i),
      .done_o        (done),
      .abort_i       (abort_i),
      .tmem_wr_req_o (tmem_wr_req),
      .tmem_wr_rdy_i (tmem_wr_rdy_i),
      .tmem_wr_done_i(tmem_wr_done_i),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (ar_ready_i),
      .ar_o          (ar),
      .r_valid_i     (r_valid_i),
      .r_ready_o     (r_ready),
      .r_i           (r_i)
  );

  // BOX RULES
  // The alignment rules of decode and the small box of the proof
  function automatic logic box_ok(input tensor_desc_t tensor, input box_t box);
    logic [23:0] start_bytes, size_bytes, extent_bytes;
    start_bytes = 24'(box.start[0]) << tensor.esize;
    size_bytes = 24'(box.size[0]) << tensor.esize;
    extent_bytes = 24'(tensor.extent[0]) << tensor.esize;
    return (tensor.esize != 2'd3) && (box.size[0] != '0) && (size_bytes <= 24'(MaxRowBytes))
           && (start_bytes[3:0] == '0) && (size_bytes[3:0] == '0) && (extent_bytes[3:0] == '0)
           && (box.size[1] == BoxSizeWidth'(1)) && (box.size[2] == BoxSizeWidth'(1))
           && (box.size[3] == BoxSizeWidth'(1)) && small_tensor(tensor, box);
  endfunction

  // A small tensor keeps the solver's comparisons narrow. The row base is a cutpoint of the
  // proof, so the row may still start at any 16-byte address.
  function automatic logic small_tensor(input tensor_desc_t tensor, input box_t box);
    logic ok;
    ok = (tensor.base[AxiAddrWidth-5:8] == '0) && (tensor.stride == '0)
         && (tensor.extent[0][ExtentWidth-1:8] == '0)
         && ($signed(box.start[0]) > -128) && ($signed(box.start[0]) < 128);
    for (int d = 1; d < NumDims; d++) begin
      ok = ok && (tensor.extent[d][ExtentWidth-1:2] == '0)
           && ($signed(box.start[d]) > -2) && ($signed(box.start[d]) < 4);
    end
    return ok;
  endfunction

  // HALT RULE
  // The load queue dispatches nothing while it is halted, and it holds the abort until every
  // started LOAD has reported done.
  logic abort_q;
  logic request_ok, halt_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_q <= 1'b0;
    else abort_q <= abort_i;
  end

  assign request_ok = !req_valid_i
                      || (box_ok(req_i.tensor, req_i.box) && u_load.ctx_count_q < MaxLoads);
  assign halt_ok = !(abort_i && req_valid_i)
                   && !(abort_q && !abort_i && (u_load.ctx_count_q != '0 || u_load.done_q.valid));

  // SUBORDINATE MODEL
  logic [ProofTags-1:0] open_q;
  logic [ProofTags-1:0][3:0] owed_q;
  logic [ProofTags-1:0][WaitWidth-1:0] r_age_q;
  logic [WaitWidth-1:0] ar_wait_q;
  logic ar_fire, r_fire;
  logic r_beat_ok, r_hold_ok, ar_fair, r_fair;

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      owed_q <= '0;
      r_age_q <= '0;
      ar_wait_q <= '0;
    end else begin
      ar_wait_q <= (ar_valid && !ar_ready_i) ? ar_wait_q + 1'b1 : '0;
      for (int t = 0; t < ProofTags; t++) begin
        if (open_q[t] && r_ready) r_age_q[t] <= r_age_q[t] + 1'b1;
      end
      if (r_fire) begin
        owed_q[r_i.id] <= owed_q[r_i.id] - 1'b1;
        if (r_i.last) open_q[r_i.id] <= 1'b0;
      end
      if (ar_fire) begin
        open_q[ar.id] <= 1'b1;
        owed_q[ar.id] <= ar.len[3:0];
        r_age_q[ar.id] <= '0;
      end
    end
  end

  logic   r_held_q;
  axi_r_t r_prev_q;

  always_ff @(posedge clk_i) begin
    r_held_q <= rst_ni && r_valid_i && !r_ready;
    r_prev_q <= r_i;
  end

  always_comb begin
    r_beat_ok = !r_valid_i || ((r_i.id < AxiIdWidth'(ProofTags)) && open_q[r_i.id]
                               && (r_i.last == (owed_q[r_i.id] == '0)));
    r_hold_ok = !r_held_q || (r_valid_i && r_i == r_prev_q);
    ar_fair = !(ar_valid && ar_wait_q == WaitWidth'(ArBound - 1)) || ar_ready_i;
    r_fair = 1'b1;
    for (int t = 0; t < ProofTags; t++) begin
      if (open_q[t] && r_age_q[t] >= WaitWidth'(RBound)) r_fair = 1'b0;
    end
  end

  // TILE MEMORY MODEL
  logic [DmaLanes-1:0][WaitWidth-1:0] lane_wait_q;
  logic lanes_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wait_q <= '0;
    end else begin
      for (int l = 0; l < DmaLanes; l++) begin
        lane_wait_q[l] <= (tmem_wr_req.en[l] && !tmem_wr_rdy_i[l]) ? lane_wait_q[l] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    lanes_ok = 1'b1;
    for (int l = 0; l < DmaLanes; l++) begin
      if (tmem_wr_done_i[l] != (u_load.held_count_q[l] != '0)) lanes_ok = 1'b0;
      if (tmem_wr_req.en[l] && lane_wait_q[l] == WaitWidth'(LaneBound - 1) && !tmem_wr_rdy_i[l])
        lanes_ok = 1'b0;
    end
  end

  // HEAD WAIT
  // Cycles in which the current head context has been valid without retiring
  logic [WaitWidth-1:0] head_wait_q;
  logic [CtxWidth-1:0] head;
  logic head_valid;

  assign head = u_load.head_q;
  assign head_valid = u_load.ctx_valid_q[head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_wait_q <= '0;
    else if (head_valid && !u_load.retire) head_wait_q <= head_wait_q + 1'b1;
    else head_wait_q <= '0;
  end

  // WORK OF THE HEAD
  logic in_walk, in_cut, on_ar, in_tags;

  always_comb begin
    in_walk = (u_load.u_walker.state_q != 2'd0 && u_load.u_walker.cmd_q.ctx == head)
              || (u_load.u_walker.row_valid_q && u_load.u_walker.row_q.ctx == head);
    in_cut = (u_load.pend_valid_q && u_load.pend_q.ctx == head)
             || (u_load.u_cutter.seg_valid_q && u_load.u_cutter.seg_q.ctx == head);
    on_ar = u_load.ar_valid_q && u_load.tag_q[u_load.ar_q.id].ctx == head;
    in_tags = 1'b0;
    for (int t = 0; t < ProofTags; t++) begin
      if (u_load.tag_valid_q[t] && u_load.tag_q[t].ctx == head) in_tags = 1'b1;
    end
  end

  // PROPERTIES
  // The stage bounds are those of a live head. A killed one drops its work instead.
  logic head_live;
  logic walk_ok, cut_ok, addr_ok, bursts_ok, retire_ok;

  assign head_live = head_valid && !u_load.ctx_killed_q[head];
  assign walk_ok = !(head_live && head_wait_q >= WaitWidth'(WalkBound) && in_walk);
  assign cut_ok = !(head_live && head_wait_q >= WaitWidth'(CutBound) && in_cut);
  assign addr_ok = !(head_live && head_wait_q >= WaitWidth'(AddrBound) && on_ar);
  assign bursts_ok = !(head_live && head_wait_q >= WaitWidth'(BurstBound) && in_tags);
  assign retire_ok = !(head_valid && head_wait_q >= WaitWidth'(HeadBound));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (request_ok);
      assume (halt_ok);
      assume (r_beat_ok);
      assume (r_hold_ok);
      assume (ar_fair);
      assume (r_fair);
      assume (lanes_ok);
`ifdef YWM_PROOF_RETIRE
      // the stage bounds, proved by the other tasks, narrow the search for the retire bound
      assume (walk_ok);
      assume (cut_ok);
      assume (addr_ok);
      assume (bursts_ok);
      assert (retire_ok);
`else
      assert (walk_ok);
      assert (cut_ok);
      assert (addr_ok);
      assert (bursts_ok);
      cover (head_live && head_wait_q == WaitWidth'(WalkBound - 1) && in_walk);
      cover (head_live && head_wait_q == WaitWidth'(CutBound - 1) && in_cut);
      cover (head_live && head_wait_q == WaitWidth'(AddrBound - 1) && on_ar);
      cover (head_live && head_wait_q == WaitWidth'(BurstBound - 1) && in_tags);
`endif
    end
  end
`endif

  // In simulation the assumptions are checks of the driver.
`ifdef YWM_ASSERTS_ON
  request_rules: assume property (@(posedge clk_i) disable iff (!rst_ni) request_ok);
  halt_rules: assume property (@(posedge clk_i) disable iff (!rst_ni) halt_ok);
  r_beat_rules: assume property (@(posedge clk_i) disable iff (!rst_ni) r_beat_ok);
  r_hold_rules: assume property (@(posedge clk_i) disable iff (!rst_ni) r_hold_ok);
  ar_fairness: assume property (@(posedge clk_i) disable iff (!rst_ni) ar_fair);
  r_fairness: assume property (@(posedge clk_i) disable iff (!rst_ni) r_fair);
  lane_fairness: assume property (@(posedge clk_i) disable iff (!rst_ni) lanes_ok);
`endif
  `YWM_ASSERT(walk_in_bound, walk_ok)
  `YWM_ASSERT(cut_in_bound, cut_ok)
  `YWM_ASSERT(addr_in_bound, addr_ok)
  `YWM_ASSERT(bursts_in_bound, bursts_ok)
  `YWM_ASSERT(retire_in_bound, retire_ok)

endmodule
