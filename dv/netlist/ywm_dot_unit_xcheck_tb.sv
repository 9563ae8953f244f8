// Synthesized dot unit started from unknown state and taken through reset.
`timescale 1ns / 1ps

module ywm_dot_unit_xcheck_tb;
  import ywm_num_pkg::*;

  localparam realtime HalfPeriod = 1.5625ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned Latency = DotStages;
  localparam int unsigned CheckCycles = 16;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  // INPUTS
  prod_mode_e mode;
  unit_operand_t a;
  unit_choice_t b;
  unit_select_t select;
  operand_scale_t a_scale;
  operand_scale_t b_scale;
  logic [31:0] c;
  logic c_zero;

  // OUTPUTS
  logic [31:0] d;

  ywm_dot_unit dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mode_i   (mode),
      .a_i      (a),
      .b_i      (b),
      .select_i (select),
      .a_scale_i(a_scale),
      .b_scale_i(b_scale),
      .c_i      (c),
      .c_zero_i (c_zero),
      .d_o      (d)
  );

  always #(HalfPeriod) clk = !clk;

  int failures = 0;

  task automatic check(string when);
    if ($isunknown(d)) begin
      $display("netlist-xcheck: d_o is %b %s", d, when);
      failures++;
    end
  endtask

  initial begin
    // Inputs stay unknown through reset, so reset alone must clear the state.
    mode = prod_mode_e'('x);
    a = 'x;
    b = 'x;
    select = 'x;
    a_scale = 'x;
    b_scale = 'x;
    c = 'x;
    c_zero = 1'bx;
    repeat (2) @(negedge clk);
    if (!$isunknown(d)) begin
      $display("netlist-xcheck: d_o is known before reset, so the flops did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);

    // The unit has no control output and no flop with reset, and the array
    // qualifies d_o with its own valid pipeline. The check is therefore that
    // idle operands flush every unknown out of d_o within the unit latency.
    mode = PM_WIDE;
    a = '0;
    b = '0;
    select = '0;
    a_scale = '0;
    b_scale = '0;
    c = '0;
    c_zero = 1'b1;
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      if (cycle >= Latency) check($sformatf("%0d cycles after reset", cycle));
    end

    if (failures > 0) $fatal(1, "netlist-xcheck: ywm_dot_unit FAIL, %0d unknown outputs", failures);
    $display("netlist-xcheck: ywm_dot_unit pass");
    $finish;
  end

endmodule
