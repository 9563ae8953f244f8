// Synthesized tile DMA started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_tdma_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  logic load_req_valid;
  load_req_t load_req;
  logic load_abort;
  logic store_req_valid;
  store_req_t store_req;
  logic store_abort;
  logic [DmaLanes-1:0] tmem_wr_rdy;
  logic [DmaLanes-1:0] tmem_wr_done;
  logic [DmaLanes-1:0] tmem_rd_rdy;
  tmem_rd_rsp_t tmem_rd_rsp;
  logic epi_req_ready;
  logic epi_beat_valid;
  epi_beat_t epi_beat;
  axi_rsp_t axi_rsp;

  // OUTPUTS
  logic load_req_ready;
  done_t load_done;
  logic store_req_ready;
  done_t store_done;
  tmem_wr_req_t tmem_wr_req;
  tmem_rd_req_t tmem_rd_req;
  logic epi_req_valid;
  epi_req_t epi_req;
  logic epi_beat_ready;
  axi_req_t axi_req;

  ywm_tdma dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .load_req_valid_i (load_req_valid),
      .load_req_ready_o (load_req_ready),
      .load_req_i       (load_req),
      .load_done_o      (load_done),
      .load_abort_i     (load_abort),
      .store_req_valid_i(store_req_valid),
      .store_req_ready_o(store_req_ready),
      .store_req_i      (store_req),
      .store_done_o     (store_done),
      .store_abort_i    (store_abort),
      .tmem_wr_req_o    (tmem_wr_req),
      .tmem_wr_rdy_i    (tmem_wr_rdy),
      .tmem_wr_done_i   (tmem_wr_done),
      .tmem_rd_req_o    (tmem_rd_req),
      .tmem_rd_rdy_i    (tmem_rd_rdy),
      .tmem_rd_rsp_i    (tmem_rd_rsp),
      .epi_req_valid_o  (epi_req_valid),
      .epi_req_ready_i  (epi_req_ready),
      .epi_req_o        (epi_req),
      .epi_beat_valid_i (epi_beat_valid),
      .epi_beat_ready_o (epi_beat_ready),
      .epi_beat_i       (epi_beat),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp)
  );

  always #(HalfPeriod) clk = !clk;

  // CONTROL OUTPUTS
  typedef struct packed {
    logic load_req_ready;
    logic load_done;
    logic store_req_ready;
    logic store_done;
    logic [DmaLanes-1:0] tmem_wr_en;
    logic [DmaLanes-1:0] tmem_rd_en;
    logic epi_req_valid;
    logic epi_beat_ready;
    logic aw_valid;
    logic w_valid;
    logic b_ready;
    logic ar_valid;
    logic r_ready;
  } control_t;

  control_t control;

  always_comb begin
    control.load_req_ready = load_req_ready;
    control.load_done = load_done.valid;
    control.store_req_ready = store_req_ready;
    control.store_done = store_done.valid;
    control.tmem_wr_en = tmem_wr_req.en;
    control.tmem_rd_en = tmem_rd_req.en;
    control.epi_req_valid = epi_req_valid;
    control.epi_beat_ready = epi_beat_ready;
    control.aw_valid = axi_req.aw_valid;
    control.w_valid = axi_req.w_valid;
    control.b_ready = axi_req.b_ready;
    control.ar_valid = axi_req.ar_valid;
    control.r_ready = axi_req.r_ready;
  end

  int failures = 0;

  task automatic expect_known(string name, logic [DmaLanes-1:0] value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic check(string when);
    expect_known("load_req_ready_o", control.load_req_ready, when);
    expect_known("load_done_o.valid", control.load_done, when);
    expect_known("store_req_ready_o", control.store_req_ready, when);
    expect_known("store_done_o.valid", control.store_done, when);
    expect_known("tmem_wr_req_o.en", control.tmem_wr_en, when);
    expect_known("tmem_rd_req_o.en", control.tmem_rd_en, when);
    expect_known("epi_req_valid_o", control.epi_req_valid, when);
    expect_known("epi_beat_ready_o", control.epi_beat_ready, when);
    expect_known("axi_req_o.aw_valid", control.aw_valid, when);
    expect_known("axi_req_o.w_valid", control.w_valid, when);
    expect_known("axi_req_o.b_ready", control.b_ready, when);
    expect_known("axi_req_o.ar_valid", control.ar_valid, when);
    expect_known("axi_req_o.r_ready", control.r_ready, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    load_req_valid = 1'bx;
    load_req = 'x;
    load_abort = 1'bx;
    store_req_valid = 1'bx;
    store_req = 'x;
    store_abort = 1'bx;
    tmem_wr_rdy = 'x;
    tmem_wr_done = 'x;
    tmem_rd_rdy = 'x;
    tmem_rd_rsp = 'x;
    epi_req_ready = 1'bx;
    epi_beat_valid = 1'bx;
    epi_beat = 'x;
    axi_rsp = 'x;
    repeat (2) @(negedge clk);
    if (!$isunknown(control)) begin
      $display("netlist-xcheck: every tdma control output is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    load_req_valid = 1'b0;
    load_req = '0;
    load_abort = 1'b0;
    store_req_valid = 1'b0;
    store_req = '0;
    store_abort = 1'b0;
    tmem_wr_rdy = '0;
    tmem_wr_done = '0;
    tmem_rd_rdy = '0;
    tmem_rd_rsp = '0;
    epi_req_ready = 1'b0;
    epi_beat_valid = 1'b0;
    epi_beat = '0;
    axi_rsp = '0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_tdma FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_tdma pass");
    $finish;
  end

endmodule
