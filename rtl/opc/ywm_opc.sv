// Operand unpack of one array step into per-slot sign, exponent and significand.
module ywm_opc
  import ywm_pkg::*;
  import ywm_num_pkg::*;
#(
    parameter bit EnSparse = 1'b1,
    parameter bit EnFp4    = 1'b1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  step_t    step_i,
    output opc_out_t opc_o
);

  `include "ywm_assert.svh"

  // SLOT ELEMENTS
  // Slot s takes bits [16s+15:16s] of a 256-bit row, or the 32-bit element s
  // for TF32, whose eight elements fill slots 0 to 7.
  function automatic logic [31:0] slot_raw(input logic [StepBits-1:0] row, input fmt_e fmt,
                                           input int unsigned slot);
    if (fmt == FMT_TF32) begin
      return (slot < SlotsPerUnit / 2) ? row[32*slot+:32] : '0;
    end
    return {16'b0, row[16*slot+:16]};
  endfunction

  // LEADING ZEROS
  function automatic logic [3:0] lzc10(input logic [9:0] value);
    logic [3:0] count;
    count = 4'd10;
    for (int i = 0; i < 10; i++) begin
      if (value[i]) count = 4'(9 - i);
    end
    return count;
  endfunction

  function automatic logic [2:0] lzc7(input logic [6:0] value);
    logic [2:0] count;
    count = 3'd7;
    for (int i = 0; i < 7; i++) begin
      if (value[i]) count = 3'(6 - i);
    end
    return count;
  endfunction

  // UNPACK
  // Subnormals are normalized here, so every non-zero significand has its
  // leading one at bit 10. The high half of a wide slot reads as a negative
  // zero, which leaves the all-negative-zero rule of the sum unchanged.
  // The upper half of raw is the rest of a TF32 element, not decoded yet.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_operand_t unpack(input fmt_e fmt, input logic [31:0] raw);
    slot_operand_t operand;
    logic [4:0] half_exp;
    logic [9:0] half_frac;
    logic [7:0] brain_exp;
    logic [6:0] brain_frac;

    operand = '0;
    operand.zero[1] = 1'b1;
    operand.sign[1] = 1'b1;
    half_exp = raw[14:10];
    half_frac = raw[9:0];
    brain_exp = raw[14:7];
    brain_frac = raw[6:0];

    unique case (fmt)
      FMT_FP16: begin
        operand.sign[0] = raw[15];
        if (half_exp == 5'h1F) begin
          operand.infinite[0] = (half_frac == '0);
          operand.nan[0] = (half_frac != '0);
        end else if (half_exp == '0) begin
          operand.zero[0] = (half_frac == '0);
          operand.sig[WideSigWidth-1:0] = {half_frac, 1'b0} << lzc10(half_frac);
          operand.exp[0] = -ExpWidth'(15) - ExpWidth'(lzc10(half_frac));
        end else begin
          operand.sig[WideSigWidth-1:0] = {1'b1, half_frac};
          operand.exp[0] = ExpWidth'(half_exp) - ExpWidth'(15);
        end
      end
      FMT_BF16: begin
        operand.sign[0] = raw[15];
        if (brain_exp == 8'hFF) begin
          operand.infinite[0] = (brain_frac == '0);
          operand.nan[0] = (brain_frac != '0);
        end else if (brain_exp == '0) begin
          operand.zero[0] = (brain_frac == '0);
          operand.sig[WideSigWidth-1:0] = {{brain_frac, 1'b0} << lzc7(brain_frac), 3'b000};
          operand.exp[0] = -ExpWidth'(Fp32ExpBias) - ExpWidth'(lzc7(brain_frac));
        end else begin
          operand.sig[WideSigWidth-1:0] = {1'b1, brain_frac, 3'b000};
          operand.exp[0] = ExpWidth'(brain_exp) - ExpWidth'(Fp32ExpBias);
        end
      end
      // TF32, FP8, INT8 and FP4 decode is not built yet. Their slots read as
      // positive zeros, so a step of those formats returns C.
      default: begin
        operand.zero = '1;
        operand.sign = '0;
      end
    endcase
    return operand;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // MULTIPLIER MODE
  prod_mode_e mode;

  always_comb begin
    unique case (step_i.a_fmt)
      FMT_E4M3, FMT_E5M2: mode = PM_NARROW;
      FMT_INT8:           mode = PM_INT;
      FMT_FP4:            mode = PM_FP4;
      default:            mode = PM_WIDE;
    endcase
  end

  // B rows are used dense. The 2:4 select on the upper 256 bits comes with sparsity.
  opc_out_t opc_d;

  always_comb begin
    opc_d.valid = step_i.valid;
    opc_d.err   = 1'b0;
    opc_d.mode  = mode;
    opc_d.tag   = step_i.tag;
    for (int r = 0; r < BlockRows; r++) begin
      for (int s = 0; s < SlotsPerUnit; s++) begin
        opc_d.a[r][s] = unpack(step_i.a_fmt, slot_raw(step_i.a[r], step_i.a_fmt, s));
      end
    end
    for (int c = 0; c < BlockCols; c++) begin
      for (int s = 0; s < SlotsPerUnit; s++) begin
        opc_d.b[c][s] = unpack(step_i.b_fmt, slot_raw(step_i.b[c][StepBits-1:0], step_i.b_fmt, s));
      end
    end
  end

  // OUTPUT STAGE
  logic valid_q;
  opc_out_t payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= opc_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q <= opc_d;
  end

  always_comb begin
    opc_o = payload_q;
    opc_o.valid = valid_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  // Meta, scales, the sparse flag and the upper B half feed the 2:4 select and
  // the FP4 block scales, which this build does not decode yet.
  logic unused_inputs;
  assign unused_inputs = ^{step_i.meta, step_i.scale_a, step_i.scale_b, step_i.sparse,
                           EnSparse, EnFp4};
  for (genvar c = 0; c < BlockCols; c++) begin : g_unused_b
    logic unused_b_high;
    assign unused_b_high = ^step_i.b[c][2*StepBits-1:StepBits];
  end
  // verilator lint_on UNUSEDSIGNAL

  // ASSERTIONS
  `YWM_ASSERT_KNOWN(valid_known, valid_q)
  `YWM_ASSERT(err_low_until_sparse, !valid_q || !payload_q.err)

endmodule
