// Synthesized operand unpack started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_opc_xcheck_tb;
  import ywm_pkg::*;
  import ywm_num_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 8;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  step_t step;
  opc_out_t opc;

  ywm_opc dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .step_i(step),
      .opc_o (opc)
  );

  always #(HalfPeriod) clk = !clk;

  // CONTROL OUTPUTS
  // The error flag, like the operands and the tag, is a field of a valid step
  // and sits in a flop without reset, so only the valid is checked.
  logic control;

  assign control = opc.valid;

  int failures = 0;

  task automatic expect_known(string name, logic value, string when);
    if ($isunknown(value)) begin
      $display("netlist-xcheck: %s is %b %s", name, value, when);
      failures++;
    end
  endtask

  task automatic check(string when);
    expect_known("opc_o.valid", control, when);
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    step = 'x;
    repeat (2) @(negedge clk);
    if (!$isunknown(control)) begin
      $display("netlist-xcheck: opc_o.valid is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check("at the end of reset");

    step = '0;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_opc FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_opc pass");
    $finish;
  end

endmodule
