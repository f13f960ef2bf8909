// Bind of the order-table checker, shared by the unit bench and the top level.

bind ob_otab ob_otab_chk u_otab_chk (
    .*,
    .late_valid      (late_valid_reg),
    .read_valid      (rd_valid),
    .read_touch      (rd_touch),
    .read_bank       (rd_bank),
    .dec_late        (dec_late_reg),
    .forward         (t1_forward),
    .lookup_late     (t1_late_reg),
    .write_valid     (t3_we_reg),
    .write_bank      (t3_bank_reg),
    .lookup_valid    (t1_touch_reg),
    .cam_match       (u_cam.match),
    .decide_touch    (t2_touch_reg),
    .decide_op       (t2_op_reg),
    .decide_way_hit  (t2_way_hit_reg),
    .decide_cam_hit  (t2_cam_hit_reg),
    .decide_cam_index(t2_cam_index_reg),
    .decide_slot     (t2_hit_slot_reg),
    .cam_write       (t3_cam_we_reg),
    .cam_write_index (t3_cam_index_reg),
    .commit          (t3_commit_reg),
    .commit_inst     (t3_commit_inst)
);
