[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DOB_CFG_FORMAL -DID_SMALL -I . --top ob_table_props ob_ram_tile_1rw.v ob_ram_tile_fakeram.v ob_ram_1rw.v ob_daisy.v ob_cam_bank.v ob_cam.v ob_otab.v ob_table_props.sv
prep -top ob_table_props

[files]
../rtl/ob_defs.vh
../rtl/ob_ram_tile_1rw.v
../rtl/ob_ram_tile_fakeram.v
../rtl/ob_ram_1rw.v
../rtl/ob_daisy.v
../rtl/ob_cam_bank.v
../rtl/ob_cam.v
../rtl/ob_otab.v
ob_table_props.sv
