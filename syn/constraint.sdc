set clock_name core_clock
set clock_port clk_i
set clock_period 3125

create_clock -name $clock_name -period $clock_period [get_ports $clock_port]

# Every data input of the dot array is launched by a register in opc or seq
# and every output is captured by a register in acc, so the port budgets are
# a clock-to-Q and a short wire rather than a share of the cycle.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max 150 -clock $clock_name $data_inputs
set_input_delay -min 20 -clock $clock_name $data_inputs
set_output_delay -max 150 -clock $clock_name [all_outputs]
set_output_delay -min 0 -clock $clock_name [all_outputs]

# The reset is asserted asynchronously and released through the top-level
# synchronizer, whose own timing covers the release.
set_false_path -from [get_ports rst_ni]
