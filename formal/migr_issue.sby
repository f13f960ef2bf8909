[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DOB_CFG_FORMAL -I . --top ob_migr_props ob_daisy.v ob_hzd.v ob_migr.v ob_migr_props.sv
prep -top ob_migr_props
memory_map
opt -fast

[files]
../rtl/ob_defs.vh
../rtl/ob_daisy.v
../rtl/ob_hzd.v
../rtl/ob_migr.v
ob_migr_props.sv
