`verilator_config
// Coverage is measured on rtl/ alone. The testbench and the checkers are
// left out, and the cover properties of the checkers are kept.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/checkers/*"
