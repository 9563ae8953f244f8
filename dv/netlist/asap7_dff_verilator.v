// Flip-flop cells of the ASAP7 library for Verilator runs of a netlist.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  // The platform's UDP flip-flop is updated with blocking assignments in the
  // code that Verilator 5.052 generates, so a flop can take the new value of
  // the one before it on the same edge. This model replaces it in those runs.
  always @(posedge CLK) Q <= D;

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  // Set wins over reset when both are low, as in the platform's UDP.
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end

endmodule
