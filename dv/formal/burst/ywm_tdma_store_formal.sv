// Formal harness for the write tags and W beats of the store engine against an AXI subordinate model.
module ywm_tdma_store_formal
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
    input axi_b_t                      b_i
);

  localparam int unsigned AwQueueDepth = 8;
  localparam int unsigned PtrWidth = 3;

  // RESET IN THE FIRST CYCLE
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

`define YWM_TAGS u_store.u_write_tags

  // DESIGN
  logic req_ready, epi_req_valid, epi_beat_ready;
  done_t done;
  tmem_rd_req_t tmem_rd_req;
  epi_req_t epi_req;
  logic aw_valid, w_valid, b_ready;
  axi_ax_t aw;
  axi_w_t  w;

  ywm_tdma_store u_store (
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

  // SUBORDINATE MODEL
  // Accepted AWs in order with the W beats taken on the oldest, and per ID whether the burst
  // is open and whether its data is complete.
  logic [AwQueueDepth-1:0][3:0] queue_len_q;
  logic [AwQueueDepth-1:0][WriteTagWidth-1:0] queue_id_q;
  logic [PtrWidth-1:0] queue_rd_q, queue_wr_q;
  logic [PtrWidth:0] queue_count_q;
  logic [3:0] beat_q;
  logic [NumWriteTags-1:0] open_q, data_done_q;
  logic aw_fire, w_fire, w_end;
  logic [WriteTagWidth-1:0] aw_tag, head_id, b_tag;
  logic [3:0] head_len;

  assign aw_fire  = aw_valid && aw_ready_i;
  assign w_fire   = w_valid && w_ready_i;
  assign aw_tag   = aw.id[WriteTagWidth-1:0];
  assign b_tag    = b_i.id[WriteTagWidth-1:0];
  assign head_len = queue_len_q[queue_rd_q];
  assign head_id  = queue_id_q[queue_rd_q];
  assign w_end    = w_fire && (beat_q == head_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_len_q <= '0;
      queue_id_q <= '0;
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      queue_count_q <= '0;
      beat_q <= '0;
      open_q <= '0;
      data_done_q <= '0;
    end else begin
      if (w_fire) beat_q <= w_end ? '0 : beat_q + 1'b1;
      if (w_end) begin
        queue_rd_q <= queue_rd_q + 1'b1;
        data_done_q[head_id] <= 1'b1;
      end
      if (b_valid_i) begin
        open_q[b_tag] <= 1'b0;
        data_done_q[b_tag] <= 1'b0;
      end
      if (aw_fire) begin
        queue_len_q[queue_wr_q] <= aw.len[3:0];
        queue_id_q[queue_wr_q] <= aw_tag;
        queue_wr_q <= queue_wr_q + 1'b1;
        open_q[aw_tag] <= 1'b1;
      end
      queue_count_q <= queue_count_q + (PtrWidth + 1)'(aw_fire) - (PtrWidth + 1)'(w_end);
    end
  end

  // A B response only for an open burst whose W beats have all been taken
  always_comb begin
    if (rst_ni && b_valid_i) begin
      assume (b_i.id[AxiIdWidth-1:WriteTagWidth] == '0);
      assume (open_q[b_tag] && data_done_q[b_tag]);
    end
  end

  // The script cuts rb_ready free. The reader pops the burst queue only when it holds a burst.
  always_comb assume (!u_store.rb_ready || !u_store.rb_empty);

  // ENGINE VIEW OF THE OWED BEATS
  // Bursts of the W queue that sent an AW, in order, behind a last beat still held on W.
  localparam int unsigned BurstSlots = 4;

  logic held_last;
  logic [2:0] slot_count;
  logic [BurstSlots-1:0] slot_real;
  logic [BurstSlots-1:0][3:0] slot_len;
  logic [BurstSlots-1:0][PtrWidth-1:0] slot_pos;  // matching entry of the AW queue
  logic [PtrWidth:0] real_count;
  logic head_real;

  assign held_last  = u_store.w_valid_q && u_store.w_q.last;
  assign slot_count = `YWM_TAGS.u_wbursts.count_q;

  always_comb begin
    real_count = (PtrWidth + 1)'(held_last);
    for (int k = 0; k < BurstSlots; k++) begin
      logic [1:0] index;
      index = `YWM_TAGS.u_wbursts.rd_ptr_q + 2'(k);
      slot_real[k] = (k < 32'(slot_count)) && !`YWM_TAGS.u_wbursts.mem_q[index].phantom;
      slot_len[k] = `YWM_TAGS.u_wbursts.mem_q[index].len;
      slot_pos[k] = queue_rd_q + real_count[PtrWidth-1:0];
      real_count = real_count + (PtrWidth + 1)'(slot_real[k]);
    end
  end
  assign head_real = slot_real[0];

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // every AW takes a free write tag
      assert (!aw_valid || aw.id < AxiIdWidth'(NumWriteTags));
      assert (!aw_fire || !open_q[aw_tag]);
      assert (!aw_valid || (aw.len <= 8'd15 && aw.burst == AxiBurstIncr));
      assert (!aw_valid || aw.size == 3'd6 || aw.size == 3'd4);

      // W beats follow an accepted AW, AWLEN + 1 of them, with WLAST on the last only
      assert (!w_valid || queue_count_q != '0);
      assert (!w_valid || (w.last == (beat_q == head_len)));
      assert (!(aw_fire && queue_count_q == (PtrWidth + 1)'(AwQueueDepth)));

      // BREADY stays high, and the engine frees a tag exactly at its B response
      assert (b_ready);
      for (int t = 0; t < NumWriteTags; t++) begin
        assert (`YWM_TAGS.tag_q[t].valid == open_q[t]);
      end

      // queue bookkeeping
      assert (queue_count_q <= (PtrWidth + 1)'(AwQueueDepth));
      assert (queue_wr_q == queue_rd_q + queue_count_q[PtrWidth-1:0]);
      assert (slot_count <= 3'(BurstSlots));
      assert (`YWM_TAGS.u_wbursts.wr_ptr_q == `YWM_TAGS.u_wbursts.rd_ptr_q + slot_count[1:0]);

      // the AW queue holds exactly the engine's bursts that still owe beats
      assert (queue_count_q == real_count);
      for (int k = 0; k < BurstSlots; k++) begin
        if (slot_real[k]) assert (queue_len_q[slot_pos[k]] == slot_len[k]);
      end
      if (held_last) assert (beat_q == head_len);
      if (held_last && head_real) assert (u_store.w_beat_q == '0);
      if (!held_last && head_real) assert (4'(beat_q + 4'(u_store.w_valid_q)) == u_store.w_beat_q);
      if (!held_last && !head_real) assert (beat_q == '0);
      if (u_store.w_valid_q && !u_store.w_q.last) assert (head_real);
      if (slot_count == '0) assert (u_store.w_beat_q == '0);
      if (slot_count != '0) assert (u_store.w_beat_q <= slot_len[0]);
      if (!held_last && head_real) assert (beat_q <= slot_len[0]);

      // a cleared AW has a free tag and room in the W queue
      if (`YWM_TAGS.aw_valid_q && `YWM_TAGS.aw_clear_q) begin
        assert (!`YWM_TAGS.tag_q[`YWM_TAGS.aw_tag_q].valid);
        assert (!`YWM_TAGS.wb_full);
      end
    end
  end

endmodule
