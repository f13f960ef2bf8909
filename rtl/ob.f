+incdir+rtl
rtl/ob_ram_tile_fakeram.v
rtl/ob_ram_tile_fakeregfile.v
rtl/ob_ram_tile_1rw.v
rtl/ob_ram_tile_1r1w.v
rtl/ob_ram_1rw.v
rtl/ob_ram_1r1w.v
rtl/ob_daisy.v
rtl/ob_plane_pick.v
rtl/ob_rank.v
rtl/ob_hash.v
rtl/ob_msg_fifo.v
rtl/ob_check.v
rtl/ob_ingress.v
rtl/ob_tick_calc.v
rtl/ob_idir.v
rtl/ob_hzd.v
rtl/ob_cam_bank.v
rtl/ob_cam.v
rtl/ob_otab.v
rtl/ob_rebuild.v
rtl/ob_rescan_array.v
rtl/ob_rescan_collect.v
rtl/ob_rescan_queue.v
rtl/ob_rescan.v
rtl/ob_side_acc.v
rtl/ob_side_decide.v
rtl/ob_side_update.v
rtl/ob_side_lane.v
rtl/ob_side.v
rtl/ob_side_report.v
rtl/ob_cold_rows.v
rtl/ob_record_format.v
rtl/ob_cold_record.v
rtl/ob_cold.v
rtl/ob_hot_engine.v
rtl/ob_hot.v
rtl/ob_migr.v
rtl/ob_outq.v
rtl/ob_pub.v
rtl/ob_csr.v
rtl/ob_top.v
