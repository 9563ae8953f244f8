// Accumulator memory holding two tiles of 32-bit words in row-skewed 1R1W register-file banks.
module ywm_acc
  import ywm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MMA BLOCK PORTS
    input  acc_blk_req_t mma_rd_req_i,
    output logic         mma_rd_ready_o,
    output acc_blk_rsp_t mma_rd_rsp_o,
    input  acc_blk_wr_t  mma_wr_i,

    // EPILOGUE SEGMENT PORT
    input  acc_seg_req_t epi_rd_req_i,
    output logic         epi_rd_ready_o,
    output acc_seg_rsp_t epi_rd_rsp_o
);

  `include "ywm_assert.svh"

  // Two words share one 64-bit bank entry. A bank is named
  // {tile, pair[5], row[2:0] ^ pair[4:2], pair[1:0]} and the entry is
  // {row, pair[6]}, so an 8 x 8 block and a 32-word row segment each touch
  // distinct banks.
  localparam int unsigned PairWidth = 2 * AccWordWidth;
  localparam int unsigned NumBanks = 128;
  localparam int unsigned AccBankWidth = $clog2(NumBanks);
  localparam int unsigned BankWords = 128;
  localparam int unsigned EntryWidth = $clog2(BankWords);
  localparam int unsigned BlockPairs = BlockCols / 2;
  localparam int unsigned SegPairs = AccSegWords / 2;

  `YWM_STATIC_ASSERT(acc_read_latency_two, AccReadLatency == 2)
  `YWM_STATIC_ASSERT(
      acc_bank_count,
      NumBanks * BankWords * PairWidth == AccTiles * AccRows * AccCols * AccWordWidth)

  // ARBITRATION
  // An epilogue read that meets an MMA read of its tile is taken into a
  // one-entry buffer and read in the next cycle. Both readies are low in that
  // cycle, so they come from the buffer flop and never from a request. They
  // are also low in reset and in the first cycle after it, from a flop that
  // resets to 0.
  logic conflict;
  logic open_q;  // set from the second cycle after reset
  logic ready;
  logic epi_held_q;
  acc_seg_req_t epi_held_req_q;
  acc_seg_req_t epi_req;  // segment read of this cycle
  logic mma_read;
  logic epi_read;

  assign ready = open_q && !epi_held_q;
  assign mma_rd_ready_o = ready;
  assign epi_rd_ready_o = ready;
  assign conflict = ready && mma_rd_req_i.valid && epi_rd_req_i.valid
      && (mma_rd_req_i.tile == epi_rd_req_i.tile);
  assign mma_read = mma_rd_req_i.valid && ready;
  assign epi_req = epi_held_q ? epi_held_req_q : epi_rd_req_i;
  assign epi_read = epi_held_q || (epi_rd_req_i.valid && ready && !conflict);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      epi_held_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
      epi_held_q <= conflict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (conflict) begin
      epi_held_req_q <= epi_rd_req_i;
    end
  end

  // BANKS
  logic [NumBanks-1:0] bank_re;
  logic [NumBanks-1:0] bank_mma_hit;
  logic [NumBanks-1:0] bank_epi_hit;
  logic [NumBanks-1:0][EntryWidth-1:0] bank_raddr;
  logic [NumBanks-1:0][PairWidth-1:0] bank_rdata;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][EntryWidth-1:0] bank_waddr;
  logic [NumBanks-1:0][PairWidth-1:0] bank_wdata;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam logic [AccBankWidth-1:0] Index = AccBankWidth'(bank);
    localparam logic BankTile = Index[6];
    localparam logic BankHigh = Index[5];
    localparam logic [2:0] BankSkew = Index[4:2];
    localparam logic [1:0] BankPair = Index[1:0];

    logic [2:0] rd_row;
    logic [2:0] wr_row;

    // read port
    assign rd_row = BankSkew ^ mma_rd_req_i.col_block[2:0];
    assign bank_mma_hit[bank] = mma_read && (mma_rd_req_i.tile == BankTile)
        && (mma_rd_req_i.col_block[3] == BankHigh);
    assign bank_epi_hit[bank] = epi_read && (epi_req.tile == BankTile)
        && (epi_req.seg[1] == BankHigh)
        && (BankSkew[2] == (epi_req.row[2] ^ epi_req.seg[0]));
    assign bank_re[bank] = bank_mma_hit[bank] || bank_epi_hit[bank];
    assign bank_raddr[bank] = bank_mma_hit[bank]
        ? {mma_rd_req_i.row_block, rd_row, mma_rd_req_i.col_block[4]}
        : {epi_req.row, epi_req.seg[2]};

    // write port
    assign wr_row = BankSkew ^ mma_wr_i.col_block[2:0];
    assign bank_we[bank] = mma_wr_i.valid && (mma_wr_i.tile == BankTile)
        && (mma_wr_i.col_block[3] == BankHigh);
    assign bank_waddr[bank] = {mma_wr_i.row_block, wr_row, mma_wr_i.col_block[4]};
    assign bank_wdata[bank] = {
      mma_wr_i.data[32'(wr_row)*BlockCols+2*BankPair+1],
      mma_wr_i.data[32'(wr_row)*BlockCols+2*BankPair]
    };

    ywm_ram_1r1w #(
        .Words(BankWords),
        .Width(PairWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (bank_re[bank]),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank]),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank])
    );
  end

  // READ PIPELINE
  logic mma_read_q;
  logic mma_tile_q;
  logic [3:0] mma_col_block_q;
  logic epi_read_q;
  logic epi_tile_q;
  logic [2:0] epi_row_q;
  logic [1:0] epi_seg_q;
  logic mma_rsp_valid_q;
  logic epi_rsp_valid_q;
  logic [BlockWords-1:0][AccWordWidth-1:0] mma_rsp_data_d;
  logic [BlockWords-1:0][AccWordWidth-1:0] mma_rsp_data_q;
  logic [AccSegWords-1:0][AccWordWidth-1:0] epi_rsp_data_d;
  logic [AccSegWords-1:0][AccWordWidth-1:0] epi_rsp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mma_read_q <= 1'b0;
      epi_read_q <= 1'b0;
      mma_rsp_valid_q <= 1'b0;
      epi_rsp_valid_q <= 1'b0;
    end else begin
      mma_read_q <= mma_read;
      epi_read_q <= epi_read;
      mma_rsp_valid_q <= mma_read_q;
      epi_rsp_valid_q <= epi_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mma_read) begin
      mma_tile_q <= mma_rd_req_i.tile;
      mma_col_block_q <= mma_rd_req_i.col_block[3:0];
    end
    if (epi_read) begin
      epi_tile_q <= epi_req.tile;
      epi_row_q  <= epi_req.row[2:0];
      epi_seg_q  <= epi_req.seg[1:0];
    end
  end

  // block words in row-major order
  always_comb begin
    for (int unsigned row = 0; row < BlockRows; row++) begin
      for (int unsigned pair = 0; pair < BlockPairs; pair++) begin
        logic [AccBankWidth-1:0] bank;
        bank = {mma_tile_q, mma_col_block_q[3], 3'(row) ^ mma_col_block_q[2:0], 2'(pair)};
        mma_rsp_data_d[row*BlockCols+2*pair] = bank_rdata[bank][AccWordWidth-1:0];
        mma_rsp_data_d[row*BlockCols+2*pair+1] = bank_rdata[bank][PairWidth-1:AccWordWidth];
      end
    end
  end

  // segment words in column order
  always_comb begin
    for (int unsigned pair = 0; pair < SegPairs; pair++) begin
      logic [AccBankWidth-1:0] bank;
      logic [3:0] pair_index;
      pair_index = 4'(pair);
      bank = {
        epi_tile_q, epi_seg_q[1], epi_row_q[2:0] ^ {epi_seg_q[0], pair_index[3:2]}, pair_index[1:0]
      };
      epi_rsp_data_d[2*pair] = bank_rdata[bank][AccWordWidth-1:0];
      epi_rsp_data_d[2*pair+1] = bank_rdata[bank][PairWidth-1:AccWordWidth];
    end
  end

  always_ff @(posedge clk_i) begin
    if (mma_read_q) begin
      mma_rsp_data_q <= mma_rsp_data_d;
    end
    if (epi_read_q) begin
      epi_rsp_data_q <= epi_rsp_data_d;
    end
  end

  assign mma_rd_rsp_o.valid = mma_rsp_valid_q;
  assign mma_rd_rsp_o.data  = mma_rsp_data_q;
  assign epi_rd_rsp_o.valid = epi_rsp_valid_q;
  assign epi_rd_rsp_o.data  = epi_rsp_data_q;

  // CHECKS
  `YWM_ASSERT(read_banks_disjoint, (bank_mma_hit & bank_epi_hit) == '0)
  `YWM_ASSERT(block_read_32_banks, mma_read |-> $countones(bank_mma_hit) == BlockWords / 2)
  `YWM_ASSERT(segment_read_16_banks, epi_read |-> $countones(bank_epi_hit) == AccSegWords / 2)
  `YWM_ASSERT(block_write_32_banks, mma_wr_i.valid |-> $countones(bank_we) == BlockWords / 2)
  `YWM_ASSERT(read_tiles_differ, (mma_read && epi_read) |-> (mma_rd_req_i.tile != epi_req.tile))
  `YWM_ASSERT(held_one_cycle, epi_held_q |=> !epi_held_q)
  `YWM_ASSERT(held_after_meeting, epi_held_q |-> epi_req.valid)
  `YWM_ASSERT_KNOWN(mma_rd_valid_known, mma_rd_req_i.valid)
  `YWM_ASSERT_KNOWN(epi_rd_valid_known, epi_rd_req_i.valid)
  `YWM_ASSERT_KNOWN(mma_wr_valid_known, mma_wr_i.valid)
  `YWM_ASSERT_KNOWN(mma_rsp_valid_known, mma_rd_rsp_o.valid)
  `YWM_ASSERT_KNOWN(epi_rsp_valid_known, epi_rd_rsp_o.valid)

endmodule
