// Leading-zero count built as a binary tree over the padded input.
module ywm_epi_lzc #(
    parameter int unsigned Width = 32,
    localparam int unsigned CountWidth = $clog2(Width + 1)
) (
    input  logic [     Width-1:0] value_i,
    output logic [CountWidth-1:0] count_o
);

  `include "ywm_assert.svh"

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Padded = 1 << Levels;
  localparam int unsigned PadBits = Padded - Width;

  `YWM_STATIC_ASSERT(lzc_width_supported, Width >= 2)

  // Padding with ones below the input caps the count at Width.
  logic [Padded-1:0] padded;
  logic [Levels:0][Padded-1:0] zero;
  logic [Levels:0][Padded-1:0][Levels-1:0] count;

  if (PadBits == 0) begin : g_exact
    assign padded = value_i;
  end else begin : g_pad
    assign padded = {value_i, {PadBits{1'b1}}};
  end

  always_comb begin
    zero  = '0;
    count = '0;
    for (int i = 0; i < Padded; i++) begin
      zero[0][i] = !padded[i];
    end
    for (int k = 1; k <= Levels; k++) begin
      for (int i = 0; i < (Padded >> k); i++) begin
        zero[k][i] = zero[k-1][2*i+1] && zero[k-1][2*i];
        if (zero[k-1][2*i+1]) begin
          count[k][i] = count[k-1][2*i] | Levels'(1 << (k - 1));
        end else begin
          count[k][i] = count[k-1][2*i+1];
        end
      end
    end
  end

  assign count_o = zero[Levels][0] ? CountWidth'(Width) : CountWidth'(count[Levels][0]);

endmodule
