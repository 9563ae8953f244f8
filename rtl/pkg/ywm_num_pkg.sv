// Numeric formats and pipeline timing of the operand unpack and dot array.
package ywm_num_pkg;

  // STEP TIMING
  // Cycles from a step at the opc input to its C at the dot array and to its
  // result at the dot array output.
  localparam int unsigned OpcLatency = 1;
  localparam int unsigned CLatency = 2;
  localparam int unsigned StepLatency = 7;

endpackage
