// Behavioural tile memory with three 4-lane ports, lane buffers and random per-lane stalls.
module ywm_tdma_tb_tmem
  import ywm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        stall_en_i,
    input  logic                        hold_wr_i,   // keeps every accepted write out of the banks
    input  tmem_wr_req_t                wr_req_i,
    output logic         [DmaLanes-1:0] wr_rdy_o,
    output logic         [DmaLanes-1:0] wr_done_o,
    input  tmem_rd_req_t                rd_req_i,
    output logic         [DmaLanes-1:0] rd_rdy_o,
    output tmem_rd_rsp_t                rd_rsp_o,
    input  tmem_rd_req_t                epi_req_i,
    output logic         [DmaLanes-1:0] epi_rdy_o,
    output tmem_rd_rsp_t                epi_rsp_o
);

  localparam int unsigned NumLanes = 3 * DmaLanes;

  typedef struct packed {
    logic [BankWidth-1:0] bank;
    logic [BankRowWidth-1:0] row;
    logic [ChunkWidth-1:0] data;
  } entry_t;

  logic [ChunkWidth-1:0] mem[TmemBanks*TmemBankRows];
  logic [31:0] lfsr_q;
  logic [NumLanes-1:0] stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lfsr_q <= 32'hACE1_2345;
    else lfsr_q <= {lfsr_q[30:0], lfsr_q[31] ^ lfsr_q[21] ^ lfsr_q[1] ^ lfsr_q[0]};
  end

  // Each lane stalls in about a quarter of the cycles
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      stall[l] = (stall_en_i && lfsr_q[2*l] && lfsr_q[2*l+1]) || (hold_wr_i && l < DmaLanes);
    end
  end

  // LANE BUFFERS
  entry_t [NumLanes-1:0] in_entry;
  logic [NumLanes-1:0] in_en, push, ready_q, head_valid, gnt;
  entry_t [NumLanes-1:0][1:0] buf_q;
  logic [NumLanes-1:0][1:0] count_q;
  entry_t [NumLanes-1:0] head;

  always_comb begin
    for (int l = 0; l < DmaLanes; l++) begin
      in_en[l] = wr_req_i.en[l];
      in_entry[l] = '{bank: wr_req_i.bank[l], row: wr_req_i.row[l], data: wr_req_i.data[l]};
      in_en[DmaLanes+l] = rd_req_i.en[l];
      in_entry[DmaLanes+l] = '{bank: rd_req_i.bank[l], row: rd_req_i.row[l], data: '0};
      in_en[2*DmaLanes+l] = epi_req_i.en[l];
      in_entry[2*DmaLanes+l] = '{bank: epi_req_i.bank[l], row: epi_req_i.row[l], data: '0};
    end
    for (int l = 0; l < NumLanes; l++) begin
      push[l] = in_en[l] && ready_q[l];
      head_valid[l] = (count_q[l] != '0) || push[l];
      head[l] = (count_q[l] != '0) ? buf_q[l][0] : in_entry[l];
    end
  end

  // GRANTS
  always_comb begin
    logic [TmemBanks-1:0] taken;
    taken = '0;
    for (int l = 0; l < NumLanes; l++) begin
      gnt[l] = head_valid[l] && !taken[head[l].bank] && !stall[l];
      if (gnt[l]) taken[head[l].bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        logic [1:0] count_next;
        count_next = count_q[l] + 2'(push[l]) - 2'(gnt[l]);
        count_q[l] <= count_next;
        ready_q[l] <= count_next != 2'd2;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (gnt[l] && count_q[l] == 2'd2) buf_q[l][0] <= buf_q[l][1];
      if (push[l] && !(gnt[l] && count_q[l] == '0)) buf_q[l][count_q[l][0]^gnt[l]] <= in_entry[l];
    end
  end

  assign wr_rdy_o  = ready_q[0+:DmaLanes];
  assign rd_rdy_o  = ready_q[DmaLanes+:DmaLanes];
  assign epi_rdy_o = ready_q[2*DmaLanes+:DmaLanes];

  // Cycles in which two write lanes named one bank, read by the tests as a cover point
  logic [31:0] same_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_bank_q <= '0;
    end else begin
      for (int a = 0; a < DmaLanes; a++) begin
        for (int b = a + 1; b < DmaLanes; b++) begin
          if (wr_req_i.en[a] && wr_req_i.en[b] && (wr_req_i.bank[a] == wr_req_i.bank[b])) begin
            same_bank_q <= same_bank_q + 1'b1;
          end
        end
      end
    end
  end

  // ARRAY AND READ PIPELINE
  tmem_rd_rsp_t rd_pipe_q, rd_out_q, epi_pipe_q, epi_out_q;
  logic [DmaLanes-1:0] wr_done_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < DmaLanes; l++) begin
      if (gnt[l]) mem[{head[l].row, head[l].bank}] <= head[l].data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q  <= '0;
      rd_out_q   <= '0;
      epi_pipe_q <= '0;
      epi_out_q  <= '0;
      wr_done_q  <= '0;
    end else begin
      for (int l = 0; l < DmaLanes; l++) begin
        rd_pipe_q.valid[l]  <= gnt[DmaLanes+l];
        rd_pipe_q.data[l]   <= mem[{head[DmaLanes+l].row, head[DmaLanes+l].bank}];
        epi_pipe_q.valid[l] <= gnt[2*DmaLanes+l];
        epi_pipe_q.data[l]  <= mem[{head[2*DmaLanes+l].row, head[2*DmaLanes+l].bank}];
      end
      rd_out_q  <= rd_pipe_q;
      epi_out_q <= epi_pipe_q;
      wr_done_q <= gnt[0+:DmaLanes];
    end
  end

  assign rd_rsp_o  = rd_out_q;
  assign epi_rsp_o = epi_out_q;
  assign wr_done_o = wr_done_q;

endmodule
