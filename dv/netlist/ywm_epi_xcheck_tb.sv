// Synthesized epilogue started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_epi_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  logic req_valid;
  epi_req_t req;
  logic acc_rd_ready;
  acc_seg_rsp_t acc_rd_rsp;
  logic [DmaLanes-1:0] tmem_rd_rdy;
  tmem_rd_rsp_t tmem_rd_rsp;
  logic beat_ready;

  // OUTPUTS
  logic req_ready;
  acc_seg_req_t acc_rd_req;
  tmem_rd_req_t tmem_rd_req;
  logic beat_valid;
  epi_beat_t beat;

  ywm_epi dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .acc_rd_req_o  (acc_rd_req),
      .acc_rd_ready_i(acc_rd_ready),
      .acc_rd_rsp_i  (acc_rd_rsp),
      .tmem_rd_req_o (tmem_rd_req),
      .tmem_rd_rdy_i (tmem_rd_rdy),
      .tmem_rd_rsp_i (tmem_rd_rsp),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_o        (beat)
  );

  always #(HalfPeriod) clk = !clk;

  // CONTROL OUTPUTS
  typedef struct packed {
    logic req_ready;
    logic acc_rd_valid;
    logic [DmaLanes-1:0] tmem_rd_en;
    logic beat_valid;
  } control_t;

  control_t control;

  always_comb begin
    control.req_ready = req_ready;
    control.acc_rd_valid = acc_rd_req.valid;
    control.tmem_rd_en = tmem_rd_req.en;
    control.beat_valid = beat_valid;
  end

  int failures = 0;

  task automatic expect_known(string name, logic [DmaLanes-1:0] value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic check(string when);
    expect_known("req_ready_o", control.req_ready, when);
    expect_known("acc_rd_req_o.valid", control.acc_rd_valid, when);
    expect_known("tmem_rd_req_o.en", control.tmem_rd_en, when);
    expect_known("beat_valid_o", control.beat_valid, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    req_valid = 1'bx;
    req = 'x;
    acc_rd_ready = 1'bx;
    acc_rd_rsp = 'x;
    tmem_rd_rdy = 'x;
    tmem_rd_rsp = 'x;
    beat_ready = 1'bx;
    repeat (2) @(negedge clk);
    if (!$isunknown(control)) begin
      $display("netlist-xcheck: every epi control output is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    req_valid = 1'b0;
    req = '0;
    acc_rd_ready = 1'b0;
    acc_rd_rsp = '0;
    tmem_rd_rdy = '0;
    tmem_rd_rsp = '0;
    beat_ready = 1'b0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_epi FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_epi pass");
    $finish;
  end

endmodule
