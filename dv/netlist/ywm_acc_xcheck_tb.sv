// Synthesized accumulator memory started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_acc_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  acc_blk_req_t mma_rd_req;
  acc_blk_wr_t mma_wr;
  acc_seg_req_t epi_rd_req;

  // OUTPUTS
  logic mma_rd_ready;
  acc_blk_rsp_t mma_rd_rsp;
  logic epi_rd_ready;
  acc_seg_rsp_t epi_rd_rsp;

  ywm_acc dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .mma_rd_req_i  (mma_rd_req),
      .mma_rd_ready_o(mma_rd_ready),
      .mma_rd_rsp_o  (mma_rd_rsp),
      .mma_wr_i      (mma_wr),
      .epi_rd_req_i  (epi_rd_req),
      .epi_rd_ready_o(epi_rd_ready),
      .epi_rd_rsp_o  (epi_rd_rsp)
  );

  always #(HalfPeriod) clk = !clk;

  // CONTROL OUTPUTS
  // Read data is left out, because reset does not clear the banks.
  typedef struct packed {
    logic mma_rd_ready;
    logic mma_rd_valid;
    logic epi_rd_ready;
    logic epi_rd_valid;
  } control_t;

  control_t control;

  always_comb begin
    control.mma_rd_ready = mma_rd_ready;
    control.mma_rd_valid = mma_rd_rsp.valid;
    control.epi_rd_ready = epi_rd_ready;
    control.epi_rd_valid = epi_rd_rsp.valid;
  end

  int failures = 0;

  task automatic expect_known(string name, logic value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic check(string when);
    expect_known("mma_rd_ready_o", control.mma_rd_ready, when);
    expect_known("mma_rd_rsp_o.valid", control.mma_rd_valid, when);
    expect_known("epi_rd_ready_o", control.epi_rd_ready, when);
    expect_known("epi_rd_rsp_o.valid", control.epi_rd_valid, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    mma_rd_req = 'x;
    mma_wr = 'x;
    epi_rd_req = 'x;
    repeat (2) @(negedge clk);
    if (!$isunknown(control)) begin
      $display("netlist-xcheck: every acc control output is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    mma_rd_req = '0;
    mma_wr = '0;
    epi_rd_req = '0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_acc FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_acc pass");
    $finish;
  end

endmodule
