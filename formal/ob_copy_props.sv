// Proof wrapper of the copy datapath between the cold rows and the engines.
`include "ob_defs.vh"

module ob_copy_props (
    input logic                 clk,
    input logic                 book_rst,
    input logic                 iss_valid,
    input logic [ `OB_OP_W-1:0] iss_op,
    input logic [`OB_DEC_W-1:0] bk_info,
    input logic                 fill_append,
    input logic [         31:0] fill_price,
    input logic [         31:0] fill_qty,
    input logic [         15:0] fill_cnt,
    input logic                 fill_over,
    input logic                 fill_end
);

  localparam int Engines = `OB_ENGINES;
  localparam int Insts = `OB_INST;
  localparam int Gap = 8;  // frames on each side of a copy kept free of its instrument
  localparam int Stages = 8;  // a copy is followed from issue to F+8
  localparam int IssueToBook = 4;
  localparam int ImageW = 2 * `OB_ROW_W + 2 * `OB_SIDE_W;
  localparam int InstLsb = 16;  // low bit of the instrument field

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) book_rst == !started);

  // PHASE
  logic phase;
  always @(posedge clk) begin
    if (book_rst) phase <= 1'b0;
    else phase <= ~phase;
  end

  // ISSUE TO BOOK STAGE
  // ob_otab hands every operation to the book bus four cycles after issue
  // (a_bk_timing and a_bk_op of ob_flow_chk). The decision is free.
  logic [Stages:1] stage_valid;
  logic [Stages:1][`OB_OP_W-1:0] stage_op;

  always @(posedge clk) begin
    if (book_rst) stage_valid <= '0;
    else stage_valid <= {stage_valid[Stages-1:1], iss_valid};
    stage_op[1] <= iss_op;
    for (int k = 2; k <= Stages; k++) stage_op[k] <= stage_op[k-1];
  end

  wire                     bk_valid = stage_valid[IssueToBook];
  wire  [    `OB_OP_W-1:0] bk_op = stage_op[IssueToBook];

  // DESIGN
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
  logic                    rpt_acted;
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
      .fill_over       (fill_over),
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
      .rpt_acted       (rpt_acted),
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
  logic                  hrpt_acted;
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
      .fill_over       (fill_over),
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
      .hrpt_acted      (hrpt_acted),
      .hrpt_request    (hrpt_request),
      .hrpt_kept       (hrpt_kept),
      .hrpt_beyond     (hrpt_beyond),
      .hrpt_bound      (hrpt_bound),
      .hrpt_fill       (hrpt_fill),
      .hrpt_fill_done  (hrpt_fill_done)
  );

  // STORED BOOKS
  // At the formal size each instrument owns one row bank (instrument[0])
  // of depth one, so the cold book of instrument b is the word of bank b.
  // Each image is {bid row, ask row, bid state, ask state}.
  logic [  Insts-1:0][ImageW-1:0] cold_image;
  logic [Engines-1:0][ImageW-1:0] engine_image;

  assign cold_image[0] = {
    u_cold.u_rows.g_bank[0].g_slice[0].u_bid_row.g_flop.mem[0],
    u_cold.u_rows.g_bank[0].g_slice[0].u_ask_row.g_flop.mem[0],
    u_cold.u_rows.g_bank[0].u_bid_state.g_flop.mem[0],
    u_cold.u_rows.g_bank[0].u_ask_state.g_flop.mem[0]
  };
  assign cold_image[1] = {
    u_cold.u_rows.g_bank[1].g_slice[0].u_bid_row.g_flop.mem[0],
    u_cold.u_rows.g_bank[1].g_slice[0].u_ask_row.g_flop.mem[0],
    u_cold.u_rows.g_bank[1].u_bid_state.g_flop.mem[0],
    u_cold.u_rows.g_bank[1].u_ask_state.g_flop.mem[0]
  };
  assign engine_image[0] = {
    u_hot.g_engine[0].u_engine.bid_row_reg,
    u_hot.g_engine[0].u_engine.ask_row_reg,
    u_hot.g_engine[0].u_engine.bid_state_reg,
    u_hot.g_engine[0].u_engine.ask_state_reg
  };
  assign engine_image[1] = {
    u_hot.g_engine[1].u_engine.bid_row_reg,
    u_hot.g_engine[1].u_engine.ask_row_reg,
    u_hot.g_engine[1].u_engine.bid_state_reg,
    u_hot.g_engine[1].u_engine.ask_state_reg
  };

  wire [ImageW-1:0] load_image = {load_bid_row, load_ask_row, load_bid_state, load_ask_state};

  // OPERATION CLASSES
  function automatic logic is_copy(input logic [`OB_OP_W-1:0] op);
    is_copy = !op[`OB_OP_IS_MSG] && op[`OB_OP_KIND] == `OB_K_COPY;
  endfunction

  function automatic logic is_bind(input logic [`OB_OP_W-1:0] op);
    is_bind = op[`OB_OP_TYPE] == `OB_COPY_BIND;
  endfunction

  function automatic logic in_range(input logic [`OB_OP_W-1:0] op);
    in_range = (op[`OB_OP_INST] >> `OB_INST_W) == 16'd0;
  endfunction

  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire [`OB_INST_W-1:0] iss_index = iss_inst[`OB_INST_W-1:0];
  wire [3:0] iss_path = iss_op[`OB_OP_PATH];
  wire [1:0] iss_kind = iss_op[`OB_OP_KIND];
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  wire iss_copy = iss_valid && is_copy(iss_op);
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_kind == `OB_K_FILL;
  wire iss_walk = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_kind == `OB_K_WALK;
  wire iss_owner = iss_valid && !iss_walk;
  wire iss_row = iss_valid && iss_op[`OB_OP_USE_ROW];
  wire iss_cold = iss_path == `OB_PATH_COLD;

  // BOOK LOCATION
  // Where the book of each instrument is, moved by the copies on the issue
  // bus as in ob_move_chk.
  logic [Insts-1:0][3:0] location;

  always @(posedge clk) begin
    if (book_rst) begin
      for (int inst = 0; inst < Insts; inst++) location[inst] <= `OB_PATH_COLD;
    end else if (iss_copy) begin
      location[iss_index] <= is_bind(iss_op) ? iss_path : `OB_PATH_COLD;
    end
  end

  logic engine_free;
  always @(*) begin
    engine_free = 1'b1;
    for (int inst = 0; inst < Insts; inst++) if (location[inst] == iss_path) engine_free = 1'b0;
  end

  // ISSUE HISTORY
  // The stage registers hold the last Gap frames.
  function automatic logic is_owner(input logic [`OB_OP_W-1:0] op);
    is_owner = op[`OB_OP_IS_MSG] || op[`OB_OP_KIND] != `OB_K_WALK;
  endfunction

  // EPOCH markers and instrument fields above OB_INST_W belong to no
  // instrument, so a copy does not wait for them.
  function automatic logic is_owned(input logic [`OB_OP_W-1:0] op);
    is_owned = is_owner(op) && in_range(op) &&
        !(op[`OB_OP_IS_MSG] && op[`OB_OP_TYPE] == `OB_T_EPOCH);
  endfunction

  logic near_owner;  // an operation that belongs to the instrument in the last Gap frames
  logic near_copy;  // a copy of the instrument in the last Gap frames
  logic copy_before;  // any copy in the last Gap frames
  always @(*) begin
    near_owner  = 1'b0;
    near_copy   = 1'b0;
    copy_before = 1'b0;
    for (int k = 1; k <= Gap; k++) begin
      if (stage_valid[k] && is_copy(stage_op[k])) copy_before = 1'b1;
      if (stage_valid[k] && is_owned(stage_op[k]) && stage_op[k][`OB_OP_INST] == iss_inst)
        near_owner = 1'b1;
      if (stage_valid[k] && is_copy(stage_op[k]) && stage_op[k][`OB_OP_INST] == iss_inst)
        near_copy = 1'b1;
    end
  end

  wire iss_owned = iss_valid && is_owned(iss_op);
  wire owned_last = stage_valid[1] && is_owned(stage_op[1]);
  wire row_last = stage_valid[1] && stage_op[1][`OB_OP_USE_ROW];
  wire [15:0] inst_last = stage_op[1][`OB_OP_INST];

  // ISSUE RULES
  // Nothing issues before the init walk ends (a_row_after_init of
  // ob_cold_chk). Row users of one bank and operations of one instrument
  // never fill consecutive frames (a_iss_row, a_iss_inst_spacing of
  // ob_flow_chk). A copy finds the operations that belong to its instrument
  // drained for 8 frames and none of them follows for 8 frames (a_copy_drained and a_copy_alone of
  // ob_flow_chk, a_copy_drained and a_copy_first of ob_hzd_chk), and two
  // copies are at least nine frames apart (a_copy_apart of ob_copy_chk).
  wire idle = book_rst;

  assume property (@(posedge clk) idle || !iss_valid || cold_init_done);
  assume property (@(posedge clk) idle || !(iss_row && row_last) || iss_inst[0] != inst_last[0]);
  assume property (@(posedge clk) idle || !(iss_owned && owned_last) || iss_inst != inst_last);
  assume property (@(posedge clk) idle || !iss_copy || !near_owner);
  assume property (@(posedge clk) idle || !iss_owned || !near_copy);
  assume property (@(posedge clk) idle || !iss_copy || !copy_before);
  assume property (@(posedge clk) !book_rst || !iss_valid);

  // OPERATION FORMATS
  // Copies as ob_migr builds them (a_copy_fields of ob_migr_chk), fills as
  // ob_rescan does (a_fill_fields of ob_rescan_chk), walk visits without a
  // row (a_walk_format), no row on an engine (a_hot_no_row of
  // ob_ingress_chk), and no fourth kind.
  function automatic logic well_formed(input logic [`OB_OP_W-1:0] op);
    logic [3:0] path;
    logic [1:0] kind;
    logic uses_row;
    logic uses_table;
    logic copy_type;
    path = op[`OB_OP_PATH];
    kind = op[`OB_OP_KIND];
    uses_row = op[`OB_OP_USE_ROW];
    uses_table = op[`OB_OP_USE_OTAB];
    copy_type = op[`OB_OP_TYPE] == `OB_COPY_BIND || op[`OB_OP_TYPE] == `OB_COPY_UNBIND;
    if (path > 4'(Engines)) well_formed = 1'b0;
    else if (op[`OB_OP_IS_MSG])
      // A message of no instrument takes the cold path without a row (a_chk_path,
      // a_chk_epoch_unused and a_chk_reject_unused of ob_ingress_chk)
      well_formed = (path == `OB_PATH_COLD || !uses_row) &&
          ((op[`OB_OP_TYPE] != `OB_T_EPOCH && in_range(op)) ||
           (path == `OB_PATH_COLD && !uses_row));
    else if (kind == `OB_K_WALK) well_formed = uses_table && !uses_row;
    else if (kind == `OB_K_COPY)
      well_formed = uses_row && !uses_table && path != `OB_PATH_COLD && in_range(op) && copy_type;
    else if (kind == `OB_K_FILL)
      well_formed = !uses_table && uses_row == (path == `OB_PATH_COLD) && in_range(op);
    else well_formed = 1'b0;
  endfunction

  assume property (@(posedge clk) !iss_valid || well_formed(iss_op));

  // PATHS
  // Every message that uses a row or an engine, and every fill, goes to the
  // path that holds the book of its instrument (a_move_path of ob_move_chk,
  // a_chk_path of ob_ingress_chk, a_copy_fill_path of ob_copy_chk). Other
  // messages are rejects and markers that pass the cold path without a row.
  // A bind copy takes a cold book to a free engine, and an unbind copy
  // takes a book from its own engine (a_move_copy_source of ob_move_chk).
  wire book_path = iss_path == location[iss_index];
  wire uses_book = iss_msg && (iss_op[`OB_OP_USE_ROW] || !iss_cold);
  wire bind_source = location[iss_index] == `OB_PATH_COLD && engine_free;

  assume property (@(posedge clk) !uses_book || (in_range(iss_op) && book_path));
  assume property (@(posedge clk) !iss_fill || book_path);
  assume property (@(posedge clk) idle || !iss_copy || (is_bind(iss_op) ? bind_source : book_path));

  // TRACKED COPY
  // Copies are at least nine frames apart, so one is followed at a time
  // from the issue bus to F+8 with the book it must move: the cold book of
  // its instrument for a bind and the book of its engine for an unbind,
  // each as it stands at issue.
  logic [ImageW-1:0] moved_image;
  logic [`OB_INST_W-1:0] copy_index;
  logic [`OB_ENGINE_W-1:0] copy_engine;
  logic [1:0] copy_writes;  // row writes of the copy instrument since the copy issued
  logic copy_wrote_moved;  // one of them wrote the moved book with both rows

  wire [`OB_ENGINE_W-1:0] iss_engine = `OB_ENGINE_W'(iss_path - 4'd1);

  function automatic logic copy_at(input int stage);
    copy_at = stage_valid[stage] && is_copy(stage_op[stage]);
  endfunction

  wire bind_at_5 = copy_at(5) && is_bind(stage_op[5]);
  wire bind_at_6 = copy_at(6) && is_bind(stage_op[6]);
  wire unbind_at_5 = copy_at(5) && !is_bind(stage_op[5]);
  wire bind_at_8 = copy_at(8) && is_bind(stage_op[8]);
  wire unbind_at_8 = copy_at(8) && !is_bind(stage_op[8]);
  wire [3:0] path_at_5 = stage_op[5][`OB_OP_PATH];

  // Row writes at the RAM ports of each bank, as {bid row, ask row, states}.
  logic [1:0][2:0] bank_writes;

  assign bank_writes[0] = {
    u_cold.u_rows.g_bank[0].g_slice[0].u_bid_row.g_ahead.en_reg &&
        u_cold.u_rows.g_bank[0].g_slice[0].u_bid_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].u_ask_row.g_ahead.en_reg &&
        u_cold.u_rows.g_bank[0].g_slice[0].u_ask_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[0].u_bid_state.g_ahead.en_reg &&
        u_cold.u_rows.g_bank[0].u_bid_state.g_ahead.we_reg
  };
  assign bank_writes[1] = {
    u_cold.u_rows.g_bank[1].g_slice[0].u_bid_row.g_ahead.en_reg &&
        u_cold.u_rows.g_bank[1].g_slice[0].u_bid_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].u_ask_row.g_ahead.en_reg &&
        u_cold.u_rows.g_bank[1].g_slice[0].u_ask_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[1].u_bid_state.g_ahead.en_reg &&
        u_cold.u_rows.g_bank[1].u_bid_state.g_ahead.we_reg
  };

  wire [ImageW-1:0] write_image = {
    u_cold.wr_bid_row, u_cold.wr_ask_row, u_cold.wr_bid_state, u_cold.wr_ask_state
  };

  logic copy_live;  // a copy issued in the last Stages cycles
  always @(*) begin
    copy_live = 1'b0;
    for (int k = 1; k <= Stages; k++) if (copy_at(k)) copy_live = 1'b1;
  end

  logic unbind_live;  // that copy is an unbind
  always @(*) begin
    unbind_live = 1'b0;
    for (int k = 1; k <= Stages; k++) if (copy_at(k) && !is_bind(stage_op[k])) unbind_live = 1'b1;
  end

  wire [2:0] copy_bank_writes = bank_writes[copy_index];
  wire copy_write = copy_live && copy_bank_writes != 3'b000;
  wire write_both = copy_bank_writes == 3'b111;

  always @(posedge clk) begin
    if (iss_copy) begin
      moved_image <= is_bind(iss_op) ? cold_image[iss_index] : engine_image[iss_engine];
      copy_index  <= iss_index;
      copy_engine <= iss_engine;
    end
    if (book_rst || iss_copy) begin
      copy_writes      <= 2'd0;
      copy_wrote_moved <= 1'b0;
    end else if (copy_write) begin
      if (copy_writes != 2'd3) copy_writes <= copy_writes + 2'd1;
      if (write_both && write_image == moved_image) copy_wrote_moved <= 1'b1;
    end
  end

  // PROPERTIES
  // The engine is loaded exactly once, in B0+1 of its bind copy, and by
  // nothing else. From the cycle after, it holds the cold book of the
  // instrument as the copy found it.
  p_load_once :
  assert property (@(posedge clk)
      idle || (load_valid == bind_at_5 &&
               (!load_valid || 4'(load_engine) == path_at_5 - 4'd1)));

  p_bind_image :
  assert property (@(posedge clk) idle || !bind_at_6 || engine_image[copy_engine] == moved_image);

  // A bind copy writes no row of its instrument.
  p_bind_no_write :
  assert property (@(posedge clk) idle || !bind_at_8 || copy_writes == 2'd0);

  // The engine answers an unbind copy alone, in B0+1. The rows of the
  // instrument are then written exactly once with the book of the engine,
  // and at F+8 they hold it.
  p_unload_once :
  assert property (@(posedge clk) idle || unload_valid == unbind_at_5);

  p_unbind_write :
  assert property (@(posedge clk)
      idle || !unbind_at_8 || (copy_writes == 2'd1 && copy_wrote_moved));

  p_unbind_image :
  assert property (@(posedge clk) idle || !unbind_at_8 || cold_image[copy_index] == moved_image);

  // The engine book goes to the rows only in that write.
  p_unbind_data :
  assert property (@(posedge clk) idle || !u_cold.write_unbind_reg || (copy_write && unbind_live));

  // INDUCTION LEMMAS
  // The stage registers of ob_cold, ob_cold_rows, the RAM wrappers and the
  // engines against the operations held here, and the place of the moved
  // book at each stage of the copy. With them the properties are inductive
  // in two steps. A row port request is formed two cycles before its
  // access, and ob_cold carries the decision bits of the write enables.
  function automatic logic row_user(input logic [`OB_OP_W-1:0] op);
    row_user = op[`OB_OP_USE_ROW] && (!op[`OB_OP_IS_MSG] || op[`OB_OP_PATH] == `OB_PATH_COLD);
  endfunction

  function automatic logic cold_writer(input logic [`OB_OP_W-1:0] op);
    cold_writer = row_user(op) &&
        (op[`OB_OP_IS_MSG] || (is_copy(op) ? !is_bind(op) : op[`OB_OP_KIND] == `OB_K_FILL));
  endfunction

  logic [Stages:1] user_at;
  logic [Stages:1] writer_at;
  logic [Stages:1] unbind_at;
  logic [Stages:1] bank_at;

  always @(*) begin
    for (int k = 1; k <= Stages; k++) begin
      user_at[k]   = stage_valid[k] && row_user(stage_op[k]);
      writer_at[k] = stage_valid[k] && cold_writer(stage_op[k]);
      unbind_at[k] = user_at[k] && is_copy(stage_op[k]) && !is_bind(stage_op[k]);
      bank_at[k]   = stage_op[k][InstLsb];
    end
  end

  // Row port requests of DELAY cycles ago for one bank, as
  // {read, bid row write, ask row write, state write}.
  function automatic logic [3:0] port_request(input int delay, input logic bank,
                                              input logic bid_mod_b2, input logic ask_mod_b2,
                                              input logic bid_mod_b3, input logic ask_mod_b3);
    logic then_phase;
    logic read_f2;
    logic read_f3;
    logic read_here;
    logic write_b2;
    logic write_b3;
    logic write_here;
    logic unbind_here;
    logic bid_here;
    logic ask_here;
    then_phase = phase ^ delay[0];
    read_f2 = user_at[delay] && then_phase == bank_at[delay];
    read_f3 = user_at[delay+1] && then_phase == bank_at[delay+1];
    read_here = read_f2 ? bank_at[delay] == bank : (read_f3 && bank_at[delay+1] == bank);
    write_b2 = writer_at[4+delay] && then_phase != bank_at[4+delay];
    write_b3 = writer_at[5+delay] && then_phase != bank_at[5+delay];
    write_here = write_b2 ? bank_at[4+delay] == bank : (write_b3 && bank_at[5+delay] == bank);
    unbind_here = write_b2 ? unbind_at[4+delay] : unbind_at[5+delay];
    bid_here = write_here && (unbind_here || (write_b2 ? bid_mod_b2 : bid_mod_b3));
    ask_here = write_here && (unbind_here || (write_b2 ? ask_mod_b2 : ask_mod_b3));
    port_request = {read_here, bid_here, ask_here, write_here};
  endfunction

  // Port controls of a bank as {bid enable, bid write, ask enable, ask
  // write, state enable, state write}.
  function automatic logic [5:0] port_controls(input logic [3:0] request);
    port_controls = {
      request[3] || request[2],
      request[2],
      request[3] || request[1],
      request[1],
      request[3] || request[0],
      request[0]
    };
  endfunction

  logic [1:0][5:0] slice_expect;
  logic [1:0][5:0] ram_expect;
  logic [1:0][5:0] slice_regs;
  logic [1:0][5:0] ram_regs;

  wire [3:0] mods_b1 = {
    u_cold.b1_mod_bid_reg, u_cold.b1_mod_ask_reg, u_cold.b2_mod_bid_reg, u_cold.b2_mod_ask_reg
  };
  wire [3:0] mods_b2 = {
    u_cold.b2_mod_bid_reg, u_cold.b2_mod_ask_reg, u_cold.b3_mod_bid_reg, u_cold.b3_mod_ask_reg
  };

  always @(*) begin
    for (int b = 0; b < 2; b++) begin
      slice_expect[b] =
          port_controls(port_request(1, b[0], mods_b1[3], mods_b1[2], mods_b1[1], mods_b1[0]));
      ram_expect[b] =
          port_controls(port_request(2, b[0], mods_b2[3], mods_b2[2], mods_b2[1], mods_b2[0]));
    end
  end

  assign slice_regs[0] = {
    u_cold.u_rows.g_bank[0].g_slice[0].bid_en_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].bid_we_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].ask_en_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].ask_we_reg,
    u_cold.u_rows.g_bank[0].state_en_reg,
    u_cold.u_rows.g_bank[0].state_we_reg
  };
  assign slice_regs[1] = {
    u_cold.u_rows.g_bank[1].g_slice[0].bid_en_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].bid_we_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].ask_en_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].ask_we_reg,
    u_cold.u_rows.g_bank[1].state_en_reg,
    u_cold.u_rows.g_bank[1].state_we_reg
  };
  assign ram_regs[0] = {
    u_cold.u_rows.g_bank[0].g_slice[0].u_bid_row.g_ahead.en_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].u_bid_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].u_ask_row.g_ahead.en_reg,
    u_cold.u_rows.g_bank[0].g_slice[0].u_ask_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[0].u_bid_state.g_ahead.en_reg,
    u_cold.u_rows.g_bank[0].u_bid_state.g_ahead.we_reg
  };
  assign ram_regs[1] = {
    u_cold.u_rows.g_bank[1].g_slice[0].u_bid_row.g_ahead.en_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].u_bid_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].u_ask_row.g_ahead.en_reg,
    u_cold.u_rows.g_bank[1].g_slice[0].u_ask_row.g_ahead.we_reg,
    u_cold.u_rows.g_bank[1].u_bid_state.g_ahead.en_reg,
    u_cold.u_rows.g_bank[1].u_bid_state.g_ahead.we_reg
  };

  // The ask state RAM takes the controls of the bid state RAM.
  wire [3:0] ask_state_ports = {
    u_cold.u_rows.g_bank[0].u_ask_state.g_ahead.en_reg,
    u_cold.u_rows.g_bank[0].u_ask_state.g_ahead.we_reg,
    u_cold.u_rows.g_bank[1].u_ask_state.g_ahead.en_reg,
    u_cold.u_rows.g_bank[1].u_ask_state.g_ahead.we_reg
  };
  wire [3:0] bid_state_ports = {
    u_cold.u_rows.g_bank[0].u_bid_state.g_ahead.en_reg,
    u_cold.u_rows.g_bank[0].u_bid_state.g_ahead.we_reg,
    u_cold.u_rows.g_bank[1].u_bid_state.g_ahead.en_reg,
    u_cold.u_rows.g_bank[1].u_bid_state.g_ahead.we_reg
  };
  wire state_rams_agree = ask_state_ports == bid_state_ports;

  wire [7:1] use_regs = {
    u_cold.b3_use_reg,
    u_cold.b2_use_reg,
    u_cold.b1_use_reg,
    1'b0,
    u_cold.f3_use_reg,
    u_cold.f2_use_reg,
    u_cold.f1_use_reg
  };
  wire [7:1] bank_regs = {
    u_cold.b3_inst_reg,
    u_cold.b2_inst_reg,
    u_cold.b1_inst_reg,
    1'b0,
    u_cold.f3_inst_reg,
    u_cold.f2_inst_reg,
    u_cold.f1_inst_reg
  };
  wire [7:1] users = {user_at[7:5], 1'b0, user_at[3:1]};
  wire [7:1] user_banks = {bank_at[7:5], 1'b0, bank_at[3:1]};
  wire write_b2_due = writer_at[6] && bank_at[6] != phase;
  wire write_b3_due = writer_at[7] && bank_at[7] != phase;

  h_stages :
  assert property (@(posedge clk)
      idle || (use_regs == users && ((bank_regs ^ user_banks) & users) == '0 &&
               u_cold.b1_write_reg == writer_at[5] && u_cold.b2_write_reg == writer_at[6] &&
               u_cold.b1_unbind_reg == unbind_at[5] && u_cold.b2_unbind_reg == unbind_at[6] &&
               u_cold.write_b2_reg == write_b2_due &&
               u_cold.write_unbind_reg == (write_b2_due ? unbind_at[6] :
                                           (write_b3_due && unbind_at[7]))));

  h_row_ports :
  assert property (@(posedge clk)
      idle || (state_rams_agree && slice_regs == slice_expect &&
               (cold_init_done ? ram_regs == ram_expect : ram_regs == '1)));

  // The init walk writes the one word of each bank in the cycle after the
  // reset, and nothing issues before it ends.
  h_init :
  assert property (@(posedge clk)
      idle || (cold_init_done ? !u_cold.u_rows.init_busy_reg :
               (u_cold.u_rows.init_busy_reg && u_cold.u_rows.init_addr_reg == '0 &&
                stage_valid == '0)));

  // Engine e acts in B0+1 only on an operation of its path in B0.
  function automatic logic engine_op(input int stage, input int engine, input logic want_msg);
    engine_op = stage_valid[stage] && stage_op[stage][`OB_OP_PATH] == 4'(engine + 1) &&
        (want_msg ? stage_op[stage][`OB_OP_IS_MSG] :
                    !stage_op[stage][`OB_OP_IS_MSG] && stage_op[stage][`OB_OP_KIND] == `OB_K_FILL);
  endfunction

  logic [Engines-1:0] engines_kept;

  for (genvar e = 0; e < Engines; e++) begin : g_engine_kept
    wire msg = u_hot.g_engine[e].u_engine.a2_msg_reg;
    wire fill = u_hot.g_engine[e].u_engine.a2_fill_reg;
    wire accept = u_hot.g_engine[e].u_engine.a2_accept_reg;
    wire clear = u_hot.g_engine[e].u_engine.a2_clear_reg;
    wire bid_act = u_hot.g_engine[e].u_engine.u_bid.valid_reg;
    wire ask_act = u_hot.g_engine[e].u_engine.u_ask.valid_reg;
    wire unload = u_hot.g_engine[e].u_engine.unload_valid;

    wire msg_due = engine_op(5, e, 1'b1);
    wire fill_due = engine_op(5, e, 1'b0);
    wire unload_due = unbind_at[5] && stage_op[5][`OB_OP_PATH] == 4'(e + 1);

    assign engines_kept[e] = msg == msg_due && fill == fill_due && (!accept || msg) &&
        (!clear || accept) && (!bid_act || accept || fill) && (!ask_act || accept || fill) &&
        unload == unload_due;
  end

  h_engines :
  assert property (@(posedge clk) idle || engines_kept == '1);

  // Operations in flight keep the formats and the issue rules they were
  // issued under.
  logic rules_kept;
  always @(*) begin
    logic [`OB_OP_W-1:0] op;
    logic [`OB_OP_W-1:0] next;
    rules_kept = 1'b1;
    for (int k = 1; k <= Stages; k++) begin
      op = stage_op[k];
      if (stage_valid[k] && !well_formed(op)) rules_kept = 1'b0;
      if (k < Stages && stage_valid[k] && stage_valid[k+1]) begin
        next = stage_op[k+1];
        if (op[`OB_OP_USE_ROW] && next[`OB_OP_USE_ROW] && op[InstLsb] == next[InstLsb])
          rules_kept = 1'b0;
        if (is_owned(op) && is_owned(next) && op[`OB_OP_INST] == next[`OB_OP_INST])
          rules_kept = 1'b0;
      end
      for (int j = 1; j <= Stages; j++) begin
        next = stage_op[j];
        if (j != k && stage_valid[k] && stage_valid[j] && is_copy(op) &&
            (is_copy(next) || (is_owned(next) && next[`OB_OP_INST] == op[`OB_OP_INST])))
          rules_kept = 1'b0;
      end
    end
  end

  h_rules :
  assert property (@(posedge clk) idle || rules_kept);

  // Operations in flight went to the path that holds their book, and a
  // copy in flight has moved it, because nothing of its instrument is
  // within Gap frames of the copy.
  function automatic logic on_book_path(input logic [`OB_OP_W-1:0] op,
                                        input logic [Insts-1:0][3:0] where);
    logic [3:0] path;
    logic [`OB_INST_W-1:0] index;
    path  = op[`OB_OP_PATH];
    index = op[InstLsb+:`OB_INST_W];
    if (is_copy(op))
      on_book_path = in_range(op) && where[index] == (is_bind(op) ? path : `OB_PATH_COLD);
    else if (op[`OB_OP_IS_MSG] && (op[`OB_OP_USE_ROW] || path != `OB_PATH_COLD))
      on_book_path = in_range(op) && where[index] == path;
    else if (!op[`OB_OP_IS_MSG] && op[`OB_OP_KIND] == `OB_K_FILL)
      on_book_path = in_range(op) && where[index] == path;
    else on_book_path = 1'b1;
  endfunction

  // An operation older than the copy in flight saw the location before
  // that copy.
  logic paths_kept;
  logic [Insts-1:0][3:0] location_before;
  always @(*) begin
    logic copy_seen;
    copy_seen = 1'b0;
    location_before = location;
    paths_kept = 1'b1;
    for (int k = 1; k <= Stages; k++) begin
      if (stage_valid[k] && !on_book_path(stage_op[k], copy_seen ? location_before : location))
        paths_kept = 1'b0;
      if (copy_at(k)) begin
        copy_seen = 1'b1;
        location_before[stage_op[k][InstLsb]] = is_bind(stage_op[k]) ? `OB_PATH_COLD :
            stage_op[k][`OB_OP_PATH];
      end
    end
  end

  h_paths :
  assert property (@(posedge clk) idle || paths_kept);

  // The book location names each engine for at most one instrument.
  function automatic logic location_ok(input logic [Insts-1:0][3:0] where);
    location_ok = (where[0] == `OB_PATH_COLD || where[0] != where[1]) &&
        where[0] <= 4'(Engines) && where[1] <= 4'(Engines);
  endfunction

  h_location :
  assert property (@(posedge clk) idle || (location_ok(location) && location_ok(location_before)));

  // Where the moved book is at each stage of the copy. A bind reads its
  // bank in F+2 or F+3 and loads in B0+1. An unbind holds the engine book
  // from B0+1 and writes in F+6 or F+7.
  logic [ImageW-1:0] read_image[2];

  for (genvar b = 0; b < 2; b++) begin : g_read_image
    assign read_image[b] = {
      u_cold.rd_bid_row[b*`OB_ROW_W+:`OB_ROW_W],
      u_cold.rd_ask_row[b*`OB_ROW_W+:`OB_ROW_W],
      u_cold.rd_bid_state[b*`OB_SIDE_W+:`OB_SIDE_W],
      u_cold.rd_ask_state[b*`OB_SIDE_W+:`OB_SIDE_W]
    };
  end

  wire [ImageW-1:0] unbind_image = {
    u_cold.unbind_bid_row_reg,
    u_cold.unbind_ask_row_reg,
    u_cold.unbind_bid_state_reg,
    u_cold.unbind_ask_state_reg
  };

  logic flight_kept;
  always @(*) begin
    logic issue_phase;
    logic early;
    int   read_stage;
    int   write_stage;
    flight_kept = 1'b1;
    for (int k = 1; k <= Stages; k++) begin
      if (copy_at(k)) begin
        issue_phase = phase ^ k[0];
        early = issue_phase == copy_index;
        read_stage = early ? 3 : 4;
        write_stage = early ? 7 : 6;
        if (copy_index != stage_op[k][InstLsb] ||
            4'(copy_engine) != stage_op[k][`OB_OP_PATH] - 4'd1)
          flight_kept = 1'b0;
        if (is_bind(stage_op[k])) begin
          if (cold_image[copy_index] != moved_image || copy_writes != 2'd0) flight_kept = 1'b0;
          if (k >= read_stage && read_image[copy_index] != moved_image) flight_kept = 1'b0;
          if (k >= 5 && load_image != moved_image) flight_kept = 1'b0;
          if (k >= 6 && engine_image[copy_engine] != moved_image) flight_kept = 1'b0;
        end else begin
          if (engine_image[copy_engine] != moved_image) flight_kept = 1'b0;
          if (k >= 6 && unbind_image != moved_image) flight_kept = 1'b0;
          if (k <= write_stage && copy_writes != 2'd0) flight_kept = 1'b0;
          if (k > write_stage &&
              (copy_writes != 2'd1 || !copy_wrote_moved || cold_image[copy_index] != moved_image))
            flight_kept = 1'b0;
        end
      end
    end
  end

  h_flight :
  assert property (@(posedge clk) idle || flight_kept);

  // REACHED STATES
  // A cover run by hand (mode cover) reaches a bind and an unbind copy
  // checked at their last stage, and an operation of the instrument on its
  // new path after each.
  c_bind :
  cover property (@(posedge clk) !idle && bind_at_6);

  c_unbind :
  cover property (@(posedge clk) !idle && unbind_at_8);

  logic [Insts-1:0] after_bind;
  logic [Insts-1:0] after_unbind;

  always @(posedge clk) begin
    if (book_rst) begin
      after_bind   <= '0;
      after_unbind <= '0;
    end else if (iss_copy) begin
      after_bind[iss_index]   <= is_bind(iss_op);
      after_unbind[iss_index] <= !is_bind(iss_op);
    end
  end

  wire iss_book_op = iss_owner && !iss_copy && in_range(iss_op);

  c_engine_after_bind :
  cover property (@(posedge clk) !idle && iss_book_op && !iss_cold && after_bind[iss_index]);

  c_cold_after_unbind :
  cover property (@(posedge clk)
      !idle && iss_book_op && iss_row && iss_cold && after_unbind[iss_index]);

endmodule
