// Hot-book engine holding both sides of one instrument in flops.
`include "ob_defs.vh"

module ob_hot_engine (
    input  wire                    clk,
    input  wire                    book_rst,
    input  wire [`OB_ENGINE_W-1:0] engine_id,
    input  wire                    bk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The book bus is shared by every path, and the engine takes only the
    // fields it needs.
    input  wire [    `OB_OP_W-1:0] bk_op,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `OB_DEC_W-1:0] bk_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    fill_append,
    input  wire [            31:0] fill_price,
    input  wire [            31:0] fill_qty,
    input  wire [            15:0] fill_cnt,
    input  wire                    fill_over,
    input  wire                    fill_end,
    input  wire                    load_valid,
    input  wire [`OB_ENGINE_W-1:0] load_engine,
    input  wire [   `OB_ROW_W-1:0] load_bid_row,
    input  wire [   `OB_ROW_W-1:0] load_ask_row,
    input  wire [  `OB_SIDE_W-1:0] load_bid_state,
    input  wire [  `OB_SIDE_W-1:0] load_ask_state,
    output reg                     unload_valid,
    output wire [   `OB_ROW_W-1:0] unload_bid_row,
    output wire [   `OB_ROW_W-1:0] unload_ask_row,
    output wire [  `OB_SIDE_W-1:0] unload_bid_state,
    output wire [  `OB_SIDE_W-1:0] unload_ask_state,
    output reg                     res_valid,
    output reg                     res_none,
    output reg  [  `OB_DREC_W-1:0] res_depth,
    output reg                     res_bbo_valid,
    output reg  [  `OB_BREC_W-1:0] res_bbo,
    output reg                     fault_valid,
    output reg  [            15:0] fault_inst,
    output reg  [  `OB_CAUSES-1:0] fault_cause,
    output wire                    rpt_valid,
    output wire [  `OB_INST_W-1:0] rpt_inst,
    output wire                    rpt_side,
    output wire                    rpt_acted,
    output wire                    rpt_request,
    output wire [   `OB_LEVEL_W:0] rpt_kept,
    output wire                    rpt_beyond,
    output wire [            31:0] rpt_bound,
    output wire                    rpt_fill,
    output wire                    rpt_fill_done
);

  localparam integer LVL_W = `OB_LVL_W;
  localparam integer ROW_W = `OB_ROW_W;
  localparam integer SIDE_W = `OB_SIDE_W;
  localparam integer CHG_W = `OB_CHG_W;
  localparam integer KEPT_W = `OB_LEVEL_W + 1;
  localparam integer SRPT_W = `OB_SRPT_W;
  localparam integer INST_W = `OB_INST_W;
  localparam integer CAUSES = `OB_CAUSES;
  localparam integer LAST_PUB = (`OB_PUB - 1) * LVL_W;
  localparam [KEPT_W-1:0] PUB_LEVELS = `OB_PUB;
  localparam [SIDE_W-1:0] CLEAR_MASK = {{(SIDE_W - 1) {1'b0}}, 1'b1} << `OB_SIDE_PSTALE;

  // STORAGE
  // Written by the load port before the engine is used, so it is not reset.
  reg  [ ROW_W-1:0] bid_row_reg;
  reg  [ ROW_W-1:0] ask_row_reg;
  reg  [SIDE_W-1:0] bid_state_reg;
  reg  [SIDE_W-1:0] ask_state_reg;

  wire [ LVL_W-1:0] bid_first = bid_row_reg[0+:LVL_W];
  wire [ LVL_W-1:0] ask_first = ask_row_reg[0+:LVL_W];
  wire [      31:0] bid_second_price = bid_row_reg[LVL_W+:32];
  wire [      31:0] ask_second_price = ask_row_reg[LVL_W+:32];
  wire [      15:0] bid_last_count = bid_row_reg[LAST_PUB+64+:16];
  wire [      15:0] ask_last_count = ask_row_reg[LAST_PUB+64+:16];

  // B0 OPERATION
  wire [       3:0] my_path = {{(4 - `OB_ENGINE_W) {1'b0}}, engine_id} + 4'd1;
  wire [       3:0] op_type = bk_op[`OB_OP_TYPE];
  wire [       3:0] op_reason = bk_info[`OB_DEC_REJ];
  wire              op_side = bk_info[`OB_DEC_SIDE];
  wire              mine = bk_valid && (bk_op[`OB_OP_PATH] == my_path);
  wire              op_msg = mine && bk_op[`OB_OP_IS_MSG];
  wire              op_copy = mine && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_COPY);
  wire              op_fill = mine && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_FILL);
  wire              op_unbind = op_copy && (op_type == `OB_COPY_UNBIND);
  wire              op_accept = op_msg && (op_reason == `OB_R_NONE);
  wire              clear_type = (op_type == `OB_T_CLEAR) || (op_type == `OB_T_SNAP_BEGIN);
  wire              info_type = (op_type == `OB_T_SNAP_END) || (op_type == `OB_T_EPOCH);
  wire              op_clear = op_accept && clear_type;
  wire              op_act = (op_accept && !clear_type && !info_type) || op_fill;

  wire              load_here = load_valid && (load_engine == engine_id);

  // A1 AND A2 LANES, ONE PER SIDE
  // The decision prices fan out to every cell of both sides of every engine,
  // so the buffer tree ahead of the cell compares is a long part of A1.
  wire              bid_best_valid;
  wire              bid_best_new;
  wire              bid_best_next;
  wire              bid_best_sub;
  wire              bid_best_add;
  wire              bid_acted;
  wire [ ROW_W-1:0] bid_row_next;
  wire [SIDE_W-1:0] bid_state_next;
  wire [ CHG_W-1:0] bid_chg0;
  wire [ CHG_W-1:0] bid_chg1;
  wire [ CHG_W-1:0] bid_chg2;
  wire [KEPT_W-1:0] bid_kept;
  wire              bid_fault;
  wire [CAUSES-1:0] bid_fault_cause;
  wire [      31:0] bid_sub_qty;
  wire [      31:0] bid_add_qty;
  wire [SRPT_W-1:0] bid_report;

  ob_side_lane u_bid (
      .clk            (clk),
      .book_rst       (book_rst),
      .in_valid       (op_act && (op_side == `OB_SIDE_BID)),
      .in_side        (`OB_SIDE_BID),
      .in_clear       (1'b0),
      .in_row         (bid_row_reg),
      .in_beyond_count(bid_state_reg[`OB_SIDE_BCNT]),
      .in_bound       (bid_state_reg[`OB_SIDE_BOUND]),
      .in_sub_v       (bk_info[`OB_DEC_SUB_V]),
      .in_sub_price   (bk_info[`OB_DEC_SUB_PRICE]),
      .in_sub_qty     (bk_info[`OB_DEC_SUB_QTY]),
      .in_sub_cnt     (bk_info[`OB_DEC_SUB_CNT]),
      .in_add_v       (bk_info[`OB_DEC_ADD_V]),
      .in_add_price   (bk_info[`OB_DEC_ADD_PRICE]),
      .in_add_qty     (bk_info[`OB_DEC_ADD_QTY]),
      .in_add_cnt     (bk_info[`OB_DEC_ADD_CNT]),
      .in_fill        (op_fill),
      .in_fill_append (fill_append),
      .in_fill_end    (fill_end),
      .in_fill_price  (fill_price),
      .in_fill_qty    (fill_qty),
      .in_fill_cnt    (fill_cnt),
      .in_fill_over   (fill_over),
      .a1_best_valid  (bid_best_valid),
      .a1_best_new    (bid_best_new),
      .a1_best_next   (bid_best_next),
      .a1_best_sub    (bid_best_sub),
      .a1_best_add    (bid_best_add),
      .a2_row         (bid_row_reg),
      .a2_state       (bid_state_reg),
      .a2_valid       (bid_acted),
      .a2_row_next    (bid_row_next),
      .a2_state_next  (bid_state_next),
      .a2_chg0        (bid_chg0),
      .a2_chg1        (bid_chg1),
      .a2_chg2        (bid_chg2),
      .a2_kept        (bid_kept),
      .a2_fault       (bid_fault),
      .a2_fault_cause (bid_fault_cause),
      .a2_sub_qty     (bid_sub_qty),
      .a2_add_qty     (bid_add_qty),
      .a2_report      (bid_report)
  );

  wire ask_best_valid;
  wire ask_best_new;
  wire ask_best_next;
  wire ask_best_sub;
  wire ask_best_add;
  wire ask_acted;
  wire [ROW_W-1:0] ask_row_next;
  wire [SIDE_W-1:0] ask_state_next;
  wire [CHG_W-1:0] ask_chg0;
  wire [CHG_W-1:0] ask_chg1;
  wire [CHG_W-1:0] ask_chg2;
  wire [KEPT_W-1:0] ask_kept;
  wire ask_fault;
  wire [CAUSES-1:0] ask_fault_cause;
  wire [31:0] ask_sub_qty;
  wire [31:0] ask_add_qty;
  wire [SRPT_W-1:0] ask_report;

  ob_side_lane u_ask (
      .clk            (clk),
      .book_rst       (book_rst),
      .in_valid       (op_act && (op_side == `OB_SIDE_ASK)),
      .in_side        (`OB_SIDE_ASK),
      .in_clear       (1'b0),
      .in_row         (ask_row_reg),
      .in_beyond_count(ask_state_reg[`OB_SIDE_BCNT]),
      .in_bound       (ask_state_reg[`OB_SIDE_BOUND]),
      .in_sub_v       (bk_info[`OB_DEC_SUB_V]),
      .in_sub_price   (bk_info[`OB_DEC_SUB_PRICE]),
      .in_sub_qty     (bk_info[`OB_DEC_SUB_QTY]),
      .in_sub_cnt     (bk_info[`OB_DEC_SUB_CNT]),
      .in_add_v       (bk_info[`OB_DEC_ADD_V]),
      .in_add_price   (bk_info[`OB_DEC_ADD_PRICE]),
      .in_add_qty     (bk_info[`OB_DEC_ADD_QTY]),
      .in_add_cnt     (bk_info[`OB_DEC_ADD_CNT]),
      .in_fill        (op_fill),
      .in_fill_append (fill_append),
      .in_fill_end    (fill_end),
      .in_fill_price  (fill_price),
      .in_fill_qty    (fill_qty),
      .in_fill_cnt    (fill_cnt),
      .in_fill_over   (fill_over),
      .a1_best_valid  (ask_best_valid),
      .a1_best_new    (ask_best_new),
      .a1_best_next   (ask_best_next),
      .a1_best_sub    (ask_best_sub),
      .a1_best_add    (ask_best_add),
      .a2_row         (ask_row_reg),
      .a2_state       (ask_state_reg),
      .a2_valid       (ask_acted),
      .a2_row_next    (ask_row_next),
      .a2_state_next  (ask_state_next),
      .a2_chg0        (ask_chg0),
      .a2_chg1        (ask_chg1),
      .a2_chg2        (ask_chg2),
      .a2_kept        (ask_kept),
      .a2_fault       (ask_fault),
      .a2_fault_cause (ask_fault_cause),
      .a2_sub_qty     (ask_sub_qty),
      .a2_add_qty     (ask_add_qty),
      .a2_report      (ask_report)
  );

  wire old_bid_valid = (bid_first[`OB_LVL_COUNT] != 16'd0);
  wire old_ask_valid = (ask_first[`OB_LVL_COUNT] != 16'd0);

  // A1 LEVEL 0 PRICE
  // The price of level 0 after the operation needs no adder, so its compare
  // with the price before is done here and A2 only compares the quantity.
  wire [31:0] add_price = bk_info[`OB_DEC_ADD_PRICE];

  wire [31:0] bid_new_price = bid_best_new ? add_price :
      bid_best_next ? bid_second_price : bid_first[`OB_LVL_PRICE];
  wire bid_price_same = op_clear ? !old_bid_valid :
      (bid_best_valid == old_bid_valid) &&
      (!bid_best_valid || (bid_new_price == bid_first[`OB_LVL_PRICE]));

  wire [31:0] ask_new_price = ask_best_new ? add_price :
      ask_best_next ? ask_second_price : ask_first[`OB_LVL_PRICE];
  wire ask_price_same = op_clear ? !old_ask_valid :
      (ask_best_valid == old_ask_valid) &&
      (!ask_best_valid || (ask_new_price == ask_first[`OB_LVL_PRICE]));

  // A1 TO A2 REGISTERS
  reg a2_msg_reg;
  reg a2_fill_reg;
  reg a2_accept_reg;
  reg a2_clear_reg;
  reg a2_side_reg;
  reg a2_fault_reg;
  reg [3:0] a2_type_reg;
  reg [3:0] a2_reason_reg;
  reg [3:0] a2_chan_reg;
  reg [15:0] a2_inst_reg;
  reg [15:0] a2_epoch_reg;
  reg [31:0] a2_seq_reg;
  reg a2_stale_reg;
  reg bid_price_same_reg;
  reg bid_best_sub_reg;
  reg bid_best_add_reg;
  reg ask_price_same_reg;
  reg ask_best_sub_reg;
  reg ask_best_add_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      a2_msg_reg    <= 1'b0;
      a2_fill_reg   <= 1'b0;
      a2_accept_reg <= 1'b0;
      a2_clear_reg  <= 1'b0;
      unload_valid  <= 1'b0;
    end else begin
      a2_msg_reg    <= op_msg;
      a2_fill_reg   <= op_fill;
      a2_accept_reg <= op_accept;
      a2_clear_reg  <= op_clear;
      unload_valid  <= op_unbind;
    end
  end

  always @(posedge clk) begin
    a2_side_reg        <= op_side;
    a2_fault_reg       <= bk_info[`OB_DEC_FAULT];
    a2_type_reg        <= op_type;
    a2_reason_reg      <= op_reason;
    a2_chan_reg        <= bk_op[`OB_OP_CHAN];
    a2_inst_reg        <= bk_op[`OB_OP_INST];
    a2_epoch_reg       <= bk_op[`OB_OP_EPOCH];
    a2_seq_reg         <= bk_op[`OB_OP_SEQ];
    // A fill keeps the stale bit of the last m_bbo state unless it faults a side.
    a2_stale_reg       <= op_fill ? bid_state_reg[`OB_SIDE_PSTALE] : bk_op[`OB_OP_STALE];
    bid_price_same_reg <= bid_price_same;
    bid_best_sub_reg   <= bid_best_sub;
    bid_best_add_reg   <= bid_best_add;
    ask_price_same_reg <= ask_price_same;
    ask_best_sub_reg   <= ask_best_sub;
    ask_best_add_reg   <= ask_best_add;
  end

  // A2 BBO BEFORE
  // Storage still holds the row of A1, because operations on one engine are
  // at least two cycles apart and a load never meets one.
  wire old_both = old_bid_valid && old_ask_valid;
  wire old_crossed = old_both && (bid_first[`OB_LVL_PRICE] > ask_first[`OB_LVL_PRICE]);
  wire old_locked = old_both && (bid_first[`OB_LVL_PRICE] == ask_first[`OB_LVL_PRICE]);
  wire old_bid_dinc = (bid_last_count == 16'd0) &&
      (bid_state_reg[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});
  wire old_ask_dinc = (ask_last_count == 16'd0) &&
      (ask_state_reg[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});

  // A2 BBO AFTER
  // Level 0 keeps its price here, so only the quantity of the unit that
  // acted on it is compared. The sub and add adders feed this compare and
  // the record register, one of the longer paths of A2.
  wire [31:0] bid_old_qty = bid_first[`OB_LVL_QTY];
  wire [31:0] ask_old_qty = ask_first[`OB_LVL_QTY];

  wire bid_same = bid_price_same_reg && !(bid_best_sub_reg && (bid_sub_qty != bid_old_qty)) &&
      !(bid_best_add_reg && (bid_add_qty != bid_old_qty));
  wire ask_same = ask_price_same_reg && !(ask_best_sub_reg && (ask_sub_qty != ask_old_qty)) &&
      !(ask_best_add_reg && (ask_add_qty != ask_old_qty));

  wire [LVL_W-1:0] new_bid = a2_clear_reg ? {LVL_W{1'b0}} : bid_row_next[0+:LVL_W];
  wire [LVL_W-1:0] new_ask = a2_clear_reg ? {LVL_W{1'b0}} : ask_row_next[0+:LVL_W];

  wire new_bid_dinc = !a2_clear_reg && (bid_kept < PUB_LEVELS) &&
      (bid_state_next[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});
  wire new_ask_dinc = !a2_clear_reg && (ask_kept < PUB_LEVELS) &&
      (ask_state_next[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});

  // A key found twice in the order table faults the side of the decision,
  // also on a rejected ADD, which then writes the state without a record.
  wire double_key = a2_msg_reg && a2_fault_reg && !a2_clear_reg;
  wire published = a2_accept_reg || a2_fill_reg;

  reg [SIDE_W-1:0] new_bid_state;
  reg [SIDE_W-1:0] new_ask_state;

  always @(*) begin
    if (a2_clear_reg) begin
      new_bid_state = bid_state_reg & CLEAR_MASK;
      new_ask_state = ask_state_reg & CLEAR_MASK;
    end else begin
      new_bid_state = bid_state_next;
      new_ask_state = ask_state_next;
    end
    if (double_key && (a2_side_reg == `OB_SIDE_BID)) begin
      new_bid_state[`OB_SIDE_FAULT] = 1'b1;
    end
    if (double_key && (a2_side_reg == `OB_SIDE_ASK)) begin
      new_ask_state[`OB_SIDE_FAULT] = 1'b1;
    end
  end

  wire new_stale = a2_stale_reg || new_bid_state[`OB_SIDE_FAULT] || new_ask_state[`OB_SIDE_FAULT];

  // The bid state keeps the stale bit of the last m_bbo state in PSTALE.
  reg [SIDE_W-1:0] bid_state_pstale;
  always @(*) begin
    bid_state_pstale = new_bid_state;
    if (published) begin
      bid_state_pstale[`OB_SIDE_PSTALE] = new_stale;
    end
  end

  // A2 RECORDS
  // Change 2 is read from the shifted row, so synthesis sees a path from the
  // adders through the load, the shift and the record format into the result
  // register. The level it reports is never one the units changed.
  wire [CHG_W-1:0] chg0 = ask_acted ? ask_chg0 : bid_chg0;
  wire [CHG_W-1:0] chg1 = ask_acted ? ask_chg1 : bid_chg1;
  wire [CHG_W-1:0] chg2 = ask_acted ? ask_chg2 : bid_chg2;
  wire side_fault = (bid_acted && bid_fault) || (ask_acted && ask_fault);

  wire [`OB_DREC_W-1:0] depth_next;
  wire [`OB_BREC_W-1:0] bbo_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rejected;  // a2_accept_reg already excludes rejects
  /* verilator lint_on UNUSEDSIGNAL */
  wire bbo_changed;

  ob_record_format u_format (
      .in_fill        (a2_fill_reg),
      .in_type        (a2_type_reg),
      .in_reason      (a2_reason_reg),
      .in_chan        (a2_chan_reg),
      .in_inst        (a2_inst_reg),
      .in_epoch       (a2_epoch_reg),
      .in_seq         (a2_seq_reg),
      .in_side        (a2_side_reg),
      .in_level_v     (bid_acted || ask_acted),
      .in_chg0        (chg0),
      .in_chg1        (chg1),
      .in_chg2        (chg2),
      .in_bid_same    (bid_same),
      .in_ask_same    (ask_same),
      .in_old_crossed (old_crossed),
      .in_old_locked  (old_locked),
      .in_old_dinc    (old_bid_dinc || old_ask_dinc),
      .in_old_stale   (bid_state_reg[`OB_SIDE_PSTALE]),
      .in_new_bid     (new_bid),
      .in_new_ask     (new_ask),
      .in_new_dinc    (new_bid_dinc || new_ask_dinc),
      .in_new_stale   (new_stale),
      .out_depth      (depth_next),
      .out_bbo        (bbo_next),
      .out_rejected   (rejected),
      .out_bbo_changed(bbo_changed)
  );

  // RESULT REGISTERS (B0+2)
  // Every field is zero while the engine has no record, so ob_hot can OR the
  // engines. A fill that appended nothing has no record and gives its credits back.
  // Only the request and fill bits feed the design. The beyond changes are
  // read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRPT_W-1:0] side_report = ask_acted ? ask_report : bid_report;
  /* verilator lint_on UNUSEDSIGNAL */
  wire filled = a2_fill_reg && side_report[`OB_SRPT_FILLED];
  wire record = a2_msg_reg || filled;

  // FAULT CAUSE
  localparam [CAUSES-1:0] DUP_CAUSE = 1 << `OB_CAUSE_DUP_KEY;
  wire [CAUSES-1:0] dec_cause = (a2_msg_reg && a2_fault_reg) ? DUP_CAUSE : {CAUSES{1'b0}};
  wire [CAUSES-1:0] bid_cause = bid_acted ? bid_fault_cause : {CAUSES{1'b0}};
  wire [CAUSES-1:0] ask_cause = ask_acted ? ask_fault_cause : {CAUSES{1'b0}};
  wire [CAUSES-1:0] side_cause = record ? (bid_cause | ask_cause) : {CAUSES{1'b0}};

  always @(posedge clk) begin
    if (book_rst) begin
      res_valid     <= 1'b0;
      res_none      <= 1'b0;
      res_bbo_valid <= 1'b0;
      fault_valid   <= 1'b0;
    end else begin
      res_valid     <= record;
      res_none      <= a2_fill_reg && !filled;
      res_bbo_valid <= (a2_accept_reg || filled) && bbo_changed;
      fault_valid   <= (a2_msg_reg && a2_fault_reg) || (record && side_fault);
    end
  end

  always @(posedge clk) begin
    res_depth  <= record ? depth_next : {`OB_DREC_W{1'b0}};
    res_bbo    <= record ? bbo_next : {`OB_BREC_W{1'b0}};
    fault_inst <= record ? a2_inst_reg : 16'd0;
    fault_cause <= dec_cause | side_cause;
  end

  // REPORT TO THE RESCAN (B0+2)
  wire side_acted = bid_acted || ask_acted;

  ob_side_report u_report (
      .clk           (clk),
      .book_rst      (book_rst),
      .in_valid      (a2_msg_reg || a2_fill_reg),
      .in_inst       (a2_inst_reg[INST_W-1:0]),
      .in_side       (a2_side_reg),
      .in_fill       (a2_fill_reg),
      .in_acted      (side_acted),
      .in_kept       (ask_acted ? ask_kept : bid_kept),
      .in_state      (ask_acted ? ask_state_next : bid_state_next),
      .in_request    (side_report[`OB_SRPT_REQUEST]),
      .in_filled     (side_report[`OB_SRPT_FILLED]),
      .rpt_valid     (rpt_valid),
      .rpt_inst      (rpt_inst),
      .rpt_side      (rpt_side),
      .rpt_acted     (rpt_acted),
      .rpt_request   (rpt_request),
      .rpt_kept      (rpt_kept),
      .rpt_beyond    (rpt_beyond),
      .rpt_bound     (rpt_bound),
      .rpt_fill      (rpt_fill),
      .rpt_fill_done (rpt_fill_done)
  );

  // STORAGE WRITE (end of B0+1)
  wire bid_row_write = a2_clear_reg || bid_acted;
  wire ask_row_write = a2_clear_reg || ask_acted;

  always @(posedge clk) begin
    if (load_here) begin
      bid_row_reg   <= load_bid_row;
      ask_row_reg   <= load_ask_row;
      bid_state_reg <= load_bid_state;
      ask_state_reg <= load_ask_state;
    end else begin
      if (bid_row_write) begin
        bid_row_reg <= a2_clear_reg ? {ROW_W{1'b0}} : bid_row_next;
      end
      if (ask_row_write) begin
        ask_row_reg <= a2_clear_reg ? {ROW_W{1'b0}} : ask_row_next;
      end
      if (published || double_key) begin
        bid_state_reg <= bid_state_pstale;
        ask_state_reg <= new_ask_state;
      end
    end
  end

  // UNLOAD (B0+1)
  // Storage holds still in the cycle after an unbind, so it is driven out
  // through an AND and ob_hot ORs the engines.
  assign unload_bid_row   = {ROW_W{unload_valid}} & bid_row_reg;
  assign unload_ask_row   = {ROW_W{unload_valid}} & ask_row_reg;
  assign unload_bid_state = {SIDE_W{unload_valid}} & bid_state_reg;
  assign unload_ask_state = {SIDE_W{unload_valid}} & ask_state_reg;

endmodule
