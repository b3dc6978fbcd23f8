set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# the far side of every port uses a quarter of the cycle at most
set io_max [expr {$clk_period * 0.25}]
set inputs [all_inputs -no_clocks]

# Inputs come from flops on a tree balanced with this unit's own. The minimum is
# the smallest fast-corner insertion delay seen after clock tree synthesis
# (59 ps, link receive credits), and clock-to-output covers the skew.
set in_min 60
set out_min 20

set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $in_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
