// Bind list of every checker of the block.

// TOP LEVEL
bind ob_top ob_top_chk u_top_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .book_rst           (u_pub.book_rst),
    .pub_init_done      (u_pub.init_done),
    .intake_en          (u_ingress.cfg_intake_en),
    .init_done_all      (u_ingress.init_done_all),
    .s_msg_tvalid       (s_msg_tvalid),
    .s_msg_tready       (s_msg_tready),
    .s_msg_tdata        (s_msg_tdata),
    .s_msg_tlast        (s_msg_tlast),
    .m_depth_tvalid     (m_depth_tvalid),
    .m_depth_tready     (m_depth_tready),
    .m_depth_tdata      (m_depth_tdata),
    .m_depth_tlast      (m_depth_tlast),
    .m_bbo_tvalid       (m_bbo_tvalid),
    .m_bbo_tready       (m_bbo_tready),
    .m_bbo_tdata        (m_bbo_tdata),
    .m_bbo_tlast        (m_bbo_tlast),
    .s_bbo_rd_valid     (s_bbo_rd_valid),
    .s_bbo_rd_instrument(s_bbo_rd_instrument),
    .m_bbo_rd_valid     (m_bbo_rd_valid),
    .m_bbo_rd_data      (m_bbo_rd_data),
    .s_csr_awvalid      (s_csr_awvalid),
    .s_csr_awready      (s_csr_awready),
    .s_csr_awaddr       (s_csr_awaddr),
    .s_csr_wvalid       (s_csr_wvalid),
    .s_csr_wready       (s_csr_wready),
    .s_csr_wdata        (s_csr_wdata),
    .s_csr_wstrb        (s_csr_wstrb),
    .s_csr_bvalid       (s_csr_bvalid),
    .s_csr_bready       (s_csr_bready),
    .s_csr_bresp        (s_csr_bresp),
    .s_csr_arvalid      (s_csr_arvalid),
    .s_csr_arready      (s_csr_arready),
    .s_csr_araddr       (s_csr_araddr),
    .s_csr_rvalid       (s_csr_rvalid),
    .s_csr_rready       (s_csr_rready),
    .s_csr_rdata        (s_csr_rdata),
    .s_csr_rresp        (s_csr_rresp),
    .irq                (irq),
    .migr_busy          (u_migr.migr_busy),
    .migr_done          (u_migr.migr_done),
    .migr_stall         (u_migr.migr_stall)
);

bind ob_top ob_flow_chk u_flow_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .book_rst      (u_hzd.book_rst),
    .phase         (u_hzd.phase),
    .iss_valid     (u_hzd.iss_valid),
    .iss_op        (u_hzd.iss_op),
    .bk_valid      (u_otab.bk_valid),
    .bk_op         (u_otab.bk_op),
    .res_valid     (u_cold.res_valid),
    .res_none      (u_cold.res_none),
    .res_depth     (u_cold.res_depth),
    .res_bbo_valid (u_cold.res_bbo_valid),
    .hres_none     (u_hot.res_none),
    .hres_valid    (u_hot.res_valid),
    .hres_depth    (u_hot.res_depth),
    .hres_bbo_valid(u_hot.res_bbo_valid),
    .s_msg_tvalid  (s_msg_tvalid),
    .s_msg_tready  (s_msg_tready),
    .m_depth_tvalid(m_depth_tvalid),
    .m_depth_tready(m_depth_tready),
    .m_bbo_tvalid  (m_bbo_tvalid),
    .m_bbo_tready  (m_bbo_tready)
);

bind ob_top ob_retire_chk u_retire_chk (
    .clk       (clk),
    .book_rst  (u_hzd.book_rst),
    .iss_valid (u_hzd.iss_valid),
    .iss_op    (u_hzd.iss_op),
    .res_valid (u_cold.res_valid),
    .res_none  (u_cold.res_none),
    .hres_valid(u_hot.res_valid),
    .hres_none (u_hot.res_none)
);

bind ob_top ob_level_chk u_level_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .book_rst   (u_otab.book_rst),
    .bk_valid   (u_otab.bk_valid),
    .bk_op      (u_otab.bk_op),
    .bk_info    (u_otab.bk_info),
    .res_valid  (u_cold.res_valid),
    .res_none   (u_cold.res_none),
    .res_depth  (u_cold.res_depth),
    .fault_valid(u_cold.fault_valid),
    .fault_inst (u_cold.fault_inst),
    .hfault_valid(u_hot.fault_valid),
    .hfault_inst (u_hot.fault_inst),
    .hres_valid  (u_hot.res_valid),
    .hres_depth  (u_hot.res_depth),
    .dec_valid   (u_otab.dec_valid),
    .dec_op      (u_otab.dec_op),
    .dec_info    (u_otab.dec_info),
    .bucket_we   (u_otab.t3_we_reg),
    .bucket_old  (u_otab.t3_bank_reg ? u_otab.g_bank[1].u_ram.mem[u_otab.t3_row_reg] :
                  u_otab.g_bank[0].u_ram.mem[u_otab.t3_row_reg]),
    .bucket_new  (u_otab.t3_image_reg),
    .cam_we      (u_otab.t3_cam_we_reg),
    .cam_index   (u_otab.t3_cam_index_reg),
    .cam_slot    (u_otab.t3_cam_slot_reg),
    .cam_kill    (u_otab.t3_commit_reg),
    .cam_kill_inst(u_otab.t3_commit_inst)
);

