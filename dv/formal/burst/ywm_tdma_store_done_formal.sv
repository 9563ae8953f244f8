// Formal harness for STORE completion and byte counts, walker and cutter included.
module ywm_tdma_store_done_formal
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic                        clk_i,
    input logic                        req_valid_i,
    input store_req_t                  req_i,
    input logic                        abort_i,
    input logic         [DmaLanes-1:0] tmem_rd_gnt_i,
    input tmem_rd_rsp_t                tmem_rd_rsp_i,
    input logic                        epi_req_ready_i,
    input logic                        epi_beat_valid_i,
    input epi_beat_t                   epi_beat_i,
    input logic                        aw_ready_i,
    input logic                        w_ready_i,
    input logic                        b_valid_i,
    input axi_b_t                      b_i,
    input logic [CtxWidth-1:0] watch_i  // context of the byte checks, held by assumption
);

  // Box limits of the proof
  localparam int unsigned MaxElems0 = 64;  // innermost box size, 256 bytes at 4-byte elements
  localparam int unsigned MaxRows = 2;  // each outer box size
  localparam int unsigned MaxBoxBytes = 256 * MaxRows * MaxRows * MaxRows;

  localparam int unsigned GhostDepth = 8;
  localparam int unsigned GhostPtrWidth = 3;
  localparam int unsigned SCoordWidth = CoordWidth + 1;

  // RESET IN THE FIRST CYCLE
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  logic req_ready, epi_req_valid, epi_beat_ready;
  done_t done;
  tmem_rd_req_t tmem_rd_req;
  epi_req_t epi_req;
  logic aw_valid, w_valid, b_ready;
  axi_ax_t aw;
  axi_w_t w;

  ywm_tdma_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready),
      .req_i           (req_i),
      .done_o          (done),
      .abort_i         (abort_i),
      .tmem_rd_req_o   (tmem_rd_req),
      .tmem_rd_gnt_i   (tmem_rd_gnt_i),
      .tmem_rd_rsp_i   (tmem_rd_rsp_i),
      .epi_req_valid_o (epi_req_valid),
      .epi_req_ready_i (epi_req_ready_i),
      .epi_req_o       (epi_req),
      .epi_beat_valid_i(epi_beat_valid_i),
      .epi_beat_ready_o(epi_beat_ready),
      .epi_beat_i      (epi_beat_i),
      .aw_valid_o      (aw_valid),
      .aw_ready_i      (aw_ready_i),
      .aw_o            (aw),
      .w_valid_o       (w_valid),
      .w_ready_i       (w_ready_i),
      .w_o             (w),
      .b_valid_i       (b_valid_i),
      .b_ready_o       (b_ready),
      .b_i             (b_i)
  );

  // BOX RULES
  // STOREs from tile memory, with the alignment rules that decode enforces and a small box.
  function automatic logic box_ok(input tensor_desc_t tensor, input box_t box);
    logic [23:0] start_bytes, size_bytes, extent_bytes;
    logic ok;
    start_bytes = 24'(box.start[0]) << tensor.esize;
    size_bytes = 24'(box.size[0]) << tensor.esize;
    extent_bytes = 24'(tensor.extent[0]) << tensor.esize;
    ok = (tensor.esize != 2'd3) && (box.size[0] != '0)
         && (box.size[0] <= BoxSizeWidth'(MaxElems0))
         && (start_bytes[3:0] == '0) && (size_bytes[3:0] == '0) && (extent_bytes[3:0] == '0);
    for (int d = 1; d < NumDims; d++) begin
      ok = ok && (box.size[d] != '0) && (box.size[d] <= BoxSizeWidth'(MaxRows));
    end
    return ok;
  endfunction

  // Elements of one dimension inside the tensor
  function automatic logic [31:0] in_extent(input logic [CoordWidth-1:0] start,
                                         input logic [BoxSizeWidth-1:0] size,
                                         input logic [ExtentWidth-1:0] extent);
    logic signed [SCoordWidth:0] lo, hi;
    lo = (SCoordWidth + 1)'(signed'(start));
    hi = lo + $signed((SCoordWidth + 1)'(size));
    if (lo < 0) lo = '0;
    if (hi > $signed((SCoordWidth + 1)'(extent))) hi = $signed((SCoordWidth + 1)'(extent));
    return (hi > lo) ? 32'(hi - lo) : '0;
  endfunction

  // Narrow products keep the solver away from wide multipliers. They are exact for boxes
  // within the limits above.
  function automatic logic [31:0] inbox_bytes(input tensor_desc_t tensor, input box_t box);
    logic [3:0] rows;
    rows = 4'(in_extent(box.start[1], box.size[1], tensor.extent[1]))
           * 4'(in_extent(box.start[2], box.size[2], tensor.extent[2]))
           * 4'(in_extent(box.start[3], box.size[3], tensor.extent[3]));
    return 32'(12'(rows) * (12'(in_extent(box.start[0], box.size[0], tensor.extent[0])) << tensor.esize));
  endfunction

  always_comb begin
    if (rst_ni && req_valid_i) begin
      assume (!req_i.from_acc);
      assume (box_ok(req_i.tensor, req_i.box));
    end
  end

  // SUBORDINATE MODEL
  // A B response only for an open write burst. The W beats are left out, which only adds
  // behaviour here.
  logic [NumWriteTags-1:0] open_q;
  logic aw_fire;
  logic [WriteTagWidth-1:0] aw_tag, b_tag;

  assign aw_fire = aw_valid && aw_ready_i;
  assign aw_tag  = aw.id[WriteTagWidth-1:0];
  assign b_tag   = b_i.id[WriteTagWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (b_valid_i) open_q[b_tag] <= 1'b0;
      if (aw_fire) open_q[aw_tag] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && b_valid_i) begin
      assume (b_i.id[AxiIdWidth-1:WriteTagWidth] == '0);
      assume (open_q[b_tag]);
    end
  end

  // GHOST STATE
  // Per context the in-bounds bytes, and in request order the slot of every store without a
  // done.
  logic [NumCtx-1:0][31:0] ghost_inbox_q;
  logic [GhostDepth-1:0][SlotWidth-1:0] order_slot_q;
  logic [GhostPtrWidth-1:0] order_rd_q, order_wr_q;
  logic [GhostPtrWidth:0] order_count_q;
  logic alloc;

  assign alloc = req_valid_i && req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_inbox_q <= '0;
      order_slot_q <= '0;
      order_rd_q <= '0;
      order_wr_q <= '0;
      order_count_q <= '0;
    end else begin
      if (alloc) begin
        ghost_inbox_q[u_store.tail_q] <= inbox_bytes(req_i.tensor, req_i.box);
        order_slot_q[order_wr_q] <= req_i.slot;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (done.valid) order_rd_q <= order_rd_q + 1'b1;
      order_count_q <= order_count_q + (GhostPtrWidth + 1)'(alloc)
                       - (GhostPtrWidth + 1)'(done.valid);
    end
  end

  // PROPERTIES
  // The landing and byte checks are made for one context, an arbitrary constant, so they hold
  // for every context while the solver keeps the sums of one only.
  logic [CtxWidth-1:0] watch, watch_q;

  assign watch = watch_i;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (started_q) assume (watch_i == watch_q);

  logic retire_live;
  logic [CtxWidth-1:0] head;
  logic [NumWriteTags-1:0] head_tags;

  assign head = u_store.head_q;
  assign retire_live = u_store.retire && !u_store.ctx_killed_q[head];

  always_comb begin
    for (int t = 0; t < NumWriteTags; t++) begin
      head_tags[t] = u_store.tag_q[t].valid && (u_store.tag_q[t].ctx == head);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // one done per store, in request order
      if (done.valid) begin
        assert (order_count_q != '0);
        assert (done.slot == order_slot_q[order_rd_q]);
      end

      // done only after the B response of every burst, and exactly the in-bounds bytes written
      if (retire_live && head == watch) begin
        assert (head_tags == '0);
        assert (!(u_store.aw_valid_q && u_store.aw_burst_q.ctx == head));
        assert (u_store.ctx_done_bytes_q[head] == ghost_inbox_q[head]);
      end
    end
  end

`ifndef YWM_FORMAL_BMC
  // INVARIANTS
  // In-bounds bytes of the watched context not yet acknowledged, stage by stage. The sums are
  // 20 bits wide, which no state within the bounds below can reach, because wide adders slow
  // the solver down.
  localparam int unsigned SumWidth = 20;

  logic [SumWidth-1:0] flight, walk_left;  // of the watched context
  logic [NumCtx-1:0] holds;
  logic [31:0] rows_done, rows_left_in;
  logic walker_on;
  logic [CtxWidth-1:0] walker_ctx;
  walk_cmd_t cmd;

  assign walker_on  = u_store.u_walker.state_q != 2'd0;
  assign walker_ctx = u_store.u_walker.cmd_q.ctx;
  assign cmd = u_store.u_walker.cmd_q;

  // In-bounds rows of the walk not yet sent, by enumeration of the small box
  always_comb begin
    logic [31:0] position;
    logic row_in;
    rows_done = 32'(4'(u_store.u_walker.index_q[1][1:0]) + 4'(cmd.box.size[1][1:0])
                    * (4'(u_store.u_walker.index_q[2][1:0]) + 4'(cmd.box.size[2][1:0])
                       * 4'(u_store.u_walker.index_q[3][1:0])));
    rows_left_in = '0;
    for (int i3 = 0; i3 < MaxRows; i3++) begin
      for (int i2 = 0; i2 < MaxRows; i2++) begin
        for (int i1 = 0; i1 < MaxRows; i1++) begin
          position = 32'(4'(i1) + 4'(cmd.box.size[1][1:0]) * (4'(i2) + 4'(cmd.box.size[2][1:0]) * 4'(i3)));
          row_in = (BoxSizeWidth'(i1) < cmd.box.size[1]) && (BoxSizeWidth'(i2) < cmd.box.size[2])
                   && (BoxSizeWidth'(i3) < cmd.box.size[3])
                   && (in_extent(cmd.box.start[1] + CoordWidth'(i1), 1, cmd.tensor.extent[1]) != 0)
                   && (in_extent(cmd.box.start[2] + CoordWidth'(i2), 1, cmd.tensor.extent[2]) != 0)
                   && (in_extent(cmd.box.start[3] + CoordWidth'(i3), 1, cmd.tensor.extent[3]) != 0);
          if (row_in && (u_store.u_walker.state_q != 2'd3 || position >= rows_done))
            rows_left_in = rows_left_in + 1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      holds[c] = (walker_on && walker_ctx == CtxWidth'(c))
                 || (u_store.u_walker.row_valid_q && u_store.u_walker.row_q.ctx == CtxWidth'(c))
                 || (u_store.pend_valid_q && u_store.pend_q.ctx == CtxWidth'(c))
                 || (u_store.u_cutter.seg_valid_q && u_store.u_cutter.seg_q.ctx == CtxWidth'(c))
                 || (u_store.aw_valid_q && u_store.aw_burst_q.ctx == CtxWidth'(c));
      for (int t = 0; t < NumWriteTags; t++) begin
        if (u_store.tag_q[t].valid && u_store.tag_q[t].ctx == CtxWidth'(c)) holds[c] = 1'b1;
      end
    end
  end

  always_comb begin
    flight = '0;
    walk_left = '0;
    begin

      // walker and its row register
      if (walker_on && walker_ctx == watch) begin
        walk_left = SumWidth'(12'(rows_left_in) * 12'(u_store.u_walker.in_d));
      end
      if (u_store.u_walker.row_valid_q && u_store.u_walker.row_q.ctx == watch) begin
        if (u_store.u_walker.row_q.in)
          walk_left = walk_left + SumWidth'(u_store.u_walker.row_q.in_bytes);
      end

      // pending merge, cutter and AW register
      if (u_store.pend_valid_q && u_store.pend_q.ctx == watch) begin
        flight = flight + SumWidth'(u_store.pend_q.bytes);
      end
      if (u_store.u_cutter.seg_valid_q && u_store.u_cutter.seg_q.ctx == watch) begin
        flight = flight + SumWidth'(u_store.u_cutter.seg_q.bytes);
      end
      if (u_store.aw_valid_q && u_store.aw_burst_q.ctx == watch) begin
        flight = flight + SumWidth'(u_store.aw_burst_q.bytes);
      end

      // write tags waiting for B
      for (int t = 0; t < NumWriteTags; t++) begin
        if (u_store.tag_q[t].valid && u_store.tag_q[t].ctx == watch) begin
          flight = flight + SumWidth'(u_store.tag_q[t].bytes);
        end
      end
    end
  end

  logic [NumCtx-1:0][CtxWidth-1:0] age;
  always_comb for (int c = 0; c < NumCtx; c++) age[c] = CtxWidth'(c) - u_store.head_q;

  always_comb begin
    if (rst_ni) begin
      // no STORE_ACC anywhere
      assert (!u_store.amax_pend_q);
      assert (u_store.ctx_acc_q == '0);

      // context ring
      assert (u_store.ctx_count_q <= (CtxWidth + 1)'(NumCtx));
      assert (u_store.tail_q == u_store.head_q + u_store.ctx_count_q[CtxWidth-1:0]);
      for (int c = 0; c < NumCtx; c++) begin
        assert (u_store.ctx_valid_q[c] == ((CtxWidth + 1)'(age[c]) < u_store.ctx_count_q));
        if (u_store.ctx_valid_q[c]) assert (u_store.ctx_acc_done_q[c]);
      end

      // request order against the contexts, a done in its register counted once
      assert (order_count_q == u_store.ctx_count_q + (GhostPtrWidth + 1)'(u_store.done_q.valid));
      assert (order_wr_q == order_rd_q + order_count_q[GhostPtrWidth-1:0]);
      if (u_store.done_q.valid) assert (u_store.done_q.slot == order_slot_q[order_rd_q]);
      for (int k = 0; k < NumCtx; k++) begin
        logic [GhostPtrWidth-1:0] position;
        position = order_rd_q + GhostPtrWidth'(u_store.done_q.valid) + GhostPtrWidth'(k);
        if (k < 32'(u_store.ctx_count_q))
          assert (order_slot_q[position] == u_store.ctx_slot_q[u_store.head_q + CtxWidth'(k)]);
      end

      // every stage works for the watched context only while it is live
      if (holds[watch]) assert (u_store.ctx_valid_q[watch]);
      if (u_store.ctx_valid_q[watch] && !u_store.ctx_killed_q[watch]) begin
        assert (SumWidth'(ghost_inbox_q[watch])
                == SumWidth'(u_store.ctx_expected_q[watch]) + walk_left);
        assert (SumWidth'(u_store.ctx_expected_q[watch])
                == SumWidth'(u_store.ctx_done_bytes_q[watch]) + flight);
        assert (ghost_inbox_q[watch] <= 32'(MaxBoxBytes));
        assert (u_store.ctx_expected_q[watch] <= ghost_inbox_q[watch]);
        assert (u_store.ctx_done_bytes_q[watch] <= u_store.ctx_expected_q[watch]);
        if (u_store.ctx_walked_q[watch]) assert (walk_left == '0);
        if (!u_store.ctx_walked_q[watch])
          assert ((walker_on && walker_ctx == watch)
                  || (u_store.u_walker.row_valid_q && u_store.u_walker.row_q.ctx == watch));
      end

      // walker
      if (walker_on) begin
        assert (box_ok(cmd.tensor, cmd.box));
        assert (!cmd.drain && !cmd.more && !cmd.amax);
        if (u_store.u_walker.state_q != 2'd1 || u_store.u_walker.setup_count_q != '0) begin
          assert (u_store.u_walker.lead_q == u_store.u_walker.lead_d);
          assert (u_store.u_walker.in_q == u_store.u_walker.in_d);
          assert (u_store.u_walker.row_bytes_q == u_store.u_walker.row_bytes_d);
          assert (u_store.u_walker.lo_bytes_q == u_store.u_walker.lo_bytes_d);
        end
        if (u_store.u_walker.state_q == 2'd1) assert (u_store.u_walker.setup_count_q <= 4'd9);
        if (walker_ctx == watch) assert (!u_store.ctx_walked_q[watch] || u_store.ctx_killed_q[watch]);
      end
      if (u_store.u_walker.state_q == 2'd3) begin
        for (int d = 1; d < NumDims; d++) begin
          assert (u_store.u_walker.index_q[d] < cmd.box.size[d]);
          assert (u_store.u_walker.coord_q[d]
                  == SCoordWidth'(signed'(cmd.box.start[d])) + SCoordWidth'(u_store.u_walker.index_q[d]));
        end
      end
      if (u_store.u_walker.row_valid_q) begin
        assert (u_store.u_walker.row_q.in_bytes[3:0] == '0);
        assert (u_store.u_walker.row_q.addr[3:0] == '0);
        assert (u_store.u_walker.row_q.in_bytes <= 15'd256);
        if (u_store.u_walker.row_q.in) assert (u_store.u_walker.row_q.in_bytes != '0);
        if (walker_on && walker_ctx == u_store.u_walker.row_q.ctx && walker_ctx == watch) begin
          assert (u_store.u_walker.state_q == 2'd3);
          assert (!u_store.u_walker.row_q.last);
        end
        if (!u_store.u_walker.row_q.last && u_store.u_walker.row_q.ctx == watch) begin
          assert (u_store.u_walker.state_q == 2'd3);
          assert (walker_ctx == u_store.u_walker.row_q.ctx);
        end
      end

      // segments are whole chunks and never empty
      if (u_store.pend_valid_q) begin
        assert (u_store.pend_q.exact);
        assert (u_store.pend_q.bytes[3:0] == '0 && u_store.pend_q.addr[3:0] == '0);
        assert (u_store.pend_q.bytes != '0);
        assert (u_store.pend_q.bytes <= 24'h00_ffff);
      end
      if (u_store.u_cutter.seg_valid_q) begin
        assert (u_store.u_cutter.seg_q.exact);
        assert (u_store.u_cutter.seg_q.bytes[3:0] == '0 && u_store.u_cutter.seg_q.addr[3:0] == '0);
        assert (u_store.u_cutter.seg_q.bytes != '0);
        assert (u_store.u_cutter.seg_q.bytes <= 24'h00_ffff);
      end

      // bursts waiting for AW and for B are never empty
      if (u_store.aw_valid_q) assert (u_store.aw_burst_q.bytes != '0);
      if (u_store.aw_valid_q && u_store.aw_clear_q) assert (!u_store.tag_q[u_store.aw_tag_q].valid);
      for (int t = 0; t < NumWriteTags; t++) begin
        if (u_store.tag_q[t].valid) assert (u_store.tag_q[t].bytes != '0);
        assert (u_store.tag_q[t].valid == open_q[t]);
      end
    end
  end
`endif

endmodule
