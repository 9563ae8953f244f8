// Exact sum of one FP4 block path's products, masked below the window.
module ywm_dot_fp4_path
  import ywm_num_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [Fp4PathProducts-1:0][Fp4ProdWidth-1:0] prod_i,
    input logic [Fp4PathProducts-1:0] neg_i,
    input logic [ShiftWidth-1:0] shift_i,  // window bit of grid bit 0, plus 8
    output logic [Fp4PathSumWidth-1:0] sum_o  // signed
);

  `include "ywm_assert.svh"

  localparam int unsigned PlaceWidth = WindowWidth + Fp4ProdWidth;

  // MASK
  // Grid bit b lands on window bit shift_i + b - 8, so the bits below window
  // bit 0 are cleared in every product before the sum. A shift of 0 clears
  // the whole path, which stands for a block entirely below the window.
  logic [Fp4ProdWidth-1:0] keep;

  always_comb begin
    for (int b = 0; b < Fp4ProdWidth; b++) begin
      keep[b] = (shift_i >= ShiftWidth'(Fp4ProdWidth - b));
    end
  end

  // MASKED SUM
  // Negative products enter inverted, with their +1 beside them.
  logic [Fp4PathSumWidth-1:0] total;

  assign sum_o = total;

  always_comb begin
    total = '0;
    for (int p = 0; p < Fp4PathProducts; p++) begin
      total = total + (Fp4PathSumWidth'(prod_i[p] & keep) ^ {Fp4PathSumWidth{neg_i[p]}}) +
          Fp4PathSumWidth'(neg_i[p]);
    end
  end

  // ASSERTIONS
  // The placed sum has no bits below window bit 0.
  logic [Fp4ProdWidth-1:0] below_window;
  assign below_window = Fp4ProdWidth'(PlaceWidth'(total) << shift_i);
  `YWM_ASSERT(nothing_below_window, below_window == '0)

endmodule
