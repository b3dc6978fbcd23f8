current_design dcb_top

set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# ports see a quarter of the cycle outside the block in both directions
set io_max [expr {$clk_period * 0.25}]
set io_min 20
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
