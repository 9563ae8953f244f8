// Sequencer and accumulator memory joined as in the top, with the epilogue read port open.
module ywm_seq_acc_tb
  import ywm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MMA QUEUE
    input  logic     mma_req_valid_i,
    output logic     mma_req_ready_o,
    input  mma_req_t mma_req_i,
    output done_t    mma_done_o,
    input  logic     mma_abort_i,

    // TILE MEMORY OPERAND PORT
    output tmem_op_req_t op_req_o,
    input logic [TmemBanks-1:0] op_reserved_i,
    input tmem_op_rsp_t op_rsp_i,

    // ARRAY
    output step_t   step_o,
    output step_c_t step_c_o,
    input  step_d_t step_d_i,

    // EPILOGUE READ
    input  acc_seg_req_t epi_rd_req_i,
    output logic         epi_rd_ready_o,
    output acc_seg_rsp_t epi_rd_rsp_o,

    // OBSERVED
    output acc_blk_req_t acc_rd_req_o,
    output logic         acc_rd_ready_o,
    output acc_blk_wr_t  acc_wr_o
);

  `include "ywm_assert.svh"

acc_blk_rsp_t acc_rd_rsp;

  ywm_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mma_req_valid_i(mma_req_valid_i),
      .mma_req_ready_o(mma_req_ready_o),
      .mma_req_i      (mma_req_i),
      .mma_done_o     (mma_done_o),
      .mma_abort_i    (mma_abort_i),
      .op_req_o       (op_req_o),
      .op_reserved_i  (op_reserved_i),
      .op_rsp_i       (op_rsp_i),
      .step_o         (step_o),
      .step_c_o       (step_c_o),
      .step_d_i       (step_d_i),
      .acc_rd_req_o   (acc_rd_req_o),
      .acc_rd_ready_i (acc_rd_ready_o),
      .acc_rd_rsp_i   (acc_rd_rsp),
      .acc_wr_o       (acc_wr_o)
  );

  ywm_acc u_acc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mma_rd_req_i  (acc_rd_req_o),
      .mma_rd_ready_o(acc_rd_ready_o),
      .mma_rd_rsp_o  (acc_rd_rsp),
      .mma_wr_i      (acc_wr_o),
      .epi_rd_req_i  (epi_rd_req_i),
      .epi_rd_ready_o(epi_rd_ready_o),
      .epi_rd_rsp_o  (epi_rd_rsp_o)
  );

  `YWM_ASSERT(epi_rd_hs_hold, (epi_rd_req_i.valid && !epi_rd_ready_o) |=> epi_rd_req_i.valid)

endmodule
