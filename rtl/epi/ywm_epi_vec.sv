// Scale and bias vector buffer, filled from tile memory before a tile is processed.
module ywm_epi_vec
  import ywm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                      start_i,
    input  logic                      scale_en_i,
    input  logic                      bias_en_i,
    input  logic [ChunkAddrWidth-1:0] scale_base_i,
    input  logic [ChunkAddrWidth-1:0] bias_base_i,
    input  logic [ ColBlockWidth-1:0] n_blocks_m1_i,
    output logic                      ready_o,

    // TILE MEMORY READ PORT
    output tmem_rd_req_t                tmem_rd_req_o,
    input  logic         [DmaLanes-1:0] tmem_rd_rdy_i,
    input  tmem_rd_rsp_t                tmem_rd_rsp_i,

    // GROUP READ
    input  logic [            2:0]       group_i,
    output logic [AccSegWords-1:0][31:0] scale_o,
    output logic [AccSegWords-1:0][31:0] bias_o
);

  `include "ywm_assert.svh"

  localparam int unsigned WordsPerChunk = ChunkBytes / 4;
  localparam int unsigned VecChunks = AccCols / WordsPerChunk;  // 64
  localparam int unsigned LaneSlots = VecChunks / DmaLanes;  // chunks per lane and vector
  localparam int unsigned SlotIdxWidth = $clog2(LaneSlots);
  localparam int unsigned GroupChunks = AccSegWords / WordsPerChunk;  // 8
  localparam int unsigned NumGroups = VecChunks / GroupChunks;

  // Lane l always fetches chunks 4m + l, so it writes only its own quarter of the buffer and
  // one request never names two chunks in the same bank.
  typedef struct packed {
    logic bias;
    logic [SlotIdxWidth-1:0] slot;  // m
  } tag_t;

  // ISSUE
  logic issuing_q, bias_next_q;
  logic [SlotIdxWidth-1:0] slot_q, last_slot_q;
  logic [1:0] last_lanes_q;  // lanes used by the last slot, minus one
  logic [DmaLanes-1:0] en_q, pending, lanes_next;
  logic [ChunkAddrWidth-1:0] bias_base_q;
  logic [DmaLanes-1:0][ChunkAddrWidth-1:0] lane_chunk_q;  // chunk of each lane in the current slot
  logic group_done, vector_done;
  logic [3:0] outstanding_q;  // accepted chunks not yet returned

  assign pending = en_q & ~tmem_rd_rdy_i;
  assign group_done = issuing_q && (pending == '0);
  assign vector_done = group_done && (slot_q == last_slot_q);

  // A vector holds N/4 chunks, so every slot but the last uses all four lanes.
  function automatic logic [DmaLanes-1:0] lanes_of(input logic last, input logic [1:0] used_m1);
    logic [DmaLanes-1:0] lanes;
    for (int l = 0; l < DmaLanes; l++) lanes[l] = !last || (l <= int'(used_m1));
    return lanes;
  endfunction

  assign lanes_next = lanes_of((slot_q + 1'b1) == last_slot_q, last_lanes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      bias_next_q <= 1'b0;
      slot_q <= '0;
      last_slot_q <= '0;
      last_lanes_q <= '0;
      en_q <= '0;
      bias_base_q <= '0;
      lane_chunk_q <= '0;
    end else if (start_i) begin
      logic [5:0] chunks_m1;
      logic [SlotIdxWidth-1:0] last_slot;
      chunks_m1 = {n_blocks_m1_i, 1'b1};
      last_slot = SlotIdxWidth'(chunks_m1 >> 2);
      issuing_q <= scale_en_i || bias_en_i;
      bias_next_q <= scale_en_i && bias_en_i;
      slot_q <= '0;
      last_slot_q <= last_slot;
      last_lanes_q <= chunks_m1[1:0];
      en_q <= (scale_en_i || bias_en_i) ? lanes_of(last_slot == '0, chunks_m1[1:0]) : '0;
      bias_base_q <= bias_base_i;
      for (int l = 0; l < DmaLanes; l++) begin
        lane_chunk_q[l] <= (scale_en_i ? scale_base_i : bias_base_i) + ChunkAddrWidth'(l);
      end
    end else if (vector_done && bias_next_q) begin
      bias_next_q <= 1'b0;
      slot_q <= '0;
      en_q <= lanes_of(last_slot_q == '0, last_lanes_q);
      for (int l = 0; l < DmaLanes; l++) begin
        lane_chunk_q[l] <= bias_base_q + ChunkAddrWidth'(l);
      end
    end else if (vector_done) begin
      issuing_q <= 1'b0;
      en_q <= '0;
    end else if (group_done) begin
      slot_q <= slot_q + 1'b1;
      en_q   <= lanes_next;
      for (int l = 0; l < DmaLanes; l++) begin
        lane_chunk_q[l] <= lane_chunk_q[l] + ChunkAddrWidth'(DmaLanes);
      end
    end else begin
      en_q <= pending;
    end
  end

  always_comb begin
    tmem_rd_req_o.en = en_q;
    for (int l = 0; l < DmaLanes; l++) begin
      tmem_rd_req_o.bank[l] = lane_chunk_q[l][BankWidth-1:0];
      tmem_rd_req_o.row[l]  = lane_chunk_q[l][ChunkAddrWidth-1:BankWidth];
    end
  end

  // RESPONSES
  // A lane returns its reads in order after a wait that tmem may stretch, so each
  // lane steps its own slot and pass on every response.
  tag_t [DmaLanes-1:0] rx_tag_q;
  logic [3:0] accepted, returned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_tag_q <= '0;
    end else if (start_i) begin
      for (int l = 0; l < DmaLanes; l++) rx_tag_q[l] <= '{bias: !scale_en_i, slot: '0};
    end else begin
      for (int l = 0; l < DmaLanes; l++) begin
        logic [SlotIdxWidth-1:0] lane_last;
        lane_last = (l <= int'(last_lanes_q)) ? last_slot_q : last_slot_q - 1'b1;
        if (tmem_rd_rsp_i.valid[l]) begin
          if (rx_tag_q[l].slot == lane_last) rx_tag_q[l] <= '{bias: 1'b1, slot: '0};
          else rx_tag_q[l].slot <= rx_tag_q[l].slot + 1'b1;
        end
      end
    end
  end

  always_comb begin
    accepted = '0;
    returned = '0;
    for (int l = 0; l < DmaLanes; l++) begin
      accepted = accepted + 4'(en_q[l] && tmem_rd_rdy_i[l]);
      returned = returned + 4'(tmem_rd_rsp_i.valid[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + accepted - returned;
  end

  assign ready_o = !issuing_q && (outstanding_q == '0);

  // BUFFER
  // Kept in flops rather than a RAM because every cycle reads a whole group of 32 words.
  logic [1:0][DmaLanes-1:0][LaneSlots-1:0][ChunkWidth-1:0] chunk_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < DmaLanes; l++) begin
      if (tmem_rd_rsp_i.valid[l]) begin
        chunk_q[rx_tag_q[l].bias][l][rx_tag_q[l].slot] <= tmem_rd_rsp_i.data[l];
      end
    end
  end

  // Group g is chunks 8g to 8g + 7, which are slots 2g and 2g + 1 of every lane.
  always_comb begin
    for (int c = 0; c < GroupChunks; c++) begin
      logic [SlotIdxWidth-1:0] slot;
      slot = SlotIdxWidth'({group_i, 1'b0}) + SlotIdxWidth'(c / DmaLanes);
      for (int w = 0; w < WordsPerChunk; w++) begin
        scale_o[c*WordsPerChunk+w] = chunk_q[0][c%DmaLanes][slot][32*w+:32];
        bias_o[c*WordsPerChunk+w]  = chunk_q[1][c%DmaLanes][slot][32*w+:32];
      end
    end
  end

  // CHECKS
  localparam logic [ChunkAddrWidth:0] TmemChunks = (ChunkAddrWidth + 1)'(TmemBytes / ChunkBytes);
  logic [ChunkAddrWidth:0] vec_chunks, scale_end, bias_end;

  assign vec_chunks = (ChunkAddrWidth + 1)'({n_blocks_m1_i, 1'b1}) + 1'b1;
  assign scale_end  = {1'b0, scale_base_i} + vec_chunks;
  assign bias_end   = {1'b0, bias_base_i} + vec_chunks;

  `YWM_STATIC_ASSERT(vec_groups_fit, NumGroups == 8)
  `YWM_ASSERT(vec_rsp_expected, (tmem_rd_rsp_i.valid != '0) |-> (outstanding_q != '0))
  `YWM_ASSERT(vec_start_when_idle, start_i |-> ready_o)
  `YWM_ASSERT(vec_scale_inside_tmem, (start_i && scale_en_i) |-> (scale_end <= TmemChunks))
  `YWM_ASSERT(vec_bias_inside_tmem, (start_i && bias_en_i) |-> (bias_end <= TmemChunks))
  for (genvar l = 0; l < DmaLanes; l++) begin : g_lane_checks
    `YWM_ASSERT_HANDSHAKE(vec_lane, en_q[l], tmem_rd_rdy_i[l], {
                          tmem_rd_req_o.bank[l], tmem_rd_req_o.row[l]})
  end

endmodule
