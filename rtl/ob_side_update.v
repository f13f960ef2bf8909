// A2 update units, shift and level changes of one book side, combinational.
`include "ob_defs.vh"

module ob_side_update (
    input  wire [ `OB_ROW_W-1:0] in_row,
    input  wire [`OB_SIDE_W-1:0] in_state,
    input  wire                  in_valid,
    input  wire                  in_clear,
    input  wire                  in_fill,
    input  wire                  in_fill_insert,
    input  wire                  in_fill_end,
    input  wire [          15:0] in_fill_cnt,
    input  wire                  in_fill_over,
    input  wire [`OB_LEVELS-1:0] in_sub_equal,
    input  wire [`OB_LEVELS-1:0] in_add_equal,
    input  wire [          31:0] in_sub_price,
    input  wire [          31:0] in_sub_qty,
    input  wire                  in_sub_cnt,
    input  wire [          31:0] in_add_price,
    input  wire [          31:0] in_add_qty,
    input  wire                  in_add_cnt,
    input  wire                  in_same,
    input  wire [          31:0] in_sub_level_qty,
    input  wire [          15:0] in_sub_level_count,
    input  wire [          31:0] in_add_level_qty,
    input  wire [          15:0] in_add_level_count,
    input  wire [`OB_LEVELS-1:0] in_cell_valid,
    input  wire [`OB_LEVELS-1:0] in_sub_better,
    input  wire [`OB_LEVELS-1:0] in_add_better,
    input  wire                  in_sub_kept,
    input  wire                  in_sub_delete,
    input  wire                  in_add_kept,
    input  wire                  in_insert,
    input  wire                  in_push,
    input  wire                  in_push_sub,
    input  wire                  in_sub_beyond,
    input  wire                  in_add_beyond,
    input  wire                  in_index_shift,
    output wire [ `OB_ROW_W-1:0] out_row,
    output reg  [`OB_SIDE_W-1:0] out_state,
    output wire [ `OB_CHG_W-1:0] out_chg0,
    output wire [ `OB_CHG_W-1:0] out_chg1,
    output wire [ `OB_CHG_W-1:0] out_chg2,
    output wire [ `OB_LEVEL_W:0] out_kept,
    output wire                  out_fault,
    output wire [`OB_CAUSES-1:0] out_fault_cause,
    output wire [          31:0] out_sub_qty,
    output wire [          31:0] out_add_qty,
    output wire [`OB_SRPT_W-1:0] out_report
);

  // WIDTHS
  localparam integer LEVELS = `OB_LEVELS;
  localparam integer PUB = `OB_PUB;
  localparam integer LVL_W = `OB_LVL_W;
  localparam integer ROW_W = `OB_ROW_W;
  localparam integer CHG_W = `OB_CHG_W;
  localparam integer KEPT_W = `OB_LEVEL_W + 1;
  localparam integer BCNT_W = `OB_BCNT_W;
  localparam integer BQTY_W = `OB_BQTY_W;
  localparam integer SRPT_W = `OB_SRPT_W;

  // Field widths come from the layout macros, read as all-ones masks plus one.
  localparam [LVL_W-1:0] LVL_ONES = {LVL_W{1'b1}};
  localparam [CHG_W-1:0] CHG_ONES = {CHG_W{1'b1}};
  localparam integer QTY_W = $clog2({1'b0, LVL_ONES[`OB_LVL_QTY]} + 1'b1);
  localparam integer COUNT_W = $clog2({1'b0, LVL_ONES[`OB_LVL_COUNT]} + 1'b1);
  localparam integer INDEX_W = $clog2({1'b0, CHG_ONES[`OB_CHG_INDEX]} + 1'b1);

  genvar k;

  // DEPTH VECTORS
  // A side row is sorted and packed from cell 0, so the valid and better
  // vectors are thermometer codes, in which bit k is set when k is below the
  // rank. A rank compared with a cell number is read as one vector bit, and
  // the shift select never waits for a rank tree.
  wire kept_down = in_sub_delete & ~(in_insert & ~in_push);
  wire kept_up = in_insert & ~in_push & ~in_sub_delete;
  wire [LEVELS-1:0] valid_after = kept_down ? {1'b0, in_cell_valid[LEVELS-1:1]} :
      kept_up ? {in_cell_valid[LEVELS-2:0], 1'b1} : in_cell_valid;

  // The deleted sub level sits ahead of the add price when the index shifts.
  wire [LEVELS-1:0] add_post_better = in_index_shift ? {1'b0, in_add_better[LEVELS-1:1]} :
      in_add_better;

  // RANKS
  // Binary ranks feed only the change indices and the kept depth.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVELS*`OB_LEVEL_W-1:0] sub_rank;
  wire [LEVELS*`OB_LEVEL_W-1:0] add_rank;
  wire [LEVELS*`OB_LEVEL_W-1:0] kept_rank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KEPT_W-1:0] sub_index;
  wire [KEPT_W-1:0] add_post_index;
  wire [KEPT_W-1:0] kept_before;

  ob_rank #(
      .N(LEVELS)
  ) u_rank_sub (
      .clk      (1'b0),
      .in_bits  (in_sub_better),
      .out_rank (sub_rank),
      .out_total(sub_index)
  );

  ob_rank #(
      .N(LEVELS)
  ) u_rank_add (
      .clk      (1'b0),
      .in_bits  (add_post_better),
      .out_rank (add_rank),
      .out_total(add_post_index)
  );

  ob_rank #(
      .N(LEVELS)
  ) u_rank_kept (
      .clk      (1'b0),
      .in_bits  (in_cell_valid),
      .out_rank (kept_rank),
      .out_total(kept_before)
  );

  // The kept depth is ranked from the registered valid vector and then
  // stepped by the shift, so the rank tree does not wait for the insert
  // decision. The step counts the bit that the shift moves out.
  wire [KEPT_W-1:0] kept_less = kept_before - {{(KEPT_W - 1) {1'b0}}, in_cell_valid[0]};
  wire [KEPT_W-1:0] kept_more = kept_before + {{(KEPT_W - 1) {1'b0}}, ~in_cell_valid[LEVELS-1]};
  wire [KEPT_W-1:0] kept_after = kept_down ? kept_less : kept_up ? kept_more : kept_before;

  // SUB UNIT
  // A same-price change adds the new quantity in this unit, so the add unit stays idle.
  wire [QTY_W-1:0] sub_qty_after;
  wire [COUNT_W-1:0] sub_count_after;
  wire sub_qty_under;
  wire sub_qty_over;
  wire sub_count_under;
  wire sub_count_over;

  ob_side_acc #(
      .W(QTY_W)
  ) u_sub_qty (
      .in_base  (in_sub_level_qty),
      .in_minus (in_sub_qty),
      .in_plus  (in_same ? in_add_qty : {QTY_W{1'b0}}),
      .out_value(sub_qty_after),
      .out_under(sub_qty_under),
      .out_over (sub_qty_over)
  );

  ob_side_acc #(
      .W(COUNT_W)
  ) u_sub_count (
      .in_base  (in_sub_level_count),
      .in_minus ({{(COUNT_W - 1) {1'b0}}, in_sub_cnt}),
      .in_plus  ({{(COUNT_W - 1) {1'b0}}, in_same & in_add_cnt}),
      .out_value(sub_count_after),
      .out_under(sub_count_under),
      .out_over (sub_count_over)
  );

  // ADD UNIT
  wire [QTY_W-1:0] add_qty_after;
  wire [COUNT_W-1:0] add_count_after;
  wire add_qty_under;
  wire add_qty_over;
  wire add_count_under;
  wire add_count_over;

  ob_side_acc #(
      .W(QTY_W)
  ) u_add_qty (
      .in_base  (in_add_level_qty),
      .in_minus ({QTY_W{1'b0}}),
      .in_plus  (in_add_qty),
      .out_value(add_qty_after),
      .out_under(add_qty_under),
      .out_over (add_qty_over)
  );

  ob_side_acc #(
      .W(COUNT_W)
  ) u_add_count (
      .in_base  (in_add_level_count),
      .in_minus ({COUNT_W{1'b0}}),
      .in_plus  ({{(COUNT_W - 1) {1'b0}}, in_add_cnt}),
      .out_value(add_count_after),
      .out_under(add_count_under),
      .out_over (add_count_over)
  );

  // BEYOND UNIT
  // A pushed level that the sub also reduced is pinned before it joins the
  // counters, so it takes the subtract slot and the counters take the add slot.
  wire [  QTY_W-1:0] last_level_qty = g_load[LEVELS].g_cell.old_level[`OB_LVL_QTY];
  wire [COUNT_W-1:0] last_level_count = g_load[LEVELS].g_cell.old_level[`OB_LVL_COUNT];
  wire [ BQTY_W-1:0] last_qty = {{(BQTY_W - QTY_W) {1'b0}}, last_level_qty};
  wire [ BCNT_W-1:0] last_count = {{(BCNT_W - COUNT_W) {1'b0}}, last_level_count};
  wire [ BQTY_W-1:0] old_bqty = in_state[`OB_SIDE_BQTY];
  wire [ BCNT_W-1:0] old_bcnt = in_state[`OB_SIDE_BCNT];
  wire [ BQTY_W-1:0] wide_sub_qty = {{(BQTY_W - QTY_W) {1'b0}}, in_sub_qty};
  wire [ BQTY_W-1:0] wide_add_qty = {{(BQTY_W - QTY_W) {1'b0}}, in_add_qty};
  wire [ BCNT_W-1:0] wide_sub_cnt = {{(BCNT_W - 1) {1'b0}}, in_sub_cnt};
  wire [ BCNT_W-1:0] wide_add_cnt = {{(BCNT_W - 1) {1'b0}}, in_add_cnt};
  wire [ BCNT_W-1:0] wide_fill_cnt = {{(BCNT_W - COUNT_W) {1'b0}}, in_fill_cnt};

  reg  [ BQTY_W-1:0] bqty_base;
  reg  [ BQTY_W-1:0] bqty_minus;
  reg  [ BQTY_W-1:0] bqty_plus;
  reg  [ BCNT_W-1:0] bcnt_base;
  reg  [ BCNT_W-1:0] bcnt_minus;
  reg  [ BCNT_W-1:0] bcnt_plus;

  always @(*) begin
    if (in_push_sub) begin
      bqty_base  = last_qty;
      bqty_minus = wide_sub_qty;
      bqty_plus  = old_bqty;
      bcnt_base  = last_count;
      bcnt_minus = wide_sub_cnt;
      bcnt_plus  = old_bcnt;
    end else begin
      // A fill carries its quantity in the add slot and has no sub.
      bqty_base  = old_bqty;
      bqty_minus = in_sub_beyond ? wide_sub_qty : in_fill_insert ? wide_add_qty : {BQTY_W{1'b0}};
      bqty_plus  = in_add_beyond ? wide_add_qty : in_push ? last_qty : {BQTY_W{1'b0}};
      bcnt_base  = old_bcnt;
      bcnt_minus = in_sub_beyond ? wide_sub_cnt : in_fill_insert ? wide_fill_cnt : {BCNT_W{1'b0}};
      bcnt_plus  = in_add_beyond ? wide_add_cnt : in_push ? last_count : {BCNT_W{1'b0}};
    end
  end

  wire [BQTY_W-1:0] bqty_after;
  wire [BCNT_W-1:0] bcnt_after;
  wire bqty_under;
  wire bqty_over;
  wire bcnt_under;
  wire bcnt_over;

  ob_side_acc #(
      .W(BQTY_W)
  ) u_beyond_qty (
      .in_base  (bqty_base),
      .in_minus (bqty_minus),
      .in_plus  (bqty_plus),
      .out_value(bqty_after),
      .out_under(bqty_under),
      .out_over (bqty_over)
  );

  ob_side_acc #(
      .W(BCNT_W)
  ) u_beyond_count (
      .in_base  (bcnt_base),
      .in_minus (bcnt_minus),
      .in_plus  (bcnt_plus),
      .out_value(bcnt_after),
      .out_under(bcnt_under),
      .out_over (bcnt_over)
  );

  // A fill level that the refill array pinned at a field limit overflows
  // as it is appended.
  wire fill_over = in_fill_insert & in_fill_over;
  wire fault = (in_sub_kept & (sub_qty_under | sub_qty_over | sub_count_under | sub_count_over)) |
      (in_add_kept & (add_qty_under | add_qty_over | add_count_under | add_count_over)) |
      fill_over | bqty_under | bqty_over | bcnt_under | bcnt_over;

  // FAULT CAUSE
  wire level_over = (in_sub_kept & (sub_qty_over | sub_count_over)) |
      (in_add_kept & (add_qty_over | add_count_over)) | fill_over;
  // A sub at the level that the insert pushes out runs in the beyond
  // accumulators, but its underflow is the level's own.
  wire push_under = in_push_sub & (bqty_under | bcnt_under);
  wire level_under = (in_sub_kept & (sub_qty_under | sub_count_under)) |
      (in_add_kept & (add_qty_under | add_count_under)) | push_under;
  wire beyond_over = bqty_over | bcnt_over;
  wire beyond_under = ~in_push_sub & (bqty_under | bcnt_under);
  wire [`OB_CAUSES-1:0] cause;

  assign cause[`OB_CAUSE_LEVEL_OVER] = level_over;
  assign cause[`OB_CAUSE_LEVEL_UNDER] = level_under;
  assign cause[`OB_CAUSE_BEYOND_OVER] = beyond_over;
  assign cause[`OB_CAUSE_BEYOND_UNDER] = beyond_under;
  assign cause[`OB_CAUSE_DUP_KEY] = 1'b0;

  // SHIFT
  // Output cell k takes cell k+1 behind a delete, cell k-1 behind an insert,
  // or the new level, with both unit results loaded at their source cells.
  // The longest path of A2 runs from the quantity adders through this load
  // and the shift select into the row.
  wire [LVL_W-1:0] new_level;
  wire [ROW_W-1:0] row_next;
  wire [COUNT_W-1:0] new_count = in_fill_insert ? in_fill_cnt : {{(COUNT_W - 1) {1'b0}}, in_add_cnt};

  assign new_level[`OB_LVL_PRICE] = in_add_price;
  assign new_level[`OB_LVL_QTY]   = in_add_qty;
  assign new_level[`OB_LVL_COUNT] = new_count;

  generate
    for (k = 0; k <= LEVELS + 1; k = k + 1) begin : g_load
      wire [LVL_W-1:0] level;
      if (k == 0 || k == LEVELS + 1) begin : g_edge
        assign level = {LVL_W{1'b0}};
      end else begin : g_cell
        wire [LVL_W-1:0] old_level = in_row[(k-1)*LVL_W+:LVL_W];
        wire load_sub = in_sub_kept & in_sub_equal[k-1];
        wire load_add = in_add_kept & in_add_equal[k-1];
        assign level[`OB_LVL_PRICE] = old_level[`OB_LVL_PRICE];
        assign level[`OB_LVL_QTY] = load_sub ? sub_qty_after :
            load_add ? add_qty_after : old_level[`OB_LVL_QTY];
        assign level[`OB_LVL_COUNT] = load_sub ? sub_count_after :
            load_add ? add_count_after : old_level[`OB_LVL_COUNT];
      end
    end

    for (k = 0; k < LEVELS; k = k + 1) begin : g_shift
      wire take_prev;
      wire take_new;
      wire behind_delete = in_sub_delete & ~in_sub_better[k];
      wire take_next = behind_delete & (~in_insert | add_post_better[k]);
      if (k == 0) begin : g_first
        assign take_new  = in_insert & ~add_post_better[k];
        assign take_prev = 1'b0;
      end else begin : g_rest
        assign take_new  = in_insert & ~add_post_better[k] & add_post_better[k-1];
        assign take_prev = in_insert & ~add_post_better[k-1] & ~g_shift[k-1].behind_delete;
      end
      assign row_next[k*LVL_W+:LVL_W] = take_new ? new_level :
          take_next ? g_load[k+2].level : take_prev ? g_load[k].level : g_load[k+1].level;
    end
  endgenerate

  // CHANGES
  wire sub_published = in_sub_kept & ~in_sub_better[PUB-1];
  wire add_published = (in_insert | in_add_kept) & ~add_post_better[PUB-1];

  // A level that moves up into the published range enters the list as an insert
  wire add_enter = in_add_kept & ~in_insert & in_add_better[PUB-1];
  wire add_listed = in_insert | add_enter;

  // The published list ends one short of full after changes 0 and 1 when it
  // started one short with no net change, full with a delete, or two short
  // with an insert. Bit n of kept_at_least is set when the side held n levels or more.
  wire [LEVELS:0] kept_at_least = {in_cell_valid, 1'b1};
  wire list_shorter = sub_published & in_sub_delete;
  wire list_longer = add_published & add_listed;
  wire list_full = kept_at_least[PUB];
  wire list_one_short = kept_at_least[PUB-1] & ~kept_at_least[PUB];
  wire list_two_short = kept_at_least[PUB-2] & ~kept_at_least[PUB-1];
  wire list_after_short = (list_shorter == list_longer) ? list_one_short :
      list_shorter ? list_full : list_two_short;
  wire refill = list_after_short & valid_after[PUB-1];

  wire [LVL_W-1:0] refill_level = row_next[(PUB-1)*LVL_W+:LVL_W];

  reg [CHG_W-1:0] chg0;
  reg [CHG_W-1:0] chg1;
  reg [CHG_W-1:0] chg2;

  always @(*) begin
    chg0 = {CHG_W{1'b0}};
    if (sub_published) begin
      chg0[`OB_CHG_OP]    = in_sub_delete ? `OB_CHG_DELETE : `OB_CHG_UPDATE;
      chg0[`OB_CHG_INDEX] = {{(INDEX_W - KEPT_W) {1'b0}}, sub_index};
      chg0[`OB_CHG_PRICE] = in_sub_price;
      chg0[`OB_CHG_QTY]   = in_sub_delete ? {QTY_W{1'b0}} : sub_qty_after;
      chg0[`OB_CHG_COUNT] = in_sub_delete ? {COUNT_W{1'b0}} : sub_count_after;
    end

    chg1 = {CHG_W{1'b0}};
    if (add_published) begin
      chg1[`OB_CHG_OP]    = add_listed ? `OB_CHG_INSERT : `OB_CHG_UPDATE;
      chg1[`OB_CHG_INDEX] = {{(INDEX_W - KEPT_W) {1'b0}}, add_post_index};
      chg1[`OB_CHG_PRICE] = in_add_price;
      chg1[`OB_CHG_QTY]   = in_insert ? in_add_qty : add_qty_after;
      chg1[`OB_CHG_COUNT] = in_insert ? new_count : add_count_after;
    end

    chg2 = {CHG_W{1'b0}};
    if (refill) begin
      chg2[`OB_CHG_OP]    = `OB_CHG_INSERT;
      chg2[`OB_CHG_INDEX] = PUB[INDEX_W-1:0] - 1'b1;
      chg2[`OB_CHG_PRICE] = refill_level[`OB_LVL_PRICE];
      chg2[`OB_CHG_QTY]   = refill_level[`OB_LVL_QTY];
      chg2[`OB_CHG_COUNT] = refill_level[`OB_LVL_COUNT];
    end
  end

  // BOUNDARY
  // The boundary moves to the worst kept level whenever an insert leaves the
  // side full, and to the price of every appended fill. Deletes leave it.
  wire [31:0] worst_price = row_next[(LEVELS-1)*LVL_W+:32];
  wire bound_move = in_insert & (in_fill_insert | valid_after[LEVELS-1]);
  wire [31:0] bound_next = in_fill_insert ? in_add_price : worst_price;

  // REFILL REQUEST
  // A fill that ends a refill drops the flag first, so a side still short of
  // levels asks again at once.
  wire rescan_held = in_state[`OB_SIDE_RESCAN] & ~(in_fill & in_fill_end);
  wire request = in_valid & ~in_clear & ~rescan_held & ~valid_after[PUB-1] &
      (bcnt_after != {BCNT_W{1'b0}});

  // STATE
  always @(*) begin
    out_state = in_state;
    if (in_clear) begin
      out_state[`OB_SIDE_BCNT]   = {BCNT_W{1'b0}};
      out_state[`OB_SIDE_BQTY]   = {BQTY_W{1'b0}};
      out_state[`OB_SIDE_FAULT]  = 1'b0;
      out_state[`OB_SIDE_RESCAN] = 1'b0;
      out_state[`OB_SIDE_BOUND]  = 32'd0;
    end else begin
      out_state[`OB_SIDE_BCNT]   = bcnt_after;
      out_state[`OB_SIDE_BQTY]   = bqty_after;
      out_state[`OB_SIDE_FAULT]  = in_state[`OB_SIDE_FAULT] | fault;
      out_state[`OB_SIDE_RESCAN] = rescan_held | request;
      if (bound_move) begin
        out_state[`OB_SIDE_BOUND] = bound_next;
      end
    end
  end

  // REPORT
  // A pushed level that the sub reduced leaves with its loaded values.
  wire [ LVL_W-1:0] pushed_level = g_load[LEVELS].level;
  reg  [SRPT_W-1:0] report;

  always @(*) begin
    report = {SRPT_W{1'b0}};
    report[`OB_SRPT_REQUEST] = request;
    report[`OB_SRPT_FILLED] = in_fill_insert;
    report[`OB_SRPT_SUB_V] = in_sub_beyond;
    report[`OB_SRPT_SUB_CNT] = in_sub_cnt;
    report[`OB_SRPT_SUB_PRICE] = in_sub_price;
    report[`OB_SRPT_SUB_QTY] = in_sub_qty;
    report[`OB_SRPT_ADD_V] = in_add_beyond;
    report[`OB_SRPT_ADD_CNT] = in_add_cnt;
    report[`OB_SRPT_ADD_PRICE] = in_add_price;
    report[`OB_SRPT_ADD_QTY] = in_add_qty;
    report[`OB_SRPT_PUSH_V] = in_push;
    report[`OB_SRPT_PUSH_PRICE] = pushed_level[`OB_LVL_PRICE];
    report[`OB_SRPT_PUSH_QTY] = pushed_level[`OB_LVL_QTY];
    report[`OB_SRPT_PUSH_CNT] = pushed_level[`OB_LVL_COUNT];
  end

  // A clear empties the row and reports nothing.
  assign out_row = in_clear ? {ROW_W{1'b0}} : row_next;
  assign out_chg0 = in_clear ? {CHG_W{1'b0}} : chg0;
  assign out_chg1 = in_clear ? {CHG_W{1'b0}} : chg1;
  assign out_chg2 = in_clear ? {CHG_W{1'b0}} : chg2;
  assign out_kept = in_clear ? {KEPT_W{1'b0}} : kept_after;
  assign out_fault = ~in_clear & fault;
  assign out_fault_cause = in_clear ? {`OB_CAUSES{1'b0}} : cause;
  assign out_sub_qty = sub_qty_after;
  assign out_add_qty = add_qty_after;
  assign out_report = in_clear ? {SRPT_W{1'b0}} : report;

endmodule
