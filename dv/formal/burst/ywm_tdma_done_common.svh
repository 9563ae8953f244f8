// Box rules, request order and walker invariants shared by the completion harnesses. The
// including module defines YWM_ENGINE as the name of its engine instance.

  // PROOF SIZES
  localparam int unsigned ProofTags = 2;  // read or write tags of the engine
  localparam int unsigned MaxElems0 = 64;  // innermost box size, 256 bytes at 4-byte elements
  localparam int unsigned MaxRows = 2;  // each outer box size
  localparam int unsigned MaxBoxChunks = 16 * MaxRows * MaxRows * MaxRows;
  localparam int unsigned MaxBoxBytes = 16 * MaxBoxChunks;

  localparam int unsigned GhostDepth = 8;
  localparam int unsigned GhostPtrWidth = 3;

  // Byte sums are kept in chunks of 16 bytes and 10 bits, which no state within the bounds
  // above can overflow, because wide adders slow the solver down.
  localparam int unsigned ChunkSumWidth = 10;
  localparam int unsigned SCoordWidth = CoordWidth + 1;

  typedef logic [ChunkSumWidth-1:0] chunks_t;

  // RESET IN THE FIRST CYCLE
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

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

  function automatic logic [3:0] box_rows(input box_t box);
    return 4'(box.size[1][1:0]) * 4'(box.size[2][1:0]) * 4'(box.size[3][1:0]);
  endfunction

  // Rows times chunks a row. Both factors are narrow, so the solver sees a small multiplier.
  function automatic chunks_t rows_chunks(input logic [3:0] rows, input logic [4:0] per_row);
    return chunks_t'(9'(rows) * 9'(per_row));
  endfunction

  function automatic logic [4:0] row_chunks(input tensor_desc_t tensor, input box_t box);
    return 5'((9'(box.size[0][6:0]) << tensor.esize) >> 4);
  endfunction

  function automatic chunks_t bytes_chunks(input logic [31:0] bytes);
    return chunks_t'(bytes >> 4);
  endfunction

  // WATCHED CONTEXT
  // The byte and landing checks are made for one context, an arbitrary constant, so they hold
  // for every context while the solver keeps the sums of one only.
  logic [CtxWidth-1:0] watch, watch_q;

  assign watch = watch_i;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (started_q) assume (watch_i == watch_q);

  // REQUEST ORDER
  // Slot of every request without a done, oldest first
  logic [GhostDepth-1:0][SlotWidth-1:0] order_slot_q;
  logic [GhostPtrWidth-1:0] order_rd_q, order_wr_q;
  logic [GhostPtrWidth:0] order_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_slot_q <= '0;
      order_rd_q <= '0;
      order_wr_q <= '0;
      order_count_q <= '0;
    end else begin
      if (alloc) begin
        order_slot_q[order_wr_q] <= req_i.slot;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (done.valid) order_rd_q <= order_rd_q + 1'b1;
      order_count_q <= order_count_q + (GhostPtrWidth + 1)'(alloc)
                       - (GhostPtrWidth + 1)'(done.valid);
    end
  end

  always_comb begin
    if (rst_ni && done.valid) begin
      assert (order_count_q != '0);
      assert (done.slot == order_slot_q[order_rd_q]);
    end
  end

  // SHARED INVARIANTS
  logic walker_on;
  logic [CtxWidth-1:0] walker_ctx;
  walk_cmd_t walk_cmd;
  row_t walk_row;
  logic [NumCtx-1:0][CtxWidth-1:0] age;
  logic [3:0] rows_total, rows_done, rows_left;

  assign walker_on  = `YWM_ENGINE.u_walker.state_q != 2'd0;
  assign walker_ctx = `YWM_ENGINE.u_walker.cmd_q.ctx;
  assign walk_cmd   = `YWM_ENGINE.u_walker.cmd_q;
  assign walk_row   = `YWM_ENGINE.u_walker.row_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) age[c] = CtxWidth'(c) - `YWM_ENGINE.head_q;
    rows_total = box_rows(walk_cmd.box);
    rows_done = 4'(`YWM_ENGINE.u_walker.index_q[1][1:0]) + 4'(walk_cmd.box.size[1][1:0])
                * (4'(`YWM_ENGINE.u_walker.index_q[2][1:0]) + 4'(walk_cmd.box.size[2][1:0])
                   * 4'(`YWM_ENGINE.u_walker.index_q[3][1:0]));
    rows_left = rows_total - ((`YWM_ENGINE.u_walker.state_q == 2'd3) ? rows_done : 4'd0);
  end

  always_comb begin
    if (rst_ni) begin
      // context ring
      assert (`YWM_ENGINE.ctx_count_q <= (CtxWidth + 1)'(NumCtx));
      assert (`YWM_ENGINE.tail_q == `YWM_ENGINE.head_q + `YWM_ENGINE.ctx_count_q[CtxWidth-1:0]);
      for (int c = 0; c < NumCtx; c++) begin
        assert (`YWM_ENGINE.ctx_valid_q[c] == ((CtxWidth + 1)'(age[c]) < `YWM_ENGINE.ctx_count_q));
        if (`YWM_ENGINE.ctx_valid_q[c])
          assert (`YWM_ENGINE.ctx_killed_q[c] == (`YWM_ENGINE.ctx_err_q[c] != ERR_NONE));
      end

      // request order against the contexts, a done in its register counted once
      assert (order_count_q
              == `YWM_ENGINE.ctx_count_q + (GhostPtrWidth + 1)'(`YWM_ENGINE.done_q.valid));
      assert (order_wr_q == order_rd_q + order_count_q[GhostPtrWidth-1:0]);
      if (`YWM_ENGINE.done_q.valid) assert (`YWM_ENGINE.done_q.slot == order_slot_q[order_rd_q]);
      for (int k = 0; k < NumCtx; k++) begin
        logic [GhostPtrWidth-1:0] position;
        position = order_rd_q + GhostPtrWidth'(`YWM_ENGINE.done_q.valid) + GhostPtrWidth'(k);
        if (k < 32'(`YWM_ENGINE.ctx_count_q))
          assert (order_slot_q[position]
                  == `YWM_ENGINE.ctx_slot_q[`YWM_ENGINE.head_q + CtxWidth'(k)]);
      end

      // walker registers against its command
      if (walker_on) begin
        assert (box_ok(walk_cmd.tensor, walk_cmd.box));
        assert (!walk_cmd.drain && !walk_cmd.more && !walk_cmd.amax);
        if (`YWM_ENGINE.u_walker.state_q != 2'd1 || `YWM_ENGINE.u_walker.setup_count_q != '0) begin
          assert (`YWM_ENGINE.u_walker.lead_q == `YWM_ENGINE.u_walker.lead_d);
          assert (`YWM_ENGINE.u_walker.in_q == `YWM_ENGINE.u_walker.in_d);
          assert (`YWM_ENGINE.u_walker.row_bytes_q == `YWM_ENGINE.u_walker.row_bytes_d);
          assert (`YWM_ENGINE.u_walker.lo_bytes_q == `YWM_ENGINE.u_walker.lo_bytes_d);
        end
        if (`YWM_ENGINE.u_walker.state_q == 2'd1)
          assert (`YWM_ENGINE.u_walker.setup_count_q <= 4'd9);
        if (walker_ctx == watch)
          assert (!`YWM_ENGINE.ctx_walked_q[watch] || `YWM_ENGINE.ctx_killed_q[watch]);
      end
      if (`YWM_ENGINE.u_walker.state_q == 2'd3) begin
        for (int d = 1; d < NumDims; d++) begin
          assert (`YWM_ENGINE.u_walker.index_q[d] < walk_cmd.box.size[d]);
          assert (`YWM_ENGINE.u_walker.coord_q[d] == SCoordWidth'(signed'(walk_cmd.box.start[d]))
                  + SCoordWidth'(`YWM_ENGINE.u_walker.index_q[d]));
        end
      end
      assert (`YWM_ENGINE.u_walker.row_bytes_d <= 15'd256);

      // pending row
      if (`YWM_ENGINE.u_walker.row_valid_q) begin
        assert (walk_row.row_bytes[3:0] == '0);
        assert (walk_row.lead[3:0] == '0);
        assert (walk_row.in_bytes[3:0] == '0);
        assert (walk_row.addr[3:0] == '0);
        assert (walk_row.row_bytes <= 15'd256);
        assert (walk_row.row_bytes != '0);
        if (walk_row.in) begin
          assert (walk_row.in_bytes != '0);
          assert (16'(walk_row.lead) + 16'(walk_row.in_bytes) <= 16'(walk_row.row_bytes));
        end
        if (walker_on && walker_ctx == walk_row.ctx && walker_ctx == watch) begin
          assert (`YWM_ENGINE.u_walker.state_q == 2'd3);
          assert (!walk_row.last);
        end
        if (!walk_row.last && walk_row.ctx == watch) begin
          assert (`YWM_ENGINE.u_walker.state_q == 2'd3);
          assert (walker_ctx == walk_row.ctx);
        end
      end

      // segments are whole, non-empty chunks
      if (`YWM_ENGINE.pend_valid_q) begin
        assert (`YWM_ENGINE.pend_q.exact);
        assert (`YWM_ENGINE.pend_q.bytes[3:0] == '0 && `YWM_ENGINE.pend_q.addr[3:0] == '0);
        assert (`YWM_ENGINE.pend_q.bytes != '0);
        assert (`YWM_ENGINE.pend_q.bytes <= 24'(MergeBytes + 256));
      end
      if (`YWM_ENGINE.u_cutter.seg_valid_q) begin
        assert (`YWM_ENGINE.u_cutter.seg_q.exact);
        assert (`YWM_ENGINE.u_cutter.seg_q.bytes[3:0] == '0
                && `YWM_ENGINE.u_cutter.seg_q.addr[3:0] == '0);
        assert (`YWM_ENGINE.u_cutter.seg_q.bytes != '0);
        assert (`YWM_ENGINE.u_cutter.seg_q.bytes <= 24'(MergeBytes + 256));
      end
    end
  end
