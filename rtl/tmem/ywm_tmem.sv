// Tile memory of 64 single-port banks with per-bank arbitration of four ports.
module ywm_tmem
  import ywm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // OPERAND PORT
    input  tmem_op_req_t                 op_req_i,
    output logic         [TmemBanks-1:0] op_reserved_o,
    output tmem_op_rsp_t                 op_rsp_o,

    // DMA WRITE PORT
    input  tmem_wr_req_t                dma_wr_req_i,
    output logic         [DmaLanes-1:0] dma_wr_rdy_o,
    output logic         [DmaLanes-1:0] dma_wr_done_o, // chunk written to its bank

    // DMA READ PORT
    input  tmem_rd_req_t                dma_rd_req_i,
    output logic         [DmaLanes-1:0] dma_rd_rdy_o,
    output tmem_rd_rsp_t                dma_rd_rsp_o,

    // EPILOGUE READ PORT
    input  tmem_rd_req_t                epi_rd_req_i,
    output logic         [DmaLanes-1:0] epi_rd_rdy_o,
    output tmem_rd_rsp_t                epi_rd_rsp_o
);

  `include "ywm_assert.svh"

  // Lanes of the three 4-lane ports in fixed priority order.
  localparam int unsigned PortDmaWrite = 0;
  localparam int unsigned PortDmaRead = 1;
  localparam int unsigned PortEpiRead = 2;
  localparam int unsigned NumLanePorts = 3;
  localparam int unsigned NumLanes = NumLanePorts * DmaLanes;
  localparam int unsigned AgeWidth = 5;
  localparam logic [AgeWidth-1:0] AgeLimit = 5'd4;  // waits before a lane outranks operands
  localparam int unsigned LaneDepth = 2;

  `YWM_STATIC_ASSERT(tmem_read_latency_two, TmemReadLatency == 2)

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [BankRowWidth-1:0] row_t;
  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [$clog2(LaneDepth+1)-1:0] count_t;

  // PORT VIEW
  logic  [NumLanes-1:0] in_en;
  bank_t [NumLanes-1:0] in_bank;
  row_t  [NumLanes-1:0] in_row;

  always_comb begin
    for (int unsigned l = 0; l < DmaLanes; l++) begin
      in_en[PortDmaWrite*DmaLanes+l] = dma_wr_req_i.en[l];
      in_bank[PortDmaWrite*DmaLanes+l] = dma_wr_req_i.bank[l];
      in_row[PortDmaWrite*DmaLanes+l] = dma_wr_req_i.row[l];
      in_en[PortDmaRead*DmaLanes+l] = dma_rd_req_i.en[l];
      in_bank[PortDmaRead*DmaLanes+l] = dma_rd_req_i.bank[l];
      in_row[PortDmaRead*DmaLanes+l] = dma_rd_req_i.row[l];
      in_en[PortEpiRead*DmaLanes+l] = epi_rd_req_i.en[l];
      in_bank[PortEpiRead*DmaLanes+l] = epi_rd_req_i.bank[l];
      in_row[PortEpiRead*DmaLanes+l] = epi_rd_req_i.row[l];
    end
  end

  // LANE BUFFERS
  // Each lane accepts into a two-entry buffer whose ready is a register, so no
  // requester waits on the arbitration within a cycle. The head of the buffer, or
  // the accepted request when the buffer is empty, is the lane's request to the
  // banks, so a lane that meets no conflict reaches its bank in the cycle of
  // acceptance and keeps one request per cycle.
  logic   [NumLanes-1:0]                lane_ready_q;
  count_t [NumLanes-1:0]                lane_count_q;
  bank_t  [NumLanes-1:0][LaneDepth-1:0] buf_bank_q;
  row_t   [NumLanes-1:0][LaneDepth-1:0] buf_row_q;
  chunk_t [DmaLanes-1:0][LaneDepth-1:0] buf_data_q;
  logic   [NumLanes-1:0]                lane_push;
  logic   [NumLanes-1:0]                lane_en;
  bank_t  [NumLanes-1:0]                lane_bank;
  row_t   [NumLanes-1:0]                lane_row;
  chunk_t [DmaLanes-1:0]                lane_wdata;
  logic   [NumLanes-1:0]                lane_gnt;

  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      lane_push[i] = in_en[i] && lane_ready_q[i];
      lane_en[i]   = (lane_count_q[i] != '0) || lane_push[i];
      lane_bank[i] = (lane_count_q[i] != '0) ? buf_bank_q[i][0] : in_bank[i];
      lane_row[i]  = (lane_count_q[i] != '0) ? buf_row_q[i][0] : in_row[i];
    end
    for (int unsigned l = 0; l < DmaLanes; l++) begin
      lane_wdata[l] = (lane_count_q[PortDmaWrite*DmaLanes+l] != '0) ? buf_data_q[l][0]
                                                                    : dma_wr_req_i.data[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_count_q <= '0;
      lane_ready_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumLanes; i++) begin
        automatic count_t count_next;
        count_next = lane_count_q[i] + count_t'(lane_push[i]) - count_t'(lane_gnt[i]);
        lane_count_q[i] <= count_next;
        lane_ready_q[i] <= count_next != count_t'(LaneDepth);
      end
    end
  end

  // Entries are qualified by the count, so they carry no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      automatic logic [0:0] slot;
      slot = lane_count_q[i][0] ^ lane_gnt[i];
      if (lane_gnt[i] && lane_count_q[i] == count_t'(LaneDepth)) begin
        buf_bank_q[i][0] <= buf_bank_q[i][1];
        buf_row_q[i][0]  <= buf_row_q[i][1];
      end
      if (lane_push[i] && !(lane_gnt[i] && lane_count_q[i] == '0)) begin
        buf_bank_q[i][slot] <= in_bank[i];
        buf_row_q[i][slot]  <= in_row[i];
      end
    end
    for (int unsigned l = 0; l < DmaLanes; l++) begin
      automatic int unsigned i = PortDmaWrite * DmaLanes + l;
      automatic logic [0:0] slot;
      slot = lane_count_q[i][0] ^ lane_gnt[i];
      if (lane_gnt[i] && lane_count_q[i] == count_t'(LaneDepth)) begin
        buf_data_q[l][0] <= buf_data_q[l][1];
      end
      if (lane_push[i] && !(lane_gnt[i] && lane_count_q[i] == '0)) begin
        buf_data_q[l][slot] <= dma_wr_req_i.data[l];
      end
    end
  end

  assign dma_wr_rdy_o = lane_ready_q[PortDmaWrite*DmaLanes+:DmaLanes];
  assign dma_rd_rdy_o = lane_ready_q[PortDmaRead*DmaLanes+:DmaLanes];
  assign epi_rd_rdy_o = lane_ready_q[PortEpiRead*DmaLanes+:DmaLanes];

  // AGE COUNTERS
  logic [NumLanes-1:0][AgeWidth-1:0] age_q, age_d;

  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (!lane_en[i] || lane_gnt[i]) begin
        age_d[i] = '0;
      end else if (&age_q[i]) begin
        age_d[i] = age_q[i];
      end else begin
        age_d[i] = age_q[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_d;
    end
  end

  // OPERAND GRANT
  // A bank is reserved in the cycles in which a lane on it has aged, and the
  // operand request is granted when it names no reserved bank. The mask is a
  // flop set a cycle ahead, so the requester decides the grant from two flops.
  // A lane that is not granted keeps its head, and so its bank, so the mask can
  // be formed from this cycle's banks. It is cleared after a denial, which bounds
  // the operand stall to two cycles, and reset to all ones, which keeps the port
  // closed in reset and in the cycle after it.
  logic [TmemBanks-1:0] op_banks;
  logic [TmemBanks-1:0] op_take;
  logic                 op_gnt;
  logic                 op_denied;
  logic [TmemBanks-1:0] reserved_q;
  logic [TmemBanks-1:0] reserved_next;

  assign op_reserved_o = reserved_q;
  assign op_banks = op_req_i.valid ? op_req_i.bank_en : '0;
  assign op_denied = (op_banks & reserved_q) != '0;
  assign op_gnt = op_req_i.valid && !op_denied;
  assign op_take = op_gnt ? op_banks : '0;

  always_comb begin
    reserved_next = '0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (age_d[i] >= AgeLimit) begin
        reserved_next[lane_bank[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '1;
    end else begin
      reserved_q <= op_denied ? '0 : reserved_next;
    end
  end

  // LANE GRANTS
  // The lane that has waited longest wins a shared bank, ties in fixed order. A lane
  // that arrives later never overtakes a waiting one, which bounds every lane's stall
  // even when lanes of one port meet on a bank.
  always_comb begin
    for (int unsigned i = 0; i < NumLanes; i++) begin
      lane_gnt[i] = lane_en[i] && !op_take[lane_bank[i]];
      for (int unsigned j = 0; j < NumLanes; j++) begin
        if (j != i && lane_en[j] && lane_bank[j] == lane_bank[i] &&
            (age_q[j] > age_q[i] || (age_q[j] == age_q[i] && j < i))) begin
          lane_gnt[i] = 1'b0;
        end
      end
    end
  end

  // BANK ACCESS
  logic [TmemBanks-1:0] bank_req;
  logic [TmemBanks-1:0] bank_we;
  row_t [TmemBanks-1:0] bank_addr;
  logic [TmemBanks-1:0][ChunkWidth-1:0] bank_wdata;
  logic [TmemBanks-1:0][ChunkWidth-1:0] bank_rdata;

  // The winner of a bank is unique, so the address and data are merged by OR.
  always_comb begin
    for (int unsigned b = 0; b < TmemBanks; b++) begin
      bank_req[b] = op_take[b];
      bank_we[b] = 1'b0;
      bank_addr[b] = op_take[b] ? op_req_i.row[b] : '0;
      bank_wdata[b] = '0;
      for (int unsigned i = 0; i < NumLanes; i++) begin
        if (lane_gnt[i] && lane_bank[i] == bank_t'(b)) begin
          bank_req[b]  = 1'b1;
          bank_addr[b] = bank_addr[b] | lane_row[i];
        end
      end
      for (int unsigned l = 0; l < DmaLanes; l++) begin
        if (lane_gnt[PortDmaWrite*DmaLanes+l] &&
            lane_bank[PortDmaWrite*DmaLanes+l] == bank_t'(b)) begin
          bank_we[b] = 1'b1;
          bank_wdata[b] = bank_wdata[b] | lane_wdata[l];
        end
      end
    end
  end

  for (genvar b = 0; b < TmemBanks; b++) begin : g_bank
    ywm_ram_1p #(
        .Words(TmemBankRows),
        .Width(ChunkWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // WRITE DONE
  logic [DmaLanes-1:0] wr_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_q <= '0;
    end else begin
      wr_done_q <= lane_gnt[PortDmaWrite*DmaLanes+:DmaLanes];
    end
  end

  assign dma_wr_done_o = wr_done_q;

  // READ PIPELINE
  // Each read lane picks its bank as the data leaves the RAM, so the lane
  // responses leave flops like the operand response.
  logic [TmemBanks-1:0] op_read_q;
  logic [TmemBanks-1:0][ChunkWidth-1:0] rdata_q;
  logic [1:0] op_valid_q;
  logic [DmaLanes-1:0] dma_rd_valid_s1_q, dma_rd_valid_s2_q;
  logic [DmaLanes-1:0] epi_rd_valid_s1_q, epi_rd_valid_s2_q;
  bank_t [DmaLanes-1:0] dma_rd_bank_s1_q;
  bank_t [DmaLanes-1:0] epi_rd_bank_s1_q;
  logic [DmaLanes-1:0][ChunkWidth-1:0] dma_rd_data_q;
  logic [DmaLanes-1:0][ChunkWidth-1:0] epi_rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= '0;
      dma_rd_valid_s1_q <= '0;
      dma_rd_valid_s2_q <= '0;
      epi_rd_valid_s1_q <= '0;
      epi_rd_valid_s2_q <= '0;
    end else begin
      op_valid_q <= {op_valid_q[0], op_gnt};
      dma_rd_valid_s1_q <= lane_gnt[PortDmaRead*DmaLanes+:DmaLanes];
      dma_rd_valid_s2_q <= dma_rd_valid_s1_q;
      epi_rd_valid_s1_q <= lane_gnt[PortEpiRead*DmaLanes+:DmaLanes];
      epi_rd_valid_s2_q <= epi_rd_valid_s1_q;
    end
  end

  // Bank numbers and the read enables only qualify data, so they carry no reset.
  always_ff @(posedge clk_i) begin
    op_read_q <= op_take;
    dma_rd_bank_s1_q <= lane_bank[PortDmaRead*DmaLanes+:DmaLanes];
    epi_rd_bank_s1_q <= lane_bank[PortEpiRead*DmaLanes+:DmaLanes];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < TmemBanks; b++) begin
      if (op_read_q[b]) begin
        rdata_q[b] <= bank_rdata[b];
      end
    end
    for (int unsigned l = 0; l < DmaLanes; l++) begin
      if (dma_rd_valid_s1_q[l]) begin
        dma_rd_data_q[l] <= bank_rdata[dma_rd_bank_s1_q[l]];
      end
      if (epi_rd_valid_s1_q[l]) begin
        epi_rd_data_q[l] <= bank_rdata[epi_rd_bank_s1_q[l]];
      end
    end
  end

  // RESPONSES
  assign op_rsp_o.valid = op_valid_q[1];
  assign op_rsp_o.data = rdata_q;
  assign dma_rd_rsp_o.valid = dma_rd_valid_s2_q;
  assign dma_rd_rsp_o.data = dma_rd_data_q;
  assign epi_rd_rsp_o.valid = epi_rd_valid_s2_q;
  assign epi_rd_rsp_o.data = epi_rd_data_q;

  // CHECKS
`ifdef YWM_ASSERTS_ON
  logic [TmemBanks-1:0] bank_multi_grant;
  logic [TmemBanks-1:0] aged_banks;

  always_comb begin
    aged_banks = '0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      if (lane_en[i] && age_q[i] >= AgeLimit) begin
        aged_banks[lane_bank[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < TmemBanks; b++) begin
      automatic int unsigned owners = op_take[b] ? 1 : 0;
      for (int unsigned i = 0; i < NumLanes; i++) begin
        if (lane_gnt[i] && lane_bank[i] == bank_t'(b)) begin
          owners++;
        end
      end
      bank_multi_grant[b] = (owners > 1);
    end
  end

  // STALL BOUNDS
  // The per-port bounds apply while every cycle of the wait keeps the lanes of
  // each port on distinct banks.
  localparam int unsigned WaitWidth = 5;
  localparam logic [WaitWidth-1:0] DmaWriteBound = 5'd8;
  localparam logic [WaitWidth-1:0] DmaReadBound = 5'd8;
  localparam logic [WaitWidth-1:0] EpiReadBound = 5'd9;
  localparam logic [WaitWidth-1:0] SharedBound = 5'd27;  // any traffic
  localparam logic [WaitWidth-1:0] FullBound = 5'd26;  // cycles a lane's ready is low

  logic [NumLanePorts-1:0] port_distinct;
  logic [NumLanes-1:0] lane_clean;
  logic [NumLanes-1:0] lane_late;  // denied with the bound's condition held so far
  logic [NumLanes-1:0] lane_clean_q;
  logic [NumLanes-1:0] lane_full;
  logic [NumLanes-1:0][WaitWidth-1:0] lane_wait_q;
  logic [NumLanes-1:0][WaitWidth-1:0] lane_full_q;  // consecutive cycles with a full buffer

  always_comb begin
    for (int unsigned p = 0; p < NumLanePorts; p++) begin
      port_distinct[p] = 1'b1;
      for (int unsigned i = 0; i < DmaLanes; i++) begin
        for (int unsigned j = i + 1; j < DmaLanes; j++) begin
          if (lane_en[p*DmaLanes+i] && lane_en[p*DmaLanes+j] &&
              lane_bank[p*DmaLanes+i] == lane_bank[p*DmaLanes+j]) begin
            port_distinct[p] = 1'b0;
          end
        end
      end
    end
    for (int unsigned i = 0; i < NumLanes; i++) begin
      lane_clean[i] = (lane_wait_q[i] == '0 || lane_clean_q[i]) && (&port_distinct);
      lane_late[i]  = lane_en[i] && !lane_gnt[i] && lane_clean[i];
      lane_full[i]  = lane_count_q[i] == count_t'(LaneDepth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wait_q  <= '0;
      lane_clean_q <= '0;
      lane_full_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NumLanes; i++) begin
        if (!lane_en[i] || lane_gnt[i]) begin
          lane_wait_q[i]  <= '0;
          lane_clean_q[i] <= 1'b0;
        end else begin
          lane_wait_q[i]  <= (&lane_wait_q[i]) ? lane_wait_q[i] : lane_wait_q[i] + 1'b1;
          lane_clean_q[i] <= lane_clean[i];
        end
        if (!lane_full[i]) begin
          lane_full_q[i] <= '0;
        end else if (!(&lane_full_q[i])) begin
          lane_full_q[i] <= lane_full_q[i] + 1'b1;
        end
      end
    end
  end
`endif

  `YWM_ASSERT(one_winner_per_bank, bank_multi_grant == '0)
  `YWM_ASSERT(op_all_or_nothing, op_gnt |-> (op_req_i.bank_en & ~op_take) == '0)
  `YWM_ASSERT(op_open_after_denial, op_denied |=> reserved_q == '0)
  `YWM_ASSERT(reserved_banks_aged, !op_denied |=> (reserved_q == aged_banks || reserved_q == '1))
  `YWM_ASSERT(op_read_returns, op_gnt |-> ##2 op_rsp_o.valid)
  `YWM_ASSERT(op_read_once, !op_gnt |-> ##2 !op_rsp_o.valid)
  `YWM_ASSERT(op_stall_bound, (op_req_i.valid && !op_gnt) |=> (!op_req_i.valid || op_gnt))
  `YWM_ASSERT_KNOWN(op_valid_known, op_req_i.valid)
  `YWM_ASSERT_KNOWN(lane_en_known, in_en)

  // Each check looks one cycle ahead, so the random state before reset never trips it.
  for (genvar i = 0; i < NumLanes; i++) begin : g_shared_checks
    `YWM_ASSERT(lane_stall_bound,
                (lane_en[i] && !lane_gnt[i] && lane_wait_q[i] == SharedBound - 2) |=>
                !(lane_en[i] && !lane_gnt[i]))
    `YWM_ASSERT(lane_ready_bound,
                (lane_full[i] && lane_full_q[i] == FullBound - 1) |=> !lane_full[i])
    `YWM_ASSERT(
        lane_count_max,
        (lane_count_q[i] <= count_t'(LaneDepth)) |=> (lane_count_q[i] <= count_t'(LaneDepth)))
  end

  for (genvar l = 0; l < DmaLanes; l++) begin : g_lane_checks
    `YWM_ASSERT(dma_wr_stall_bound,
                (lane_late[PortDmaWrite*DmaLanes+l] &&
                 lane_wait_q[PortDmaWrite*DmaLanes+l] == DmaWriteBound - 2) |=>
                !lane_late[PortDmaWrite*DmaLanes+l])
    `YWM_ASSERT(dma_rd_stall_bound,
                (lane_late[PortDmaRead*DmaLanes+l] &&
                 lane_wait_q[PortDmaRead*DmaLanes+l] == DmaReadBound - 2) |=>
                !lane_late[PortDmaRead*DmaLanes+l])
    `YWM_ASSERT(epi_rd_stall_bound,
                (lane_late[PortEpiRead*DmaLanes+l] &&
                 lane_wait_q[PortEpiRead*DmaLanes+l] == EpiReadBound - 2) |=>
                !lane_late[PortEpiRead*DmaLanes+l])
    `YWM_ASSERT_HANDSHAKE(dma_wr_lane, dma_wr_req_i.en[l], dma_wr_rdy_o[l], {
                          dma_wr_req_i.bank[l], dma_wr_req_i.row[l], dma_wr_req_i.data[l]})
    `YWM_ASSERT_HANDSHAKE(dma_rd_lane, dma_rd_req_i.en[l], dma_rd_rdy_o[l], {
                          dma_rd_req_i.bank[l], dma_rd_req_i.row[l]})
    `YWM_ASSERT_HANDSHAKE(epi_rd_lane, epi_rd_req_i.en[l], epi_rd_rdy_o[l], {
                          epi_rd_req_i.bank[l], epi_rd_req_i.row[l]})
  end

endmodule
