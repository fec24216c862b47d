# times are in ps, the unit of the standard-cell Liberty files, so those must
# be read before the macro Liberty files, which are in ns

set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk_i]

# port budgets
set input_max [expr {0.2 * $clk_period}]
set input_min 50
set output_max [expr {0.2 * $clk_period}]
set output_min 0

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# rst_ni is released by a reset synchronizer on clk_i outside the block, and its
# input delays above hold for that release. the net is unbuffered until
# placement, where a recovery check would only measure the missing tree, so
# the reset is untimed in synthesis and placement. the layout removes this
# exception before clock tree synthesis and checks recovery and removal from then on.
set_false_path -from [get_ports rst_ni]

# path groups
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out -from $data_inputs -to [all_outputs]
