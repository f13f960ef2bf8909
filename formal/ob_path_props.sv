// Proof wrapper of the book paths from the issue bus to the result buses.
`include "ob_defs.vh"

module ob_path_props (
    input logic                            clk,
    input logic                            book_rst,
    input logic                            iss_next_valid,
    input logic [            `OB_OP_W-1:0] iss_next_op,
    input logic [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    input logic [    `OB_PURGE_MASK_W-1:0] purge_mask,
    input logic [                     7:0] cam_rd_row,
    input logic                            fill_append,
    input logic [                    31:0] fill_price,
    input logic [                    31:0] fill_qty,
    input logic [                    15:0] fill_cnt,
    input logic                            fill_end
);

  // Issue to the cold result in F+7 and to the hot result in F+6, as in
  // ob_flow_chk and ob_hot_chk. Both are far inside the 39 cycles that
  // ob_retire_chk allows, so a fixed latency proves the retirement bound.
  localparam int ColdLatency = 7;
  localparam int HotLatency = 6;

  // PHASE
  // ob_hzd starts the phase at 0 after book_rst and toggles it every cycle.
  logic phase;
  always @(posedge clk) begin
    if (book_rst) phase <= 1'b0;
    else phase <= ~phase;
  end

  // ISSUE REGISTER
  // Operations enter at the inputs of the issue register, as ob_hzd drives
  // them, and reach the issue bus one cycle later.
  logic                iss_valid;
  logic [`OB_OP_W-1:0] iss_op;
  always @(posedge clk) begin
    iss_valid <= !book_rst && iss_next_valid;
    if (iss_next_valid) iss_op <= iss_next_op;
  end

  // DESIGN
  logic                          dec_valid;
  logic [          `OB_OP_W-1:0] dec_op;
  logic [         `OB_DEC_W-1:0] dec_info;
  logic                          bk_valid;
  logic [          `OB_OP_W-1:0] bk_op;
  logic [         `OB_DEC_W-1:0] bk_info;
  logic [           `OB_CAM_W:0] cam_used;
  logic [       `OB_ORDER_W-1:0] way_count;
  logic                          otab_init_done;
  logic [         `OB_CAM_W-1:0] dec_cam_index;
  logic [`OB_WAYS*`OB_SLOT_W-1:0] dec_image;
  logic [`OB_WAYS*`OB_SLOT_W-1:0] cam_rd_image;

  ob_otab u_otab (
      .clk           (clk),
      .book_rst      (book_rst),
      .phase         (phase),
      .iss_valid     (iss_valid),
      .iss_op        (iss_op),
      .iss_next_valid(!book_rst && iss_next_valid),
      .iss_next_op   (iss_next_op),
      .purge_inst    (purge_inst),
      .purge_mask    (purge_mask),
      .dec_valid     (dec_valid),
      .dec_op        (dec_op),
      .dec_info      (dec_info),
      .bk_valid      (bk_valid),
      .bk_op         (bk_op),
      .bk_info       (bk_info),
      .cam_used      (cam_used),
      .way_count     (way_count),
      .init_done     (otab_init_done),
      .dec_cam_index (dec_cam_index),
      .dec_image     (dec_image),
      .cam_rd_row    (cam_rd_row),
      .cam_rd_image  (cam_rd_image)
  );

  logic                    res_valid;
  logic                    res_none;
  logic [  `OB_DREC_W-1:0] res_depth;
  logic                    res_bbo_valid;
  logic [  `OB_BREC_W-1:0] res_bbo;
  logic                    fault_valid;
  logic [            15:0] fault_inst;
  logic [  `OB_CAUSES-1:0] fault_cause;
  logic                    rpt_valid;
  logic [  `OB_INST_W-1:0] rpt_inst;
  logic                    rpt_side;
  logic                    rpt_request;
  logic [   `OB_LEVEL_W:0] rpt_kept;
  logic                    rpt_beyond;
  logic [            31:0] rpt_bound;
  logic                    rpt_fill;
  logic                    rpt_fill_done;
  logic                    load_valid;
  logic [`OB_ENGINE_W-1:0] load_engine;
  logic [   `OB_ROW_W-1:0] load_bid_row;
  logic [   `OB_ROW_W-1:0] load_ask_row;
  logic [  `OB_SIDE_W-1:0] load_bid_state;
  logic [  `OB_SIDE_W-1:0] load_ask_state;
  logic                    unload_valid;
  logic [   `OB_ROW_W-1:0] unload_bid_row;
  logic [   `OB_ROW_W-1:0] unload_ask_row;
  logic [  `OB_SIDE_W-1:0] unload_bid_state;
  logic [  `OB_SIDE_W-1:0] unload_ask_state;
  logic                    cold_init_done;

  ob_cold u_cold (
      .clk             (clk),
      .book_rst        (book_rst),
      .phase           (phase),
      .iss_valid       (iss_valid),
      .iss_op          (iss_op),
      .bk_valid        (bk_valid),
      .bk_op           (bk_op),
      .bk_info         (bk_info),
      .fill_append     (fill_append),
      .fill_price      (fill_price),
      .fill_qty        (fill_qty),
      .fill_cnt        (fill_cnt),
      .fill_over       (1'b0),
      .fill_end        (fill_end),
      .res_valid       (res_valid),
      .res_none        (res_none),
      .res_depth       (res_depth),
      .res_bbo_valid   (res_bbo_valid),
      .res_bbo         (res_bbo),
      .fault_valid     (fault_valid),
      .fault_inst      (fault_inst),
      .fault_cause     (fault_cause),
      .rpt_valid       (rpt_valid),
      .rpt_inst        (rpt_inst),
      .rpt_side        (rpt_side),
      .rpt_request     (rpt_request),
      .rpt_kept        (rpt_kept),
      .rpt_beyond      (rpt_beyond),
      .rpt_bound       (rpt_bound),
      .rpt_fill        (rpt_fill),
      .rpt_fill_done   (rpt_fill_done),
      .load_valid      (load_valid),
      .load_engine     (load_engine),
      .load_bid_row    (load_bid_row),
      .load_ask_row    (load_ask_row),
      .load_bid_state  (load_bid_state),
      .load_ask_state  (load_ask_state),
      .unload_valid    (unload_valid),
      .unload_bid_row  (unload_bid_row),
      .unload_ask_row  (unload_ask_row),
      .unload_bid_state(unload_bid_state),
      .unload_ask_state(unload_ask_state),
      .init_done       (cold_init_done)
  );

  logic                  hres_valid;
  logic                  hres_none;
  logic [`OB_DREC_W-1:0] hres_depth;
  logic                  hres_bbo_valid;
  logic [`OB_BREC_W-1:0] hres_bbo;
  logic                  hfault_valid;
  logic [          15:0] hfault_inst;
  logic [`OB_CAUSES-1:0] hfault_cause;
  logic                  hrpt_valid;
  logic [`OB_INST_W-1:0] hrpt_inst;
  logic                  hrpt_side;
  logic                  hrpt_request;
  logic [ `OB_LEVEL_W:0] hrpt_kept;
  logic                  hrpt_beyond;
  logic [          31:0] hrpt_bound;
  logic                  hrpt_fill;
  logic                  hrpt_fill_done;

  ob_hot u_hot (
      .clk             (clk),
      .book_rst        (book_rst),
      .bk_valid        (bk_valid),
      .bk_op           (bk_op),
      .bk_info         (bk_info),
      .fill_append     (fill_append),
      .fill_price      (fill_price),
      .fill_qty        (fill_qty),
      .fill_cnt        (fill_cnt),
      .fill_over       (1'b0),
      .fill_end        (fill_end),
      .load_valid      (load_valid),
      .load_engine     (load_engine),
      .load_bid_row    (load_bid_row),
      .load_ask_row    (load_ask_row),
      .load_bid_state  (load_bid_state),
      .load_ask_state  (load_ask_state),
      .unload_valid    (unload_valid),
      .unload_bid_row  (unload_bid_row),
      .unload_ask_row  (unload_ask_row),
      .unload_bid_state(unload_bid_state),
      .unload_ask_state(unload_ask_state),
      .res_valid       (hres_valid),
      .res_none        (hres_none),
      .res_depth       (hres_depth),
      .res_bbo_valid   (hres_bbo_valid),
      .res_bbo         (hres_bbo),
      .fault_valid     (hfault_valid),
      .fault_inst      (hfault_inst),
      .fault_cause     (hfault_cause),
      .hrpt_valid      (hrpt_valid),
      .hrpt_inst       (hrpt_inst),
      .hrpt_side       (hrpt_side),
      .hrpt_request    (hrpt_request),
      .hrpt_kept       (hrpt_kept),
      .hrpt_beyond     (hrpt_beyond),
      .hrpt_bound      (hrpt_bound),
      .hrpt_fill       (hrpt_fill),
      .hrpt_fill_done  (hrpt_fill_done)
  );

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || book_rst);

  // ISSUE RULES
  // The frame rules of ob_hzd that ob_flow_chk asserts: nothing issues
  // before both init walks end, one lookup per cycle, one read per bank and
  // cycle, row banks and instruments apart in consecutive frames (a message
  // of no instrument is kept apart from none), and a path field that names
  // the cold path or an engine.
  logic row_prev;
  logic row_bank_prev;
  logic late_prev;
  logic late_table_prev;
  logic late_bank_prev;
  logic owned_prev;
  logic [15:0] inst_prev;

  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire iss_table = iss_valid && iss_op[`OB_OP_USE_OTAB];
  wire iss_row = iss_valid && iss_op[`OB_OP_USE_ROW];
  wire iss_unowned = iss_op[`OB_OP_IS_MSG] &&
      (iss_op[`OB_OP_TYPE] == `OB_T_EPOCH || iss_inst >= `OB_INST);
  wire iss_owned = iss_valid && !iss_unowned &&
      (iss_op[`OB_OP_IS_MSG] || iss_op[`OB_OP_KIND] != `OB_K_WALK);
  wire read_now_table = iss_table && iss_op[`OB_OP_BANK] == phase;
  wire iss_late = iss_valid && (iss_op[`OB_OP_USE_OTAB] ? iss_op[`OB_OP_BANK] != phase : late_prev);

  always @(posedge clk) begin
    if (book_rst) begin
      row_prev <= 1'b0;
      late_prev <= 1'b0;
      late_table_prev <= 1'b0;
      owned_prev <= 1'b0;
    end else begin
      row_prev <= iss_row;
      late_prev <= iss_late;
      late_table_prev <= iss_late && iss_table;
      owned_prev <= iss_owned;
    end
    row_bank_prev <= iss_inst[0];
    late_bank_prev <= iss_op[`OB_OP_BANK];
    inst_prev <= iss_inst;
  end

  wire idle = !started || book_rst;

  assume property (@(posedge clk) idle || !iss_valid || (otab_init_done && cold_init_done));
  assume property (@(posedge clk) idle || !iss_valid || iss_op[`OB_OP_PATH] <= `OB_ENGINES);
  assume property (@(posedge clk) idle || !(read_now_table && late_prev));
  assume property (@(posedge clk)
      idle || !(late_table_prev && read_now_table) || iss_op[`OB_OP_BANK] != late_bank_prev);
  assume property (@(posedge clk) idle || !(iss_row && row_prev) || iss_inst[0] != row_bank_prev);
  assume property (@(posedge clk) idle || !(iss_owned && owned_prev) || iss_inst != inst_prev);
  assume property (@(posedge clk) !book_rst || !iss_valid);

  // OPERATION FORMATS
  // Walk visits read the table only, copies the rows only, a fill uses the
  // rows on the cold path, a message on an engine never uses the rows, and a
  // message of no instrument uses neither (ob_hzd, ob_migr, ob_rescan and
  // ob_check build them so).
  wire [1:0] iss_kind = iss_op[`OB_OP_KIND];
  wire iss_cold_path = iss_op[`OB_OP_PATH] == `OB_PATH_COLD;

  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_kind != 2'd3);
  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_kind != `OB_K_WALK ||
      (iss_op[`OB_OP_USE_OTAB] && !iss_op[`OB_OP_USE_ROW]));
  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_kind != `OB_K_COPY ||
      (!iss_op[`OB_OP_USE_OTAB] && iss_op[`OB_OP_USE_ROW]));
  assume property (@(posedge clk)
      !iss_valid || iss_op[`OB_OP_IS_MSG] || iss_kind != `OB_K_FILL ||
      (!iss_op[`OB_OP_USE_OTAB] && iss_op[`OB_OP_USE_ROW] == iss_cold_path));
  assume property (@(posedge clk)
      !iss_valid || !iss_op[`OB_OP_IS_MSG] || iss_cold_path || !iss_op[`OB_OP_USE_ROW]);
  assume property (@(posedge clk)
      !iss_valid || !iss_unowned || (!iss_op[`OB_OP_USE_OTAB] && !iss_op[`OB_OP_USE_ROW]));

  // EXPECTED RESULTS
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_FILL;
  wire iss_owed = (iss_valid && iss_op[`OB_OP_IS_MSG]) || iss_fill;
  wire iss_cold = iss_owed && iss_op[`OB_OP_PATH] == `OB_PATH_COLD;
  wire iss_hot = iss_owed && iss_op[`OB_OP_PATH] != `OB_PATH_COLD;

  logic [ColdLatency-1:0] cold_owed;
  logic [ColdLatency-1:0] cold_fill;
  logic [HotLatency-1:0] hot_owed;
  logic [HotLatency-1:0] hot_fill;

  always @(posedge clk) begin
    if (book_rst) begin
      cold_owed <= '0;
      cold_fill <= '0;
      hot_owed  <= '0;
      hot_fill  <= '0;
    end else begin
      cold_owed <= {cold_owed[ColdLatency-2:0], iss_cold};
      cold_fill <= {cold_fill[ColdLatency-2:0], iss_cold && iss_fill};
      hot_owed  <= {hot_owed[HotLatency-2:0], iss_hot};
      hot_fill  <= {hot_fill[HotLatency-2:0], iss_hot && iss_fill};
    end
  end

  // PROPERTIES
  // The late frame of the issue rules is the one that ob_otab holds. This
  // helper lets the induction drop states in which the two disagree.
  p_late_frame :
  assert property (@(posedge clk) idle || late_prev == u_otab.late_valid_reg);

  // Exactly one result, a record or for a fill possibly none, in the fixed
  // result cycle of each path, and none in any other cycle.
  p_cold_retire :
  assert property (@(posedge clk)
      idle || ((res_valid || res_none) == cold_owed[ColdLatency-1] && !(res_valid && res_none) &&
               (!res_none || cold_fill[ColdLatency-1])));

  p_hot_retire :
  assert property (@(posedge clk)
      idle || ((hres_valid || hres_none) == hot_owed[HotLatency-1] &&
               !(hres_valid && hres_none) && (!hres_none || hot_fill[HotLatency-1])));

endmodule
