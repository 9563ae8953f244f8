// Synthesized tile memory started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_tmem_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  tmem_op_req_t op_req;
  tmem_wr_req_t dma_wr_req;
  tmem_rd_req_t dma_rd_req;
  tmem_rd_req_t epi_rd_req;

  // OUTPUTS
  logic [TmemBanks-1:0] op_reserved;
  tmem_op_rsp_t op_rsp;
  logic [DmaLanes-1:0] dma_wr_rdy;
  logic [DmaLanes-1:0] dma_wr_done;
  logic [DmaLanes-1:0] dma_rd_rdy;
  tmem_rd_rsp_t dma_rd_rsp;
  logic [DmaLanes-1:0] epi_rd_rdy;
  tmem_rd_rsp_t epi_rd_rsp;

  ywm_tmem dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .op_req_i     (op_req),
      .op_reserved_o(op_reserved),
      .op_rsp_o     (op_rsp),
      .dma_wr_req_i (dma_wr_req),
      .dma_wr_rdy_o (dma_wr_rdy),
      .dma_wr_done_o(dma_wr_done),
      .dma_rd_req_i (dma_rd_req),
      .dma_rd_rdy_o (dma_rd_rdy),
      .dma_rd_rsp_o (dma_rd_rsp),
      .epi_rd_req_i (epi_rd_req),
      .epi_rd_rdy_o (epi_rd_rdy),
      .epi_rd_rsp_o (epi_rd_rsp)
  );

  always #(HalfPeriod) clk = !clk;

  // CONTROL OUTPUTS
  // Read data is left out, because reset does not clear the banks.
  typedef struct packed {
    logic [TmemBanks-1:0] op_reserved;
    logic op_rsp_valid;
    logic [DmaLanes-1:0] dma_wr_rdy;
    logic [DmaLanes-1:0] dma_wr_done;
    logic [DmaLanes-1:0] dma_rd_rdy;
    logic [DmaLanes-1:0] dma_rd_valid;
    logic [DmaLanes-1:0] epi_rd_rdy;
    logic [DmaLanes-1:0] epi_rd_valid;
  } control_t;

  control_t control;

  always_comb begin
    control.op_reserved = op_reserved;
    control.op_rsp_valid = op_rsp.valid;
    control.dma_wr_rdy = dma_wr_rdy;
    control.dma_wr_done = dma_wr_done;
    control.dma_rd_rdy = dma_rd_rdy;
    control.dma_rd_valid = dma_rd_rsp.valid;
    control.epi_rd_rdy = epi_rd_rdy;
    control.epi_rd_valid = epi_rd_rsp.valid;
  end

  int failures = 0;

  task automatic expect_known(string name, logic [TmemBanks-1:0] value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic check(string when);
    expect_known("op_reserved_o", control.op_reserved, when);
    expect_known("op_rsp_o.valid", control.op_rsp_valid, when);
    expect_known("dma_wr_rdy_o", control.dma_wr_rdy, when);
    expect_known("dma_wr_done_o", control.dma_wr_done, when);
    expect_known("dma_rd_rdy_o", control.dma_rd_rdy, when);
    expect_known("dma_rd_rsp_o.valid", control.dma_rd_valid, when);
    expect_known("epi_rd_rdy_o", control.epi_rd_rdy, when);
    expect_known("epi_rd_rsp_o.valid", control.epi_rd_valid, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    op_req = 'x;
    dma_wr_req = 'x;
    dma_rd_req = 'x;
    epi_rd_req = 'x;
    repeat (2) @(negedge clk);
    if (!$isunknown(control)) begin
      $display("netlist-xcheck: every tmem control output is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    op_req = '0;
    dma_wr_req = '0;
    dma_rd_req = '0;
    epi_rd_req = '0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_tmem FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_tmem pass");
    $finish;
  end

endmodule
