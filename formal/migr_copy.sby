[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DOB_CFG_FORMAL -I . --top ob_copy_props ob_ram_1rw.v ob_side_lane_free.v ob_side_free.v ob_side_report.v ob_cold_rows.v ob_record_format.v ob_cold_record.v ob_cold.v ob_hot_engine.v ob_hot.v ob_copy_props.sv
prep -top ob_copy_props

[files]
../rtl/ob_defs.vh
../rtl/ob_ram_1rw.v
ob_side_lane_free.v
ob_side_free.v
../rtl/ob_side_report.v
../rtl/ob_cold_rows.v
../rtl/ob_record_format.v
../rtl/ob_cold_record.v
../rtl/ob_cold.v
../rtl/ob_hot_engine.v
../rtl/ob_hot.v
ob_copy_props.sv
