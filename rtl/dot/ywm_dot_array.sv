// Array of fused dot units with the step's valid, tag and 2:4 error travelling beside the data.
module ywm_dot_array
  import ywm_pkg::*;
  import ywm_num_pkg::*;
#(
    parameter int unsigned Rows     = 8,
    parameter int unsigned Cols     = 8,
    parameter bit          EnSparse = 1'b1,
    parameter bit          EnFp4    = 1'b1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  opc_out_t opc_i,
    input  step_c_t  c_i,
    output step_d_t  d_o
);

  `include "ywm_assert.svh"

  `YWM_STATIC_ASSERT(rows_in_block, Rows >= 1 && Rows <= BlockRows)
  `YWM_STATIC_ASSERT(cols_in_block, Cols >= 1 && Cols <= BlockCols)

  // UNITS
  logic [BlockWords-1:0][AccWordWidth-1:0] unit_d;

  for (genvar r = 0; r < BlockRows; r++) begin : g_row
    for (genvar c = 0; c < BlockCols; c++) begin : g_col
      if (r < Rows && c < Cols) begin : g_unit
        ywm_dot_unit #(
            .EnSparse(EnSparse),
            .EnFp4   (EnFp4)
        ) u_unit (
            .clk_i    (clk_i),
            .rst_ni   (rst_ni),
            .mode_i   (opc_i.mode),
            .a_i      (opc_i.a[r]),
            .b_i      (opc_i.b[c]),
            .select_i (opc_i.select[r]),
            .a_scale_i(opc_i.a_scale[r]),
            .b_scale_i(opc_i.b_scale[c]),
            .c_i      (c_i.data[r*BlockCols+c]),
            .c_zero_i (c_i.zero),
            .d_o      (unit_d[r*BlockCols+c])
        );
      end else begin : g_absent
        assign unit_d[r*BlockCols+c] = '0;
      end
    end
  end

  // STEP CONTROL PIPELINE
  logic [DotStages-1:0] valid_q;
  logic [DotStages-1:0] err_q;
  logic [DotStages-1:0][RowBlockWidth-1:0] err_row_q;
  logic [DotStages-1:0][SparseGroupWidth-1:0] err_group_q;
  step_tag_t [DotStages-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DotStages-2:0], opc_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= {err_q[DotStages-2:0], opc_i.err};
    err_row_q <= {err_row_q[DotStages-2:0], opc_i.err_row};
    err_group_q <= {err_group_q[DotStages-2:0], opc_i.err_group};
    tag_q <= {tag_q[DotStages-2:0], opc_i.tag};
  end

  assign d_o.valid     = valid_q[DotStages-1];
  assign d_o.err       = err_q[DotStages-1];
  assign d_o.err_row   = err_row_q[DotStages-1];
  assign d_o.err_group = err_group_q[DotStages-1];
  assign d_o.tag       = tag_q[DotStages-1];
  assign d_o.data      = unit_d;

  // verilator lint_off UNUSEDSIGNAL
  // C words of absent units in a reduced array are not read.
  logic unused_c;
  assign unused_c = ^c_i;
  // verilator lint_on UNUSEDSIGNAL

  // ASSERTIONS
  `YWM_ASSERT_KNOWN(valid_known, d_o.valid)
  `YWM_ASSERT(c_meets_step, !valid_q[CLatency-OpcLatency-1] || c_i.valid)

endmodule
