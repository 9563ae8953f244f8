// Formal harness for LOAD completion and byte counts, walker and cutter included.
module ywm_tdma_load_done_formal
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic                     clk_i,
    input logic                     req_valid_i,
    input load_req_t                req_i,
    input logic                     abort_i,
    input logic      [DmaLanes-1:0] tmem_wr_rdy_i,
    input logic      [DmaLanes-1:0] tmem_wr_done_i,
    input logic                     ar_ready_i,
    input logic                     r_valid_i,
    input axi_r_t                   r_i,
    input logic [CtxWidth-1:0] watch_i  // context of the byte checks, held by assumption
);

  logic req_ready, alloc;
  done_t done;

`define YWM_ENGINE u_load
`include "ywm_tdma_done_common.svh"

  // DESIGN
  tmem_wr_req_t tmem_wr_req;
  logic ar_valid, r_ready;
  axi_ax_t ar;

  ywm_tdma_load #(
      .NumTags(ProofTags)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_i        (req_i),
      .done_o       (done),
      .abort_i      (abort_i),
      .tmem_wr_req_o(tmem_wr_req),
      .tmem_wr_rdy_i(tmem_wr_rdy_i),
      .tmem_wr_done_i(tmem_wr_done_i),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready_i),
      .ar_o         (ar),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready),
      .r_i          (r_i)
  );

  assign alloc = req_valid_i && req_ready;

  // REQUESTS
  logic [31:0] req_bytes;

  assign req_bytes = 32'(rows_chunks(box_rows(req_i.box), row_chunks(req_i.tensor, req_i.box))) << 4;

  always_comb begin
    if (rst_ni && req_valid_i) assume (box_ok(req_i.tensor, req_i.box));
  end

  // SUBORDINATE MODEL
  logic [ProofTags-1:0] open_q;
  logic [ProofTags-1:0][3:0] owed_q;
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
      assume (r_i.id < AxiIdWidth'(ProofTags));
      assume (open_q[r_i.id]);
      assume (r_i.last == (owed_q[r_i.id] == '0));
    end
    if (r_held_q) begin
      assume (r_valid_i);
      assume (r_i == r_prev_q);
    end
  end

  // Tile memory reports done only for writes that it holds, and accepts a write only
  // where it has room after this cycle's done
  always_comb begin
    for (int l = 0; l < DmaLanes; l++) begin
      if (rst_ni && tmem_wr_done_i[l]) assume (u_load.held_count_q[l] != '0);
      if (rst_ni && tmem_wr_rdy_i[l] && !tmem_wr_done_i[l]) assume (u_load.held_count_q[l] < 2'd2);
    end
  end

  // GHOST STATE OF THE WATCHED CONTEXT
  // Box bytes of its request, chunks accepted by tile memory and chunks it reports written
  logic [31:0] box_q;
  chunks_t written_q, landed_q;
  chunks_t held_watch;  // accepted by tile memory and not yet written
  logic [DmaLanes-1:0] landed_lanes;

  always_comb begin
    for (int l = 0; l < DmaLanes; l++) begin
      landed_lanes[l] = tmem_wr_done_i[l] && u_load.held_ctx_q[l][0] == watch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_q <= '0;
      written_q <= '0;
      landed_q <= '0;
    end else if (alloc && u_load.tail_q == watch) begin
      box_q <= req_bytes;
      written_q <= '0;
      landed_q <= '0;
    end else begin
      if (u_load.wr_ctx_q == watch) written_q <= written_q + chunks_t'($countones(u_load.wr_accepted));
      landed_q <= landed_q + chunks_t'($countones(landed_lanes));
    end
  end

  // PROPERTIES
  logic [CtxWidth-1:0] done_ctx, head;
  logic retire_live;
  logic [ProofTags-1:0] head_tags;

  assign head = u_load.head_q;
  assign done_ctx = u_load.head_q - 1'b1;  // the done register holds the last retired context
  assign retire_live = u_load.retire && !u_load.ctx_killed_q[head];

  always_comb begin
    for (int t = 0; t < ProofTags; t++) begin
      head_tags[t] = u_load.tag_valid_q[t] && (u_load.tag_q[t].ctx == head);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a completed LOAD brings its box in bytes to the barrier
      if (done.valid && done.err == ERR_NONE && done_ctx == watch) assert (done.bytes == box_q);

      // done only after every burst has ended and every chunk of the box is in the banks
      if (retire_live && head == watch) begin
        assert (head_tags == '0);
        assert ((32'(landed_q + chunks_t'($countones(landed_lanes))) << 4) == box_q);
      end
    end
  end

  // FLOWS OF THE WATCHED CONTEXT
  // Chunks that have entered each stage since the context was allocated. Each stage holds
  // what entered it less what left it, which keeps every invariant below to one stage.
  chunks_t into_merge, into_lead, into_tail, into_cutter, into_tags, into_beats, from_beats;
  chunks_t lead_out, tail_out, from_fill;
  logic row_fire;

  assign row_fire = u_load.row_valid && u_load.row_ready && u_load.row_live
                    && u_load.row.ctx == watch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      into_merge <= '0;
      into_lead <= '0;
      into_tail <= '0;
      into_cutter <= '0;
      into_tags <= '0;
      into_beats <= '0;
      lead_out <= '0;
      tail_out <= '0;
      from_beats <= '0;
      from_fill <= '0;
    end else if (alloc && u_load.tail_q == watch) begin
      into_merge <= '0;
      into_lead <= '0;
      into_tail <= '0;
      into_cutter <= '0;
      into_tags <= '0;
      into_beats <= '0;
      lead_out <= '0;
      tail_out <= '0;
      from_beats <= '0;
      from_fill <= '0;
    end else begin
      if (row_fire && u_load.row.in)
        into_merge <= into_merge + chunks_t'(u_load.row.in_bytes >> 4);
      if (u_load.fill_push && u_load.fill_in.ctx == watch) begin
        into_lead <= into_lead + chunks_t'(u_load.fill_in.lead_count);
        into_tail <= into_tail + chunks_t'(u_load.fill_in.tail_count);
      end
      if (u_load.pend_push && u_load.pend_q.ctx == watch)
        into_cutter <= into_cutter + chunks_t'(u_load.pend_q.bytes >> 4);
      if (u_load.ar_load && u_load.burst.ctx == watch)
        into_tags <= into_tags + chunks_t'(u_load.burst.bytes >> 4);
      if (u_load.r_adv && !u_load.r_drop && u_load.r_tag.ctx == watch)
        into_beats <= into_beats + chunks_t'($countones(u_load.beat_wr.en));
      if (u_load.u_fill.fill_pop && u_load.u_fill.fill_head.ctx == watch) begin
        lead_out <= lead_out + chunks_t'(u_load.u_fill.fill_head.lead_count);
        tail_out <= tail_out + chunks_t'(u_load.u_fill.fill_head.tail_count);
      end
      if (u_load.wr_load && !u_load.take_fill && u_load.bb_head.ctx == watch)
        from_beats <= from_beats + chunks_t'($countones(u_load.bb_head.en));
      if (u_load.fill_req_take && u_load.fill_wr.ctx == watch)
        from_fill <= from_fill + chunks_t'($countones(u_load.fill_wr.en));
    end
  end

  // STAGE CONTENTS OF THE WATCHED CONTEXT
  chunks_t walk_left, merge_held, cutter_held, tags_held, beats_held, leads_held, tails_held;
  chunks_t piece_held;
  chunks_t write_held;
  chunks_t expected;
  logic [NumCtx-1:0] holds;  // some stage holds work of the context

  assign expected = bytes_chunks(u_load.ctx_expected_q[watch]);

  always_comb begin
    logic [1:0] index;
    walk_left = '0;
    if (walker_on && walker_ctx == watch)
      walk_left = rows_chunks(rows_left, row_chunks(walk_cmd.tensor, walk_cmd.box));
    if (u_load.u_walker.row_valid_q && walk_row.ctx == watch)
      walk_left = walk_left + chunks_t'(walk_row.row_bytes >> 4);

    merge_held = (u_load.pend_valid_q && u_load.pend_q.ctx == watch)
                 ? chunks_t'(u_load.pend_q.bytes >> 4) : '0;
    cutter_held = (u_load.u_cutter.seg_valid_q && u_load.u_cutter.seg_q.ctx == watch)
                  ? chunks_t'(u_load.u_cutter.seg_q.bytes >> 4) : '0;

    tags_held = '0;
    for (int t = 0; t < ProofTags; t++) begin
      if (u_load.tag_valid_q[t] && u_load.tag_q[t].ctx == watch)
        tags_held = tags_held
                    + (u_load.tag_q[t].wide
                       ? ((chunks_t'(u_load.tag_q[t].left) + 1'b1) << 2)
                         - chunks_t'(u_load.tag_q[t].addr[5:4])
                       : chunks_t'(u_load.tag_q[t].left) + 1'b1);
    end

    beats_held = '0;
    leads_held = '0;
    tails_held = '0;
    for (int k = 0; k < 4; k++) begin
      index = u_load.u_beat_buf.rd_ptr_q + 2'(k);
      if (k < 32'(u_load.u_beat_buf.count_q) && u_load.u_beat_buf.mem_q[index].ctx == watch)
        beats_held = beats_held + chunks_t'($countones(u_load.u_beat_buf.mem_q[index].en));
      index = u_load.u_fill.u_fill_fifo.rd_ptr_q + 2'(k);
      if (k < 32'(u_load.u_fill.u_fill_fifo.count_q)
          && u_load.u_fill.u_fill_fifo.mem_q[index].ctx == watch) begin
        leads_held = leads_held + chunks_t'(u_load.u_fill.u_fill_fifo.mem_q[index].lead_count);
        tails_held = tails_held + chunks_t'(u_load.u_fill.u_fill_fifo.mem_q[index].tail_count);
      end
    end
    piece_held = '0;
    if (u_load.u_fill.fill_cur_valid_q && u_load.u_fill.fill_cur_q.ctx == watch)
      piece_held = chunks_t'(u_load.u_fill.fill_cur_q.lead_count)
                   + (u_load.u_fill.fill_on_tail_q ? '0 : chunks_t'(u_load.u_fill.fill_cur_q.tail_count));

    write_held = (u_load.wr_valid_q && u_load.wr_ctx_q == watch)
                 ? chunks_t'($countones(u_load.wr_q.en)) : '0;

    held_watch = '0;
    for (int l = 0; l < DmaLanes; l++) begin
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(u_load.held_count_q[l]) && u_load.held_ctx_q[l][k] == watch)
          held_watch = held_watch + 1'b1;
      end
    end
  end

  always_comb begin
    logic [1:0] index;
    for (int c = 0; c < NumCtx; c++) begin
      holds[c] = (walker_on && walker_ctx == CtxWidth'(c))
                 || (u_load.u_walker.row_valid_q && walk_row.ctx == CtxWidth'(c))
                 || (u_load.pend_valid_q && u_load.pend_q.ctx == CtxWidth'(c))
                 || (u_load.u_cutter.seg_valid_q && u_load.u_cutter.seg_q.ctx == CtxWidth'(c))
                 || (u_load.u_fill.fill_cur_valid_q && u_load.u_fill.fill_cur_q.ctx == CtxWidth'(c))
                 || (u_load.wr_valid_q && u_load.wr_ctx_q == CtxWidth'(c));
      for (int l = 0; l < DmaLanes; l++) begin
        for (int k = 0; k < 2; k++) begin
          if (k < 32'(u_load.held_count_q[l]) && u_load.held_ctx_q[l][k] == CtxWidth'(c))
            holds[c] = 1'b1;
        end
      end
      for (int t = 0; t < ProofTags; t++) begin
        if (u_load.tag_valid_q[t] && u_load.tag_q[t].ctx == CtxWidth'(c)) holds[c] = 1'b1;
      end
      for (int k = 0; k < 4; k++) begin
        index = u_load.u_beat_buf.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_beat_buf.count_q) && u_load.u_beat_buf.mem_q[index].ctx == CtxWidth'(c))
          holds[c] = 1'b1;
        index = u_load.u_fill.u_fill_fifo.rd_ptr_q + 2'(k);
        if (k < 32'(u_load.u_fill.u_fill_fifo.count_q)
            && u_load.u_fill.u_fill_fifo.mem_q[index].ctx == CtxWidth'(c))
          holds[c] = 1'b1;
      end
    end
  end

  // INVARIANTS
  logic [ProofTags-1:0] staged, ending, holding;

  always_comb begin
    for (int t = 0; t < ProofTags; t++) begin
      staged[t]  = u_load.ar_valid_q && (32'(u_load.ar_q.id) == t);
      holding[t] = u_load.r_valid_q && (32'(u_load.r_q.id) == t);
      ending[t]  = holding[t] && u_load.r_q.last;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // the done register against the watched context
      if (u_load.done_q.valid && u_load.done_q.err == ERR_NONE && done_ctx == watch)
        assert (u_load.done_q.bytes == box_q);

      // every stage works for the watched context only while it is live
      if (holds[watch]) assert (u_load.ctx_valid_q[watch]);

      // chunks of the watched context, stage by stage
      if (u_load.ctx_valid_q[watch] && !u_load.ctx_killed_q[watch]) begin
        (* group = "bounds" *) assert (box_q[3:0] == '0 && box_q <= 32'(MaxBoxBytes));
        (* group = "bounds" *) assert (u_load.ctx_expected_q[watch][3:0] == '0);
        (* group = "bounds" *) assert (u_load.ctx_expected_q[watch] <= box_q);
        (* group = "stages" *) assert (u_load.ctx_written_q[watch] == 32'(landed_q) << 4);
        (* group = "stages" *) assert (written_q == landed_q + held_watch);
        (* group = "walk" *) assert (bytes_chunks(box_q) == expected + walk_left);
        (* group = "rows" *) assert (expected == into_merge + into_lead + into_tail);
        (* group = "stages" *) assert (into_merge == into_cutter + merge_held);
        (* group = "stages" *) assert (into_cutter == into_tags + cutter_held);
        (* group = "tags" *) assert (into_tags == into_beats + tags_held);
        (* group = "beats" *) assert (into_beats == from_beats + beats_held);
        (* group = "lead" *) assert (into_lead == lead_out + leads_held);
        (* group = "tail" *) assert (into_tail == tail_out + tails_held);
        (* group = "stages" *) assert (lead_out + tail_out == from_fill + piece_held);
        (* group = "stages" *) assert (from_beats + from_fill == written_q + write_held);
        (* group = "bounds" *) assert (into_merge <= chunks_t'(MaxBoxChunks));
        (* group = "bounds" *)
        assert (into_lead <= chunks_t'(MaxBoxChunks) && into_tail <= chunks_t'(MaxBoxChunks));
        (* group = "bounds" *) assert (into_cutter <= into_merge && into_tags <= into_cutter);
        (* group = "bounds" *) assert (into_beats <= into_tags && from_beats <= into_beats);
        (* group = "bounds" *)
        assert (lead_out <= into_lead && tail_out <= into_tail && from_fill <= lead_out + tail_out);
        (* group = "bounds" *) assert (written_q <= from_beats + from_fill);
        (* group = "bounds" *) assert (landed_q <= written_q);
        if (u_load.ctx_walked_q[watch]) assert (walk_left == '0);
        if (!u_load.ctx_walked_q[watch])
          assert ((walker_on && walker_ctx == watch)
                  || (u_load.u_walker.row_valid_q && walk_row.ctx == watch));
      end

      // a row splits into its in-bounds part and its zero fill
      if (u_load.row_valid)
        assert ((u_load.row.in ? chunks_t'(u_load.row.in_bytes >> 4) : '0)
                + chunks_t'(u_load.fill_in.lead_count) + chunks_t'(u_load.fill_in.tail_count)
                == chunks_t'(u_load.row.row_bytes >> 4));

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
        if (k < 32'(u_load.u_beat_buf.count_q)) assert (u_load.u_beat_buf.mem_q[index].en != '0);
      end
      assert (u_load.u_beat_buf.count_q <= 3'd4);
      assert (u_load.u_beat_buf.wr_ptr_q
              == u_load.u_beat_buf.rd_ptr_q + 2'(u_load.u_beat_buf.count_q));
      if (u_load.wr_valid_q) assert (u_load.wr_q.en != '0);
      for (int l = 0; l < DmaLanes; l++) assert (u_load.held_count_q[l] <= 2'd2);

      // read tags against the subordinate
      assert (u_load.ar_q.id < AxiIdWidth'(ProofTags));
      assert (u_load.r_q.id < AxiIdWidth'(ProofTags));
      assert (!ar_fire || !open_q[ar.id]);
      for (int t = 0; t < ProofTags; t++) begin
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

endmodule
