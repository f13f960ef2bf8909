[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOB_CFG_FORMAL -I . --top ob_pub_props ob_ram_1r1w_empty.v ob_outq.v ob_pub.v ob_pub_props.sv
prep -top ob_pub_props

[files]
../rtl/ob_defs.vh
ob_ram_1r1w_empty.v
../rtl/ob_outq.v
../rtl/ob_pub.v
ob_pub_props.sv
