# times are in ps and loads in fF, the units of the standard-cell Liberty
# files, so those must be read before the macro Liberty files, which are in
# ns and pF

set clk_period 3000

# insertion delay of the clock tree at the slow and the fast corner, read off
# the routed layout
set tree_insertion 600
set tree_insertion_fast 340

create_clock -name clk -period $clk_period [get_ports clk_i]

# the neighbouring logic runs on the same clock through a tree like ours.
# its latency is given as source latency, because plain latency on a virtual
# clock is dropped once the tree is built
create_clock -name clk_port -period $clk_period
set_clock_latency -source $tree_insertion [get_clocks clk_port]

# until the tree exists, clk is taken to arrive as late as the tree will
# deliver it, so that synthesis and placement see the port budgets of the
# routed block. propagated clocks ignore this value
set_clock_latency $tree_insertion [get_clocks clk]

# port budgets
set ports_in [all_inputs -no_clocks]
set ports_out [all_outputs]

# the neighbour may use a fifth of the period before and after the block
set input_max [expr {0.2 * $clk_period}]
set output_max [expr {0.2 * $clk_period}]

# the neighbour launches from a register, so its clock-to-output delay and
# wire hold the data at least 100 ps. this covers the skew between its tree
# and ours and the hold time of our registers
set input_min 100

# the outputs are checked for hold against the slow corner's tree latency. at
# the fast corner the neighbour's tree is shorter by the same amount as ours,
# so that difference is given back, less 20 ps for the hold time of the
# neighbour's register and the skew between the trees
set output_min [expr {$tree_insertion - $tree_insertion_fast - 20}]

set_input_delay -clock clk_port -max $input_max $ports_in
set_input_delay -clock clk_port -min $input_min $ports_in
set_output_delay -clock clk_port -max $output_max $ports_out
set_output_delay -clock clk_port -min $output_min $ports_out

# the neighbour drives each input through a small buffer, and each output
# drives 4 fF, the pin of the neighbour's register (0.5 fF) and about 20 um
# of wire. the cell is named without its library, so that each corner takes
# its own
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports_in
set_load 4 $ports_out

# rst_ni is released by a reset synchronizer on clk_i outside the block, and its
# input delays above hold for that release. the net is unbuffered until
# placement, where a recovery check would only measure the missing tree, so
# the reset is untimed in synthesis and placement. the layout removes this
# exception before clock tree synthesis and checks recovery and removal from then on.
set_false_path -from [get_ports rst_ni]

# path groups
set data_inputs [delete_from_list $ports_in [get_ports rst_ni]]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to $ports_out
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out -from $data_inputs -to $ports_out
