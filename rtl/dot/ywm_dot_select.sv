// B operands of one dot unit picked from the 2:4 candidates by its A row's selects.
module ywm_dot_select
  import ywm_num_pkg::*;
(
    input  unit_choice_t  choice_i,
    input  unit_select_t  select_i,
    output unit_operand_t operand_o
);

  // Every field follows the select of the element it carries, so one 4:1
  // AND-OR choice per bit serves the wide, byte and nibble layouts alike.
  always_comb begin
    slot_operand_t [SlotSelects-1:0] picked;
    for (int s = 0; s < SlotsPerUnit; s++) begin
      for (int k = 0; k < SlotSelects; k++) begin
        picked[k] = '0;
        for (int p = 0; p < GroupPositions; p++) begin
          picked[k] = picked[k] | (choice_i[p][s] & {$bits(slot_operand_t) {select_i[s][k][p]}});
        end
      end
      operand_o[s] = picked[0];

      // Half 1 and quarter 1
      operand_o[s].sign[1] = picked[HalfOneSelect].sign[1];
      operand_o[s].zero[1] = picked[HalfOneSelect].zero[1];
      operand_o[s].infinite[1] = picked[HalfOneSelect].infinite[1];
      operand_o[s].nan[1] = picked[HalfOneSelect].nan[1];
      operand_o[s].exp[1] = picked[HalfOneSelect].exp[1];
      operand_o[s].quarter_exp[1] = picked[HalfOneSelect].quarter_exp[1];

      // Nibbles 1 to 3, quarters 2 and 3
      for (int q = 1; q < QuartersPerSlot; q++) begin
        operand_o[s].sig[QuarterSigWidth*q+:QuarterSigWidth] =
            picked[q].sig[QuarterSigWidth*q+:QuarterSigWidth];
      end
      for (int q = 2; q < QuartersPerSlot; q++) begin
        operand_o[s].sign[q] = picked[q].sign[q];
        operand_o[s].zero[q] = picked[q].zero[q];
        operand_o[s].quarter_exp[q] = picked[q].quarter_exp[q];
      end
    end
  end

endmodule
