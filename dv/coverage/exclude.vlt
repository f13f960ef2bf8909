`verilator_config
// Coverage is measured on rtl/ alone. The testbench and the checkers are
// left out, and the cover properties of the checkers are kept.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/checkers/*"

// rtl/ob_hot_engine.v has no coverage points, and the modules it shares with
// the cold path are measured there alone. The engine is verilated as a
// library, which dv/tb/run_tests.sh builds without coverage because the
// library's counts were wrong (billions of hits in a test of 14,000 cycles).
