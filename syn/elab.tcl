set files [list]
foreach line [split [read [open rtl/ob.f]] "\n"] {
  if {[string match "rtl/*.v" $line]} {
    lappend files $line
  }
}

# Macro cells behind the RAM wrappers are read as black boxes
set flow_home /opt/orfs/flow
if {[info exists ::env(FLOW_HOME)]} {
  set flow_home $::env(FLOW_HOME)
}
yosys read_liberty -lib {*}[glob $flow_home/platforms/asap7/lib/NLDM/fake*.lib]

yosys read_slang -D SYNTHESIS -I rtl --top ob_top {*}$files
yosys hierarchy -check -top ob_top
yosys proc
yosys opt_clean

# No latch may come out of the processes
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Undriven and multiply driven nets and combinational loops fail the check
yosys check -assert
yosys stat -top ob_top
