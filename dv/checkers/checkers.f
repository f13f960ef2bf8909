+incdir+rtl
dv/checkers/ob_top_chk.sv
dv/checkers/ob_flow_chk.sv
dv/checkers/ob_level_chk.sv
dv/checkers/ob_book_chk.sv
dv/checkers/ob_ingress_chk.sv
dv/checkers/ob_otab_chk.sv
dv/checkers/ob_idir_chk.sv
dv/checkers/ob_hzd_chk.sv
dv/checkers/ob_rebuild_chk.sv
dv/checkers/ob_purge_chk.sv
dv/checkers/ob_cold_chk.sv
dv/checkers/ob_pub_chk.sv
dv/checkers/ob_outq_chk.sv
dv/checkers/ob_migr_chk.sv
dv/checkers/ob_retire_chk.sv
dv/checkers/ob_hot_chk.sv
dv/checkers/ob_csr_chk.sv
dv/checkers/ob_refill_chk.sv
dv/checkers/ob_collect_chk.sv
dv/checkers/ob_rescan_chk.sv
dv/checkers/ob_plan_chk.sv
dv/checkers/ob_wait_chk.sv
dv/checkers/ob_move_chk.sv
dv/checkers/ob_copy_chk.sv
dv/checkers/ob_binds.sv
dv/checkers/ob_hot_binds.sv
dv/checkers/ob_otab_bind.sv
