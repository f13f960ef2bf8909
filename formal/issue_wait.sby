[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOB_CFG_FORMAL -DOB_WAIT_LIMIT=24 -I . --top ob_wait_props ob_daisy.v ob_hzd.v ob_wait_props.sv
prep -top ob_wait_props

[files]
../rtl/ob_defs.vh
../rtl/ob_daisy.v
../rtl/ob_hzd.v
ob_wait_props.sv
