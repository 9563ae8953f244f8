// Store engine: tmem or epilogue rows to AXI write bursts.
module ywm_tdma_store
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
#(
    parameter int unsigned NumTags = NumWriteTags  // fewer in the formal proofs only
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  store_req_t req_i,
    output done_t      done_o,
    input  logic       abort_i,

    output tmem_rd_req_t                tmem_rd_req_o,
    input  logic         [DmaLanes-1:0] tmem_rd_rdy_i,
    input  tmem_rd_rsp_t                tmem_rd_rsp_i,

    output logic      epi_req_valid_o,
    input  logic      epi_req_ready_i,
    output epi_req_t  epi_req_o,
    input  logic      epi_beat_valid_i,
    output logic      epi_beat_ready_o,
    input  epi_beat_t epi_beat_i,

    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_ax_t aw_o,
    output logic    w_valid_o,
    input  logic    w_ready_i,
    output axi_w_t  w_o,
    input  logic    b_valid_i,
    output logic    b_ready_o,
    input  axi_b_t  b_i
);

  `include "ywm_assert.svh"

  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned AccRowsSize = 64;

  // CONTEXTS
  logic [NumCtx-1:0] ctx_valid_q, ctx_killed_q, ctx_walked_q, ctx_acc_q, ctx_acc_done_q;
  logic [NumCtx-1:0][SlotWidth-1:0] ctx_slot_q;
  err_e [NumCtx-1:0] ctx_err_q;
  logic [NumCtx-1:0][AxiAddrWidth-1:0] ctx_addr_q;
  logic [NumCtx-1:0][ByteCountWidth-1:0] ctx_expected_q, ctx_done_bytes_q;
  swizzle_e   [NumCtx-1:0] ctx_mode_q;
  run_shape_t [NumCtx-1:0] ctx_shape_q;
  logic [CtxWidth-1:0] head_q, tail_q;
  logic [CtxWidth:0] ctx_count_q;
  logic fault_q;

  logic alloc, kill_new, retire, fault_event, pipe_empty, head_complete;
  err_e fault_err;
  logic [AxiAddrWidth-1:0] fault_addr;
  logic [NumCtx-1:0] kill_set, drop_early;
  done_t done_q;

  assign drop_early = ctx_killed_q & ~ctx_acc_q;

  // WALKER
  // A STORE_ACC with the absolute maximum walks twice under one context, the tile and then
  // the one-element box of the maximum, so the context completes after both.
  logic walk_valid, walk_ready, walk_wait, walk_start, walk_busy, walk_abandon;
  logic tile_walk, amax_pend_q;
  walk_cmd_t amax_cmd_q;
  logic [CtxWidth-1:0] walk_abandon_ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // stores wait only for the epilogue, never on a range
  logic [CtxWidth-1:0] walk_wait_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] walk_lo_unused, walk_hi_unused;
  walk_cmd_t walk_cmd, tile_cmd;
  logic row_valid, row_ready;
  row_t row;
  logic walk_acc_q;
  epi_req_t epi_req_q;

  // A request taken in the cycle of a write error is killed with the younger ones. The ready
  // leaves that error out, so it is formed from registers and not from the B inputs.
  assign kill_new = fault_q || fault_event || abort_i;
  assign tile_walk = req_valid_i && (ctx_count_q < (CtxWidth + 1)'(NumCtx)) && !kill_new
                     && !amax_pend_q;
  assign walk_valid = tile_walk || amax_pend_q;
  assign walk_cmd = amax_pend_q ? amax_cmd_q : tile_cmd;
  assign req_ready_o = (ctx_count_q < (CtxWidth + 1)'(NumCtx))
                       && (fault_q || abort_i || (walk_ready && !amax_pend_q));
  assign alloc = req_valid_i && req_ready_o;

  always_comb begin
    tile_cmd = '0;
    tile_cmd.ctx = tail_q;
    tile_cmd.drain = req_i.from_acc;
    tile_cmd.tensor = req_i.tensor;
    tile_cmd.box = req_i.box;
    tile_cmd.tmem = req_i.tmem;
    if (req_i.from_acc) begin
      tile_cmd.more = req_i.epi.amax_en;
      tile_cmd.box.size[0] = BoxSizeWidth'({req_i.epi.n_blocks_m1, 3'b111}) + 1'b1;
      tile_cmd.box.size[1] = BoxSizeWidth'(AccRowsSize);
      tile_cmd.box.size[2] = BoxSizeWidth'(1);
      tile_cmd.box.size[3] = BoxSizeWidth'(1);
      tile_cmd.tmem = '0;
    end
  end

  // The epilogue sends the maximum whether or not its element is in bounds, so the second
  // walk drains like the first and consumes the beat even after a kill.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amax_pend_q <= 1'b0;
      amax_cmd_q  <= '0;
    end else if (amax_pend_q) begin
      if (walk_ready) amax_pend_q <= 1'b0;
    end else if (tile_walk && walk_ready && req_i.from_acc && req_i.epi.amax_en) begin
      amax_pend_q <= 1'b1;
      amax_cmd_q <= '0;
      amax_cmd_q.ctx <= tail_q;
      amax_cmd_q.drain <= 1'b1;
      amax_cmd_q.amax <= 1'b1;
      amax_cmd_q.tensor <= req_i.amax_tensor;
      amax_cmd_q.box.start <= req_i.amax_start;
      amax_cmd_q.box.size <= {NumDims{BoxSizeWidth'(1)}};
    end
  end

  ywm_tdma_walker u_walker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (walk_valid),
      .cmd_ready_o  (walk_ready),
      .cmd_i        (walk_cmd),
      .killed_i     (ctx_killed_q),
      .wait_o       (walk_wait),
      .wait_ctx_o   (walk_wait_ctx),
      .tmem_lo_o    (walk_lo_unused),
      .tmem_hi_o    (walk_hi_unused),
      .start_i      (walk_start),
      .row_valid_o  (row_valid),
      .row_ready_i  (row_ready),
      .row_o        (row),
      .abandon_o    (walk_abandon),
      .abandon_ctx_o(walk_abandon_ctx),
      .busy_o       (walk_busy)
  );

  // EPILOGUE REQUEST
  // In-bounds rows and columns of the 64 x N box, so the epilogue can keep its maximum to them.
  function automatic logic [8:0] clip_lo(input logic [CoordWidth-1:0] start,
                                         input logic [8:0] size);
    logic signed [CoordWidth:0] first;
    first = -(CoordWidth + 1)'(signed'(start));
    if (first <= 0) return '0;
    if (first >= (CoordWidth + 1)'(size)) return size;
    return 9'(first);
  endfunction

  function automatic logic [8:0] clip_hi(input logic [CoordWidth-1:0] start,
                                         input logic [ExtentWidth-1:0] extent,
                                         input logic [8:0] size);
    logic signed [CoordWidth+1:0] limit;
    limit = (CoordWidth + 2)'(extent) - (CoordWidth + 2)'(signed'(start));
    if (limit <= 0) return '0;
    if (limit >= (CoordWidth + 2)'(size)) return size;
    return 9'(limit);
  endfunction

  function automatic logic coord_inside(input logic [CoordWidth-1:0] start,
                                        input logic [ExtentWidth-1:0] extent);
    return ($signed(start) >= 0) &&
        ($signed((CoordWidth + 1)'(signed'(start))) < $signed((CoordWidth + 1)'(extent)));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_acc_q <= 1'b0;
      epi_req_q  <= '0;
    end else if (amax_pend_q && walk_ready) begin
      walk_acc_q <= 1'b0;
    end else if (tile_walk && walk_ready) begin
      logic [8:0] columns, row_lo, row_hi, col_lo, col_hi;
      logic planes_in;
      columns = {1'b0, req_i.epi.n_blocks_m1, 3'b111} + 1'b1;
      planes_in = coord_inside(req_i.box.start[2], req_i.tensor.extent[2]) &&
          coord_inside(req_i.box.start[3], req_i.tensor.extent[3]);
      row_lo = clip_lo(req_i.box.start[1], 9'(AccRowsSize));
      row_hi = clip_hi(req_i.box.start[1], req_i.tensor.extent[1], 9'(AccRowsSize));
      col_lo = clip_lo(req_i.box.start[0], columns);
      col_hi = clip_hi(req_i.box.start[0], req_i.tensor.extent[0], columns);
      walk_acc_q <= req_i.from_acc;
      epi_req_q.params <= req_i.epi;
      epi_req_q.row_lo <= 7'(row_lo);
      epi_req_q.row_hi <= (planes_in && (row_hi > row_lo)) ? 7'(row_hi) : 7'(row_lo);
      epi_req_q.col_lo <= col_lo;
      epi_req_q.col_hi <= (col_hi > col_lo) ? col_hi : col_lo;
    end
  end

  assign epi_req_valid_o = walk_wait && walk_acc_q;
  assign epi_req_o = epi_req_q;
  assign walk_start = walk_wait && (!walk_acc_q || epi_req_ready_i);

  // ROW SPLIT AND MERGE
  seg_t pend_q, row_seg;
  logic pend_valid_q, pend_closed_q;
  logic row_live, mergeable, row_breaks, pend_push, pend_drop, pend_free, seg_ready;
  logic acc_row_fifo_ready;

  assign row_live = !drop_early[row.ctx];

  always_comb begin
    row_seg = '0;
    row_seg.ctx = row.ctx;
    row_seg.exact = !ctx_acc_q[row.ctx];
    row_seg.addr = row.addr;
    row_seg.tchunk = row.tchunk + ChunkAddrWidth'(row.lead >> 4);
    row_seg.col = '0;
    row_seg.shape.chunks = RowChunksWidth'(row.in_bytes >> 4);
    row_seg.shape.skip = row.stride - ChunkAddrWidth'(row.in_bytes >> 4);
    row_seg.shape.skip3 = row_seg.shape.skip + (row_seg.shape.skip << 1);
    row_seg.bytes = SegBytesWidth'(row.in_bytes);
  end

  // The rows of a run follow each other in the walk, so their tmem rows are one stride apart
  // whatever the stride.
  assign mergeable = pend_valid_q && !pend_closed_q && pend_q.exact && row_seg.exact
                     && (pend_q.ctx == row.ctx) && row.in
                      && ({1'b0, row.addr} == {1'b0, pend_q.addr} + AxiEndWidth'(pend_q.bytes))
                      && (pend_q.bytes + SegBytesWidth'(row.in_bytes) <= SegBytesWidth'(MergeBytes));
  assign row_breaks = row_valid && row_live && row.in && !mergeable;
  assign pend_drop = pend_valid_q && drop_early[pend_q.ctx];
  assign pend_push = pend_valid_q && !pend_drop && seg_ready && (pend_closed_q || row_breaks);
  assign pend_free = !pend_valid_q || pend_push || pend_drop;
  assign row_ready = !row_live || ((!row.in || mergeable || pend_free)
                                   && (!ctx_acc_q[row.ctx] || acc_row_fifo_ready));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      pend_valid_q <= 1'b0;
      pend_closed_q <= 1'b0;
    end else begin
      if (pend_push || pend_drop) pend_valid_q <= 1'b0;
      if (row_valid && row_ready && row_live) begin
        if (row.in && mergeable) begin
          pend_q.bytes  <= pend_q.bytes + SegBytesWidth'(row.in_bytes);
          pend_closed_q <= row.last;
        end else if (row.in) begin
          pend_q <= row_seg;
          pend_valid_q <= 1'b1;
          pend_closed_q <= row.last || !row_seg.exact;
        end else begin
          pend_closed_q <= 1'b1;
        end
      end
    end
  end

  // BURSTS
  logic burst_valid, burst_ready, cut_busy;
  burst_t burst;

  ywm_tdma_cutter u_cutter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_valid_i  (pend_push),
      .seg_ready_o  (seg_ready),
      .seg_i        (pend_q),
      .drop_i       (drop_early),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_ready),
      .burst_o      (burst),
      .busy_o       (cut_busy)
  );

  // WRITE TAGS, AW AND B
  logic issue_busy, b_ok, wb_empty, wb_pop, rb_empty, rb_ready;
  logic [CtxWidth-1:0] b_ctx;
  logic [10:0] b_bytes;
  logic [NumCtx-1:0] ctx_staged, ctx_tagged;
  wburst_t wb_head;
  burst_t  rb_head;

  ywm_tdma_write_tags #(
      .NumTags        (NumTags),
      .BurstQueueDepth(BurstQueueDepth)
  ) u_write_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid),
      .burst_ready_o(burst_ready),
      .burst_i      (burst),
      .ctx_killed_i (ctx_killed_q),
      .ctx_acc_i    (ctx_acc_q),
      .aw_valid_o   (aw_valid_o),
      .aw_ready_i   (aw_ready_i),
      .aw_o         (aw_o),
      .b_valid_i    (b_valid_i),
      .b_ready_o    (b_ready_o),
      .b_i          (b_i),
      .wb_empty_o   (wb_empty),
      .wb_pop_i     (wb_pop),
      .wb_head_o    (wb_head),
      .rb_empty_o   (rb_empty),
      .rb_ready_i   (rb_ready),
      .rb_head_o    (rb_head),
      .b_ok_o       (b_ok),
      .b_ctx_o      (b_ctx),
      .b_bytes_o    (b_bytes),
      .fault_o      (fault_event),
      .fault_err_o  (fault_err),
      .fault_addr_o (fault_addr),
      .busy_o       (issue_busy),
      .ctx_staged_o (ctx_staged),
      .ctx_tagged_o (ctx_tagged)
  );

  // W DATA SOURCES
  logic tm_valid, tm_ready, tm_busy, acc_valid, acc_ready, align_busy;
  axi_w_t tm_beat, acc_beat;
  logic row_done;
  logic [CtxWidth-1:0] row_done_ctx;

  ywm_tdma_reader u_reader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(!rb_empty),
      .burst_ready_o(rb_ready),
      .burst_i      (rb_head),
      .mode_i       (ctx_mode_q),
      .shape_i      (ctx_shape_q),
      .tmem_rd_req_o(tmem_rd_req_o),
      .tmem_rd_rdy_i(tmem_rd_rdy_i),
      .tmem_rd_rsp_i(tmem_rd_rsp_i),
      .beat_valid_o (tm_valid),
      .beat_ready_i (tm_ready),
      .beat_o       (tm_beat),
      .busy_o       (tm_busy)
  );

  ywm_tdma_realign u_realign (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .row_valid_i   (row_valid && row_ready && ctx_acc_q[row.ctx]),
      .row_ready_o   (acc_row_fifo_ready),
      .row_i         (row),
      .row_done_o    (row_done),
      .row_done_ctx_o(row_done_ctx),
      .epi_valid_i   (epi_beat_valid_i),
      .epi_ready_o   (epi_beat_ready_o),
      .epi_i         (epi_beat_i),
      .beat_valid_o  (acc_valid),
      .beat_ready_i  (acc_ready),
      .beat_o        (acc_beat),
      .busy_o        (align_busy)
  );

  // W CHANNEL
  typedef struct packed {
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } w_ctrl_t;

  logic [3:0] w_beat_q;
  logic w_valid_q, src_valid, w_load, w_take;
  w_ctrl_t w_q;
  logic [AxiDataWidth-1:0] w_data_q;
  /* verilator lint_off UNUSEDSIGNAL */  // WLAST comes from the burst length
  axi_w_t src_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign src_valid = !wb_empty && (wb_head.from_acc ? acc_valid : tm_valid);
  assign src_beat = wb_head.from_acc ? acc_beat : tm_beat;
  assign w_load = src_valid && !wb_head.phantom && (!w_valid_q || w_ready_i);
  assign w_take = w_load || (src_valid && wb_head.phantom);
  assign acc_ready = w_take && wb_head.from_acc;
  assign tm_ready = w_take && !wb_head.from_acc;
  assign wb_pop = w_take && (w_beat_q == wb_head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q  <= '0;
      w_valid_q <= 1'b0;
      w_q.strb  <= '0;
      w_q.last  <= 1'b0;
    end else begin
      if (w_take) w_beat_q <= wb_pop ? '0 : w_beat_q + 1'b1;
      if (w_valid_q && w_ready_i) w_valid_q <= 1'b0;
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_q.strb  <= (ctx_killed_q[wb_head.ctx] || kill_set[wb_head.ctx]) ? '0 : src_beat.strb;
        w_q.last  <= (w_beat_q == wb_head.len);
      end
    end
  end

  // Write data is read only with WVALID, so it carries no reset.
  always_ff @(posedge clk_i) begin
    if (w_load) w_data_q <= src_beat.data;
  end

  assign w_valid_o = w_valid_q;
  assign w_o.data  = w_data_q;
  assign w_o.strb  = w_q.strb;
  assign w_o.last  = w_q.last;

  // CONTEXT TABLE
  logic [NumCtx-1:0][CtxWidth-1:0] age;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) age[c] = CtxWidth'(c) - head_q;
    for (int c = 0; c < NumCtx; c++) begin
      kill_set[c] = ctx_valid_q[c] && (abort_i || (fault_event && (age[c] >= age[b_ctx])));
    end
  end

  assign pipe_empty = !walk_busy && !pend_valid_q && !cut_busy && !issue_busy && wb_empty
                      && !w_valid_q && rb_empty && !tm_busy && !align_busy;
  assign head_complete = ctx_valid_q[head_q]
                         && (ctx_killed_q[head_q] ? pipe_empty
                             : (ctx_walked_q[head_q] && ctx_acc_done_q[head_q]
                                && (ctx_done_bytes_q[head_q] == ctx_expected_q[head_q])));
  assign retire = head_complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_killed_q <= '0;
      ctx_walked_q <= '0;
      ctx_acc_q <= '0;
      ctx_acc_done_q <= '0;
      ctx_slot_q <= '0;
      ctx_err_q <= {NumCtx{ERR_NONE}};
      ctx_addr_q <= '0;
      ctx_expected_q <= '0;
      ctx_done_bytes_q <= '0;
      ctx_mode_q <= {NumCtx{SWZ_NONE}};
      ctx_shape_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      ctx_count_q <= '0;
      fault_q <= 1'b0;
      done_q <= '0;
    end else begin
      // Faults and aborts
      if (abort_i) fault_q <= 1'b0;
      else if (fault_event) fault_q <= 1'b1;
      for (int c = 0; c < NumCtx; c++) begin
        if (kill_set[c]) begin
          ctx_killed_q[c] <= 1'b1;
          if (ctx_err_q[c] == ERR_NONE) ctx_err_q[c] <= ERR_CANCELLED;
        end
      end
      if (fault_event && !abort_i) begin
        ctx_err_q[b_ctx]  <= fault_err;
        ctx_addr_q[b_ctx] <= fault_addr;
      end

      // Byte accounting
      if (row_valid && row_ready) begin
        if (row.in) begin
          ctx_expected_q[row.ctx] <= ctx_expected_q[row.ctx] + ByteCountWidth'(row.in_bytes);
          ctx_shape_q[row.ctx] <= row_seg.shape;
        end
        if (row.last) ctx_walked_q[row.ctx] <= 1'b1;
      end
      if (walk_abandon) ctx_walked_q[walk_abandon_ctx] <= 1'b1;
      if (b_ok) ctx_done_bytes_q[b_ctx] <= ctx_done_bytes_q[b_ctx] + ByteCountWidth'(b_bytes);
      if (row_done) ctx_acc_done_q[row_done_ctx] <= 1'b1;

      // Retire in order
      done_q <= '0;
      if (retire) begin
        done_q.valid <= 1'b1;
        done_q.slot <= ctx_slot_q[head_q];
        done_q.err <= ctx_err_q[head_q];
        done_q.addr <= ctx_addr_q[head_q];
        ctx_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      // Allocate
      if (alloc) begin
        ctx_valid_q[tail_q] <= 1'b1;
        ctx_slot_q[tail_q] <= req_i.slot;
        ctx_killed_q[tail_q] <= kill_new;
        ctx_walked_q[tail_q] <= kill_new;
        ctx_acc_q[tail_q] <= req_i.from_acc;
        ctx_acc_done_q[tail_q] <= kill_new || !req_i.from_acc;
        ctx_err_q[tail_q] <= kill_new ? ERR_CANCELLED : ERR_NONE;
        ctx_addr_q[tail_q] <= '0;
        ctx_expected_q[tail_q] <= '0;
        ctx_done_bytes_q[tail_q] <= '0;
        ctx_mode_q[tail_q] <= req_i.tmem.swizzle;
        tail_q <= tail_q + 1'b1;
      end
      ctx_count_q <= ctx_count_q + (CtxWidth + 1)'(alloc) - (CtxWidth + 1)'(retire);
    end
  end

  assign done_o = done_q;

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(w_hs, w_valid_o, w_ready_i, w_o)
  `YWM_ASSERT_HANDSHAKE(req_hs, req_valid_i, req_ready_o, req_i)
  `YWM_ASSERT_HANDSHAKE(epi_req_hs, epi_req_valid_o, epi_req_ready_i, epi_req_o)
  `YWM_ASSERT(
      done_within_expected,
      (ctx_valid_q[head_q] && !ctx_killed_q[head_q]) |-> (ctx_done_bytes_q[head_q] <= ctx_expected_q[head_q]))
  `YWM_ASSERT(acc_needs_epi, (epi_beat_valid_i && epi_beat_ready_o) |-> (walk_busy || align_busy))
  `YWM_ASSERT(no_tag_without_ctx, ctx_count_q == '0 |-> ctx_tagged == '0)
  `YWM_ASSERT(tag_has_owner, (ctx_tagged & ~ctx_valid_q) == '0)
  `YWM_ASSERT(ctx_count_max, ctx_count_q <= (CtxWidth + 1)'(NumCtx))

  // W BEATS AGAINST AW
  // The burst queue is pushed on the AW handshake and its head loads the W register a cycle
  // later, so a W beat is presented only for a burst whose AW was accepted in an earlier cycle.
  // A burst whose last beat waits in the W register has already left the queue, which allows
  // one open burst more than the queue holds.
`ifdef YWM_ASSERTS_ON
  localparam int unsigned OpenBurstsMax = BurstQueueDepth + 1;
  localparam int unsigned OpenDepth = OpenBurstsMax + 1;  // room to see the bound broken
  localparam int unsigned OpenPtrWidth = $clog2(OpenDepth);
  localparam int unsigned OpenCountWidth = $clog2(OpenDepth + 1);

  logic [OpenDepth-1:0][7:0] open_len_q;
  logic [OpenPtrWidth-1:0] open_rd_q, open_wr_q;
  logic [OpenCountWidth-1:0] open_count_q;
  logic [7:0] open_beat_q;
  logic open_push, open_pop, open_any, aw_fire, w_fire;

  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire = w_valid_o && w_ready_i;
  assign open_any = (open_count_q != '0);
  assign open_push = aw_fire && (open_count_q != OpenCountWidth'(OpenDepth));
  assign open_pop = w_fire && w_o.last && open_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_len_q <= '0;
      open_rd_q <= '0;
      open_wr_q <= '0;
      open_count_q <= '0;
      open_beat_q <= '0;
    end else begin
      if (open_push) begin
        open_len_q[open_wr_q] <= aw_o.len;
        open_wr_q <= (open_wr_q == OpenPtrWidth'(OpenDepth - 1)) ? '0 : open_wr_q + 1'b1;
      end
      if (open_pop) begin
        open_rd_q <= (open_rd_q == OpenPtrWidth'(OpenDepth - 1)) ? '0 : open_rd_q + 1'b1;
      end
      if (w_fire) open_beat_q <= w_o.last ? '0 : open_beat_q + 1'b1;
      open_count_q <= open_count_q + OpenCountWidth'(open_push) - OpenCountWidth'(open_pop);
    end
  end

  `YWM_ASSERT(w_after_aw, w_valid_o |-> open_any)
  `YWM_ASSERT(w_last_on_len,
              (w_valid_o && open_any) |-> (w_o.last == (open_beat_q == open_len_q[open_rd_q])))
  `YWM_ASSERT(open_bursts_max, open_count_q <= OpenCountWidth'(OpenBurstsMax))
`endif

  // COMPLETION AGAINST REQUESTS
  // The in-bounds bytes of every request are kept for the checks only and left out of
  // synthesis. A store completes once, in request order, after the B response of its last
  // burst, and the bytes of its good B responses are exactly its in-bounds bytes.
`ifdef YWM_ASSERTS_ON
  /* verilator lint_off UNUSEDSIGNAL */  // a descriptor is read for its extents and element size
  function automatic logic [ByteCountWidth-1:0] inbox_bytes(
      input tensor_desc_t tensor, input logic [NumDims-1:0][CoordWidth-1:0] start,
      input logic [NumDims-1:0][BoxSizeWidth-1:0] size);
    logic [63:0] product;
    product = 64'd1 << tensor.esize;
    for (int d = 0; d < NumDims; d++) begin
      logic signed [CoordWidth+1:0] lo, hi;
      lo = (CoordWidth + 2)'(signed'(start[d]));
      hi = lo + (CoordWidth + 2)'(size[d]);
      if (lo < 0) lo = '0;
      if (hi > $signed((CoordWidth + 2)'(tensor.extent[d])))
        hi = (CoordWidth + 2)'(tensor.extent[d]);
      product = (hi > lo) ? product * 64'(hi - lo) : '0;
    end
    return ByteCountWidth'(product);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned OrderDepth = 8;  // NumCtx contexts and a done in its register
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);

  logic [NumCtx-1:0][ByteCountWidth-1:0] chk_inbox_q;
  logic [OrderDepth-1:0][SlotWidth-1:0] order_slot_q;
  logic [OrderPtrWidth-1:0] order_rd_q, order_wr_q;
  logic [OrderPtrWidth:0] order_count_q;
  logic [ByteCountWidth-1:0] req_inbox, amax_inbox;
  logic retire_live;

  always_comb begin
    box_t box;
    box = req_i.box;
    if (req_i.from_acc) begin
      box.size[0] = BoxSizeWidth'({req_i.epi.n_blocks_m1, 3'b111}) + 1'b1;
      box.size[1] = BoxSizeWidth'(AccRowsSize);
      box.size[2] = BoxSizeWidth'(1);
      box.size[3] = BoxSizeWidth'(1);
    end
    amax_inbox = inbox_bytes(req_i.amax_tensor, req_i.amax_start, {NumDims{BoxSizeWidth'(1)}});
    req_inbox  = inbox_bytes(req_i.tensor, box.start, box.size);
    if (req_i.from_acc && req_i.epi.amax_en) req_inbox = req_inbox + amax_inbox;
  end

  assign retire_live = retire && !ctx_killed_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_inbox_q <= '0;
      order_slot_q <= '0;
      order_rd_q <= '0;
      order_wr_q <= '0;
      order_count_q <= '0;
    end else begin
      if (alloc) begin
        chk_inbox_q[tail_q] <= req_inbox;
        order_slot_q[order_wr_q] <= req_i.slot;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (done_o.valid) order_rd_q <= order_rd_q + 1'b1;
      order_count_q <= order_count_q + (OrderPtrWidth + 1)'(alloc)
                       - (OrderPtrWidth + 1)'(done_o.valid);
    end
  end

  `YWM_ASSERT(done_in_order,
              done_o.valid |-> (order_count_q != '0) && (done_o.slot == order_slot_q[order_rd_q]))
  `YWM_ASSERT(done_after_b, retire_live |-> !ctx_tagged[head_q] && !ctx_staged[head_q])
  `YWM_ASSERT(done_box_bytes, retire_live |-> (ctx_done_bytes_q[head_q] == chk_inbox_q[head_q]))
`endif

endmodule