// MIGRATION
// ob_migr_chk sits at the top level because the APPLY bound also follows the
// messages from s_msg through the input FIFO.
bind ob_top ob_migr_chk u_migr_chk (
    .clk           (clk),
    .book_rst      (u_migr.book_rst),
    .hot_valid     (u_migr.hot_valid),
    .hot_inst      (u_migr.hot_inst),
    .hot_apply     (u_migr.hot_apply),
    .bind_valid    (u_migr.bind_valid),
    .bind_inst     (u_migr.bind_inst),
    .bind_busy     (u_migr.bind_busy),
    .copy_req_valid(u_migr.copy_req_valid),
    .copy_req_op   (u_migr.copy_req_op),
    .copy_req_ready(u_migr.copy_req_ready),
    .park_valid    (u_migr.park_valid),
    .park_inst     (u_migr.park_inst),
    .park_path     (u_migr.park_path),
    .park_release  (u_migr.park_release),
    .park_hold     (u_migr.park_hold),
    .replay_idle   (u_migr.replay_idle),
    .park_stall    (u_migr.park_stall),
    .chk_wait_valid(u_migr.chk_wait_valid),
    .chk_wait_inst (u_migr.chk_wait_inst),
    .iss_valid     (u_migr.iss_valid),
    .iss_op        (u_migr.iss_op),
    .credit_ok     (u_migr.credit_ok),
    .migr_busy     (u_migr.migr_busy),
    .migr_inst     (u_migr.migr_inst),
    .migr_pending  (u_migr.migr_pending),
    .migr_done     (u_migr.migr_done),
    .migr_length   (u_migr.migr_length),
    .migr_stall    (u_migr.migr_stall),
    .s_msg_tvalid  (s_msg_tvalid),
    .s_msg_tready  (s_msg_tready),
    .s_msg_tdata   (s_msg_tdata),
    .fifo_rd_valid (u_ingress.u_fifo.rd_valid),
    .fifo_rd_ready (u_ingress.u_fifo.rd_ready)
);

// BOOK PATH
bind ob_side ob_book_chk u_book_chk (
    .clk       (clk),
    .book_rst  (book_rst),
    .in_valid  (in_valid),
    .in_side   (in_side),
    .in_clear  (in_clear),
    .in_row    (in_row),
    .in_state  (in_state),
    .in_sub_v  (in_sub_v),
    .in_sub_qty(in_sub_qty),
    .in_sub_cnt(in_sub_cnt),
    .in_add_v  (in_add_v),
    .in_add_qty(in_add_qty),
    .in_add_cnt(in_add_cnt),
    .in_fill    (in_fill),
    .in_fill_append(in_fill_append),
    .in_fill_price(in_fill_price),
    .in_fill_qty(in_fill_qty),
    .in_fill_cnt(in_fill_cnt),
    .out_valid (out_valid),
    .out_row   (out_row),
    .out_state (out_state),
    .out_kept  (out_kept),
    .out_fault (out_fault),
    .out_report(out_report)
);

// UNIT CHECKERS WITHOUT A BIND OF THEIR OWN
bind ob_cold ob_cold_chk u_cold_chk (.*);

// RESCAN
bind ob_rescan ob_rescan_chk u_rescan_chk (.*);
bind ob_rescan_array ob_refill_chk u_refill_chk (.*);
bind ob_rescan_collect ob_collect_chk u_collect_chk (.*);

// TEST PLAN COVER POINTS
bind ob_top ob_plan_chk u_plan_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .book_rst           (u_hzd.book_rst),
    .iss_valid          (u_hzd.iss_valid),
    .iss_op             (u_hzd.iss_op),
    .m_depth_tvalid     (m_depth_tvalid),
    .m_depth_tready     (m_depth_tready),
    .m_depth_tdata      (m_depth_tdata),
    .m_bbo_tvalid       (m_bbo_tvalid),
    .m_bbo_tready       (m_bbo_tready),
    .m_bbo_tdata        (m_bbo_tdata),
    .migr_busy          (migr_busy),
    .migr_inst          (migr_inst),
    .fault_valid        (u_cold.fault_valid),
    .fault_cause        (fault_cause),
    .hfault_valid       (u_hot.fault_valid),
    .hfault_cause       (hfault_cause),
    .rescan_state       (u_rescan.state_reg),
    .rescan_tracking    (u_rescan.tracking),
    .rescan_abort_clear (u_rescan.abort_clear),
    .rescan_dec_op      (u_rescan.dec_op),
    .rescan_side_done   (u_rescan.side_done),
    .rescan_probe_report(u_rescan.probe_report),
    .rescan_mine_kept   (u_rescan.mine_kept),
    .rescan_mine_beyond (u_rescan.mine_beyond),
    .rescan_fill_last   (u_rescan.fill_last),
    .rescan_migrating   (u_rescan.migrating)
);
