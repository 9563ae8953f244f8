// Operand unpack and dot array with the step structs flattened into plain ports.
module ywm_dot_tb
  import ywm_pkg::*;
#(
    parameter int unsigned Rows     = BlockRows,
    parameter int unsigned Cols     = BlockCols,
    parameter bit          EnSparse = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // STEP
    input logic                            step_valid_i,
    input logic [                     2:0] a_fmt_i,
    input logic [                     2:0] b_fmt_i,
    input logic                            sparse_i,
    input logic [  BlockRows*StepBits-1:0] a_i,
    input logic [  BlockRows*MetaBits-1:0] meta_i,
    input logic [ BlockRows*ScaleBits-1:0] scale_a_i,
    input logic [BlockCols*2*StepBits-1:0] b_i,
    input logic [ BlockCols*ScaleBits-1:0] scale_b_i,
    input logic [   $bits(step_tag_t)-1:0] tag_i,

    // ACCUMULATOR IN
    input logic                               c_valid_i,
    input logic                               c_zero_i,
    input logic [BlockWords*AccWordWidth-1:0] c_data_i,

    // IDLE NOISE
    input logic        noise_en_i,
    input logic [63:0] noise_i,

    // RESULT
    output logic                               d_valid_o,
    output logic                               d_err_o,
    output logic [          RowBlockWidth-1:0] d_err_row_o,
    output logic [       SparseGroupWidth-1:0] d_err_group_o,
    output logic [      $bits(step_tag_t)-1:0] d_tag_o,
    output logic [BlockWords*AccWordWidth-1:0] d_data_o,

    // TIMING CONSTANTS
    output logic [7:0] c_latency_o,
    output logic [7:0] step_latency_o,
    output logic [7:0] rows_o,
    output logic [7:0] cols_o,
    output logic       sparse_built_o
);

  step_t step;
  step_c_t step_c;
  step_d_t step_d;
  ywm_num_pkg::opc_out_t opc_out;
  ywm_num_pkg::opc_out_t noise;
  ywm_num_pkg::opc_out_t array_in;
  logic [Rows*Cols-1:0][AccWordWidth-1:0] array_c;
  logic [Rows*Cols-1:0][AccWordWidth-1:0] array_d;

  // STEP STRUCT
  assign step.valid   = step_valid_i;
  assign step.a_fmt   = fmt_e'(a_fmt_i);
  assign step.b_fmt   = fmt_e'(b_fmt_i);
  assign step.sparse  = sparse_i;
  assign step.a       = a_i;
  assign step.meta    = meta_i;
  assign step.scale_a = scale_a_i;
  assign step.b       = b_i;
  assign step.scale_b = scale_b_i;
  assign step.tag     = step_tag_t'(tag_i);

  assign step_c.valid = c_valid_i;
  assign step_c.zero  = c_zero_i;
  assign step_c.data  = c_data_i;

  // IDLE NOISE
  // With noise_en_i set, every array input but the step valid carries garbage in the
  // cycles without a step, so a port register that samples the wrong cycle gives a wrong
  // result. The selects are kept one-hot, the form in which opc gives them.
  localparam int unsigned NoiseWords = ($bits(ywm_num_pkg::opc_out_t) + 63) / 64;

  function automatic logic [63:0] scramble(logic [63:0] seed, int unsigned index);
    logic [63:0] value;
    value = seed + 64'(index) * 64'h9E37_79B9_7F4A_7C15;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  logic [NoiseWords*64-1:0] noise_bits;

  always_comb begin
    for (int unsigned word = 0; word < NoiseWords; word++) begin
      noise_bits[word*64+:64] = scramble(noise_i, word);
    end
    noise = ywm_num_pkg::opc_out_t'(noise_bits[$bits(ywm_num_pkg::opc_out_t)-1:0]);
    noise.valid = 1'b0;
    for (int unsigned r = 0; r < BlockRows; r++) begin
      for (int unsigned s = 0; s < ywm_num_pkg::SlotsPerUnit; s++) begin
        for (int unsigned k = 0; k < ywm_num_pkg::SlotSelects; k++) begin
          noise.select[r][s][k] = 4'b0001 << noise.select[r][s][k][1:0];
        end
      end
    end
  end

  assign array_in = (noise_en_i && !opc_out.valid) ? noise : opc_out;

  // UNITS
  ywm_opc #(
      .EnSparse(EnSparse)
  ) u_opc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .step_i(step),
      .opc_o (opc_out)
  );

  ywm_dot_array #(
      .Rows    (Rows),
      .Cols    (Cols),
      .EnSparse(EnSparse)
  ) u_dot_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .step_valid_i    (array_in.valid),
      .step_err_i      (array_in.err),
      .step_err_row_i  (array_in.err_row),
      .step_err_group_i(array_in.err_group),
      .mode_i          (array_in.mode),
      .tag_i           (array_in.tag),
      .a_i             (array_in.a[Rows-1:0]),
      .select_i        (array_in.select[Rows-1:0]),
      .a_scale_i       (array_in.a_scale[Rows-1:0]),
      .b_i             (array_in.b[Cols-1:0]),
      .b_scale_i       (array_in.b_scale[Cols-1:0]),
      .c_valid_i       (step_c.valid),
      .c_zero_i        (step_c.zero),
      .c_i             (array_c),
      .d_valid_o       (step_d.valid),
      .d_err_o         (step_d.err),
      .d_err_row_o     (step_d.err_row),
      .d_err_group_o   (step_d.err_group),
      .d_tag_o         (step_d.tag),
      .d_o             (array_d)
  );

  // BLOCK WORD ORDER
  // The ports keep the words of an 8 x 8 block (row * BlockCols + col), and
  // the words of absent units read as zero.
  for (genvar r = 0; r < BlockRows; r++) begin : g_row
    for (genvar c = 0; c < BlockCols; c++) begin : g_col
      if (r < Rows && c < Cols) begin : g_unit
        assign array_c[r*Cols+c] = step_c.data[r*BlockCols+c];
        assign step_d.data[r*BlockCols+c] = array_d[r*Cols+c];
      end else begin : g_absent
        assign step_d.data[r*BlockCols+c] = '0;
      end
    end
  end

  // RESULT PORTS
  assign d_valid_o      = step_d.valid;
  assign d_err_o        = step_d.err;
  assign d_err_row_o    = step_d.err_row;
  assign d_err_group_o  = step_d.err_group;
  assign d_tag_o        = step_d.tag;
  assign d_data_o       = step_d.data;

  assign c_latency_o    = 8'(ywm_num_pkg::CLatency);
  assign step_latency_o = 8'(ywm_num_pkg::StepLatency);
  assign rows_o         = 8'(Rows);
  assign cols_o         = 8'(Cols);
  assign sparse_built_o = EnSparse;

endmodule
