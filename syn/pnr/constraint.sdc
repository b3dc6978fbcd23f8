set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# the far side of every port uses a quarter of the cycle at most
set io_max [expr {$clk_period * 0.25}]
set inputs [all_inputs -no_clocks]

# Port delays are measured from a clock pin of the unit rather than from the
# clock port, because the flops on the far side sit on a tree balanced with
# this one. From the clock port, every input check would be credited with the
# unit's own insertion delay (59 to 172 ps at the fast corner, growing with the
# unit) and every output check charged with it.
set clock_pin [lindex [all_registers -clock_pins] 0]

# Every input is driven by a flop on the far side, so its earliest change is
# that flop's clock-to-output delay at the fast corner. Synthesis maps flops to
# DFFHQx4_ASAP7_75t_R (46 ps at least), and 32 ps is the smallest entry of
# DFFHQNx1_ASAP7_75t_R, the fastest flop of the library.
set in_min 32

# Every output is captured by a flop on the far side, so it must not change
# before that flop's hold time has passed. 34 ps is the largest hold entry of
# DFFHQx4_ASAP7_75t_R, the flop synthesis maps to, at the fast corner, and the
# minimum output delay is its negative.
set out_min -34

set_input_delay -max $io_max -clock core_clock -reference_pin $clock_pin $inputs
set_input_delay -min $in_min -clock core_clock -reference_pin $clock_pin $inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $clock_pin [all_outputs]
set_output_delay -min $out_min -clock core_clock -reference_pin $clock_pin [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
