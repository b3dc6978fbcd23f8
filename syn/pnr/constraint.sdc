set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# the far side of every port uses a quarter of the cycle at most
set io_max [expr {$clk_period * 0.25}]
set inputs [all_inputs -no_clocks]

# An input is launched by a flop behind the same clock tree as the unit, so it
# changes no earlier than the tree insertion delay (about 200 ps at the slow
# corner) plus clock-to-output. A 20 ps minimum would make every input a hold
# violation once the clock is propagated.
set in_min 250
set out_min 20

set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $in_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
