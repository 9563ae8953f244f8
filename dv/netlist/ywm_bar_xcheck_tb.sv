// Synthesized barrier unit started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_bar_xcheck_tb;
  import ywm_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  bar_init_t init;
  bar_arrive_t [NumQueues-1:0] arrive;
  err_e [NumQueues-1:0] arrive_err;
  logic [NumBarriers-1:0] phase;
  logic [BarWidth-1:0] select;
  bar_status_t status;

  ywm_bar dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init),
      .arrive_i    (arrive),
      .arrive_err_o(arrive_err),
      .phase_o     (phase),
      .select_i    (select),
      .status_o    (status)
  );

  always #(HalfPeriod) clk = !clk;

  int failures = 0;

  task automatic check(string when);
    if ($isunknown(arrive_err)) begin
      $display("netlist-xcheck: arrive_err_o is %b %s", arrive_err, when);
      failures++;
    end
    if ($isunknown(phase)) begin
      $display("netlist-xcheck: phase_o is %b %s", phase, when);
      failures++;
    end
    if ($isunknown(status)) begin
      $display("netlist-xcheck: status_o is %b %s", status, when);
      failures++;
    end
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    init = 'x;
    arrive = 'x;
    select = 'x;
    repeat (2) @(negedge clk);
    if (!$isunknown(status)) begin
      $display("netlist-xcheck: status_o is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    init = '0;
    arrive = '0;
    select = '0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_bar FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_bar pass");
    $finish;
  end

endmodule
