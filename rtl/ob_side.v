// One side of a book row and its beyond counters, compared in A1 and updated in A2.
`include "ob_defs.vh"

module ob_side (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  in_valid,
    input  wire                  in_side,
    input  wire                  in_clear,
    input  wire [ `OB_ROW_W-1:0] in_row,
    input  wire [`OB_SIDE_W-1:0] in_state,
    input  wire                  in_sub_v,
    input  wire [          31:0] in_sub_price,
    input  wire [          31:0] in_sub_qty,
    input  wire                  in_sub_cnt,
    input  wire                  in_add_v,
    input  wire [          31:0] in_add_price,
    input  wire [          31:0] in_add_qty,
    input  wire                  in_add_cnt,
    output reg                   out_valid,
    output reg  [ `OB_ROW_W-1:0] out_row,
    output reg  [`OB_SIDE_W-1:0] out_state,
    output reg  [ `OB_CHG_W-1:0] out_chg0,
    output reg  [ `OB_CHG_W-1:0] out_chg1,
    output reg  [ `OB_CHG_W-1:0] out_chg2,
    output reg  [ `OB_LEVEL_W:0] out_kept,
    output reg                   out_fault
);

  // WIDTHS
  localparam integer LEVELS = `OB_LEVELS;
  localparam integer PUB = `OB_PUB;
  localparam integer LVL_W = `OB_LVL_W;
  localparam integer ROW_W = `OB_ROW_W;
  localparam integer SIDE_W = `OB_SIDE_W;
  localparam integer CHG_W = `OB_CHG_W;
  localparam integer KEPT_W = `OB_LEVEL_W + 1;
  localparam integer BCNT_W = `OB_BCNT_W;
  localparam integer BQTY_W = `OB_BQTY_W;

  // Field widths come from the layout macros, read as all-ones masks plus one.
  localparam [LVL_W-1:0] LVL_ONES = {LVL_W{1'b1}};
  localparam [CHG_W-1:0] CHG_ONES = {CHG_W{1'b1}};
  localparam integer PRICE_W = $clog2({1'b0, LVL_ONES[`OB_LVL_PRICE]} + 1'b1);
  localparam integer QTY_W = $clog2({1'b0, LVL_ONES[`OB_LVL_QTY]} + 1'b1);
  localparam integer COUNT_W = $clog2({1'b0, LVL_ONES[`OB_LVL_COUNT]} + 1'b1);
  localparam integer INDEX_W = $clog2({1'b0, CHG_ONES[`OB_CHG_INDEX]} + 1'b1);

  localparam [KEPT_W-1:0] KEPT_PUB = PUB[KEPT_W-1:0];
  localparam [KEPT_W-1:0] KEPT_ONE = {{(KEPT_W - 1) {1'b0}}, 1'b1};

  genvar k;
  genvar b;

  // A1 OPERATION
  wire clear = in_valid & in_clear;
  wire sub_v = in_valid & ~in_clear & in_sub_v;
  wire add_v = in_valid & ~in_clear & in_add_v;
  wire same = sub_v & add_v & (in_sub_price == in_add_price);

  wire sub_over_add = in_side ? (in_sub_price < in_add_price) : (in_sub_price > in_add_price);

  wire [BCNT_W-1:0] beyond_count = in_state[`OB_SIDE_BCNT];

  // A1 CELL COMPARE
  wire [LEVELS-1:0] cell_valid;
  wire [LEVELS-1:0] sub_equal;
  wire [LEVELS-1:0] sub_better;
  wire [LEVELS-1:0] add_equal;
  wire [LEVELS-1:0] add_better;
  wire [LEVELS-1:0] count_low;  // count would reach zero on the sub
  wire [LEVELS*QTY_W-1:0] qty_column;
  wire [LEVELS*COUNT_W-1:0] count_column;

  generate
    for (k = 0; k < LEVELS; k = k + 1) begin : g_compare
      wire [  LVL_W-1:0] level = in_row[k*LVL_W+:LVL_W];
      wire [PRICE_W-1:0] price = level[`OB_LVL_PRICE];
      wire [  QTY_W-1:0] qty = level[`OB_LVL_QTY];
      wire [COUNT_W-1:0] count = level[`OB_LVL_COUNT];

      wire               sub_hit = price == in_sub_price;
      wire               sub_below = price < in_sub_price;
      wire               add_hit = price == in_add_price;
      wire               add_below = price < in_add_price;

      assign cell_valid[k] = |count;
      assign sub_equal[k]  = sub_v & cell_valid[k] & sub_hit;
      assign add_equal[k]  = add_v & cell_valid[k] & add_hit;
      assign sub_better[k] = cell_valid[k] & (in_side ? sub_below : ~sub_below & ~sub_hit);
      assign add_better[k] = cell_valid[k] & (in_side ? add_below : ~add_below & ~add_hit);
      assign count_low[k]  = in_sub_cnt & (count == {{(COUNT_W - 1) {1'b0}}, 1'b1});

      for (b = 0; b < QTY_W; b = b + 1) begin : g_qty
        assign qty_column[b*LEVELS+k] = qty[b];
      end
      for (b = 0; b < COUNT_W; b = b + 1) begin : g_count
        assign count_column[b*LEVELS+k] = count[b];
      end
    end
  endgenerate

  // A1 MATCHED LEVEL VALUES
  // Column-wise reductions keep the one-hot select a balanced tree.
  wire [  QTY_W-1:0] sub_level_qty;
  wire [COUNT_W-1:0] sub_level_count;
  wire [  QTY_W-1:0] add_level_qty;
  wire [COUNT_W-1:0] add_level_count;

  generate
    for (b = 0; b < QTY_W; b = b + 1) begin : g_pick_qty
      assign sub_level_qty[b] = |(sub_equal & qty_column[b*LEVELS+:LEVELS]);
      assign add_level_qty[b] = |(add_equal & qty_column[b*LEVELS+:LEVELS]);
    end
    for (b = 0; b < COUNT_W; b = b + 1) begin : g_pick_count
      assign sub_level_count[b] = |(sub_equal & count_column[b*LEVELS+:LEVELS]);
      assign add_level_count[b] = |(add_equal & count_column[b*LEVELS+:LEVELS]);
    end
  endgenerate

  // A1 RANKS
  // Only the totals are used here, so the per-bit ranks are left for synthesis to trim.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVELS*`OB_LEVEL_W-1:0] kept_rank;
  wire [LEVELS*`OB_LEVEL_W-1:0] sub_rank;
  wire [LEVELS*`OB_LEVEL_W-1:0] add_rank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KEPT_W-1:0] kept;
  wire [KEPT_W-1:0] sub_index;
  wire [KEPT_W-1:0] add_index;

  ob_rank #(
      .N(LEVELS)
  ) u_rank_kept (
      .clk      (clk),
      .in_bits  (cell_valid),
      .out_rank (kept_rank),
      .out_total(kept)
  );

  ob_rank #(
      .N(LEVELS)
  ) u_rank_sub (
      .clk      (clk),
      .in_bits  (sub_better),
      .out_rank (sub_rank),
      .out_total(sub_index)
  );

  ob_rank #(
      .N(LEVELS)
  ) u_rank_add (
      .clk      (clk),
      .in_bits  (add_better),
      .out_rank (add_rank),
      .out_total(add_index)
  );

  // A1 DECISIONS
  wire [LEVELS-1:0] deleted = sub_equal & count_low;
  wire [LEVELS-1:0] add_worse = cell_valid & ~add_better & ~add_equal;
  wire full = cell_valid[LEVELS-1];

  wire sub_kept = |sub_equal;
  wire sub_delete = |deleted & ~(same & in_add_cnt);
  wire add_kept = ~same & (|add_equal);

  // Beyond count after the sub, which decides whether an append is allowed
  wire beyond_empty = (beyond_count == {BCNT_W{1'b0}}) |
      (sub_v & ~sub_kept & in_sub_cnt & (beyond_count == {{(BCNT_W - 1) {1'b0}}, 1'b1}));

  wire room_better = |(add_worse & ~deleted);
  wire room_append = (~full | sub_delete) & beyond_empty;
  wire insert = add_v & ~same & ~add_kept & in_add_cnt & (room_better | room_append);
  wire push = insert & full & ~sub_delete;
  wire push_sub = push & sub_equal[LEVELS-1];
  wire sub_beyond = sub_v & ~sub_kept;
  wire add_beyond = add_v & ~insert & (same ? ~sub_kept : ~add_kept);
  wire index_shift = sub_delete & sub_over_add;

  // A1 TO A2 REGISTERS
  reg valid_reg;
  reg clear_reg;
  reg [ROW_W-1:0] row_reg;
  reg [SIDE_W-1:0] state_reg;
  reg [LEVELS-1:0] sub_equal_reg;
  reg [LEVELS-1:0] add_equal_reg;
  reg [PRICE_W-1:0] sub_price_reg;
  reg [QTY_W-1:0] sub_qty_reg;
  reg sub_cnt_reg;
  reg [PRICE_W-1:0] add_price_reg;
  reg [QTY_W-1:0] add_qty_reg;
  reg add_cnt_reg;
  reg same_reg;
  reg [QTY_W-1:0] sub_level_qty_reg;
  reg [COUNT_W-1:0] sub_level_count_reg;
  reg [QTY_W-1:0] add_level_qty_reg;
  reg [COUNT_W-1:0] add_level_count_reg;
  reg [KEPT_W-1:0] kept_reg;
  reg [KEPT_W-1:0] sub_index_reg;
  reg [KEPT_W-1:0] add_index_reg;
  reg sub_kept_reg;
  reg sub_delete_reg;
  reg add_kept_reg;
  reg insert_reg;
  reg push_reg;
  reg push_sub_reg;
  reg sub_beyond_reg;
  reg add_beyond_reg;
  reg index_shift_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    clear_reg           <= clear;
    row_reg             <= in_row;
    state_reg           <= in_state;
    sub_equal_reg       <= sub_equal;
    add_equal_reg       <= add_equal;
    sub_price_reg       <= in_sub_price;
    sub_qty_reg         <= in_sub_qty;
    sub_cnt_reg         <= in_sub_cnt;
    add_price_reg       <= in_add_price;
    add_qty_reg         <= in_add_qty;
    add_cnt_reg         <= in_add_cnt;
    same_reg            <= same;
    sub_level_qty_reg   <= sub_level_qty;
    sub_level_count_reg <= sub_level_count;
    add_level_qty_reg   <= add_level_qty;
    add_level_count_reg <= add_level_count;
    kept_reg            <= kept;
    sub_index_reg       <= sub_index;
    add_index_reg       <= add_index;
    sub_kept_reg        <= sub_kept;
    sub_delete_reg      <= sub_delete;
    add_kept_reg        <= add_kept;
    insert_reg          <= insert;
    push_reg            <= push;
    push_sub_reg        <= push_sub;
    sub_beyond_reg      <= sub_beyond;
    add_beyond_reg      <= add_beyond;
    index_shift_reg     <= index_shift;
  end

  // A2 SUB UNIT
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
      .in_base  (sub_level_qty_reg),
      .in_minus (sub_qty_reg),
      .in_plus  (same_reg ? add_qty_reg : {QTY_W{1'b0}}),
      .out_value(sub_qty_after),
      .out_under(sub_qty_under),
      .out_over (sub_qty_over)
  );

  ob_side_acc #(
      .W(COUNT_W)
  ) u_sub_count (
      .in_base  (sub_level_count_reg),
      .in_minus ({{(COUNT_W - 1) {1'b0}}, sub_cnt_reg}),
      .in_plus  ({{(COUNT_W - 1) {1'b0}}, same_reg & add_cnt_reg}),
      .out_value(sub_count_after),
      .out_under(sub_count_under),
      .out_over (sub_count_over)
  );

  // A2 ADD UNIT
  wire [QTY_W-1:0] add_qty_after;
  wire [COUNT_W-1:0] add_count_after;
  wire add_qty_under;
  wire add_qty_over;
  wire add_count_under;
  wire add_count_over;

  ob_side_acc #(
      .W(QTY_W)
  ) u_add_qty (
      .in_base  (add_level_qty_reg),
      .in_minus ({QTY_W{1'b0}}),
      .in_plus  (add_qty_reg),
      .out_value(add_qty_after),
      .out_under(add_qty_under),
      .out_over (add_qty_over)
  );

  ob_side_acc #(
      .W(COUNT_W)
  ) u_add_count (
      .in_base  (add_level_count_reg),
      .in_minus ({COUNT_W{1'b0}}),
      .in_plus  ({{(COUNT_W - 1) {1'b0}}, add_cnt_reg}),
      .out_value(add_count_after),
      .out_under(add_count_under),
      .out_over (add_count_over)
  );

  // A2 BEYOND UNIT
  // A pushed level that the sub also reduced is pinned before it joins the
  // counters, so it takes the subtract slot and the counters take the add slot.
  wire [  QTY_W-1:0] last_level_qty = g_load[LEVELS].g_cell.old_level[`OB_LVL_QTY];
  wire [COUNT_W-1:0] last_level_count = g_load[LEVELS].g_cell.old_level[`OB_LVL_COUNT];
  wire [ BQTY_W-1:0] last_qty = {{(BQTY_W - QTY_W) {1'b0}}, last_level_qty};
  wire [ BCNT_W-1:0] last_count = {{(BCNT_W - COUNT_W) {1'b0}}, last_level_count};
  wire [ BQTY_W-1:0] old_bqty = state_reg[`OB_SIDE_BQTY];
  wire [ BCNT_W-1:0] old_bcnt = state_reg[`OB_SIDE_BCNT];
  wire [ BQTY_W-1:0] wide_sub_qty = {{(BQTY_W - QTY_W) {1'b0}}, sub_qty_reg};
  wire [ BQTY_W-1:0] wide_add_qty = {{(BQTY_W - QTY_W) {1'b0}}, add_qty_reg};
  wire [ BCNT_W-1:0] wide_sub_cnt = {{(BCNT_W - 1) {1'b0}}, sub_cnt_reg};
  wire [ BCNT_W-1:0] wide_add_cnt = {{(BCNT_W - 1) {1'b0}}, add_cnt_reg};

  reg  [ BQTY_W-1:0] bqty_base;
  reg  [ BQTY_W-1:0] bqty_minus;
  reg  [ BQTY_W-1:0] bqty_plus;
  reg  [ BCNT_W-1:0] bcnt_base;
  reg  [ BCNT_W-1:0] bcnt_minus;
  reg  [ BCNT_W-1:0] bcnt_plus;

  always @(*) begin
    if (push_sub_reg) begin
      bqty_base  = last_qty;
      bqty_minus = wide_sub_qty;
      bqty_plus  = old_bqty;
      bcnt_base  = last_count;
      bcnt_minus = wide_sub_cnt;
      bcnt_plus  = old_bcnt;
    end else begin
      bqty_base  = old_bqty;
      bqty_minus = sub_beyond_reg ? wide_sub_qty : {BQTY_W{1'b0}};
      bqty_plus  = add_beyond_reg ? wide_add_qty : push_reg ? last_qty : {BQTY_W{1'b0}};
      bcnt_base  = old_bcnt;
      bcnt_minus = sub_beyond_reg ? wide_sub_cnt : {BCNT_W{1'b0}};
      bcnt_plus  = add_beyond_reg ? wide_add_cnt : push_reg ? last_count : {BCNT_W{1'b0}};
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

  wire fault = (sub_kept_reg & (sub_qty_under | sub_qty_over | sub_count_under | sub_count_over)) |
      (add_kept_reg & (add_qty_under | add_qty_over | add_count_under | add_count_over)) |
      bqty_under | bqty_over | bcnt_under | bcnt_over;

  // A2 SHIFT
  // Output cell k takes cell k+1 behind a delete, cell k-1 behind an insert,
  // or the new level, with both unit results loaded at their source cells.
  wire [KEPT_W-1:0] add_post_index = add_index_reg - {{(KEPT_W - 1) {1'b0}}, index_shift_reg};
  wire [LVL_W-1:0] new_level;
  wire [ROW_W-1:0] row_next;

  assign new_level[`OB_LVL_PRICE] = add_price_reg;
  assign new_level[`OB_LVL_QTY]   = add_qty_reg;
  assign new_level[`OB_LVL_COUNT] = {{(COUNT_W - 1) {1'b0}}, add_cnt_reg};

  generate
    for (k = 0; k <= LEVELS + 1; k = k + 1) begin : g_load
      wire [LVL_W-1:0] level;
      if (k == 0 || k == LEVELS + 1) begin : g_edge
        assign level = {LVL_W{1'b0}};
      end else begin : g_cell
        wire [LVL_W-1:0] old_level = row_reg[(k-1)*LVL_W+:LVL_W];
        wire load_sub = sub_kept_reg & sub_equal_reg[k-1];
        wire load_add = add_kept_reg & add_equal_reg[k-1];
        assign level[`OB_LVL_PRICE] = old_level[`OB_LVL_PRICE];
        assign level[`OB_LVL_QTY] = load_sub ? sub_qty_after :
            load_add ? add_qty_after : old_level[`OB_LVL_QTY];
        assign level[`OB_LVL_COUNT] = load_sub ? sub_count_after :
            load_add ? add_count_after : old_level[`OB_LVL_COUNT];
      end
    end

    for (k = 0; k < LEVELS; k = k + 1) begin : g_shift
      localparam [KEPT_W-1:0] HERE = k;
      wire take_prev;
      wire behind_delete = sub_delete_reg & (HERE >= sub_index_reg);
      wire take_next = behind_delete & (~insert_reg | (HERE < add_post_index));
      wire take_new = insert_reg & (HERE == add_post_index);
      if (k == 0) begin : g_first
        assign take_prev = 1'b0;
      end else begin : g_rest
        assign take_prev = insert_reg & (HERE > add_post_index) & ~g_shift[k-1].behind_delete;
      end
      assign row_next[k*LVL_W+:LVL_W] = take_new ? new_level :
          take_next ? g_load[k+2].level : take_prev ? g_load[k].level : g_load[k+1].level;
    end
  endgenerate

  // A2 CHANGES
  wire sub_published = sub_kept_reg & (sub_index_reg < KEPT_PUB);
  wire add_published = (insert_reg | add_kept_reg) & (add_post_index < KEPT_PUB);

  // A level that moves up into the published range enters the list as an insert
  wire add_enter = add_kept_reg & ~insert_reg & (add_index_reg >= KEPT_PUB);
  wire add_listed = insert_reg | add_enter;
  wire [KEPT_W-1:0] kept_after = kept_reg - {{(KEPT_W - 1) {1'b0}}, sub_delete_reg} +
      {{(KEPT_W - 1) {1'b0}}, insert_reg & ~push_reg};

  // Length of the published list after changes 0 and 1
  wire [KEPT_W:0] list_before = {1'b0, (kept_reg > KEPT_PUB) ? KEPT_PUB : kept_reg};
  wire [KEPT_W:0] list_sub = list_before - {{KEPT_W{1'b0}}, sub_published & sub_delete_reg};
  wire [KEPT_W:0] list_add = list_sub + {{KEPT_W{1'b0}}, add_published & add_listed};
  wire refill = (list_add == {1'b0, KEPT_PUB - KEPT_ONE}) & (kept_after >= KEPT_PUB);

  wire [LVL_W-1:0] refill_level = row_next[(PUB-1)*LVL_W+:LVL_W];

  reg [CHG_W-1:0] chg0;
  reg [CHG_W-1:0] chg1;
  reg [CHG_W-1:0] chg2;

  always @(*) begin
    chg0 = {CHG_W{1'b0}};
    if (sub_published) begin
      chg0[`OB_CHG_OP]    = sub_delete_reg ? `OB_CHG_DELETE : `OB_CHG_UPDATE;
      chg0[`OB_CHG_INDEX] = {{(INDEX_W - KEPT_W) {1'b0}}, sub_index_reg};
      chg0[`OB_CHG_PRICE] = sub_price_reg;
      chg0[`OB_CHG_QTY]   = sub_delete_reg ? {QTY_W{1'b0}} : sub_qty_after;
      chg0[`OB_CHG_COUNT] = sub_delete_reg ? {COUNT_W{1'b0}} : sub_count_after;
    end

    chg1 = {CHG_W{1'b0}};
    if (add_published) begin
      chg1[`OB_CHG_OP]    = add_listed ? `OB_CHG_INSERT : `OB_CHG_UPDATE;
      chg1[`OB_CHG_INDEX] = {{(INDEX_W - KEPT_W) {1'b0}}, add_post_index};
      chg1[`OB_CHG_PRICE] = add_price_reg;
      chg1[`OB_CHG_QTY]   = insert_reg ? add_qty_reg : add_qty_after;
      chg1[`OB_CHG_COUNT] = insert_reg ? {{(COUNT_W - 1) {1'b0}}, add_cnt_reg} : add_count_after;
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

  reg [SIDE_W-1:0] state_next;

  always @(*) begin
    state_next = state_reg;
    if (clear_reg) begin
      state_next[`OB_SIDE_BCNT]  = {BCNT_W{1'b0}};
      state_next[`OB_SIDE_BQTY]  = {BQTY_W{1'b0}};
      state_next[`OB_SIDE_FAULT] = 1'b0;
    end else begin
      state_next[`OB_SIDE_BCNT]  = bcnt_after;
      state_next[`OB_SIDE_BQTY]  = bqty_after;
      state_next[`OB_SIDE_FAULT] = state_reg[`OB_SIDE_FAULT] | fault;
    end
  end

  // A2 OUTPUT REGISTERS
  always @(posedge clk) begin
    if (book_rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_reg;
    end
  end

  always @(posedge clk) begin
    out_state <= state_next;
    if (clear_reg) begin
      out_row   <= {ROW_W{1'b0}};
      out_chg0  <= {CHG_W{1'b0}};
      out_chg1  <= {CHG_W{1'b0}};
      out_chg2  <= {CHG_W{1'b0}};
      out_kept  <= {KEPT_W{1'b0}};
      out_fault <= 1'b0;
    end else begin
      out_row   <= row_next;
      out_chg0  <= chg0;
      out_chg1  <= chg1;
      out_chg2  <= chg2;
      out_kept  <= kept_after;
      out_fault <= fault;
    end
  end

endmodule
