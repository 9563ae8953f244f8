// Random fair traffic for the LOAD progress harness, within the assumptions of its proof.
module ywm_tdma_progress_tb
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] done_count_o,
    output logic [31:0] error_count_o,
    output logic [31:0] abort_count_o,
    output logic [31:0] fill_count_o,
    output logic [ 7:0] max_wait_o
);

  localparam int unsigned Tags = 2;

  // The harness stays in reset until the first reset of the test, because its state and
  // the clock are random before it, and its checks would see them.
  logic reset_seen, harness_rst_n;

  initial reset_seen = 1'b0;
  always @(posedge clk_i) if (!rst_ni) reset_seen <= 1'b1;
  assign harness_rst_n = rst_ni && reset_seen;

  logic req_valid_q, abort_q;
  load_req_t req_q;
  logic [DmaLanes-1:0] tmem_wr_rdy, tmem_wr_done;
  logic ar_ready, r_valid;
  axi_r_t r;

  ywm_tdma_load_progress_formal u_harness (
      .clk_i         (clk_i),
      .rst_ni        (harness_rst_n),
      .req_valid_i   (req_valid_q),
      .req_i         (req_q),
      .abort_i       (abort_q),
      .tmem_wr_rdy_i (tmem_wr_rdy),
      .tmem_wr_done_i(tmem_wr_done),
      .ar_ready_i    (ar_ready),
      .r_valid_i     (r_valid),
      .r_i           (r)
  );

  // RANDOM BITS OF THE CYCLE
  logic [31:0] coin_q, data_q;

  always_ff @(posedge clk_i) begin
    coin_q <= $urandom;
    data_q <= $urandom;
  end

  // REQUESTS
  function automatic load_req_t random_req();
    load_req_t req;
    int esize, row_chunks, start_chunks, extent_chunks;
    req = '0;
    esize = $urandom_range(2);
    row_chunks = $urandom_range(4, 1);
    start_chunks = $urandom_range(7) - 2;
    extent_chunks = $urandom_range(8, 1);
    req.slot = SlotWidth'($urandom);
    req.tensor.esize = esize_e'(esize);
    req.tensor.base = (AxiAddrWidth - 4)'($urandom_range(255));
    if ($urandom_range(1)) req.tensor.base = (AxiAddrWidth - 4)'(8'hf8 + 8'($urandom_range(7)));
    req.tensor.extent[0] = ExtentWidth'((extent_chunks * 16) >> esize);
    req.box.size[0] = BoxSizeWidth'((row_chunks * 16) >> esize);
    req.box.start[0] = CoordWidth'((start_chunks * 16) >>> esize);
    for (int d = 1; d < NumDims; d++) begin
      req.tensor.extent[d] = ExtentWidth'(($urandom_range(15) == 0) ? 0 : $urandom_range(3, 1));
      req.box.start[d] = '0;
      req.box.size[d] = BoxSizeWidth'(1);
    end
    req.box.start[1] = CoordWidth'($urandom_range(2) - 1);
    req.tmem.base = ChunkAddrWidth'($urandom);
    req.tmem.stride = ChunkAddrWidth'($urandom_range(8));
    req.tmem.swizzle = swizzle_e'($urandom_range(1));
    return req;
  endfunction

  // The queue halts at a LOAD that reports an AXI error, and now and then at random, and it
  // holds the abort until the engine has reported every LOAD done.
  logic engine_idle, faulted, halt_q;

  assign engine_idle = (u_harness.u_load.ctx_count_q == '0) && !u_harness.u_load.done_q.valid;
  assign faulted = u_harness.done.valid
                   && (u_harness.done.err == ERR_AXI_SLVERR || u_harness.done.err == ERR_AXI_DECERR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      halt_q <= 1'b0;
      abort_q <= 1'b0;
      abort_count_o <= '0;
    end else begin
      if (faulted || (coin_q[31:29] == 3'd0 && data_q[6:0] == 7'd0)) halt_q <= 1'b1;
      if (req_valid_q && u_harness.req_ready) req_valid_q <= 1'b0;
      if (halt_q && !abort_q && (!req_valid_q || u_harness.req_ready)) begin
        abort_q <= 1'b1;
        abort_count_o <= abort_count_o + 1'b1;
      end else if (abort_q && engine_idle && coin_q[28:27] == 2'd0) begin
        abort_q <= 1'b0;
        halt_q <= 1'b0;
      end else if (!halt_q && !req_valid_q && coin_q[26:25] != 2'd0
                   && u_harness.u_load.ctx_count_q < u_harness.MaxLoads) begin
        req_valid_q <= 1'b1;
        req_q <= random_req();
      end
    end
  end

  // AR
  assign ar_ready = coin_q[0] || (u_harness.ar_wait_q == 8'(u_harness.ArBound - 1));

  // R
  // A beat is presented whenever a burst would otherwise risk its deadline, the burst with
  // the least slack first, and at random otherwise.
  logic r_held_q;
  axi_r_t r_held_beat_q;
  logic urgent;
  logic [AxiIdWidth-1:0] pick;
  logic pick_valid;

  always_comb begin
    int beats, least, slack;
    beats = 0;
    least = 1000;
    slack = 0;
    urgent = 1'b0;
    pick = '0;
    pick_valid = 1'b0;
    for (int t = 0; t < Tags; t++) begin
      if (u_harness.open_q[t]) beats = beats + int'(u_harness.owed_q[t]) + 1;
    end
    for (int t = 0; t < Tags; t++) begin
      if (u_harness.open_q[t]) begin
        slack = int'(u_harness.RBound) - 1 - int'(u_harness.r_age_q[t]);
        if (slack <= beats) urgent = 1'b1;
        if (slack < least || (slack == least && coin_q[1])) begin
          least = slack;
          pick = AxiIdWidth'(t);
          pick_valid = 1'b1;
        end
      end
    end
  end

  always_comb begin
    r = '0;
    r_valid = 1'b0;
    if (r_held_q) begin
      r = r_held_beat_q;
      r_valid = 1'b1;
    end else if (pick_valid && (urgent || coin_q[3:2] != 2'd0)) begin
      r_valid = 1'b1;
      r.id = pick;
      r.last = u_harness.owed_q[pick] == '0;
      r.data = {16{data_q}};
      if (coin_q[15:11] == 5'd0) r.resp = coin_q[16] ? AxiRespDecErr : AxiRespSlvErr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_held_q <= 1'b0;
      r_held_beat_q <= '0;
    end else begin
      r_held_q <= r_valid && !u_harness.r_ready;
      r_held_beat_q <= r;
    end
  end

  // TILE MEMORY
  always_comb begin
    for (int l = 0; l < DmaLanes; l++) begin
      tmem_wr_done[l] = u_harness.u_load.held_count_q[l] != '0;
      tmem_wr_rdy[l] = coin_q[20+l] || (u_harness.lane_wait_q[l] == 8'(u_harness.LaneBound - 1));
    end
  end

  // RESULTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_o <= '0;
      error_count_o <= '0;
      fill_count_o <= '0;
      max_wait_o <= '0;
    end else begin
      if (u_harness.done.valid) done_count_o <= done_count_o + 1'b1;
      if (u_harness.done.valid && u_harness.done.err != ERR_NONE && u_harness.done.err != ERR_CANCELLED)
        error_count_o <= error_count_o + 1'b1;
      if (u_harness.u_load.fill_req_take) fill_count_o <= fill_count_o + 1'b1;
      if (u_harness.head_wait_q > max_wait_o) max_wait_o <= u_harness.head_wait_q;
    end
  end

endmodule
