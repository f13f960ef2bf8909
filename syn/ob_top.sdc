current_design ob_top

# CLOCK
# ASAP7 libraries are in picoseconds, 533 MHz.
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# A fifth of the period is left to the neighbouring blocks on each side.
set io_delay [expr {$clock_period * 0.2}]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
