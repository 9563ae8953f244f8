// Behavioural tile memory with three 4-lane ports and random per-lane stalls.
module ywm_tdma_tb_tmem
  import ywm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        stall_en_i,
    input  tmem_wr_req_t                wr_req_i,
    output logic         [DmaLanes-1:0] wr_gnt_o,
    input  tmem_rd_req_t                rd_req_i,
    output logic         [DmaLanes-1:0] rd_gnt_o,
    output tmem_rd_rsp_t                rd_rsp_o,
    input  tmem_rd_req_t                epi_req_i,
    output logic         [DmaLanes-1:0] epi_gnt_o,
    output tmem_rd_rsp_t                epi_rsp_o
);

  logic [ChunkWidth-1:0] mem[TmemBanks*TmemBankRows];
  logic [31:0] lfsr_q;
  logic [3*DmaLanes-1:0] stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lfsr_q <= 32'hACE1_2345;
    else lfsr_q <= {lfsr_q[30:0], lfsr_q[31] ^ lfsr_q[21] ^ lfsr_q[1] ^ lfsr_q[0]};
  end

  // Each lane stalls in about a quarter of the cycles
  always_comb begin
    for (int l = 0; l < 3 * DmaLanes; l++) begin
      stall[l] = stall_en_i && lfsr_q[2*l] && lfsr_q[2*l+1];
    end
  end

  // GRANTS
  always_comb begin
    logic [TmemBanks-1:0] taken;
    taken = '0;
    for (int l = 0; l < DmaLanes; l++) begin
      wr_gnt_o[l] = wr_req_i.en[l] && !taken[wr_req_i.bank[l]] && !stall[l];
      if (wr_gnt_o[l]) taken[wr_req_i.bank[l]] = 1'b1;
    end
    for (int l = 0; l < DmaLanes; l++) begin
      rd_gnt_o[l] = rd_req_i.en[l] && !taken[rd_req_i.bank[l]] && !stall[DmaLanes+l];
      if (rd_gnt_o[l]) taken[rd_req_i.bank[l]] = 1'b1;
    end
    for (int l = 0; l < DmaLanes; l++) begin
      epi_gnt_o[l] = epi_req_i.en[l] && !taken[epi_req_i.bank[l]] && !stall[2*DmaLanes+l];
      if (epi_gnt_o[l]) taken[epi_req_i.bank[l]] = 1'b1;
    end
  end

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

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < DmaLanes; l++) begin
      if (wr_gnt_o[l]) mem[{wr_req_i.row[l], wr_req_i.bank[l]}] <= wr_req_i.data[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q  <= '0;
      rd_out_q   <= '0;
      epi_pipe_q <= '0;
      epi_out_q  <= '0;
    end else begin
      for (int l = 0; l < DmaLanes; l++) begin
        rd_pipe_q.valid[l]  <= rd_gnt_o[l];
        rd_pipe_q.data[l]   <= mem[{rd_req_i.row[l], rd_req_i.bank[l]}];
        epi_pipe_q.valid[l] <= epi_gnt_o[l];
        epi_pipe_q.data[l]  <= mem[{epi_req_i.row[l], epi_req_i.bank[l]}];
      end
      rd_out_q  <= rd_pipe_q;
      epi_out_q <= epi_pipe_q;
    end
  end

  assign rd_rsp_o  = rd_out_q;
  assign epi_rsp_o = epi_out_q;

endmodule
