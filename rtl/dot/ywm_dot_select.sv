// B operands of one dot unit picked from the 2:4 candidates by its A row's positions.
module ywm_dot_select
  import ywm_num_pkg::*;
(
    input  unit_choice_t  choice_i,
    input  unit_select_t  select_i,
    output unit_operand_t operand_o
);

  // Every field follows the select of the element it carries, so one 4:1
  // choice per bit serves the wide, byte and nibble layouts alike.
  always_comb begin
    logic [PositionWidth-1:0] odd;
    for (int s = 0; s < SlotsPerUnit; s++) begin
      operand_o[s] = choice_i[select_i[s][0]][s];
      odd = select_i[s][HalfOneSelect];

      // Half 1 and quarter 1
      operand_o[s].sign[1] = choice_i[odd][s].sign[1];
      operand_o[s].zero[1] = choice_i[odd][s].zero[1];
      operand_o[s].infinite[1] = choice_i[odd][s].infinite[1];
      operand_o[s].nan[1] = choice_i[odd][s].nan[1];
      operand_o[s].exp[1] = choice_i[odd][s].exp[1];
      operand_o[s].quarter_exp[1] = choice_i[odd][s].quarter_exp[1];

      // Nibbles 1 to 3, quarters 2 and 3
      for (int q = 1; q < QuartersPerSlot; q++) begin
        operand_o[s].sig[QuarterSigWidth*q+:QuarterSigWidth] =
            choice_i[select_i[s][q]][s].sig[QuarterSigWidth*q+:QuarterSigWidth];
      end
      for (int q = 2; q < QuartersPerSlot; q++) begin
        operand_o[s].sign[q] = choice_i[select_i[s][q]][s].sign[q];
        operand_o[s].zero[q] = choice_i[select_i[s][q]][s].zero[q];
        operand_o[s].quarter_exp[q] = choice_i[select_i[s][q]][s].quarter_exp[q];
      end
    end
  end

endmodule
