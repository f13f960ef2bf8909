[tasks]
exact
walk
cover

[options]
exact: mode bmc
exact: depth 38
walk: mode bmc
walk: depth 24
cover: mode cover
cover: depth 38

[engines]
smtbmc yices

[script]
exact: read_slang -DOB_CFG_FORMAL -DPROVE_EXACT -I . --top ob_rescan_props ob_ram_1rw.v ob_daisy.v ob_rescan_array.v ob_rescan_collect.v ob_rescan_queue.v ob_rescan.v ob_rescan_props.sv
walk: read_slang -DOB_CFG_FORMAL -DPROVE_WALK -I . --top ob_rescan_props ob_ram_1rw.v ob_daisy.v ob_rescan_array.v ob_rescan_collect.v ob_rescan_queue.v ob_rescan.v ob_rescan_props.sv
cover: read_slang -DOB_CFG_FORMAL -DCOVER -I . --top ob_rescan_props ob_ram_1rw.v ob_daisy.v ob_rescan_array.v ob_rescan_collect.v ob_rescan_queue.v ob_rescan.v ob_rescan_props.sv
prep -top ob_rescan_props
memory_map
opt -fast

[files]
../rtl/ob_defs.vh
../rtl/ob_ram_1rw.v
../rtl/ob_daisy.v
../rtl/ob_rescan_array.v
../rtl/ob_rescan_collect.v
../rtl/ob_rescan_queue.v
../rtl/ob_rescan.v
ob_rescan_props.sv
