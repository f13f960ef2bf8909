// Bind list of the hot-engine checker, one instance in every engine.

bind ob_hot_engine ob_hot_chk u_hot_chk (
    .clk           (clk),
    .engine_id     (engine_id),
    .book_rst      (book_rst),
    .bk_valid      (bk_valid),
    .bk_op         (bk_op),
    .bk_info       (bk_info),
    .load_valid    (load_valid),
    .load_engine   (load_engine),
    .load_bid_row  (load_bid_row),
    .load_ask_row  (load_ask_row),
    .load_bid_state(load_bid_state),
    .load_ask_state(load_ask_state),
    .bid_row       (bid_row_reg),
    .ask_row       (ask_row_reg),
    .bid_state     (bid_state_reg),
    .ask_state     (ask_state_reg),
    .unload_valid  (unload_valid),
    .unload_bid_row(unload_bid_row),
    .res_valid     (res_valid),
    .res_depth     (res_depth),
    .res_bbo_valid (res_bbo_valid),
    .res_bbo       (res_bbo),
    .fault_valid   (fault_valid),
    .fault_inst    (fault_inst)
);
