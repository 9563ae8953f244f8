// Load engine: box rows to AXI read bursts and zero fill, R beats to tile memory.
module ywm_tdma_load
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
#(
    parameter int unsigned NumTags = NumReadTags  // fewer in the formal proofs only
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  load_req_t req_i,
    output done_t     done_o,
    input  logic      abort_i,

    output tmem_wr_req_t                tmem_wr_req_o,
    input  logic         [DmaLanes-1:0] tmem_wr_rdy_i,
    input  logic         [DmaLanes-1:0] tmem_wr_done_i,

    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    output axi_ax_t ar_o,
    input  logic    r_valid_i,
    output logic    r_ready_o,
    input  axi_r_t  r_i
);

  `include "ywm_assert.svh"

  localparam int unsigned BeatBufDepth = 4;

  typedef struct packed {
    logic [CtxWidth-1:0] ctx;
    logic wide;
    logic [3:0] left;  // beats after this one
    logic [AxiAddrWidth-1:0] addr;  // current beat, as AXI gives it
    logic [ChunkAddrWidth-1:0] chunk;  // first chunk of the current beat
    logic [RowChunksWidth-1:0] col;
  } read_tag_t;

  // CONTEXTS
  logic [NumCtx-1:0] ctx_valid_q, ctx_killed_q, ctx_walked_q, ctx_ranged_q;
  logic [NumCtx-1:0][SlotWidth-1:0] ctx_slot_q;
  err_e [NumCtx-1:0] ctx_err_q;
  logic [NumCtx-1:0][AxiAddrWidth-1:0] ctx_addr_q;
  logic [NumCtx-1:0][ByteCountWidth-1:0] ctx_expected_q, ctx_written_q;
  swizzle_e   [NumCtx-1:0] ctx_mode_q;
  run_shape_t [NumCtx-1:0] ctx_shape_q;
  logic [NumCtx-1:0][15:0] ctx_lo_q, ctx_hi_q;
  logic [CtxWidth-1:0] head_q, tail_q;
  logic [CtxWidth:0] ctx_count_q;
  logic fault_q;

  logic alloc, kill_new, retire;
  logic fault_event;
  logic [CtxWidth-1:0] fault_ctx;
  err_e fault_err;
  logic [AxiAddrWidth-1:0] fault_addr;
  logic [NumCtx-1:0] kill_set;
  logic walk_parked, pipe_empty, head_complete;
  done_t done_q;

  // WALKER
  logic walk_valid, walk_ready, walk_wait, walk_start, walk_busy, walk_abandon;
  logic [CtxWidth-1:0] walk_wait_ctx, walk_abandon_ctx;
  logic [15:0] walk_lo, walk_hi;
  walk_cmd_t walk_cmd;
  logic row_valid, row_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // row_addr locates STORE_ACC rows only
  row_t row;
  /* verilator lint_on UNUSEDSIGNAL */

  // A LOAD taken in the cycle of a fault is killed with the younger ones. Left live, it
  // would hold the walker, which the killed head waits on, before the abort arrives.
  assign kill_new = fault_q || fault_event || abort_i;
  assign walk_valid = req_valid_i && (ctx_count_q < (CtxWidth + 1)'(NumCtx)) && !kill_new;
  assign req_ready_o = (ctx_count_q < (CtxWidth + 1)'(NumCtx)) && (kill_new || walk_ready);
  assign alloc = req_valid_i && req_ready_o;

  always_comb begin
    walk_cmd = '0;
    walk_cmd.ctx = tail_q;
    walk_cmd.drain = 1'b0;
    walk_cmd.tensor = req_i.tensor;
    walk_cmd.box = req_i.box;
    walk_cmd.tmem = req_i.tmem;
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
      .tmem_lo_o    (walk_lo),
      .tmem_hi_o    (walk_hi),
      .start_i      (walk_start),
      .row_valid_o  (row_valid),
      .row_ready_i  (row_ready),
      .row_o        (row),
      .abandon_o    (walk_abandon),
      .abandon_ctx_o(walk_abandon_ctx),
      .busy_o       (walk_busy)
  );

  // TMEM OVERLAP GATE
  // Ranges are compared per 1 KiB line when the swizzle modes differ, because two modes map
  // different chunk addresses of one line onto the same bank.
  logic [NumCtx-1:0] overlap;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [15:0] lo_a, hi_a, lo_b, hi_b;
      lo_a = walk_lo;
      hi_a = walk_hi;
      lo_b = ctx_lo_q[c];
      hi_b = ctx_hi_q[c];
      if (ctx_mode_q[c] != ctx_mode_q[walk_wait_ctx]) begin
        lo_a = {lo_a[15:6], 6'd0};
        lo_b = {lo_b[15:6], 6'd0};
        hi_a = (hi_a[5:0] != '0) ? {hi_a[15:6] + 1'b1, 6'd0} : hi_a;
        hi_b = (hi_b[5:0] != '0) ? {hi_b[15:6] + 1'b1, 6'd0} : hi_b;
      end
      overlap[c] = ctx_valid_q[c] && ctx_ranged_q[c] && (CtxWidth'(c) != walk_wait_ctx)
                   && (lo_a < hi_b) && (lo_b < hi_a);
    end
  end
  assign walk_start = walk_wait && !(|overlap);

  // ROW SPLIT AND MERGE
  seg_t pend_q;
  logic pend_valid_q, pend_closed_q;
  logic row_live, row_fill, mergeable, row_breaks, pend_push, pend_drop, pend_free;
  logic fill_push, fill_full;
  fill_t fill_in;
  seg_t row_seg;
  logic seg_ready;
  logic [RowBytesWidth-1:0] row_in_end;

  assign row_live   = !ctx_killed_q[row.ctx];
  assign row_in_end = row.lead + row.in_bytes;
  assign row_fill   = !row.in || (row.lead != '0) || (row_in_end != row.row_bytes);

  always_comb begin
    row_seg = '0;
    row_seg.ctx = row.ctx;
    row_seg.exact = 1'b1;
    row_seg.addr = row.addr;
    row_seg.tchunk = row.tchunk + ChunkAddrWidth'(row.lead >> 4);
    row_seg.col = '0;
    row_seg.shape.chunks = RowChunksWidth'(row.in_bytes >> 4);
    row_seg.shape.skip = row.stride - ChunkAddrWidth'(row.in_bytes >> 4);
    row_seg.shape.skip3 = row_seg.shape.skip + (row_seg.shape.skip << 1);
    row_seg.bytes = SegBytesWidth'(row.in_bytes);
    fill_in = '0;
    fill_in.ctx = row.ctx;
    fill_in.lead_chunk = row.tchunk;
    if (!row.in) begin
      fill_in.lead_count = ChunkCountWidth'(row.row_bytes >> 4);
    end else begin
      fill_in.lead_count = ChunkCountWidth'(row.lead >> 4);
      fill_in.tail_chunk = row.tchunk + ChunkAddrWidth'(row_in_end >> 4);
      fill_in.tail_count = ChunkCountWidth'((row.row_bytes - row_in_end) >> 4);
    end
  end

  // The rows of a run follow each other in the walk, so their tmem rows are one stride apart
  // whatever the stride.
  assign mergeable = pend_valid_q && !pend_closed_q && (pend_q.ctx == row.ctx) && row.in
                      && ({1'b0, row.addr} == {1'b0, pend_q.addr} + AxiEndWidth'(pend_q.bytes))
                      && (pend_q.bytes + SegBytesWidth'(row.in_bytes) <= SegBytesWidth'(MergeBytes));
  assign row_breaks = row_valid && row_live && row.in && !mergeable;
  assign pend_drop = pend_valid_q && ctx_killed_q[pend_q.ctx];
  assign pend_push = pend_valid_q && !pend_drop && seg_ready && (pend_closed_q || row_breaks);
  assign pend_free = !pend_valid_q || pend_push || pend_drop;
  assign row_ready = !row_live
                     || ((!row_fill || !fill_full) && (!row.in || mergeable || pend_free));
  assign fill_push = row_valid && row_ready && row_live && row_fill;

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
          pend_closed_q <= row.last;
        end else begin
          pend_closed_q <= 1'b1;
        end
      end
    end
  end

  // BURSTS
  logic burst_valid, burst_ready, cut_busy;
  /* verilator lint_off UNUSEDSIGNAL */  // byte count is kept by stores only
  burst_t burst;
  /* verilator lint_on UNUSEDSIGNAL */

  ywm_tdma_cutter u_cutter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_valid_i  (pend_push),
      .seg_ready_o  (seg_ready),
      .seg_i        (pend_q),
      .drop_i       (ctx_killed_q),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_ready),
      .burst_o      (burst),
      .busy_o       (cut_busy)
  );

  // READ TAGS AND AR
  localparam int unsigned TagIndexWidth = $clog2(NumTags);

  read_tag_t [NumTags-1:0] tag_q;
  logic [NumTags-1:0] tag_valid_q;
  logic [ReadTagWidth-1:0] free_tag;
  logic tag_available;
  logic ar_valid_q, ar_load;
  axi_ax_t ar_q;

  always_comb begin
    free_tag = '0;
    tag_available = 1'b0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (!tag_valid_q[t]) begin
        free_tag = ReadTagWidth'(t);
        tag_available = 1'b1;
      end
    end
  end

  assign ar_load = burst_valid && tag_available && !fault_q && !abort_i
                   && (!ar_valid_q || ar_ready_i);
  assign burst_ready = ar_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      if (ar_valid_q && ar_ready_i) ar_valid_q <= 1'b0;
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= free_tag;
        ar_q.addr <= burst.addr;
        ar_q.len <= 8'(burst.len);
        ar_q.size <= burst.wide ? AxiSizeWide : AxiSizeNarrow;
        ar_q.burst <= AxiBurstIncr;
        ar_q.lock <= 1'b0;
        ar_q.cache <= AxiCacheValue;
        ar_q.prot <= AxiProtValue;
        ar_q.qos <= AxiQosValue;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // R BEATS
  axi_r_t r_q;
  logic r_valid_q, r_adv, r_drop, r_error;
  read_tag_t  r_tag;
  run_shape_t r_shape;
  tmem_pos_t r_pos, r_next;
  tmem_pos_t [DmaLanes:1] r_ahead;  // chunks after the first of the beat
  logic [1:0] r_first;  // lane of the first chunk
  logic [AxiAddrWidth-1:0] r_next_addr;
  chunk_wr_t beat_wr;
  logic bb_full, bb_empty, bb_pop;
  chunk_wr_t bb_head, bb_next_unused;
  logic bb_two_unused;
  logic [$clog2(BeatBufDepth+1)-1:0] bb_count_unused;

  assign r_tag = tag_q[r_q.id];
  assign r_shape = ctx_shape_q[r_tag.ctx];
  assign r_pos.chunk = r_tag.chunk;
  assign r_pos.col = r_tag.col;
  assign r_first = r_tag.wide ? r_tag.addr[5:4] : 2'd0;
  assign r_error = r_q.resp[1];
  assign r_drop = ctx_killed_q[r_tag.ctx] || r_error;
  assign r_adv = r_valid_q && (r_drop || !bb_full);
  assign r_ready_o = !r_valid_q || r_adv;

  // BEAT PLACEMENT
  // The chunks of one beat may belong to up to four rows of a run, each row placed at its own
  // tmem stride. A first beat that starts inside its 64 bytes fills only its upper lanes.
  always_comb begin
    for (int k = 1; k <= DmaLanes; k++) r_ahead[k] = tmem_step(r_pos, r_shape, 3'(k));
    beat_wr = '0;
    beat_wr.ctx = r_tag.ctx;
    if (r_tag.wide) begin
      for (int l = 0; l < DmaLanes; l++) begin
        beat_wr.en[l] = (2'(l) >= r_first);
        beat_wr.chunk[l] = (2'(l) == r_first) ? r_tag.chunk : r_ahead[3'(2'(l)-r_first)].chunk;
        beat_wr.data[l] = r_q.data[l*ChunkWidth+:ChunkWidth];
      end
      r_next = r_ahead[3'd4-3'(r_first)];
      r_next_addr = {r_tag.addr[AxiAddrWidth-1:6] + 1'b1, 6'd0};
    end else begin
      beat_wr.en = 4'b0001;
      beat_wr.chunk[0] = r_tag.chunk;
      beat_wr.data[0] = r_q.data[r_tag.addr[5:4]*ChunkWidth+:ChunkWidth];
      r_next = r_ahead[1];
      r_next_addr = r_tag.addr + AxiAddrWidth'(16);
    end
  end

  assign fault_event = r_valid_q && r_error && !ctx_killed_q[r_tag.ctx];
  assign fault_ctx   = r_tag.ctx;
  assign fault_err   = (r_q.resp == AxiRespDecErr) ? ERR_AXI_DECERR : ERR_AXI_SLVERR;
  assign fault_addr  = r_tag.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_q <= '0;
      tag_valid_q <= '0;
      tag_q <= '0;
    end else begin
      if (r_adv) r_valid_q <= 1'b0;
      if (r_valid_i && r_ready_o) begin
        r_valid_q <= 1'b1;
        r_q <= r_i;
      end
      if (r_adv) begin
        tag_q[r_q.id].addr  <= r_next_addr;
        tag_q[r_q.id].chunk <= r_next.chunk;
        tag_q[r_q.id].col   <= r_next.col;
        tag_q[r_q.id].left  <= r_tag.left - 1'b1;
        if (r_q.last) tag_valid_q[TagIndexWidth'(r_q.id)] <= 1'b0;
      end
      if (ar_load) begin
        tag_valid_q[TagIndexWidth'(free_tag)] <= 1'b1;
        tag_q[free_tag].ctx <= burst.ctx;
        tag_q[free_tag].wide <= burst.wide;
        tag_q[free_tag].left <= burst.len;
        tag_q[free_tag].addr <= burst.addr;
        tag_q[free_tag].chunk <= burst.tchunk;
        tag_q[free_tag].col <= burst.col;
      end
    end
  end

  // BEAT BUFFER
  ywm_tdma_fifo #(
      .Depth (BeatBufDepth),
      .data_t(chunk_wr_t)
  ) u_beat_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (r_adv && !r_drop),
      .data_i (beat_wr),
      .pop_i  (bb_pop),
      .data_o (bb_head),
      .next_o (bb_next_unused),
      .empty_o(bb_empty),
      .full_o (bb_full),
      .two_o  (bb_two_unused),
      .count_o(bb_count_unused)
  );

  // ZERO FILL
  logic fill_req_valid, fill_req_take, fill_busy;
  chunk_wr_t fill_wr;

  ywm_tdma_fill u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fill_push),
      .fill_i     (fill_in),
      .full_o     (fill_full),
      .killed_i   (ctx_killed_q),
      .req_valid_o(fill_req_valid),
      .req_take_i (fill_req_take),
      .req_o      (fill_wr),
      .busy_o     (fill_busy)
  );

  // TMEM WRITE STAGE
  logic wr_valid_q, wr_free, wr_load, prefer_fill_q, take_fill;
  logic [CtxWidth-1:0] wr_ctx_q;
  tmem_wr_req_t wr_q;
  logic [DmaLanes-1:0] wr_left, wr_accepted;
  chunk_wr_t wr_src;
  logic bb_live;

  assign wr_left = wr_q.en & ~tmem_wr_rdy_i;
  assign wr_free = !wr_valid_q || (wr_left == '0);
  assign bb_live = !bb_empty && !ctx_killed_q[bb_head.ctx];
  assign take_fill = fill_req_valid && (!bb_live || prefer_fill_q);
  assign wr_load = wr_free && (bb_live || fill_req_valid);
  assign fill_req_take = wr_load && take_fill;
  assign bb_pop = (!bb_empty && ctx_killed_q[bb_head.ctx]) || (wr_load && !take_fill);
  assign wr_src = take_fill ? fill_wr : bb_head;
  assign wr_accepted = tmem_wr_req_o.en & tmem_wr_rdy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_ctx_q <= '0;
      wr_q <= '0;
      prefer_fill_q <= 1'b0;
    end else begin
      if (wr_valid_q) wr_q.en <= wr_left;
      if (wr_free) wr_valid_q <= 1'b0;
      if (wr_load) begin
        wr_valid_q <= 1'b1;
        wr_ctx_q <= wr_src.ctx;
        wr_q.en <= wr_src.en;
        for (int l = 0; l < DmaLanes; l++) begin
          wr_q.bank[l] <= swizzle_bank(wr_src.chunk[l], ctx_mode_q[wr_src.ctx]);
          wr_q.row[l]  <= swizzle_row(wr_src.chunk[l]);
          wr_q.data[l] <= take_fill ? '0 : wr_src.data[l];
        end
        prefer_fill_q <= !take_fill;
      end
    end
  end

  always_comb begin
    tmem_wr_req_o = wr_q;
    tmem_wr_req_o.en = wr_valid_q ? wr_q.en : '0;
  end

  // WRITES IN TILE MEMORY
  // tmem buffers an accepted write for a while before it reaches its bank, so the
  // bytes of a context count only when tmem reports the write done. Each lane keeps
  // the context of every write that tmem holds, in order.
  localparam int unsigned HeldDepth = 2;

  logic [DmaLanes-1:0][HeldDepth-1:0][CtxWidth-1:0] held_ctx_q;
  logic [DmaLanes-1:0][1:0] held_count_q;
  logic [NumCtx-1:0][2:0] landed;
  logic held_empty;

  always_comb begin
    landed = '0;
    held_empty = 1'b1;
    for (int l = 0; l < DmaLanes; l++) begin
      if (tmem_wr_done_i[l]) landed[held_ctx_q[l][0]] = landed[held_ctx_q[l][0]] + 3'd1;
      if (held_count_q[l] != '0) held_empty = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
    end else begin
      for (int l = 0; l < DmaLanes; l++) begin
        held_count_q[l] <= held_count_q[l] + 2'(wr_accepted[l]) - 2'(tmem_wr_done_i[l]);
      end
    end
  end

  // Entries are qualified by the count, so they carry no reset.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < DmaLanes; l++) begin
      automatic logic slot;
      slot = held_count_q[l][0] ^ tmem_wr_done_i[l];
      if (tmem_wr_done_i[l]) held_ctx_q[l][0] <= held_ctx_q[l][1];
      if (wr_accepted[l]) held_ctx_q[l][slot] <= wr_ctx_q;
    end
  end

  // CONTEXT TABLE
  logic [NumCtx-1:0][CtxWidth-1:0] age;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) age[c] = CtxWidth'(c) - head_q;
    for (int c = 0; c < NumCtx; c++) begin
      kill_set[c] = ctx_valid_q[c] && (abort_i || (fault_event && (age[c] >= age[fault_ctx])));
    end
  end

  // A live LOAD that waits at the tmem gate holds nothing in the walker, so the walker counts
  // as empty for a killed head. The live LOAD may be waiting on that head's range, and both
  // would hang if the head waited on the walker.
  assign walk_parked = walk_wait && !ctx_killed_q[walk_wait_ctx] && !row_valid;
  assign pipe_empty = (!walk_busy || walk_parked) && !pend_valid_q && !cut_busy && !ar_valid_q
                      && (tag_valid_q == '0) && !r_valid_q && bb_empty && !wr_valid_q && !fill_busy
                      && held_empty;
  assign head_complete = ctx_valid_q[head_q]
                         && (ctx_killed_q[head_q] ? pipe_empty
                             : (ctx_walked_q[head_q]
                                && (ctx_written_q[head_q] + (ByteCountWidth'(landed[head_q]) << 4)
                                    == ctx_expected_q[head_q])));
  assign retire = head_complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_killed_q <= '0;
      ctx_walked_q <= '0;
      ctx_ranged_q <= '0;
      ctx_slot_q <= '0;
      ctx_err_q <= {NumCtx{ERR_NONE}};
      ctx_expected_q <= '0;
      ctx_written_q <= '0;
      ctx_mode_q <= {NumCtx{SWZ_NONE}};
      ctx_shape_q <= '0;
      ctx_lo_q <= '0;
      ctx_hi_q <= '0;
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
      if (fault_event && !abort_i) ctx_err_q[fault_ctx] <= fault_err;

      // Byte accounting
      if (row_valid && row_ready) begin
        ctx_expected_q[row.ctx] <= ctx_expected_q[row.ctx] + ByteCountWidth'(row.row_bytes);
        if (row.last) ctx_walked_q[row.ctx] <= 1'b1;
        if (row.in) ctx_shape_q[row.ctx] <= row_seg.shape;
      end
      if (walk_abandon) ctx_walked_q[walk_abandon_ctx] <= 1'b1;
      for (int c = 0; c < NumCtx; c++) begin
        ctx_written_q[c] <= ctx_written_q[c] + (ByteCountWidth'(landed[c]) << 4);
      end

      // Range of the started walk
      if (walk_start) begin
        ctx_ranged_q[walk_wait_ctx] <= 1'b1;
        ctx_lo_q[walk_wait_ctx] <= walk_lo;
        ctx_hi_q[walk_wait_ctx] <= walk_hi;
      end

      // Retire in order
      done_q <= '0;
      if (retire) begin
        done_q.valid <= 1'b1;
        done_q.slot <= ctx_slot_q[head_q];
        done_q.err <= ctx_err_q[head_q];
        done_q.addr <= ctx_addr_q[head_q];
        done_q.bytes <= ctx_killed_q[head_q] ? '0 : ctx_expected_q[head_q];
        ctx_valid_q[head_q] <= 1'b0;
        ctx_ranged_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      // Allocate
      if (alloc) begin
        ctx_valid_q[tail_q] <= 1'b1;
        ctx_slot_q[tail_q] <= req_i.slot;
        ctx_killed_q[tail_q] <= kill_new;
        ctx_walked_q[tail_q] <= kill_new;
        ctx_ranged_q[tail_q] <= 1'b0;
        ctx_err_q[tail_q] <= kill_new ? ERR_CANCELLED : ERR_NONE;
        ctx_expected_q[tail_q] <= '0;
        ctx_written_q[tail_q] <= '0;
        ctx_mode_q[tail_q] <= req_i.tmem.swizzle;
        tail_q <= tail_q + 1'b1;
      end
      ctx_count_q <= ctx_count_q + (CtxWidth + 1)'(alloc) - (CtxWidth + 1)'(retire);
    end
  end

  // Allocation clears the fault address before any read of it, so it carries no reset.
  always_ff @(posedge clk_i) begin
    if (fault_event && !abort_i) ctx_addr_q[fault_ctx] <= fault_addr;
    if (alloc) ctx_addr_q[tail_q] <= '0;
  end

  assign done_o = done_q;

  // CHECKS
  `YWM_ASSERT_HANDSHAKE(ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `YWM_ASSERT_HANDSHAKE(req_hs, req_valid_i, req_ready_o, req_i)
  `YWM_ASSERT(r_tag_known, r_valid_q |-> tag_valid_q[TagIndexWidth'(r_q.id)])
  `YWM_ASSERT(r_last_matches_len, r_valid_q |-> (r_q.last == (r_tag.left == '0)))
  `YWM_ASSERT(r_col_in_row, r_valid_q |-> (r_tag.col < r_shape.chunks))
  `YWM_ASSERT(tag_alloc_free, ar_load |-> !tag_valid_q[TagIndexWidth'(free_tag)])
  `YWM_ASSERT(ar_len_max, ar_valid_o |-> (ar_o.len <= 8'd15))
  `YWM_ASSERT(
      ar_no_page_cross,
      ar_valid_o |-> ({1'b0, ar_o.addr[11:0]} + ((13'(ar_o.len) + 13'd1) << ar_o.size) - ((ar_o.size == AxiSizeWide) ? 13'(ar_o.addr[5:0]) : 13'd0)) <= 13'd4096)
  `YWM_ASSERT(ar_chunk_aligned, ar_valid_o |-> (ar_o.addr[3:0] == '0))
  `YWM_ASSERT(
      write_within_expected,
      (ctx_valid_q[head_q] && !ctx_killed_q[head_q]) |-> (ctx_written_q[head_q] <= ctx_expected_q[head_q]))
  `YWM_ASSERT(walk_ctx_live, walk_valid |-> !ctx_valid_q[tail_q])
  `YWM_ASSERT(wr_lanes_only_valid, !wr_valid_q |-> (tmem_wr_req_o.en == '0))
  for (genvar l = 0; l < DmaLanes; l++) begin : g_lane_hold
    `YWM_ASSERT(held_in_range, held_count_q[l] <= 2'(HeldDepth))
    `YWM_ASSERT(done_only_held, tmem_wr_done_i[l] |-> (held_count_q[l] != '0))
    `YWM_ASSERT(lane_held,
                (tmem_wr_req_o.en[l] && !tmem_wr_rdy_i[l]) |=> (tmem_wr_req_o.en[l] && $stable(
                    tmem_wr_req_o.bank[l]
                ) && $stable(
                    tmem_wr_req_o.row[l]
                ) && $stable(
                    tmem_wr_req_o.data[l]
                )))
  end
  `YWM_ASSERT(no_tag_without_ctx, ctx_count_q == '0 |-> tag_valid_q == '0)
  for (genvar t = 0; t < NumTags; t++) begin : g_tag_owner
    `YWM_ASSERT(tag_has_owner, tag_valid_q[t] |-> ctx_valid_q[tag_q[t].ctx])
  end
  `YWM_ASSERT(ctx_count_max, ctx_count_q <= (CtxWidth + 1)'(NumCtx))
  `YWM_ASSERT(ar_id_in_range, ar_valid_o |-> (32'(ar_o.id) < NumTags))
  `YWM_ASSERT(r_id_in_range, r_valid_q |-> (32'(r_q.id) < NumTags))
  `YWM_STATIC_ASSERT(tags_fit_id, (NumTags >= 2) && (NumTags <= (1 << ReadTagWidth)))

  // COMPLETION AGAINST REQUESTS
  // The box of every request and the chunks granted to tile memory are kept for the checks
  // only and left out of synthesis. A LOAD completes once, in request order, after its last
  // burst and its last chunk write, and brings its box in bytes to the barrier.
`ifdef YWM_ASSERTS_ON
  localparam int unsigned OrderDepth = 8;  // NumCtx contexts and a done in its register
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);

  logic [NumCtx-1:0][ByteCountWidth-1:0] chk_box_q, chk_chunks_q;
  logic [OrderDepth-1:0][SlotWidth-1:0] order_slot_q;
  logic [OrderDepth-1:0][ByteCountWidth-1:0] order_bytes_q;
  logic [OrderPtrWidth-1:0] order_rd_q, order_wr_q;
  logic [OrderPtrWidth:0] order_count_q;
  logic [ByteCountWidth-1:0] req_box_bytes;
  logic [NumTags-1:0] head_tags;
  logic retire_live;
  logic head_held;  // a write of the head context left in tile memory after this cycle

  assign req_box_bytes = ByteCountWidth'((64'(req_i.box.size[0]) << req_i.tensor.esize)
                                         * 64'(req_i.box.size[1]) * 64'(req_i.box.size[2])
                                         * 64'(req_i.box.size[3]));
  assign retire_live = retire && !ctx_killed_q[head_q];

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      head_tags[t] = tag_valid_q[t] && (tag_q[t].ctx == head_q);
    end
    head_held = 1'b0;
    for (int l = 0; l < DmaLanes; l++) begin
      for (int k = 0; k < HeldDepth; k++) begin
        if (k < int'(held_count_q[l]) && !(k == 0 && tmem_wr_done_i[l])
            && held_ctx_q[l][k] == head_q) begin
          head_held = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_box_q <= '0;
      chk_chunks_q <= '0;
      order_slot_q <= '0;
      order_bytes_q <= '0;
      order_rd_q <= '0;
      order_wr_q <= '0;
      order_count_q <= '0;
    end else begin
      chk_chunks_q[wr_ctx_q] <= chk_chunks_q[wr_ctx_q] + ByteCountWidth'($countones(wr_accepted));
      if (alloc) begin
        chk_box_q[tail_q] <= req_box_bytes;
        chk_chunks_q[tail_q] <= '0;
        order_slot_q[order_wr_q] <= req_i.slot;
        order_bytes_q[order_wr_q] <= req_box_bytes;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (done_o.valid) order_rd_q <= order_rd_q + 1'b1;
      order_count_q <= order_count_q + (OrderPtrWidth + 1)'(alloc)
                       - (OrderPtrWidth + 1)'(done_o.valid);
    end
  end

  `YWM_ASSERT(done_in_order,
              done_o.valid |-> (order_count_q != '0) && (done_o.slot == order_slot_q[order_rd_q]))
  `YWM_ASSERT(
      done_box_bytes,
      (done_o.valid && (done_o.err == ERR_NONE)) |-> (done_o.bytes == order_bytes_q[order_rd_q]))
  `YWM_ASSERT(done_after_bursts, retire_live |-> (head_tags == '0))
  `YWM_ASSERT(done_after_writes, retire_live |-> ((chk_chunks_q[head_q] << 4) == chk_box_q[head_q]))
  `YWM_ASSERT(done_after_landing, retire |-> !head_held)
`endif

endmodule
