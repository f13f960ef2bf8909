// A1 compare and decisions of one book side, combinational.
`include "ob_defs.vh"

module ob_side_decide (
    input  wire                  in_valid,
    input  wire                  in_side,
    input  wire                  in_clear,
    input  wire [ `OB_ROW_W-1:0] in_row,
    input  wire [`OB_BCNT_W-1:0] in_beyond_count,
    input  wire [          31:0] in_bound,
    input  wire                  in_fill,
    input  wire                  in_fill_append,
    input  wire                  in_sub_v,
    input  wire [          31:0] in_sub_price,
    input  wire                  in_sub_cnt,
    input  wire                  in_add_v,
    input  wire [          31:0] in_add_price,
    input  wire                  in_add_cnt,
    output wire                  out_clear,
    output wire                  out_same,
    output wire [`OB_LEVELS-1:0] out_cell_valid,
    output wire [`OB_LEVELS-1:0] out_sub_better,
    output wire [`OB_LEVELS-1:0] out_add_better,
    output wire [`OB_LEVELS-1:0] out_sub_equal,
    output wire [`OB_LEVELS-1:0] out_add_equal,
    output wire [          31:0] out_sub_level_qty,
    output wire [          15:0] out_sub_level_count,
    output wire [          31:0] out_add_level_qty,
    output wire [          15:0] out_add_level_count,
    output wire                  out_sub_kept,
    output wire                  out_sub_delete,
    output wire                  out_add_kept,
    output wire                  out_insert,
    output wire                  out_push,
    output wire                  out_push_sub,
    output wire                  out_fill_insert,
    output wire                  out_sub_beyond,
    output wire                  out_add_beyond,
    output wire                  out_index_shift,
    output wire                  out_best_valid,
    output wire                  out_best_new,
    output wire                  out_best_next,
    output wire                  out_best_sub,
    output wire                  out_best_add
);

  // WIDTHS
  localparam integer LEVELS = `OB_LEVELS;
  localparam integer LVL_W = `OB_LVL_W;
  localparam integer BCNT_W = `OB_BCNT_W;

  // Field widths come from the layout macros, read as all-ones masks plus one.
  localparam [LVL_W-1:0] LVL_ONES = {LVL_W{1'b1}};
  localparam integer PRICE_W = $clog2({1'b0, LVL_ONES[`OB_LVL_PRICE]} + 1'b1);
  localparam integer QTY_W = $clog2({1'b0, LVL_ONES[`OB_LVL_QTY]} + 1'b1);
  localparam integer COUNT_W = $clog2({1'b0, LVL_ONES[`OB_LVL_COUNT]} + 1'b1);

  genvar k;
  genvar b;

  // OPERATION
  wire clear = in_valid & in_clear;
  wire fill = in_valid & ~in_clear & in_fill;
  wire sub_v = in_valid & ~in_clear & ~in_fill & in_sub_v;
  wire add_v = in_valid & ~in_clear & ~in_fill & in_add_v;
  wire same = sub_v & add_v & (in_sub_price == in_add_price);

  wire sub_over_add = in_side ? (in_sub_price < in_add_price) : (in_sub_price > in_add_price);

  // CELL COMPARE
  wire [LEVELS-1:0] cell_valid;
  wire [LEVELS-1:0] sub_equal;
  wire [LEVELS-1:0] sub_better;
  wire [LEVELS-1:0] add_equal;
  wire [LEVELS-1:0] add_better_price;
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
      assign sub_equal[k] = sub_v & cell_valid[k] & sub_hit;
      assign add_equal[k] = add_v & cell_valid[k] & add_hit;
      assign sub_better[k] = cell_valid[k] & (in_side ? sub_below : ~sub_below & ~sub_hit);
      assign add_better_price[k] = cell_valid[k] & (in_side ? add_below : ~add_below & ~add_hit);
      assign count_low[k] = in_sub_cnt & (count == {{(COUNT_W - 1) {1'b0}}, 1'b1});

      for (b = 0; b < QTY_W; b = b + 1) begin : g_qty
        assign qty_column[b*LEVELS+k] = qty[b];
      end
      for (b = 0; b < COUNT_W; b = b + 1) begin : g_count
        assign count_column[b*LEVELS+k] = count[b];
      end
    end
  endgenerate

  // MATCHED LEVEL VALUES
  // Column-wise reductions keep the one-hot select a balanced tree.
  generate
    for (b = 0; b < QTY_W; b = b + 1) begin : g_pick_qty
      assign out_sub_level_qty[b] = |(sub_equal & qty_column[b*LEVELS+:LEVELS]);
      assign out_add_level_qty[b] = |(add_equal & qty_column[b*LEVELS+:LEVELS]);
    end
    for (b = 0; b < COUNT_W; b = b + 1) begin : g_pick_count
      assign out_sub_level_count[b] = |(sub_equal & count_column[b*LEVELS+:LEVELS]);
      assign out_add_level_count[b] = |(add_equal & count_column[b*LEVELS+:LEVELS]);
    end
  endgenerate

  // A fill goes behind every kept level whatever its price, so its vector is
  // the valid vector and the shift appends it.
  wire [LEVELS-1:0] add_better = add_better_price | ({LEVELS{fill}} & cell_valid);

  // BOUNDARY COMPARE
  // One compare beside the cells, so the cells themselves only see the prices.
  wire add_within = in_side ? (in_add_price <= in_bound) : (in_add_price >= in_bound);

  // DECISIONS
  wire [LEVELS-1:0] deleted = sub_equal & count_low;
  wire [LEVELS-1:0] add_worse = cell_valid & ~add_better & ~add_equal;
  wire full = cell_valid[LEVELS-1];

  wire sub_kept = |sub_equal;
  wire sub_delete = |deleted & ~(same & in_add_cnt);
  wire add_kept = ~same & (|add_equal);

  // Beyond count after the sub, which decides whether an append is allowed
  wire beyond_empty = (in_beyond_count == {BCNT_W{1'b0}}) |
      (sub_v & ~sub_kept & in_sub_cnt & (in_beyond_count == {{(BCNT_W - 1) {1'b0}}, 1'b1}));

  // Behind the worst kept level a new level needs a free cell, and while
  // orders lie beyond it must also be at or better than the boundary.
  wire room_better = |(add_worse & ~deleted);
  wire room_append = (~full | sub_delete) & (beyond_empty | add_within);
  wire insert_order = add_v & ~same & ~add_kept & in_add_cnt & (room_better | room_append);
  wire fill_insert = fill & in_fill_append & ~full;
  wire insert = insert_order | fill_insert;
  wire push = insert_order & full & ~sub_delete;

  assign out_clear = clear;
  assign out_same = same;
  assign out_cell_valid = cell_valid;
  assign out_sub_better = sub_better;
  assign out_add_better = add_better;
  assign out_sub_equal = sub_equal;
  assign out_add_equal = add_equal;
  assign out_sub_kept = sub_kept;
  assign out_sub_delete = sub_delete;
  assign out_add_kept = add_kept;
  assign out_insert = insert;
  assign out_push = push;
  assign out_push_sub = push & sub_equal[LEVELS-1];
  assign out_fill_insert = fill_insert;
  assign out_sub_beyond = sub_v & ~sub_kept;
  assign out_add_beyond = add_v & ~insert & (same ? ~sub_kept : ~add_kept);
  assign out_index_shift = sub_delete & sub_over_add;

  // LEVEL 0 AFTER THE OPERATION
  // Taken from the compare vectors, which are prefixes of a sorted side, so
  // the book paths need no rank total for it.
  wire add_first = ~add_better[0] | (sub_delete & sub_over_add & add_better[0] & ~add_better[1]);

  assign out_best_new   = insert & add_first;
  assign out_best_next  = sub_delete & sub_equal[0] & ~out_best_new;
  assign out_best_sub   = sub_equal[0] & ~sub_delete & ~out_best_new;
  assign out_best_add   = add_kept & add_equal[0];
  assign out_best_valid = out_best_new | (out_best_next ? cell_valid[1] : cell_valid[0]);

endmodule
