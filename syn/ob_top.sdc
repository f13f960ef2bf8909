# CLOCK
# ASAP7 libraries are in picoseconds, 533 MHz. The flow reads the period for
# ABC from a variable of exactly this name.
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# A fifth of the period is left to the neighbouring blocks on each side.
# The neighbours share the clock, so their outputs can change right after it.
set io_delay [expr {$clk_period * 0.2}]
set_input_delay -max $io_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min 0 -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
