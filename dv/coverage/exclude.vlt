`verilator_config
// Coverage is measured on rtl/ alone. The testbench and the checkers are
// left out, and the cover properties of the checkers are kept.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/checkers/*"

// Constant functions that only size parameters. They are evaluated while the
// design is elaborated and never run in simulation, so their lines cannot be hit.
coverage_off -file "*rtl/ob_rank.v" -lines 19-29
coverage_off -file "*rtl/ob_hzd.v" -lines 41-50
