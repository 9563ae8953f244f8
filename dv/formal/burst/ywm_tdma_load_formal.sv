// Formal harness for the read tags of the load engine against an AXI subordinate model.
module ywm_tdma_load_formal
  import ywm_pkg::*;
(
    input logic                     clk_i,
    input logic                     req_valid_i,
    input load_req_t                req_i,
    input logic                     abort_i,
    input logic      [DmaLanes-1:0] tmem_wr_rdy_i,
    input logic      [DmaLanes-1:0] tmem_wr_done_i,
    input logic                     ar_ready_i,
    input logic                     r_valid_i,
    input axi_r_t                   r_i
);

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
      .tmem_wr_rdy_i(tmem_wr_rdy_i),
      .tmem_wr_done_i(tmem_wr_done_i),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready_i),
      .ar_o         (ar),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready),
      .r_i          (r_i)
  );

  // Tile memory reports done only for writes that it holds, and accepts a write only
  // where it has room after this cycle's done
  always_comb begin
    for (int l = 0; l < DmaLanes; l++) begin
      if (rst_ni && tmem_wr_done_i[l]) assume (u_load.held_count_q[l] != '0);
      if (rst_ni && tmem_wr_rdy_i[l] && !tmem_wr_done_i[l]) assume (u_load.held_count_q[l] < 2'd2);
    end
  end

  // SUBORDINATE MODEL
  // One burst per ID at most, with the beats still owed after the next one.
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

  // R beats only for open bursts, in order within an ID, RLAST on the last beat, held until taken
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

  // The script cuts bb_pop free. The engine pops the beat buffer only when it holds a beat.
  always_comb assume (!u_load.bb_pop || !u_load.bb_empty);

  // PROPERTIES
  logic [NumReadTags-1:0] staged, ending, holding;

  always_comb begin
    for (int t = 0; t < NumReadTags; t++) begin
      staged[t]  = u_load.ar_valid_q && (32'(u_load.ar_q.id) == t);
      holding[t] = u_load.r_valid_q && (32'(u_load.r_q.id) == t);
      ending[t]  = holding[t] && u_load.r_q.last;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a tag goes out on AR only when its last burst has ended
      assert (!ar_fire || !open_q[ar.id]);
      assert (!ar_valid || (ar.len <= 8'd15 && ar.burst == AxiBurstIncr));
      assert (!ar_valid || ar.size == 3'd6 || ar.size == 3'd4);

      // RREADY drops only for a full beat buffer
      assert (r_ready || u_load.bb_full);

      // the engine frees a tag exactly when its RLAST beat has been taken
      for (int t = 0; t < NumReadTags; t++) begin
        assert (u_load.tag_valid_q[t] == (open_q[t] || staged[t] || ending[t]));
        assert (!(open_q[t] && staged[t]));
        assert (!(open_q[t] && ending[t]));
        assert (!(staged[t] && holding[t]));
        assert (!holding[t] || ending[t] || open_q[t]);
        if (staged[t]) assert (u_load.tag_q[t].left == u_load.ar_q.len[3:0]);
        if (open_q[t]) assert (5'(u_load.tag_q[t].left) == 5'(owed_q[t]) + 5'(holding[t]));
      end

      // the beat in the skid register belongs to a live tag and ends it exactly on its last beat
      if (u_load.r_valid_q) begin
        assert (u_load.tag_valid_q[u_load.r_q.id]);
        assert (u_load.r_q.last == (u_load.tag_q[u_load.r_q.id].left == '0));
      end
      assert (u_load.ar_q.len[7:4] == '0);
    end
  end

endmodule
