// Formal harness for LOAD completion and byte counts, walker and cutter included.
module ywm_tdma_load_done_formal
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic                     clk_i,
    input logic                     req_valid_i,
    input load_req_t                req_i,
    input logic                     abort_i,
    input logic      [DmaLanes-1:0] tmem_wr_gnt_i,
    input logic                     ar_ready_i,
    input logic                     r_valid_i,
    input axi_r_t                   r_i,
    input logic [CtxWidth-1:0] watch_i  // context of the byte checks, held by assumption
);

  // Box limits of the proof
  localparam int unsigned MaxElems0 = 64;  // innermost box size, 256 bytes at 4-byte elements
  localparam int unsigned MaxRows = 2;  // each outer box size
  localparam int unsigned MaxBoxBytes = 256 * MaxRows * MaxRows * MaxRows;

  localparam int unsigned GhostDepth = 8;
  localparam int unsigned GhostPtrWidth = 3;

  // RESET IN THE FIRST CYCLE
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN
  logic req_ready;
  done_t done;
  tmem_wr_req_t tmem_wr_req;
  logic ar_valid, r_ready;
  axi_ax_t ar;

  ywm_tdma_load u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_i        (req_i),
      .done_o       (done),
      .abort_i      (abort_i),
      .tmem_wr_req_o(tmem_wr_req),
      .tmem_wr_gnt_i(tmem_wr_gnt_i),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready_i),
      .ar_o         (ar),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready),
      .r_i          (r_i)
  );

  // BOX RULES
  // The alignment rules that decode enforces, and the small box of the proof.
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

  // Narrow products keep the solver away from wide multipliers. They are exact for boxes
  // within the limits above.
  function automatic logic [31:0] box_bytes(input tensor_desc_t tensor, input box_t box);
    logic [3:0] rows;
    rows = 4'(box.size[1][1:0]) * 4'(box.size[2][1:0]) * 4'(box.size[3][1:0]);
    return 32'(12'(rows) * (12'(box.size[0][6:0]) << tensor.esize));
  endfunction

  always_comb begin
    if (rst_ni && req_valid_i) assume (box_ok(req_i.tensor, req_i.box));
  end

  // SUBORDINATE MODEL
  logic [NumReadTags-1:0] open_q;
  logic [NumReadTags-1:0][3:0] owed_q;
  logic ar_fire, r_fire;

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      owed_q <= '0;
    end else begin
      if (r_fire) begin
        owed_q[r_i.id] <= owed_q[r_i.id] - 1'b1;
        if (r_i.last) open_q[r_i.id] <= 1'b0;
      end
      if (ar_fire) begin
        open_q[ar.id] <= 1'b1;
        owed_q[ar.id] <= ar.len[3:0];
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
    if (rst_ni && r_valid_i) begin
      assume (open_q[r_i.id]);
      assume (r_i.last == (owed_q[r_i.id] == '0));
    end
    if (r_held_q) begin
      assume (r_valid_i);
      assume (r_i == r_prev_q);
    end
  end

  // Tile memory grants only lanes that are requested
  always_comb assume ((tmem_wr_gnt_i & ~tmem_wr_req.en) == '0);

  // GHOST STATE
  // Per context the box bytes and the chunks written to tile memory, and in request order the
  // slot and box bytes of every LOAD without a done.
  logic [NumCtx-1:0][31:0] ghost_box_q, ghost_written_q;
  logic [GhostDepth-1:0][SlotWidth-1:0] order_slot_q;
  logic [GhostDepth-1:0][31:0] order_bytes_q;
  logic [GhostPtrWidth-1:0] order_rd_q, order_wr_q;
  logic [GhostPtrWidth:0] order_count_q;
  logic alloc;

  assign alloc = req_valid_i && req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_box_q <= '0;
      ghost_written_q <= '0;
      order_slot_q <= '0;
      order_bytes_q <= '0;
      order_rd_q <= '0;
      order_wr_q <= '0;
      order_count_q <= '0;
    end else begin
      ghost_written_q[u_load.wr_ctx_q] <= ghost_written_q[u_load.wr_ctx_q]
                                           + 32'($countones(tmem_wr_gnt_i));
      if (alloc) begin
        ghost_box_q[u_load.tail_q] <= box_bytes(req_i.tensor, req_i.box);
        ghost_written_q[u_load.tail_q] <= '0;
        order_slot_q[order_wr_q] <= req_i.slot;
        order_bytes_q[order_wr_q] <= box_bytes(req_i.tensor, req_i.box);
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (done.valid) order_rd_q <= order_rd_q + 1'b1;
      order_count_q <= order_count_q + (GhostPtrWidth + 1)'(alloc)
                       - (GhostPtrWidth + 1)'(done.valid);
    end
  end

  // PROPERTIES
  // The byte and landing checks are made for one context, an arbitrary constant, so they hold
  // for every context while the solver keeps the sums of one only.
  logic [CtxWidth-1:0] watch, watch_q;

  assign watch = watch_i;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (started_q) assume (watch_i == watch_q);

  logic [CtxWidth-1:0] done_ctx;
  logic retire_live;
  logic [CtxWidth-1:0] head;
  logic [NumReadTags-1:0] head_tags;

  assign head = u_load.head_q;
  assign done_ctx = u_load.head_q - 1'b1;  // the done register holds the last retired context
  assign retire_live = u_load.retire && !u_load.ctx_killed_q[head];

  always_comb begin
    for (int t = 0; t < NumReadTags; t++) begin
      head_tags[t] = u_load.tag_valid_q[t] && (u_load.tag_q[t].ctx == head);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // one done per LOAD, in request order
      if (done.valid) begin
        assert (order_count_q != '0);
        assert (done.slot == order_slot_q[order_rd_q]);
      end

      // a completed LOAD brings its box in bytes to the barrier
      if (done.valid && done.err == ERR_NONE && done_ctx == watch)
        assert (done.bytes == order_bytes_q[order_rd_q]);

      // done only after every burst has ended and every chunk of the box has been written
      if (retire_live && head == watch) begin
        assert (head_tags == '0);
        assert ((ghost_written_q[head] << 4) == ghost_box_q[head]);
      end
    end
  end

`ifndef YWM_FORMAL_BMC
  // INVARIANTS
  // Bytes of the watched context not yet written, stage by stage. The context is an arbitrary
  // constant, so the proof covers every context while the solver sums for one only. The sums are 20 bits wide, which
  // no state within the bounds below can reach, because wide adders slow the solver down.
  localparam int unsigned SumWidth = 20;

  logic [SumWidth-1:0] flight, walk_left;  // of the watched context
  logic [NumCtx-1:0] holds;  // some stage holds work of the context
  logic [31:0] rows_total, rows_done, row_bytes_cmd;
  logic walker_on;
  logic [CtxWidth-1:0] walker_ctx;

  assign walker_on  = u_load.u_walker.state_q != 2'd0;
  assign walker_ctx = u_load.u_walker.cmd_q.ctx;

  always_comb begin
    logic [1:0] index;
    for (int c = 0; c < NumCtx; c++) begin
      holds[c] = (walker_on && walker_ctx == CtxWidth'(c))
                 || (u_load.u_walker.row_valid_q && u_load.u_walker.row_q.ctx == CtxWidth'(c))
                 || (u_load.pend_valid_q && u_load.pend_q.ctx == CtxWidth'(c))
                 || (u_load.u_cutter.seg_valid_q && u_load.u_cutter.seg_q.ctx == CtxWidth'(c))
                 || (u_load.u_fill.fill_cur_valid_q && u_load.u_fill.fill_cur_q.ctx == CtxWidth'(c))
                 || (u_load.wr_valid_q && u_load.wr_ctx_q == CtxWidth'(c));
      for (int t = 0; t < NumReadTags; t++) begin
        if (u_load.tag_valid_q[t] && u_load.tag_q[t].ctx == CtxWidth'(c)) holds[c] = 1'b1;
      end
      for (int k = 0; k < 4; k++) begin
        index = u_load.u_beat_buf.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_beat_buf.count_q)
            && u_load.u_beat_buf.mem_q[index].ctx == CtxWidth'(c))
          holds[c] = 1'b1;
        index = u_load.u_fill.u_fill_fifo.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_fill.u_fill_fifo.count_q)
            && u_load.u_fill.u_fill_fifo.mem_q[index].ctx == CtxWidth'(c))
          holds[c] = 1'b1;
      end
    end
  end

  always_comb begin
    logic [1:0] index;
    rows_total = 32'(4'(u_load.u_walker.cmd_q.box.size[1][1:0])
                     * 4'(u_load.u_walker.cmd_q.box.size[2][1:0])
                     * 4'(u_load.u_walker.cmd_q.box.size[3][1:0]));
    rows_done = 32'(4'(u_load.u_walker.index_q[1][1:0]) + 4'(u_load.u_walker.cmd_q.box.size[1][1:0])
                    * (4'(u_load.u_walker.index_q[2][1:0]) + 4'(u_load.u_walker.cmd_q.box.size[2][1:0])
                       * 4'(u_load.u_walker.index_q[3][1:0])));
    row_bytes_cmd = 32'(u_load.u_walker.cmd_q.box.size[0]) << u_load.u_walker.cmd_q.tensor.esize;

    flight = '0;
    walk_left = '0;
    begin

      // walker and its row register
      if (walker_on && walker_ctx == watch) begin
        if (u_load.u_walker.state_q == 2'd3)
          walk_left = SumWidth'(12'(rows_total - rows_done) * 12'(row_bytes_cmd));
        else walk_left = SumWidth'(12'(rows_total) * 12'(row_bytes_cmd));
      end
      if (u_load.u_walker.row_valid_q && u_load.u_walker.row_q.ctx == watch) begin
        walk_left = walk_left + SumWidth'(u_load.u_walker.row_q.row_bytes);
      end

      // pending merge and cutter
      if (u_load.pend_valid_q && u_load.pend_q.ctx == watch) begin
        flight = flight + SumWidth'(u_load.pend_q.bytes);
      end
      if (u_load.u_cutter.seg_valid_q && u_load.u_cutter.seg_q.ctx == watch) begin
        flight = flight + SumWidth'(u_load.u_cutter.seg_q.bytes);
      end

      // read tags, the beat in the R register included
      for (int t = 0; t < NumReadTags; t++) begin
        if (u_load.tag_valid_q[t] && u_load.tag_q[t].ctx == watch) begin
            flight = flight
                      + ((SumWidth'(u_load.tag_q[t].left) + 1'b1) << (u_load.tag_q[t].wide ? 6 : 4));
        end
      end

      // beat buffer
      for (int k = 0; k < 4; k++) begin
        index = u_load.u_beat_buf.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_beat_buf.count_q)
            && u_load.u_beat_buf.mem_q[index].ctx == watch) begin
            flight = flight + (SumWidth'($countones(u_load.u_beat_buf.mem_q[index].en)) << 4);
        end
      end

      // zero fill queue and the piece being filled
      for (int k = 0; k < 4; k++) begin
        index = u_load.u_fill.u_fill_fifo.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_fill.u_fill_fifo.count_q)
            && u_load.u_fill.u_fill_fifo.mem_q[index].ctx == watch) begin
            flight = flight + ((SumWidth'(u_load.u_fill.u_fill_fifo.mem_q[index].lead_count)
                                    + SumWidth'(u_load.u_fill.u_fill_fifo.mem_q[index].tail_count)) << 4);
        end
      end
      if (u_load.u_fill.fill_cur_valid_q && u_load.u_fill.fill_cur_q.ctx == watch) begin
        flight = flight + ((SumWidth'(u_load.u_fill.fill_cur_q.lead_count)
                                  + (u_load.u_fill.fill_on_tail_q ? '0
                                     : SumWidth'(u_load.u_fill.fill_cur_q.tail_count))) << 4);
      end

      // tile memory write stage
      if (u_load.wr_valid_q && u_load.wr_ctx_q == watch) begin
        flight = flight + (SumWidth'($countones(u_load.wr_q.en)) << 4);
      end
    end
  end

  logic [NumCtx-1:0][CtxWidth-1:0] age;
  logic [NumReadTags-1:0] staged, ending, holding;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) age[c] = CtxWidth'(c) - u_load.head_q;
    for (int t = 0; t < NumReadTags; t++) begin
      staged[t]  = u_load.ar_valid_q && (32'(u_load.ar_q.id) == t);
      holding[t] = u_load.r_valid_q && (32'(u_load.r_q.id) == t);
      ending[t]  = holding[t] && u_load.r_q.last;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // context ring
      assert (u_load.ctx_count_q <= (CtxWidth + 1)'(NumCtx));
      assert (u_load.tail_q == u_load.head_q + u_load.ctx_count_q[CtxWidth-1:0]);
      for (int c = 0; c < NumCtx; c++) begin
        assert (u_load.ctx_valid_q[c] == ((CtxWidth + 1)'(age[c]) < u_load.ctx_count_q));
      end

      // request order against the contexts, a done in its register counted once
      assert (order_count_q == u_load.ctx_count_q + (GhostPtrWidth + 1)'(u_load.done_q.valid));
      assert (order_wr_q == order_rd_q + order_count_q[GhostPtrWidth-1:0]);
      if (u_load.done_q.valid) begin
        assert (u_load.done_q.slot == order_slot_q[order_rd_q]);
        if (u_load.done_q.err == ERR_NONE && done_ctx == watch)
          assert (u_load.done_q.bytes == order_bytes_q[order_rd_q]);
      end
      for (int k = 0; k < NumCtx; k++) begin
        logic [GhostPtrWidth-1:0] position;
        logic [CtxWidth-1:0] ctx;
        position = order_rd_q + GhostPtrWidth'(u_load.done_q.valid) + GhostPtrWidth'(k);
        ctx = u_load.head_q + CtxWidth'(k);
        if (k < 32'(u_load.ctx_count_q)) begin
          assert (order_slot_q[position] == u_load.ctx_slot_q[ctx]);
          assert (order_bytes_q[position] == ghost_box_q[ctx]);
        end
      end

      // every stage works for the watched context only while it is live
      if (holds[watch]) assert (u_load.ctx_valid_q[watch]);

      for (int c = 0; c < NumCtx; c++) begin
        // a killed context has an error, a live one none
        if (u_load.ctx_valid_q[c])
          assert (u_load.ctx_killed_q[c] == (u_load.ctx_err_q[c] != ERR_NONE));
      end

      // bytes of the watched context: walked, in flight and written add up to its box
      if (u_load.ctx_valid_q[watch] && !u_load.ctx_killed_q[watch]) begin
        assert (SumWidth'(ghost_box_q[watch]) == SumWidth'(u_load.ctx_expected_q[watch]) + walk_left);
        assert (SumWidth'(u_load.ctx_expected_q[watch])
                == SumWidth'(u_load.ctx_written_q[watch]) + flight);
        assert (u_load.ctx_written_q[watch] == ghost_written_q[watch] << 4);
        assert (ghost_box_q[watch] <= 32'(MaxBoxBytes));
        assert (u_load.ctx_expected_q[watch] <= ghost_box_q[watch]);
        assert (u_load.ctx_written_q[watch] <= u_load.ctx_expected_q[watch]);
        assert (ghost_written_q[watch] <= 32'(MaxBoxBytes));
        if (u_load.ctx_walked_q[watch]) assert (walk_left == '0);
        if (!u_load.ctx_walked_q[watch])
          assert ((walker_on && walker_ctx == watch)
                  || (u_load.u_walker.row_valid_q && u_load.u_walker.row_q.ctx == watch));
      end

      // walker
      if (walker_on) begin
        assert (box_ok(u_load.u_walker.cmd_q.tensor, u_load.u_walker.cmd_q.box));
        assert (!u_load.u_walker.cmd_q.drain && !u_load.u_walker.cmd_q.more);
        if (u_load.u_walker.state_q != 2'd1
            || u_load.u_walker.setup_count_q != '0) begin
          assert (u_load.u_walker.lead_q == u_load.u_walker.lead_d);
          assert (u_load.u_walker.in_q == u_load.u_walker.in_d);
          assert (u_load.u_walker.row_bytes_q == u_load.u_walker.row_bytes_d);
          assert (u_load.u_walker.lo_bytes_q == u_load.u_walker.lo_bytes_d);
        end
        if (u_load.u_walker.state_q == 2'd1) assert (u_load.u_walker.setup_count_q <= 4'd9);
        if (walker_ctx == watch) assert (!u_load.ctx_walked_q[watch] || u_load.ctx_killed_q[watch]);
      end
      if (u_load.u_walker.state_q == 2'd3) begin
        for (int d = 1; d < NumDims; d++) begin
          assert (u_load.u_walker.index_q[d] < u_load.u_walker.cmd_q.box.size[d]);
        end
      end
      assert (u_load.u_walker.row_bytes_d <= 15'd256);
      if (u_load.u_walker.row_valid_q) begin
        assert (u_load.u_walker.row_q.row_bytes[3:0] == '0);
        assert (u_load.u_walker.row_q.lead[3:0] == '0);
        assert (u_load.u_walker.row_q.in_bytes[3:0] == '0);
        assert (u_load.u_walker.row_q.addr[3:0] == '0);
        assert (u_load.u_walker.row_q.row_bytes <= 15'd256);
        assert (u_load.u_walker.row_q.row_bytes != '0);
        if (u_load.u_walker.row_q.in) begin
          assert (u_load.u_walker.row_q.in_bytes != '0);
          assert (16'(u_load.u_walker.row_q.lead) + 16'(u_load.u_walker.row_q.in_bytes)
                  <= 16'(u_load.u_walker.row_q.row_bytes));
        end
        if (walker_on && walker_ctx == u_load.u_walker.row_q.ctx && walker_ctx == watch) begin
          assert (u_load.u_walker.state_q == 2'd3);
          assert (!u_load.u_walker.row_q.last);
        end
        if (!u_load.u_walker.row_q.last && u_load.u_walker.row_q.ctx == watch) begin
          assert (u_load.u_walker.state_q == 2'd3);
          assert (walker_ctx == u_load.u_walker.row_q.ctx);
        end
      end

      // segments are whole chunks and never empty
      if (u_load.pend_valid_q) begin
        assert (u_load.pend_q.exact);
        assert (u_load.pend_q.bytes[3:0] == '0 && u_load.pend_q.addr[3:0] == '0);
        assert (u_load.pend_q.bytes != '0);
        assert (u_load.pend_q.bytes <= 24'h00_ffff);
      end
      if (u_load.u_cutter.seg_valid_q) begin
        assert (u_load.u_cutter.seg_q.exact);
        assert (u_load.u_cutter.seg_q.bytes[3:0] == '0 && u_load.u_cutter.seg_q.addr[3:0] == '0);
        assert (u_load.u_cutter.seg_q.bytes != '0);
        assert (u_load.u_cutter.seg_q.bytes <= 24'h00_ffff);
      end

      // fill pieces are never empty
      for (int k = 0; k < 4; k++) begin
        logic [1:0] index;
        index = u_load.u_fill.u_fill_fifo.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_fill.u_fill_fifo.count_q)) begin
          assert (u_load.u_fill.u_fill_fifo.mem_q[index].lead_count != '0
                  || u_load.u_fill.u_fill_fifo.mem_q[index].tail_count != '0);
          assert (u_load.u_fill.u_fill_fifo.mem_q[index].lead_count <= 10'd16);
          assert (u_load.u_fill.u_fill_fifo.mem_q[index].tail_count <= 10'd16);
        end
      end
      assert (u_load.u_fill.u_fill_fifo.count_q <= 3'd4);
      assert (u_load.u_fill.u_fill_fifo.wr_ptr_q
              == u_load.u_fill.u_fill_fifo.rd_ptr_q + 2'(u_load.u_fill.u_fill_fifo.count_q));
      if (u_load.u_fill.fill_cur_valid_q) begin
        assert (u_load.u_fill.fill_cur_q.lead_count != '0);
        assert (u_load.u_fill.fill_cur_q.lead_count <= 10'd16);
        assert (u_load.u_fill.fill_cur_q.tail_count <= 10'd16);
      end

      // beat buffer entries carry lanes
      for (int k = 0; k < 4; k++) begin
        logic [1:0] index;
        index = u_load.u_beat_buf.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_beat_buf.count_q)) begin
          assert (u_load.u_beat_buf.mem_q[index].en != '0);
        end
      end
      assert (u_load.u_beat_buf.count_q <= 3'd4);
      assert (u_load.u_beat_buf.wr_ptr_q
              == u_load.u_beat_buf.rd_ptr_q + 2'(u_load.u_beat_buf.count_q));
      if (u_load.wr_valid_q) assert (u_load.wr_q.en != '0);

      // read tags against the subordinate
      assert (!ar_fire || !open_q[ar.id]);
      for (int t = 0; t < NumReadTags; t++) begin
        assert (u_load.tag_valid_q[t] == (open_q[t] || staged[t] || ending[t]));
        assert (!(open_q[t] && staged[t]));
        assert (!(open_q[t] && ending[t]));
        assert (!(staged[t] && holding[t]));
        assert (!holding[t] || ending[t] || open_q[t]);
        if (staged[t]) assert (u_load.tag_q[t].left == u_load.ar_q.len[3:0]);
        if (open_q[t]) assert (5'(u_load.tag_q[t].left) == 5'(owed_q[t]) + 5'(holding[t]));
      end
      if (u_load.r_valid_q) begin
        assert (u_load.tag_valid_q[u_load.r_q.id]);
        assert (u_load.r_q.last == (u_load.tag_q[u_load.r_q.id].left == '0));
      end
      assert (u_load.ar_q.len[7:4] == '0);
    end
  end
`endif

endmodule
