// Sixteen multiplier slots, each two 8 x 8 partial-product arrays forming one 11 x 11, two 8 x 8 or four 4 x 4 products.
module ywm_dot_mul_bank
  import ywm_num_pkg::*;
#(
    parameter bit EnFp4 = 1'b1
) (
    input  logic                                                clk_i,        // assertions only
    input  logic                                                rst_ni,
    input  prod_mode_e                                          mode_i,
    input  unit_operand_t                                       a_i,
    input  unit_operand_t                                       b_i,
    output logic          [SlotsPerUnit-1:0][WideProdWidth-1:0] low_prod_o,   // 2.20
    output logic          [SlotsPerUnit-1:0][HalfProdWidth-1:0] high_prod_o,  // 2.14
    output lane_class_t   [LanesPerUnit-1:0]                    lane_o,
    output logic          [ Fp4Products-1:0]                    fp4_sign_o,
    output logic          [ Fp4Products-1:0]                    fp4_term_o,   // non-zero
    output logic          [ Fp4Products-1:0][    Fp4ExpWidth:0] fp4_exp_o     // ka + kb
);

  `include "ywm_assert.svh"

  localparam int unsigned ArraySide = 8;
  localparam int unsigned MatrixRows = 2 * ArraySide;
  localparam int unsigned HighOffset = 24;  // column of the high product
  localparam int unsigned MatrixCols = HighOffset + HalfProdWidth;

  typedef logic [ArraySide-1:0][ArraySide-1:0] array_t;
  typedef logic [MatrixRows-1:0][MatrixCols-1:0] matrix_t;

  localparam int unsigned Quarter = ArraySide / 2;

  logic wide;
  logic split;
  assign wide  = (mode_i == PM_WIDE);
  assign split = EnFp4 && (mode_i == PM_FP4);

  // With FP4 each array forms two 4 x 4 products, so the cells that cross
  // the two quarters are cleared.
  function automatic logic [ArraySide-1:0] quarter_cells(input logic is_split,
                                                         input int unsigned row);
    logic [ArraySide-1:0] keep;
    for (int j = 0; j < ArraySide; j++) begin
      keep[j] = !is_split || ((row < Quarter) == (j < Quarter));
    end
    return keep;
  endfunction

  // PARTIAL-PRODUCT ARRAYS
  // Array 0 is a[7:0] x b[7:0] in every mode. In wide mode, row i of array 1
  // holds a[i] x b[10:8] in cells 0-2 and b[i] x a[10:8] in cells 3-5, and
  // cells 6-7 of rows 0-4 hold the nine cells of a[10:8] x b[10:8].
  function automatic array_t inner_array(input logic is_split, input logic [ArraySide-1:0] a,
                                         input logic [ArraySide-1:0] b);
    array_t cells;
    for (int i = 0; i < ArraySide; i++) begin
      cells[i] = {ArraySide{a[i]}} & b & quarter_cells(is_split, i);
    end
    return cells;
  endfunction

  function automatic array_t outer_array(input logic is_wide, input logic is_split,
                                         input logic [SlotSigWidth-1:0] a,
                                         input logic [SlotSigWidth-1:0] b);
    array_t p;
    array_t q;
    logic [WideSigWidth-1:0] x;
    logic [WideSigWidth-1:0] y;
    x = a[WideSigWidth-1:0];
    y = b[WideSigWidth-1:0];
    for (int i = 0; i < ArraySide; i++) begin
      if (is_wide) begin
        p[i] = {2'b00, {3{y[i]}}, {3{x[i]}}};
        q[i] = {2'b00, x[10:8], y[10:8]};
      end else begin
        p[i] = {ArraySide{a[HalfSigWidth+i]}};
        q[i] = b[HalfSigWidth+:ArraySide] & quarter_cells(is_split, i);
      end
    end
    if (is_wide) begin
      p[0][7:6] = {x[8], x[8]};
      q[0][7:6] = {y[9], y[8]};
      p[1][7:6] = {x[8], x[9]};
      q[1][7:6] = {y[10], y[8]};
      p[2][7:6] = {x[10], x[9]};
      q[2][7:6] = {y[8], y[9]};
      p[3][7:6] = {x[10], x[9]};
      q[3][7:6] = {y[9], y[10]};
      p[4][6]   = x[10];
      q[4][6]   = y[10];
    end
    return p & q;
  endfunction

  // COMPRESSION MATRIX
  // Wide mode: row i is grid row i up to column 10, and rows 8-15 hold the
  // b[i] x a[10:8] cells and the corner cells in columns left free. Narrow
  // modes: rows 0-7 hold array 0 and rows 8-15 array 1 from HighOffset.
  function automatic matrix_t place(input logic is_wide, input array_t inner, input array_t outer);
    matrix_t rows;
    for (int i = 0; i < ArraySide; i++) begin
      if (is_wide) begin
        rows[i] = MatrixCols'({outer[i][2:0], inner[i]}) << i;
        rows[ArraySide+i] = MatrixCols'(outer[i][5:3]) << (ArraySide + i);
      end else begin
        rows[i] = MatrixCols'(inner[i]) << i;
        rows[ArraySide+i] = MatrixCols'(outer[i]) << (HighOffset + i);
      end
    end
    if (is_wide) begin
      rows[8][20:16] = {outer[4][6], outer[3][6], outer[1][7], outer[0][7], outer[0][6]};
      rows[9][19:17] = {outer[3][7], outer[2][6], outer[1][6]};
      rows[10][18]   = outer[2][7];
    end
    return rows;
  endfunction

  // SUM
  // Synthesis builds one carry-save tree and a single carry-propagate adder
  // from this multi-operand sum.
  function automatic logic [MatrixCols-1:0] reduce(input matrix_t rows);
    logic [MatrixCols-1:0] total;
    total = '0;
    for (int r = 0; r < MatrixRows; r++) begin
      total = total + rows[r];
    end
    return total;
  endfunction

  // SLOTS
  logic [SlotsPerUnit-1:0][MatrixCols-1:0] total;

  always_comb begin
    array_t inner;
    array_t outer;
    for (int s = 0; s < SlotsPerUnit; s++) begin
      inner = inner_array(split, a_i[s].sig[ArraySide-1:0], b_i[s].sig[ArraySide-1:0]);
      outer = outer_array(wide, split, a_i[s].sig, b_i[s].sig);
      total[s] = reduce(place(wide, inner, outer));

      // A narrow low product moves up to the wide binary point, so both share one lane.
      low_prod_o[s] = wide ? total[s][WideProdWidth-1:0] :
          {total[s][HalfProdWidth-1:0], (WideProdFrac - HalfProdFrac)'(0)};
      high_prod_o[s] = total[s][HighOffset+:HalfProdWidth];
    end
  end

  // LANE CLASSES
  always_comb begin
    for (int s = 0; s < SlotsPerUnit; s++) begin
      for (int h = 0; h < HalvesPerSlot; h++) begin
        lane_o[2*s+h].used = !split && ((h == 0) || !wide);
        lane_o[2*s+h].sign = a_i[s].sign[h] ^ b_i[s].sign[h];
        lane_o[2*s+h].zero = a_i[s].zero[h] | b_i[s].zero[h];
        lane_o[2*s+h].infinite = a_i[s].infinite[h] | b_i[s].infinite[h];
        lane_o[2*s+h].nan = a_i[s].nan[h] | b_i[s].nan[h] | (a_i[s].infinite[h] & b_i[s].zero[h]) |
            (a_i[s].zero[h] & b_i[s].infinite[h]);
        lane_o[2*s+h].exp = {a_i[s].exp[h][ExpWidth-1], a_i[s].exp[h]} +
            {b_i[s].exp[h][ExpWidth-1], b_i[s].exp[h]};
      end
    end
  end

  // FP4 PRODUCT CLASSES
  // Products 4s and 4s+1 sit in array 0 of slot s, 4s+2 and 4s+3 in array 1.
  always_comb begin
    for (int s = 0; s < SlotsPerUnit; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        fp4_sign_o[4*s+q] = a_i[s].sign[q] ^ b_i[s].sign[q];
        fp4_term_o[4*s+q] = !a_i[s].zero[q] && !b_i[s].zero[q];
        fp4_exp_o[4*s+q]  = {1'b0, a_i[s].quarter_exp[q]} + {1'b0, b_i[s].quarter_exp[q]};
      end
    end
  end

  // ASSERTIONS
  // Both hold for any operand bits, so the product fields never overlap.
  for (genvar s = 0; s < SlotsPerUnit; s++) begin : g_slot_asserts
    `YWM_ASSERT(split_gap_clear, wide || total[s][HighOffset-1:HalfProdWidth] == '0)
    `YWM_ASSERT(wide_fits, !wide || total[s][MatrixCols-1:WideProdWidth] == '0)
  end

endmodule
