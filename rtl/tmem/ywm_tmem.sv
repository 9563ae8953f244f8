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
    output logic         [DmaLanes-1:0] dma_wr_gnt_o,

    // DMA READ PORT
    input  tmem_rd_req_t                dma_rd_req_i,
    output logic         [DmaLanes-1:0] dma_rd_gnt_o,
    output tmem_rd_rsp_t                dma_rd_rsp_o,

    // EPILOGUE READ PORT
    input  tmem_rd_req_t                epi_rd_req_i,
    output logic         [DmaLanes-1:0] epi_rd_gnt_o,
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

  `YWM_STATIC_ASSERT(tmem_read_latency_two, TmemReadLatency == 2)

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [BankRowWidth-1:0] row_t;

  // LANE VIEW
  logic  [NumLanes-1:0] lane_en;
  bank_t [NumLanes-1:0] lane_bank;
  row_t  [NumLanes-1:0] lane_row;

  always_comb begin
    for (int unsigned l = 0; l < DmaLanes; l++) begin
      lane_en[PortDmaWrite*DmaLanes+l] = dma_wr_req_i.en[l];
      lane_bank[PortDmaWrite*DmaLanes+l] = dma_wr_req_i.bank[l];
      lane_row[PortDmaWrite*DmaLanes+l] = dma_wr_req_i.row[l];
      lane_en[PortDmaRead*DmaLanes+l] = dma_rd_req_i.en[l];
      lane_bank[PortDmaRead*DmaLanes+l] = dma_rd_req_i.bank[l];
      lane_row[PortDmaRead*DmaLanes+l] = dma_rd_req_i.row[l];
      lane_en[PortEpiRead*DmaLanes+l] = epi_rd_req_i.en[l];
      lane_bank[PortEpiRead*DmaLanes+l] = epi_rd_req_i.bank[l];
      lane_row[PortEpiRead*DmaLanes+l] = epi_rd_req_i.row[l];
    end
  end

  // AGE COUNTERS
  logic [NumLanes-1:0][AgeWidth-1:0] age_q, age_d;
  logic [NumLanes-1:0] lane_gnt;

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
  // A held lane keeps its bank, so the mask can be formed from this cycle's
  // banks. It is cleared after a denial, which bounds the operand stall to two
  // cycles, and reset to all ones, which keeps the port closed in reset and in
  // the cycle after it.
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

  assign dma_wr_gnt_o = lane_gnt[PortDmaWrite*DmaLanes+:DmaLanes];
  assign dma_rd_gnt_o = lane_gnt[PortDmaRead*DmaLanes+:DmaLanes];
  assign epi_rd_gnt_o = lane_gnt[PortEpiRead*DmaLanes+:DmaLanes];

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
        if (dma_wr_gnt_o[l] && dma_wr_req_i.bank[l] == bank_t'(b)) begin
          bank_we[b] = 1'b1;
          bank_wdata[b] = bank_wdata[b] | dma_wr_req_i.data[l];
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
      dma_rd_valid_s1_q <= dma_rd_gnt_o;
      dma_rd_valid_s2_q <= dma_rd_valid_s1_q;
      epi_rd_valid_s1_q <= epi_rd_gnt_o;
      epi_rd_valid_s2_q <= epi_rd_valid_s1_q;
    end
  end

  // Bank numbers and the read enables only qualify data, so they carry no reset.
  always_ff @(posedge clk_i) begin
    op_read_q <= op_take;
    dma_rd_bank_s1_q <= dma_rd_req_i.bank;
    epi_rd_bank_s1_q <= epi_rd_req_i.bank;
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

  logic [NumLanePorts-1:0] port_distinct;
  logic [NumLanes-1:0] lane_clean;
  logic [NumLanes-1:0] lane_late;  // denied with the bound's condition held so far
  logic [NumLanes-1:0] lane_clean_q;
  logic [NumLanes-1:0][WaitWidth-1:0] lane_wait_q;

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
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wait_q  <= '0;
      lane_clean_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumLanes; i++) begin
        if (!lane_en[i] || lane_gnt[i]) begin
          lane_wait_q[i]  <= '0;
          lane_clean_q[i] <= 1'b0;
        end else begin
          lane_wait_q[i]  <= (&lane_wait_q[i]) ? lane_wait_q[i] : lane_wait_q[i] + 1'b1;
          lane_clean_q[i] <= lane_clean[i];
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
  `YWM_ASSERT(dma_wr_gnt_needs_en, (dma_wr_gnt_o & ~dma_wr_req_i.en) == '0)
  `YWM_ASSERT(dma_rd_gnt_needs_en, (dma_rd_gnt_o & ~dma_rd_req_i.en) == '0)
  `YWM_ASSERT(epi_rd_gnt_needs_en, (epi_rd_gnt_o & ~epi_rd_req_i.en) == '0)
  `YWM_ASSERT(op_stall_bound, (op_req_i.valid && !op_gnt) |=> (!op_req_i.valid || op_gnt))
  `YWM_ASSERT_KNOWN(op_valid_known, op_req_i.valid)
  `YWM_ASSERT_KNOWN(lane_en_known, lane_en)

  // Each check looks one cycle ahead, so the random state before reset never trips it.
  for (genvar i = 0; i < NumLanes; i++) begin : g_shared_checks
    `YWM_ASSERT(lane_stall_bound,
                (lane_en[i] && !lane_gnt[i] && lane_wait_q[i] == SharedBound - 2) |=>
                !(lane_en[i] && !lane_gnt[i]))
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
    `YWM_ASSERT_HANDSHAKE(dma_wr_lane, dma_wr_req_i.en[l], dma_wr_gnt_o[l], {
                          dma_wr_req_i.bank[l], dma_wr_req_i.row[l], dma_wr_req_i.data[l]})
    `YWM_ASSERT_HANDSHAKE(dma_rd_lane, dma_rd_req_i.en[l], dma_rd_gnt_o[l], {
                          dma_rd_req_i.bank[l], dma_rd_req_i.row[l]})
    `YWM_ASSERT_HANDSHAKE(epi_rd_lane, epi_rd_req_i.en[l], epi_rd_gnt_o[l], {
                          epi_rd_req_i.bank[l], epi_rd_req_i.row[l]})
  end

endmodule
