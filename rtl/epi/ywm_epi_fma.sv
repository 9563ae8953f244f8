// FP32 fused multiply-add a * s + b with one round to nearest even, in five stages.
module ywm_epi_fma (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic [31:0] a_i,
    input  logic [31:0] s_i,
    input  logic [31:0] b_i,
    output logic [31:0] result_o
);

  `include "ywm_assert.svh"

  localparam int unsigned SigWidth = 24;
  localparam int unsigned ProdWidth = 2 * SigWidth;
  localparam int unsigned TreeLevels = 7;
  // The window holds the addend above the product with a three-bit gap, the product,
  // and three bits below it. Bit 78 is the carry of an addition.
  localparam int unsigned WinWidth = 79;
  localparam int unsigned ProdLsb = 3;
  localparam int unsigned AddendTop = 54;  // addend LSB when it is far above the product
  localparam int unsigned ExpWidth = 11;  // signed exponent arithmetic
  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic is_zero;  // product and addend both zero
    logic sign;
  } special_t;

  // STAGE 3: UNPACK AND PARTIAL PRODUCTS
  logic [7:0] a_exp, s_exp, b_exp;
  logic [SigWidth-1:0] a_sig, s_sig, b_sig;
  logic a_nan, s_nan, b_nan, a_inf, s_inf, b_inf, a_zero, s_zero, b_zero;
  logic prod_sign, prod_inf, prod_zero;
  special_t special;

  assign a_exp = a_i[30:23];
  assign s_exp = s_i[30:23];
  assign b_exp = b_i[30:23];
  assign a_sig = {a_exp != 8'd0, a_i[22:0]};
  assign s_sig = {s_exp != 8'd0, s_i[22:0]};
  assign b_sig = {b_exp != 8'd0, b_i[22:0]};
  assign a_nan = (a_exp == 8'hFF) && (a_i[22:0] != '0);
  assign s_nan = (s_exp == 8'hFF) && (s_i[22:0] != '0);
  assign b_nan = (b_exp == 8'hFF) && (b_i[22:0] != '0);
  assign a_inf = (a_exp == 8'hFF) && (a_i[22:0] == '0);
  assign s_inf = (s_exp == 8'hFF) && (s_i[22:0] == '0);
  assign b_inf = (b_exp == 8'hFF) && (b_i[22:0] == '0);
  assign a_zero = (a_i[30:0] == '0);
  assign s_zero = (s_i[30:0] == '0);
  assign b_zero = (b_i[30:0] == '0);
  assign prod_sign = a_i[31] ^ s_i[31];
  assign prod_inf = a_inf || s_inf;
  assign prod_zero = a_zero || s_zero;

  always_comb begin
    special = '0;
    if (a_nan || s_nan || b_nan || (prod_inf && prod_zero) ||
        (prod_inf && b_inf && (prod_sign != b_i[31]))) begin
      special.is_nan = 1'b1;
    end else if (prod_inf) begin
      special.is_inf = 1'b1;
      special.sign   = prod_sign;
    end else if (b_inf) begin
      special.is_inf = 1'b1;
      special.sign   = b_i[31];
    end else if (prod_zero && b_zero) begin
      special.is_zero = 1'b1;
      special.sign = prod_sign && b_i[31];
    end
  end

  // Carry-save tree of 3:2 compressors. Slots beyond the live rows hold zeros, which
  // synthesis folds away, so every level can treat all slots alike.
  logic [TreeLevels:0][SigWidth-1:0][ProdWidth-1:0] tree;

  always_comb begin
    for (int i = 0; i < SigWidth; i++) begin
      tree[0][i] = s_sig[i] ? (ProdWidth'(a_sig) << i) : '0;
    end
    for (int k = 1; k <= TreeLevels; k++) begin
      for (int i = 2 * (SigWidth / 3); i < SigWidth; i++) tree[k][i] = '0;
      for (int g = 0; g < SigWidth / 3; g++) begin
        logic [ProdWidth-1:0] x, y, z;
        x = tree[k-1][3*g];
        y = tree[k-1][3*g+1];
        z = tree[k-1][3*g+2];
        tree[k][2*g] = x ^ y ^ z;
        tree[k][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
    end
  end

  logic [ProdWidth-1:0] s3_sum_q, s3_carry_q;
  logic [SigWidth-1:0] s3_b_sig_q;
  logic [8:0] s3_exp_sum_q;  // biased a and s exponents, subnormals counted as 1
  logic [7:0] s3_b_exp_q;
  logic s3_prod_sign_q, s3_b_sign_q, s3_prod_zero_q, s3_b_zero_q;
  special_t s3_special_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_sum_q <= tree[TreeLevels][0];
      s3_carry_q <= tree[TreeLevels][1];
      s3_b_sig_q <= b_sig;
      s3_exp_sum_q <= 9'((a_exp == 8'd0) ? 8'd1 : a_exp) + 9'((s_exp == 8'd0) ? 8'd1 : s_exp);
      s3_b_exp_q <= (b_exp == 8'd0) ? 8'd1 : b_exp;
      s3_prod_sign_q <= prod_sign;
      s3_b_sign_q <= b_i[31];
      s3_prod_zero_q <= prod_zero;
      s3_b_zero_q <= b_zero;
      s3_special_q <= special;
    end
  end

  // STAGE 4: PRODUCT AND ADDEND ALIGNMENT
  // The addend is shifted right from AddendTop by sh = Ea + Es - Eb - 99. When it lies
  // further up (sh < 0) it stays at AddendTop and the window is anchored to it instead,
  // because the product then only acts as a sticky bit.
  exp_t shift_raw;
  logic clamp;
  logic [6:0] shift;
  logic [AddendTop+SigWidth-1:0] addend_wide;
  logic [SigWidth-1:0] below_mask;
  exp_t limit;

  assign shift_raw = exp_t'(s3_exp_sum_q) - exp_t'(s3_b_exp_q) - exp_t'(99);
  assign clamp = s3_prod_zero_q || (!s3_b_zero_q && (shift_raw < 0));
  assign shift = clamp ? 7'd0 : (shift_raw > exp_t'(127)) ? 7'd127 : 7'(shift_raw);
  assign addend_wide = {s3_b_sig_q, {AddendTop{1'b0}}} >> shift;

  // Addend bits that fall below window bit 0
  always_comb begin
    below_mask = '0;
    for (int i = 0; i < SigWidth; i++) begin
      below_mask[i] = (int'(shift) > AddendTop + i);
    end
  end

  // Rounding limit: the largest left shift that keeps the result at or above the
  // subnormal quantum, which is also the biased exponent field before normalization.
  assign limit = clamp ? exp_t'(s3_b_exp_q) : exp_t'(s3_exp_sum_q) - exp_t'(99);

  logic [ProdWidth-1:0] s4_prod_q;
  logic [ WinWidth-2:0] s4_addend_q;
  logic s4_sticky_q, s4_sub_q, s4_prod_sign_q, s4_b_sign_q, s4_tiny_q;
  exp_t s4_limit_q;
  special_t s4_special_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s4_prod_q <= s3_sum_q + s3_carry_q;
      s4_addend_q <= addend_wide[WinWidth-2:0];
      s4_sticky_q <= |(s3_b_sig_q & below_mask);
      s4_sub_q <= s3_prod_sign_q ^ s3_b_sign_q;
      s4_prod_sign_q <= s3_prod_sign_q;
      s4_b_sign_q <= s3_b_sign_q;
      s4_limit_q <= limit;
      s4_tiny_q <= limit < 0;
      s4_special_q <= s3_special_q;
    end
  end

  // STAGE 5: ADD
  // Shifted-out addend bits make the true sum exceed the window sum by less than one unit.
  // For a subtraction that is folded in by leaving out the +1 of the two's complement.
  // Such a sum is always positive, so the reversed difference never needs the sticky bit.
  logic [WinWidth:0] prod_win, addend_win, sum_fwd;
  logic [WinWidth-1:0] sum_rev;
  logic negative;

  assign prod_win = (WinWidth + 1)'(s4_prod_q) << ProdLsb;
  assign addend_win = (WinWidth + 1)'(s4_addend_q);
  assign sum_fwd = prod_win + (s4_sub_q ? ~addend_win : addend_win)
      + (WinWidth + 1)'(s4_sub_q && !s4_sticky_q);
  assign sum_rev = addend_win[WinWidth-1:0] - prod_win[WinWidth-1:0];
  assign negative = s4_sub_q && sum_fwd[WinWidth];

  logic [WinWidth-1:0] s5_mag_q;
  logic s5_sign_q, s5_sticky_q, s5_tiny_q;
  exp_t s5_limit_q;
  special_t s5_special_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s5_mag_q <= negative ? sum_rev : sum_fwd[WinWidth-1:0];
      s5_sign_q <= negative ? s4_b_sign_q : s4_prod_sign_q;
      s5_sticky_q <= s4_sticky_q;
      s5_tiny_q <= s4_tiny_q;
      s5_limit_q <= s4_limit_q;
      s5_special_q <= s4_special_q;
    end
  end

  // STAGE 6: NORMALIZE
  localparam int unsigned LzWidth = $clog2(WinWidth + 1);
  logic [LzWidth-1:0] lead_zeros;
  logic [6:0] norm_shift;
  logic [WinWidth-1:0] normalized;

  ywm_epi_lzc #(
      .Width(WinWidth)
  ) u_lzc (
      .value_i(s5_mag_q),
      .count_o(lead_zeros)
  );

  always_comb begin
    if (s5_tiny_q) norm_shift = '0;
    else if (exp_t'(lead_zeros) < s5_limit_q) norm_shift = 7'(lead_zeros);
    else norm_shift = 7'(s5_limit_q);
  end

  assign normalized = s5_mag_q << norm_shift;

  logic [SigWidth-1:0] s6_sig_q;
  logic s6_guard_q, s6_sticky_q, s6_sign_q, s6_tiny_q, s6_zero_q;
  exp_t s6_exp_q;
  special_t s6_special_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s6_sig_q <= normalized[WinWidth-1-:SigWidth];
      s6_guard_q <= normalized[WinWidth-1-SigWidth];
      s6_sticky_q <= (|normalized[WinWidth-2-SigWidth:0]) || s5_sticky_q;
      s6_exp_q <= s5_limit_q - exp_t'(norm_shift);
      s6_sign_q <= s5_sign_q;
      s6_tiny_q <= s5_tiny_q;
      s6_zero_q <= (lead_zeros == LzWidth'(WinWidth)) && !s5_sticky_q;
      s6_special_q <= s5_special_q;
    end
  end

  // STAGE 7: ROUND AND PACK
  // The significand carries into the exponent field, which turns a subnormal that rounds
  // up into the smallest normal and a normal that rounds up into the next binade.
  logic round_up;
  logic [SigWidth:0] rounded;
  exp_t exp_field;
  logic [31:0] result_d, result_q;

  assign round_up  = s6_guard_q && (s6_sticky_q || s6_sig_q[0]);
  assign rounded   = {1'b0, s6_sig_q} + (SigWidth + 1)'(round_up);
  assign exp_field = s6_exp_q + exp_t'(rounded[SigWidth:SigWidth-1]);

  always_comb begin
    if (s6_special_q.is_nan) result_d = CanonicalNan;
    else if (s6_special_q.is_inf) result_d = {s6_special_q.sign, 8'hFF, 23'd0};
    else if (s6_special_q.is_zero) result_d = {s6_special_q.sign, 31'd0};
    else if (s6_tiny_q) result_d = {s6_sign_q, 31'd0};
    else if (s6_zero_q) result_d = '0;
    else if (exp_field >= exp_t'(255)) result_d = {s6_sign_q, 8'hFF, 23'd0};
    else result_d = {s6_sign_q, exp_field[7:0], rounded[22:0]};
  end

  always_ff @(posedge clk_i) begin
    if (en_i) result_q <= result_d;
  end

  assign result_o = result_q;

  // CHECKS
  // Both hold for any register contents, so they need no valid bit.
  `YWM_ASSERT(fma_addition_fits, !s4_sub_q |-> !sum_fwd[WinWidth])
  `YWM_ASSERT(fma_shift_within_limit,
              s5_tiny_q || (exp_t'(norm_shift) <= s5_limit_q) || (s5_limit_q < 0))

endmodule
