// Tile-memory reader that turns issued store bursts into W beats.
module ywm_tdma_reader
  import ywm_pkg::*;
  import ywm_tdma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    burst_valid_i,
    output logic                    burst_ready_o,
    input  burst_t                  burst_i,
    input  swizzle_e   [NumCtx-1:0] mode_i,
    input  run_shape_t [NumCtx-1:0] shape_i,

    output tmem_rd_req_t                tmem_rd_req_o,
    input  logic         [DmaLanes-1:0] tmem_rd_rdy_i,
    input  tmem_rd_rsp_t                tmem_rd_rsp_i,

    output logic   beat_valid_o,
    input  logic   beat_ready_i,
    output axi_w_t beat_o,
    output logic   busy_o
);

  `include "ywm_assert.svh"

  localparam int unsigned InFlight = 6;  // covers acceptance, read latency and assembly at one beat a cycle

  typedef struct packed {
    logic wide;
    logic [1:0] lane;  // of the first chunk
  } beat_info_t;

  // BURST IN PROGRESS
  /* verilator lint_off UNUSEDSIGNAL */  // byte count is used at the AW stage
  burst_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   cur_valid_q;
  logic rq_valid_q, rq_free, rq_load;
  tmem_rd_req_t rq_q;
  logic [DmaLanes-1:0] rq_left;
  logic info_full, info_empty, info_pop, info_two_unused;
  logic [$clog2(InFlight+1)-1:0] info_count_unused;
  beat_info_t info_in, info_head, info_next_unused;

  tmem_pos_t cur_pos, cur_next;
  tmem_pos_t [DmaLanes:1] ahead;  // chunks after the first of the beat
  logic [1:0] first;
  logic [DmaLanes-1:0][ChunkAddrWidth-1:0] lane_chunk;
  logic [DmaLanes-1:0] lane_en;
  logic [AxiAddrWidth-1:0] next_addr;

  assign burst_ready_o = !cur_valid_q || (rq_load && (cur_q.len == '0));
  assign rq_left = rq_q.en & ~tmem_rd_rdy_i;
  assign rq_free = !rq_valid_q || (rq_left == '0);
  assign rq_load = cur_valid_q && rq_free && !info_full;
  assign info_in.wide = cur_q.wide;
  assign info_in.lane = cur_q.addr[5:4];

  // BEAT PLACEMENT
  // As in the load engine, the chunks of a beat may come from several rows of the run, and a
  // first beat that starts inside its 64 bytes reads only its upper lanes.
  assign cur_pos.chunk = cur_q.tchunk;
  assign cur_pos.col = cur_q.col;
  assign first = cur_q.wide ? cur_q.addr[5:4] : 2'd0;

  always_comb begin
    for (int k = 1; k <= DmaLanes; k++) ahead[k] = tmem_step(cur_pos, shape_i[cur_q.ctx], 3'(k));
    lane_chunk = '0;
    if (cur_q.wide) begin
      for (int l = 0; l < DmaLanes; l++) begin
        lane_en[l] = (2'(l) >= first);
        lane_chunk[l] = (2'(l) == first) ? cur_q.tchunk : ahead[3'(2'(l)-first)].chunk;
      end
      cur_next  = ahead[3'd4-3'(first)];
      next_addr = {cur_q.addr[AxiAddrWidth-1:6] + 1'b1, 6'd0};
    end else begin
      lane_en = 4'b0001;
      lane_chunk[0] = cur_q.tchunk;
      cur_next = ahead[1];
      next_addr = cur_q.addr + AxiAddrWidth'(16);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      cur_valid_q <= 1'b0;
      rq_valid_q <= 1'b0;
      rq_q <= '0;
    end else begin
      if (burst_valid_i && burst_ready_o) begin
        cur_q <= burst_i;
        cur_valid_q <= 1'b1;
      end else if (rq_load) begin
        cur_q.addr <= next_addr;
        cur_q.tchunk <= cur_next.chunk;
        cur_q.col <= cur_next.col;
        cur_q.len <= cur_q.len - 1'b1;
        if (cur_q.len == '0) cur_valid_q <= 1'b0;
      end

      if (rq_valid_q) rq_q.en <= rq_left;
      if (rq_free) rq_valid_q <= 1'b0;
      if (rq_load) begin
        rq_valid_q <= 1'b1;
        rq_q.en <= lane_en;
        for (int l = 0; l < DmaLanes; l++) begin
          rq_q.bank[l] <= swizzle_bank(lane_chunk[l], mode_i[cur_q.ctx]);
          rq_q.row[l]  <= swizzle_row(lane_chunk[l]);
        end
      end
    end
  end

  always_comb begin
    tmem_rd_req_o = rq_q;
    tmem_rd_req_o.en = rq_valid_q ? rq_q.en : '0;
  end

  ywm_tdma_fifo #(
      .Depth (InFlight),
      .data_t(beat_info_t)
  ) u_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rq_load),
      .data_i (info_in),
      .pop_i  (info_pop),
      .data_o (info_head),
      .next_o (info_next_unused),
      .empty_o(info_empty),
      .full_o (info_full),
      .two_o  (info_two_unused),
      .count_o(info_count_unused)
  );

  // LANE DATA
  logic [DmaLanes-1:0] lane_empty, lane_pop, lane_full, lane_two_unused;
  logic [DmaLanes-1:0][ChunkWidth-1:0] lane_data, lane_next_unused;
  logic [DmaLanes-1:0][$clog2(InFlight+1)-1:0] lane_count_unused;

  for (genvar l = 0; l < DmaLanes; l++) begin : g_lane
    ywm_tdma_fifo #(
        .Depth (InFlight),
        .data_t(logic [ChunkWidth-1:0])
    ) u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (tmem_rd_rsp_i.valid[l]),
        .data_i (tmem_rd_rsp_i.data[l]),
        .pop_i  (lane_pop[l]),
        .data_o (lane_data[l]),
        .next_o (lane_next_unused[l]),
        .empty_o(lane_empty[l]),
        .full_o (lane_full[l]),
        .two_o  (lane_two_unused[l]),
        .count_o(lane_count_unused[l])
    );
  end

  // BEAT ASSEMBLY
  logic [DmaLanes-1:0] lanes_needed;
  assign lanes_needed = info_head.wide ? (4'b1111 << info_head.lane) : 4'b0001;
  assign beat_valid_o = !info_empty && ((lanes_needed & lane_empty) == '0);
  assign info_pop = beat_valid_o && beat_ready_i;
  assign lane_pop = info_pop ? lanes_needed : '0;

  always_comb begin
    beat_o = '0;
    if (info_head.wide) begin
      for (int l = 0; l < DmaLanes; l++) begin
        if (lanes_needed[l]) begin
          beat_o.data[l*ChunkWidth+:ChunkWidth] = lane_data[l];
          beat_o.strb[l*ChunkBytes+:ChunkBytes] = '1;
        end
      end
    end else begin
      beat_o.data[info_head.lane*ChunkWidth+:ChunkWidth] = lane_data[0];
      beat_o.strb[info_head.lane*ChunkBytes+:ChunkBytes] = '1;
    end
  end

  assign busy_o = cur_valid_q || rq_valid_q || !info_empty;

  // CHECKS
  for (genvar l = 0; l < DmaLanes; l++) begin : g_lane_hold
    `YWM_ASSERT(lane_held,
                (tmem_rd_req_o.en[l] && !tmem_rd_rdy_i[l]) |=> tmem_rd_req_o.en[l] && $stable(
                    tmem_rd_req_o.bank[l]
                ) && $stable(
                    tmem_rd_req_o.row[l]
                ))
  end
  `YWM_ASSERT(response_expected, (tmem_rd_rsp_i.valid & lane_full) == '0)
  `YWM_ASSERT(no_response_when_idle, info_empty |-> (tmem_rd_rsp_i.valid == '0))

endmodule
