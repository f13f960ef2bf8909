`verilator_config
// Testbench code mixes widths freely in its models and helpers.
lint_off -rule WIDTH -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule IMPLICITSTATIC -file "*dv/tb/*"
