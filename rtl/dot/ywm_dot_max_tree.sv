// Binary tree giving the largest signed value among the valid inputs.
module ywm_dot_max_tree #(
    parameter int unsigned Inputs = 32,
    parameter int unsigned Width  = 11
) (
    input  logic [Inputs-1:0]            valid_i,
    input  logic [Inputs-1:0][Width-1:0] value_i,
    output logic                         valid_o,
    output logic [ Width-1:0]            max_o
);

  `include "ywm_assert.svh"

  `YWM_STATIC_ASSERT(power_of_two_inputs, Inputs >= 2 && (Inputs & (Inputs - 1)) == 0)

  // Node n has children 2n+1 and 2n+2; the inputs are nodes Inputs-1 onwards.
  logic [2*Inputs-2:0] node_valid;
  logic [2*Inputs-2:0][Width-1:0] node_max;

  for (genvar i = 0; i < Inputs; i++) begin : g_leaf
    assign node_valid[Inputs-1+i] = valid_i[i];
    assign node_max[Inputs-1+i]   = value_i[i];
  end

  for (genvar n = 0; n < Inputs - 1; n++) begin : g_node
    logic take_right;
    assign take_right = node_valid[2*n+2] && (!node_valid[2*n+1] || ($signed(
        node_max[2*n+2]
    ) > $signed(
        node_max[2*n+1]
    )));
    assign node_valid[n] = node_valid[2*n+1] | node_valid[2*n+2];
    assign node_max[n] = take_right ? node_max[2*n+2] : node_max[2*n+1];
  end

  assign valid_o = node_valid[0];
  assign max_o   = node_max[0];

endmodule
