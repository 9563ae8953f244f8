// Synthesized command unit started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_cmd_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  logic cmd_valid;
  logic [CmdWidth-1:0] cmd_data;
  apb_req_t apb_req;
  logic load_req_ready;
  logic mma_req_ready;
  logic store_req_ready;
  done_t load_done;
  done_t mma_done;
  done_t store_done;
  err_e [NumQueues-1:0] bar_arrive_err;
  logic [NumBarriers-1:0] bar_phase;
  bar_status_t bar_status;

  // OUTPUTS
  logic cmd_ready;
  logic [NumQueues-1:0][FreeWidth-1:0] cmd_free;
  apb_rsp_t apb_rsp;
  logic load_req_valid;
  load_req_t load_req;
  logic mma_req_valid;
  mma_req_t mma_req;
  logic store_req_valid;
  store_req_t store_req;
  logic [NumQueues-1:0] abort;
  bar_init_t bar_init;
  bar_arrive_t [NumQueues-1:0] bar_arrive;
  logic [BarWidth-1:0] bar_select;
  logic irq;

  ywm_cmd dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_data_i       (cmd_data),
      .cmd_free_o       (cmd_free),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .load_req_valid_o (load_req_valid),
      .load_req_ready_i (load_req_ready),
      .load_req_o       (load_req),
      .load_done_i      (load_done),
      .mma_req_valid_o  (mma_req_valid),
      .mma_req_ready_i  (mma_req_ready),
      .mma_req_o        (mma_req),
      .mma_done_i       (mma_done),
      .store_req_valid_o(store_req_valid),
      .store_req_ready_i(store_req_ready),
      .store_req_o      (store_req),
      .store_done_i     (store_done),
      .abort_o          (abort),
      .bar_init_o       (bar_init),
      .bar_arrive_o     (bar_arrive),
      .bar_arrive_err_i (bar_arrive_err),
      .bar_phase_i      (bar_phase),
      .bar_select_o     (bar_select),
      .bar_status_i     (bar_status),
      .irq_o            (irq)
  );

  always #(HalfPeriod) clk = !clk;

  // CONTROL OUTPUTS
  logic [NumQueues-1:0] arrive_valid;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) arrive_valid[q] = bar_arrive[q].valid;
  end

  int failures = 0;

  task automatic expect_known(string name, logic [NumQueues*FreeWidth-1:0] value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic check(string when);
    expect_known("cmd_ready_o", cmd_ready, when);
    expect_known("cmd_free_o", cmd_free, when);
    expect_known("apb_rsp_o.pready", apb_rsp.pready, when);
    expect_known("apb_rsp_o.pslverr", apb_rsp.pslverr, when);
    expect_known("load_req_valid_o", load_req_valid, when);
    expect_known("mma_req_valid_o", mma_req_valid, when);
    expect_known("store_req_valid_o", store_req_valid, when);
    expect_known("abort_o", abort, when);
    expect_known("bar_init_o.valid", bar_init.valid, when);
    expect_known("bar_arrive_o valid bits", arrive_valid, when);
    expect_known("irq_o", irq, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    cmd_valid = 1'bx;
    cmd_data = 'x;
    apb_req = 'x;
    load_req_ready = 1'bx;
    mma_req_ready = 1'bx;
    store_req_ready = 1'bx;
    load_done = 'x;
    mma_done = 'x;
    store_done = 'x;
    bar_arrive_err = 'x;
    bar_phase = 'x;
    bar_status = 'x;
    repeat (2) @(negedge clk);
    if (!$isunknown(cmd_free)) begin
      $display("netlist-xcheck: cmd_free_o is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    cmd_valid = 1'b0;
    cmd_data = '0;
    apb_req = '0;
    load_req_ready = 1'b0;
    mma_req_ready = 1'b0;
    store_req_ready = 1'b0;
    load_done = '0;
    mma_done = '0;
    store_done = '0;
    bar_arrive_err = {NumQueues{ERR_NONE}};
    bar_phase = '0;
    bar_status = '0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_cmd FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_cmd pass");
    $finish;
  end

endmodule
