[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DOB_CFG_FORMAL -I . --top ob_path_props ob_ram_tile_1rw.v ob_ram_tile_1r1w.v ob_ram_tile_fakeram.v ob_ram_tile_fakeregfile.v ob_ram_1rw.v ob_ram_1r1w.v ob_daisy.v ob_rank.v ob_cam_bank.v ob_cam.v ob_otab.v ob_side_acc.v ob_side_decide.v ob_side_update.v ob_side_lane.v ob_side.v ob_side_report.v ob_cold_rows.v ob_record_format.v ob_cold_record.v ob_cold.v ob_hot_engine.v ob_hot.v ob_path_props.sv
prep -top ob_path_props

[files]
../rtl/ob_defs.vh
../rtl/ob_ram_tile_1rw.v
../rtl/ob_ram_tile_1r1w.v
../rtl/ob_ram_tile_fakeram.v
../rtl/ob_ram_tile_fakeregfile.v
../rtl/ob_ram_1rw.v
../rtl/ob_ram_1r1w.v
../rtl/ob_daisy.v
../rtl/ob_rank.v
../rtl/ob_cam_bank.v
../rtl/ob_cam.v
../rtl/ob_otab.v
../rtl/ob_side_acc.v
../rtl/ob_side_decide.v
../rtl/ob_side_update.v
../rtl/ob_side_lane.v
../rtl/ob_side.v
../rtl/ob_side_report.v
../rtl/ob_cold_rows.v
../rtl/ob_record_format.v
../rtl/ob_cold_record.v
../rtl/ob_cold.v
../rtl/ob_hot_engine.v
../rtl/ob_hot.v
ob_path_props.sv
