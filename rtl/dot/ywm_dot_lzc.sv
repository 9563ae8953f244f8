// Leading-zero count in two levels, over bytes and then across them.
module ywm_dot_lzc #(
    parameter int unsigned Width = 57,
    parameter int unsigned CountWidth = $clog2(Width + 1)
) (
    input  logic [     Width-1:0] value_i,
    output logic [CountWidth-1:0] count_o,
    output logic                  zero_o
);

  `include "ywm_assert.svh"

  localparam int unsigned Groups = (Width + 7) / 8;
  localparam int unsigned PadWidth = Groups * 8;

  // Padding sits below the LSB so that counts from the MSB are unchanged.
  logic [PadWidth-1:0] padded;
  assign padded = {value_i, {(PadWidth - Width) {1'b0}}};

  // BYTE COUNTS
  logic [Groups-1:0] group_any;
  logic [Groups-1:0][2:0] group_count;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic [7:0] group_bits;
    assign group_bits   = padded[PadWidth-1-8*g-:8];
    assign group_any[g] = |group_bits;

    always_comb begin
      group_count[g] = 3'd7;
      for (int i = 0; i < 8; i++) begin
        if (group_bits[i]) group_count[g] = 3'(7 - i);
      end
    end
  end

  // FIRST NON-ZERO BYTE
  always_comb begin
    count_o = CountWidth'(Width);
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any[g]) count_o = CountWidth'(8 * g) + CountWidth'(group_count[g]);
    end
  end

  assign zero_o = ~|group_any;

endmodule
