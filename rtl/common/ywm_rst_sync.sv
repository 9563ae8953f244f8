// Reset synchronizer with asynchronous assertion and synchronized release.
module ywm_rst_sync #(
    parameter int unsigned Stages = ywm_pkg::ResetSyncStages
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "ywm_assert.svh"

  `YWM_STATIC_ASSERT(rst_sync_two_stages, Stages >= 2)

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // Simulation alone gates the output with rst_ni. A simulator sees no falling
  // edge on an rst_ni that is low from time zero, so the flops keep their
  // random initial value until the first clock edge. The netlist takes the
  // last flop alone, so that every release is synchronized.
`ifdef SYNTHESIS
  assign rst_no = sync_q[Stages-1];
`else
  assign rst_no = rst_ni & sync_q[Stages-1];
`endif

  // CHECKS
  `YWM_ASSERT(release_in_order, rst_no |-> &sync_q)

endmodule
