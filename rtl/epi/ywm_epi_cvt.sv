// FP32 to a narrower float format with round to nearest even, in two stages.
module ywm_epi_cvt #(
    parameter int unsigned Width = 16,
    parameter int unsigned FracBits = 10,
    parameter int unsigned Bias = 15,
    parameter logic [Width-2:0] MaxCode = 15'h7BFF,  // largest finite magnitude
    parameter logic [Width-2:0] InfCode = 15'h7C00,
    parameter logic [Width-1:0] NanCode = 16'h7E00,
    parameter bit Saturate = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [     31:0] value_i,
    output logic [Width-1:0] value_o
);

  `include "ywm_assert.svh"

  localparam int unsigned MantWidth = 24;
  localparam int unsigned DropBits = MantWidth - 1 - FracBits;
  localparam int unsigned MaxShift = MantWidth + 2;
  localparam int unsigned ShiftWidth = $clog2(MaxShift + 1);
  localparam int unsigned RoundWidth = FracBits + 2;
  localparam int unsigned FieldWidth = 8 + FracBits + 1;
  // A value with biased FP32 exponent E lands in target exponent field E - ExpOffset + 1.
  localparam int unsigned ExpOffset = 128 - Bias;

  `YWM_STATIC_ASSERT(cvt_narrower_than_fp32, (FracBits < 23) && (Bias <= 127))

  // STAGE A: ALIGN TO THE TARGET GRID
  logic [7:0] exp_in, exp_eff;
  logic [MantWidth-1:0] mant;
  logic is_nan, is_inf, is_zero;
  logic [ShiftWidth-1:0] shift;
  logic [MantWidth+MaxShift-1:0] shifted;

  assign exp_in = value_i[30:23];
  assign exp_eff = (exp_in == 8'd0) ? 8'd1 : exp_in;
  assign mant = {exp_in != 8'd0, value_i[22:0]};
  assign is_nan = (exp_in == 8'hFF) && (value_i[22:0] != '0);
  assign is_inf = (exp_in == 8'hFF) && (value_i[22:0] == '0);
  assign is_zero = (value_i[30:0] == '0);

  // Below the target's normal range the grid coarsens by one bit per binade.
  always_comb begin
    int unsigned extra;
    extra = (exp_eff < 8'(ExpOffset)) ? int'(ExpOffset) - int'(exp_eff) : 0;
    if (DropBits + extra > MaxShift) shift = ShiftWidth'(MaxShift);
    else shift = ShiftWidth'(DropBits + extra);
  end

  assign shifted = {mant, {MaxShift{1'b0}}} >> shift;

  logic [RoundWidth-2:0] keep_q;
  logic guard_q, sticky_q, sign_q, nan_q, inf_q, zero_q;
  logic [7:0] exp_field_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      keep_q <= shifted[MaxShift+:RoundWidth-1];
      guard_q <= shifted[MaxShift-1];
      sticky_q <= |shifted[MaxShift-2:0];
      exp_field_q <= (exp_eff > 8'(ExpOffset)) ? exp_eff - 8'(ExpOffset) : 8'd0;
      sign_q <= value_i[31];
      nan_q <= is_nan;
      inf_q <= is_inf;
      zero_q <= is_zero;
    end
  end

  // STAGE B: ROUND AND PACK
  // Adding the rounded significand with its leading one carries into the exponent field,
  // so a subnormal that rounds up to the smallest normal needs no special case.
  logic [RoundWidth-1:0] rounded;
  logic [8:0] exp_field;
  logic [FieldWidth-1:0] field;
  logic round_up, overflow;

  assign round_up = guard_q && (sticky_q || keep_q[0]);
  assign rounded = {1'b0, keep_q} + RoundWidth'(round_up);
  assign exp_field = {1'b0, exp_field_q} + 9'(rounded[RoundWidth-1:FracBits]);
  assign field = {exp_field, rounded[FracBits-1:0]};
  assign overflow = field > FieldWidth'(MaxCode);

  always_comb begin
    if (nan_q) begin
      value_o = NanCode;
    end else if (inf_q || overflow) begin
      value_o = {sign_q, Saturate ? MaxCode : InfCode};
    end else if (zero_q) begin
      value_o = {sign_q, {(Width - 1) {1'b0}}};
    end else begin
      value_o = {sign_q, field[Width-2:0]};
    end
  end

  // CHECKS
  `YWM_ASSERT(cvt_nan_in_nan_out, (en_i && is_nan) |=> (value_o == NanCode))
  `YWM_ASSERT(
      cvt_no_overflow_past_max,
      (value_o[Width-2:0] <= MaxCode) || (value_o == NanCode) || (value_o[Width-2:0] == InfCode))

endmodule
