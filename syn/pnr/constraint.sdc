set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# the far side of every port holds a quarter of the cycle at most and 20 ps at least
set io_max [expr {$clk_period * 0.25}]
set io_min 20
set inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
