// Formal harness for STORE completion and byte counts, walker and cutter included.
module ywm_tdma_store_done_formal
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic                        clk_i,
    input logic                        req_valid_i,
    input store_req_t                  req_i,
    input logic                        abort_i,
    input logic         [DmaLanes-1:0] tmem_rd_rdy_i,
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

  logic req_ready, alloc;
  done_t done;

`define YWM_ENGINE u_store
`define YWM_TAGS u_store.u_write_tags
`include "ywm_tdma_done_common.svh"

  // DESIGN
  logic epi_req_valid, epi_beat_ready;
  tmem_rd_req_t tmem_rd_req;
  epi_req_t epi_req;
  logic aw_valid, w_valid, b_ready;
  axi_ax_t aw;
  axi_w_t w;

  ywm_tdma_store #(
      .NumTags(ProofTags)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready),
      .req_i           (req_i),
      .done_o          (done),
      .abort_i         (abort_i),
      .tmem_rd_req_o   (tmem_rd_req),
      .tmem_rd_rdy_i   (tmem_rd_rdy_i),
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

  assign alloc = req_valid_i && req_ready;

  // REQUESTS
  // STOREs from tile memory, and their in-bounds bytes

  // Elements of one dimension inside the tensor
  function automatic logic [BoxSizeWidth-1:0] in_extent(input logic [CoordWidth-1:0] start,
                                                       input logic [BoxSizeWidth-1:0] size,
                                                       input logic [ExtentWidth-1:0] extent);
    logic signed [SCoordWidth:0] lo, hi;
    lo = (SCoordWidth + 1)'(signed'(start));
    hi = lo + $signed((SCoordWidth + 1)'(size));
    if (lo < 0) lo = '0;
    if (hi > $signed((SCoordWidth + 1)'(extent))) hi = $signed((SCoordWidth + 1)'(extent));
    return (hi > lo) ? BoxSizeWidth'(hi - lo) : '0;
  endfunction

  // In-bounds rows of a box, those before a walk position excluded. The outer box sizes are at
  // most two, so the rows are enumerated.
  function automatic logic [3:0] rows_inside(input tensor_desc_t tensor, input box_t box,
                                             input logic [3:0] from);
    logic [3:0] count, position;
    count = '0;
    for (int i3 = 0; i3 < MaxRows; i3++) begin
      for (int i2 = 0; i2 < MaxRows; i2++) begin
        for (int i1 = 0; i1 < MaxRows; i1++) begin
          position = 4'(i1) + 4'(box.size[1][1:0]) * (4'(i2) + 4'(box.size[2][1:0]) * 4'(i3));
          if ((BoxSizeWidth'(i1) < box.size[1]) && (BoxSizeWidth'(i2) < box.size[2])
              && (BoxSizeWidth'(i3) < box.size[3])
              && (in_extent(box.start[1] + CoordWidth'(i1), 1, tensor.extent[1]) != '0)
              && (in_extent(box.start[2] + CoordWidth'(i2), 1, tensor.extent[2]) != '0)
              && (in_extent(box.start[3] + CoordWidth'(i3), 1, tensor.extent[3]) != '0)
              && (position >= from))
            count = count + 1'b1;
        end
      end
    end
    return count;
  endfunction

  function automatic logic [4:0] inside_chunks(input tensor_desc_t tensor, input box_t box);
    return 5'((9'(in_extent(box.start[0], box.size[0], tensor.extent[0])) << tensor.esize) >> 4);
  endfunction

  logic [31:0] req_bytes;

  assign req_bytes = 32'(rows_chunks(rows_inside(req_i.tensor, req_i.box, '0),
                                     inside_chunks(req_i.tensor, req_i.box))) << 4;

  always_comb begin
    if (rst_ni && req_valid_i) begin
      assume (!req_i.from_acc);
      assume (box_ok(req_i.tensor, req_i.box));
    end
  end

  // SUBORDINATE MODEL
  // A B response only for an open write burst. The W beats are left out, which only adds
  // behaviour here.
  logic [ProofTags-1:0] open_q;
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
      assume (b_i.id < AxiIdWidth'(ProofTags));
      assume (open_q[b_tag]);
    end
  end

  // GHOST STATE OF THE WATCHED CONTEXT
  logic [31:0] box_q;  // in-bounds bytes of its request

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) box_q <= '0;
    else if (alloc && u_store.tail_q == watch) box_q <= req_bytes;
  end

  // PROPERTIES
  logic retire_live;
  logic [CtxWidth-1:0] head;
  logic [ProofTags-1:0] head_tags;

  assign head = u_store.head_q;
  assign retire_live = u_store.retire && !u_store.ctx_killed_q[head];

  always_comb begin
    for (int t = 0; t < ProofTags; t++) begin
      head_tags[t] = `YWM_TAGS.tag_q[t].valid && (`YWM_TAGS.tag_q[t].ctx == head);
    end
  end

  // done only after the B response of every burst, and exactly the in-bounds bytes written
  always_comb begin
    if (rst_ni && retire_live && head == watch) begin
      assert (head_tags == '0);
      assert (!(`YWM_TAGS.aw_valid_q && `YWM_TAGS.aw_burst_q.ctx == head));
      assert (u_store.ctx_done_bytes_q[head] == box_q);
    end
  end

  // FLOWS OF THE WATCHED CONTEXT
  // Chunks that have entered each stage since the context was allocated. The rows enter the
  // merge register and the expected count together.
  chunks_t into_cutter, into_aw, into_tags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      into_cutter <= '0;
      into_aw <= '0;
      into_tags <= '0;
    end else if (alloc && u_store.tail_q == watch) begin
      into_cutter <= '0;
      into_aw <= '0;
      into_tags <= '0;
    end else begin
      if (u_store.pend_push && u_store.pend_q.ctx == watch)
        into_cutter <= into_cutter + chunks_t'(u_store.pend_q.bytes >> 4);
      if (u_store.burst_valid && u_store.burst_ready && u_store.burst.ctx == watch)
        into_aw <= into_aw + chunks_t'(u_store.burst.bytes >> 4);
      if (aw_fire && `YWM_TAGS.aw_burst_q.ctx == watch)
        into_tags <= into_tags + chunks_t'(`YWM_TAGS.aw_burst_q.bytes >> 4);
    end
  end

  // STAGE CONTENTS OF THE WATCHED CONTEXT
  chunks_t walk_left, merge_held, cutter_held, aw_held, tags_held, expected, acknowledged;
  logic [NumCtx-1:0] holds;

  assign expected = bytes_chunks(u_store.ctx_expected_q[watch]);
  assign acknowledged = bytes_chunks(u_store.ctx_done_bytes_q[watch]);

  always_comb begin
    walk_left = '0;
    if (walker_on && walker_ctx == watch)
      walk_left = rows_chunks(rows_inside(walk_cmd.tensor, walk_cmd.box,
                                          (u_store.u_walker.state_q == 2'd3) ? rows_done : 4'd0),
                              5'(u_store.u_walker.in_d >> 4));
    if (u_store.u_walker.row_valid_q && walk_row.ctx == watch && walk_row.in)
      walk_left = walk_left + chunks_t'(walk_row.in_bytes >> 4);

    merge_held = (u_store.pend_valid_q && u_store.pend_q.ctx == watch)
                 ? chunks_t'(u_store.pend_q.bytes >> 4) : '0;
    cutter_held = (u_store.u_cutter.seg_valid_q && u_store.u_cutter.seg_q.ctx == watch)
                  ? chunks_t'(u_store.u_cutter.seg_q.bytes >> 4) : '0;
    aw_held = (`YWM_TAGS.aw_valid_q && `YWM_TAGS.aw_burst_q.ctx == watch)
              ? chunks_t'(`YWM_TAGS.aw_burst_q.bytes >> 4) : '0;
    tags_held = '0;
    for (int t = 0; t < ProofTags; t++) begin
      if (`YWM_TAGS.tag_q[t].valid && `YWM_TAGS.tag_q[t].ctx == watch)
        tags_held = tags_held + chunks_t'(`YWM_TAGS.tag_q[t].bytes >> 4);
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      holds[c] = (walker_on && walker_ctx == CtxWidth'(c))
                 || (u_store.u_walker.row_valid_q && walk_row.ctx == CtxWidth'(c))
                 || (u_store.pend_valid_q && u_store.pend_q.ctx == CtxWidth'(c))
                 || (u_store.u_cutter.seg_valid_q && u_store.u_cutter.seg_q.ctx == CtxWidth'(c))
                 || (`YWM_TAGS.aw_valid_q && `YWM_TAGS.aw_burst_q.ctx == CtxWidth'(c));
      for (int t = 0; t < ProofTags; t++) begin
        if (`YWM_TAGS.tag_q[t].valid && `YWM_TAGS.tag_q[t].ctx == CtxWidth'(c)) holds[c] = 1'b1;
      end
    end
  end

  // INVARIANTS
  always_comb begin
    if (rst_ni) begin
      // no STORE_ACC anywhere
      assert (!u_store.amax_pend_q);
      assert (u_store.ctx_acc_q == '0);
      for (int c = 0; c < NumCtx; c++) begin
        if (u_store.ctx_valid_q[c]) assert (u_store.ctx_acc_done_q[c]);
      end

      // the walk of the watched context against its request
      if (walker_on && walker_ctx == watch && !u_store.ctx_killed_q[watch]) begin
        (* group = "range" *)
        assert (u_store.u_walker.in_d >> 4 == 15'(inside_chunks(walk_cmd.tensor, walk_cmd.box)));
        (* group = "range" *)
        assert (box_q == 32'(rows_chunks(rows_inside(walk_cmd.tensor, walk_cmd.box, '0),
                                         inside_chunks(walk_cmd.tensor, walk_cmd.box))) << 4);
      end

      // every stage works for the watched context only while it is live
      if (holds[watch]) assert (u_store.ctx_valid_q[watch]);

      // chunks of the watched context, stage by stage
      if (u_store.ctx_valid_q[watch] && !u_store.ctx_killed_q[watch]) begin
        assert (box_q[3:0] == '0 && box_q <= 32'(MaxBoxBytes));
        assert (u_store.ctx_expected_q[watch][3:0] == '0);
        assert (u_store.ctx_expected_q[watch] <= box_q);
        assert (u_store.ctx_done_bytes_q[watch][3:0] == '0);
        assert (u_store.ctx_done_bytes_q[watch] <= u_store.ctx_expected_q[watch]);
        (* group = "walk" *) assert (bytes_chunks(box_q) == expected + walk_left);
        assert (expected == into_cutter + merge_held);
        assert (into_cutter == into_aw + cutter_held);
        assert (into_aw == into_tags + aw_held);
        (* group = "tags" *) assert (into_tags == acknowledged + tags_held);
        assert (into_cutter <= expected && into_aw <= into_cutter && into_tags <= into_aw);
        if (u_store.ctx_walked_q[watch]) assert (walk_left == '0);
        if (!u_store.ctx_walked_q[watch])
          assert ((walker_on && walker_ctx == watch)
                  || (u_store.u_walker.row_valid_q && walk_row.ctx == watch));
      end

      // bursts waiting for AW and for B are whole, non-empty chunks
      if (`YWM_TAGS.aw_valid_q) begin
        assert (`YWM_TAGS.aw_burst_q.bytes != '0 && `YWM_TAGS.aw_burst_q.bytes[3:0] == '0);
      end
      if (`YWM_TAGS.aw_valid_q && `YWM_TAGS.aw_clear_q)
        assert (!`YWM_TAGS.tag_q[`YWM_TAGS.aw_tag_q].valid);
      assert (`YWM_TAGS.aw_tag_q < WriteTagWidth'(ProofTags));
      for (int t = 0; t < ProofTags; t++) begin
        if (`YWM_TAGS.tag_q[t].valid)
          assert (`YWM_TAGS.tag_q[t].bytes != '0 && `YWM_TAGS.tag_q[t].bytes[3:0] == '0);
        assert (`YWM_TAGS.tag_q[t].valid == open_q[t]);
      end
    end
  end

endmodule
