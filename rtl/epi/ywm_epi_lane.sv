// One epilogue value lane: INT32 conversion, fused scale and bias, ReLU and output conversion.
module ywm_epi_lane
  import ywm_pkg::*;
#(
    parameter bit EnFp8Out = 1'b1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            en_i,
    input  logic            int_i,    // word is INT32
    input  logic            relu_i,
    input  out_fmt_e        fmt_i,
    input  logic     [31:0] word_i,
    input  logic     [31:0] scale_i,  // one stage after word_i
    input  logic     [31:0] bias_i,   // one stage after word_i
    output logic     [31:0] value_o,  // after ReLU, before conversion
    output logic     [31:0] out_o     // output format, in the low bits
);

  `include "ywm_assert.svh"

  // STAGE 1: INT32 MAGNITUDE
  logic [31:0] magnitude;
  logic [ 5:0] lead_zeros;

  assign magnitude = (int_i && word_i[31]) ? -word_i : word_i;

  ywm_epi_lzc #(
      .Width(32)
  ) u_lzc (
      .value_i(magnitude),
      .count_o(lead_zeros)
  );

  logic [31:0] s1_word_q;
  logic [5:0] s1_lead_zeros_q;
  logic s1_sign_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_word_q <= int_i ? magnitude : word_i;
      s1_lead_zeros_q <= lead_zeros;
      s1_sign_q <= word_i[31];
    end
  end

  // STAGE 2: INT32 ROUNDING
  // The rounded significand keeps its leading one, so a carry out of it moves the exponent.
  logic [31:0] normalized;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 23 is the leading one
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 7:0] exp_field;
  logic [31:0] converted;

  assign normalized = s1_word_q << s1_lead_zeros_q[4:0];
  assign rounded = {1'b0, normalized[31:8]} + 25'(normalized[7] && ((|normalized[6:0]) || normalized[8]));
  assign exp_field = 8'd158 - 8'(s1_lead_zeros_q) + 8'(rounded[24]);

  always_comb begin
    if (s1_lead_zeros_q[5]) converted = '0;
    else converted = {s1_sign_q, exp_field, rounded[24] ? 23'd0 : rounded[22:0]};
  end

  logic [31:0] s2_a_q, s2_scale_q, s2_bias_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_a_q <= int_i ? converted : s1_word_q;
      s2_scale_q <= scale_i;
      s2_bias_q <= bias_i;
    end
  end

  // STAGES 3 TO 7: FUSED MULTIPLY-ADD
  logic [31:0] fma_result;

  ywm_epi_fma u_fma (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .a_i     (s2_a_q),
      .s_i     (s2_scale_q),
      .b_i     (s2_bias_q),
      .result_o(fma_result)
  );

  // The fma returns only the positive canonical NaN, so testing the sign bit is enough.
  assign value_o = (relu_i && fma_result[31]) ? '0 : fma_result;

  // STAGES 8 AND 9: OUTPUT CONVERSION
  logic [15:0] fp16, bf16;
  logic [7:0] e4m3, e5m2;
  logic [31:0] s8_fp32_q, out_d, out_q;

  ywm_epi_cvt #(
      .Width   (16),
      .FracBits(10),
      .Bias    (15),
      .MaxCode (15'h7BFF),
      .InfCode (15'h7C00),
      .NanCode (16'h7E00),
      .Saturate(1'b0)
  ) u_fp16 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .value_i(value_o),
      .value_o(fp16)
  );

  ywm_epi_cvt #(
      .Width   (16),
      .FracBits(7),
      .Bias    (127),
      .MaxCode (15'h7F7F),
      .InfCode (15'h7F80),
      .NanCode (16'h7FC0),
      .Saturate(1'b0)
  ) u_bf16 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .value_i(value_o),
      .value_o(bf16)
  );

  if (EnFp8Out) begin : g_fp8
    ywm_epi_cvt #(
        .Width   (8),
        .FracBits(3),
        .Bias    (7),
        .MaxCode (7'h7E),
        .InfCode (7'h7E),
        .NanCode (8'h7F),
        .Saturate(1'b1)
    ) u_e4m3 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .value_i(value_o),
        .value_o(e4m3)
    );

    ywm_epi_cvt #(
        .Width   (8),
        .FracBits(2),
        .Bias    (15),
        .MaxCode (7'h7B),
        .InfCode (7'h7C),
        .NanCode (8'h7E),
        .Saturate(1'b1)
    ) u_e5m2 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .value_i(value_o),
        .value_o(e5m2)
    );
  end else begin : g_no_fp8
    assign e4m3 = '0;
    assign e5m2 = '0;
  end

  always_ff @(posedge clk_i) begin
    if (en_i) s8_fp32_q <= value_o;
  end

  always_comb begin
    unique case (fmt_i)
      OUT_FP16: out_d = {16'd0, fp16};
      OUT_BF16: out_d = {16'd0, bf16};
      OUT_E4M3: out_d = {24'd0, e4m3};
      OUT_E5M2: out_d = {24'd0, e5m2};
      default:  out_d = s8_fp32_q;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (en_i) out_q <= out_d;
  end

  assign out_o = out_q;

  // CHECKS
  `YWM_ASSERT(lane_relu_not_negative, relu_i |-> !value_o[31])

endmodule
