set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# PORT BUDGETS
# Every port faces a register in a neighbouring unit or in the host fabric on the same clock.
# A register-to-register path that crosses the boundary gets half the period on each side, so
# the two -max budgets add up to no more than one period.
# The -min input delay of 25 ps is below the fast-corner clock-to-Q of the asap7 flip-flops
# (about 40 ps), so input hold is checked with margin. The -min output delay of -10 ps makes
# every output hold for 10 ps after the edge, the hold time allowed for the receiving flop.
set_input_delay -max 1560 -clock clk $data_inputs
set_input_delay -min 25 -clock clk $data_inputs
set_output_delay -max 1560 -clock clk [all_outputs]
set_output_delay -min -10 -clock clk [all_outputs]
