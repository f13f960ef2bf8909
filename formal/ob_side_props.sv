// Proof wrapper of one book side at the formal size.
`include "ob_defs.vh"

module ob_side_props (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  in_valid,
    input logic                  in_side,
    input logic                  in_clear,
    input logic [ `OB_ROW_W-1:0] in_row,
    input logic [`OB_SIDE_W-1:0] in_state,
    input logic                  in_sub_v,
    input logic [          31:0] in_sub_price,
    input logic [          31:0] in_sub_qty,
    input logic                  in_sub_cnt,
    input logic                  in_add_v,
    input logic [          31:0] in_add_price,
    input logic [          31:0] in_add_qty,
    input logic                  in_add_cnt,
    input logic                  in_fill,
    input logic                  in_fill_append,
    input logic                  in_fill_end,
    input logic [          31:0] in_fill_price,
    input logic [          31:0] in_fill_qty,
    input logic [          15:0] in_fill_cnt,
    input logic [          31:0] in_key_price  // symbolic price of the level proof
);

`include "ob_formal_shape.svh"

  // DESIGN
  logic                  out_valid;
  logic [ `OB_ROW_W-1:0] out_row;
  logic [`OB_SIDE_W-1:0] out_state;
  logic [ `OB_CHG_W-1:0] out_chg0;
  logic [ `OB_CHG_W-1:0] out_chg1;
  logic [ `OB_CHG_W-1:0] out_chg2;
  logic [ `OB_LEVEL_W:0] out_kept;
  logic                  out_fault;
  logic [`OB_CAUSES-1:0] out_fault_cause;
  logic [`OB_SRPT_W-1:0] out_report;

  ob_side u_side (
      .clk            (clk),
      .book_rst       (book_rst),
      .in_valid       (in_valid),
      .in_side        (in_side),
      .in_clear       (in_clear),
      .in_row         (in_row),
      .in_state       (in_state),
      .in_sub_v       (in_sub_v),
      .in_sub_price   (in_sub_price),
      .in_sub_qty     (in_sub_qty),
      .in_sub_cnt     (in_sub_cnt),
      .in_add_v       (in_add_v),
      .in_add_price   (in_add_price),
      .in_add_qty     (in_add_qty),
      .in_add_cnt     (in_add_cnt),
      .in_fill        (in_fill),
      .in_fill_append (in_fill_append),
      .in_fill_end    (in_fill_end),
      .in_fill_price  (in_fill_price),
      .in_fill_qty    (in_fill_qty),
      .in_fill_cnt    (in_fill_cnt),
      .in_fill_over   (1'b0),
      .out_valid      (out_valid),
      .out_row        (out_row),
      .out_state      (out_state),
      .out_chg0       (out_chg0),
      .out_chg1       (out_chg1),
      .out_chg2       (out_chg2),
      .out_kept       (out_kept),
      .out_fault      (out_fault),
      .out_fault_cause(out_fault_cause),
      .out_report     (out_report)
  );

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || book_rst);

  // INPUT CONTRACT
  // The row arrives in shape. Every order-table decision that adds brings one
  // order. A fill carries no order change, and an appending fill into a side
  // with a free level brings at least one order at a price behind every kept
  // level, which the rescan guarantees by collecting only prices worse than
  // the boundary (a_side_fill_behind in ob_book_chk).
  wire fill_appends = in_valid && !in_clear && in_fill && in_fill_append && !row_full(in_row);

  assume property (@(posedge clk) !in_valid || row_in_shape(in_row, in_side));
  assume property (@(posedge clk) !in_fill || (!in_sub_v && !in_add_v));
  assume property (@(posedge clk) !in_add_v || in_add_cnt);
  assume property (@(posedge clk)
      !fill_appends || (in_fill_cnt != 16'd0 && behind_row(in_row, in_side, in_fill_price)));

  // The row agrees with the order table on the orders it holds, which the
  // conservation proof needs and the shape proof does not.
`ifdef PROVE_QTY
  assume property (@(posedge clk)
      !in_valid || !in_sub_v || !in_sub_cnt || last_order_whole(in_row, in_sub_price, in_sub_qty));
`endif

  // SMALL PRICES
  // The side only compares and moves prices, so a run with prices of any
  // width has a twin with the same order and equalities among its at most
  // nine prices (four levels, sub, add, fill, boundary and the price of the
  // level proof) below 16. The
  // conservation proofs take that twin, which keeps the price compares out
  // of the solver's way.
`ifdef PRICE_SMALL
  localparam int PriceBits = 4;

  assume property (@(posedge clk)
      row_prices_below(in_row, PriceBits) && (in_sub_price >> PriceBits) == 32'd0 &&
      (in_add_price >> PriceBits) == 32'd0 && (in_fill_price >> PriceBits) == 32'd0 &&
      (in_state[`OB_SIDE_BOUND] >> PriceBits) == 32'd0 && (in_key_price >> PriceBits) == 32'd0);
`endif

  // SMALL VALUES
  // The sums are proved for small counts and quantities only, because the
  // solvers did not finish them at full width (see the README).
`ifdef VALUE_SMALL
  localparam int CountBits = 2;
`ifdef VALUE_TINY
  localparam int QtyBits = 2;
`else
  localparam int QtyBits = 4;
`endif

  assume property (@(posedge clk)
      row_values_below(in_row, CountBits, QtyBits) &&
      (in_state[`OB_SIDE_BCNT] >> (CountBits + 2)) == '0 &&
      (in_state[`OB_SIDE_BQTY] >> (QtyBits + 2)) == '0 && (in_sub_qty >> QtyBits) == 32'd0 &&
      (in_add_qty >> QtyBits) == 32'd0 && (in_fill_qty >> QtyBits) == 32'd0 &&
      (in_fill_cnt >> CountBits) == 16'd0);
`endif

  // OPERATION CLASSES
  // The side keeps no state from one operation to the next, so a proof over
  // runs of one class of operation covers that class in any mix. The
  // quantity proof is split this way to keep each solver run short.
`ifdef CLASS_FILL
  assume property (@(posedge clk) !in_valid || in_fill);
`endif
`ifdef CLASS_ADD
  assume property (@(posedge clk) !in_valid || (!in_fill && !in_sub_v));
`endif
`ifdef CLASS_SUB
  assume property (@(posedge clk) !in_valid || (!in_fill && !in_add_v));
`endif

  // A decision with both a sub and an add is a MODIFY of ob_otab, which
  // moves exactly one order.
`ifdef CLASS_MODIFY_SAME
  assume property (@(posedge clk)
      !in_valid || (!in_fill && in_sub_v && in_add_v && in_sub_cnt &&
                    in_sub_price == in_add_price));
`endif
`ifdef CLASS_MODIFY_MOVE
  assume property (@(posedge clk)
      !in_valid || (!in_fill && in_sub_v && in_add_v && in_sub_cnt &&
                    in_sub_price != in_add_price));
`endif

  // EXPECTED TOTALS, A1 TO A3
  wire [31:0] orders_expected = side_orders(in_row, in_state) + 32'(in_add_v && in_add_cnt) -
      32'(in_sub_v && in_sub_cnt);
  wire [63:0] qty_expected = side_qty(in_row, in_state) + (in_add_v ? 64'(in_add_qty) : 64'd0) -
      (in_sub_v ? 64'(in_sub_qty) : 64'd0);

  logic [1:0] pipe_side;
  logic [1:0] pipe_clear;
  logic [1:0] pipe_faulted;
  logic [31:0] orders_a2;
  logic [31:0] orders_a3;
  logic [63:0] qty_a2;
  logic [63:0] qty_a3;

  always @(posedge clk) begin
    pipe_side <= {pipe_side[0], in_side};
    pipe_clear <= {pipe_clear[0], in_clear};
    pipe_faulted <= {pipe_faulted[0], in_state[`OB_SIDE_FAULT]};
    orders_a2 <= orders_expected;
    orders_a3 <= orders_a2;
    qty_a2 <= qty_expected;
    qty_a3 <= qty_a2;
  end

  wire out_side = pipe_side[1];
  wire out_cleared = pipe_clear[1];
  wire out_faulted = out_fault || out_state[`OB_SIDE_FAULT] || (pipe_faulted[1] && !out_cleared);

  // PROPERTIES
`ifdef PROVE_SHAPE
  p_side_shape :
  assert property (@(posedge clk) !started || !out_valid || row_in_shape(out_row, out_side));

  p_side_kept :
  assert property (@(posedge clk) !started || !out_valid || out_kept == row_levels(out_row));
`endif

`ifdef PROVE_ORDERS
  p_side_orders :
  assert property (@(posedge clk)
      !started || !out_valid || out_cleared || out_faulted ||
      side_orders(out_row, out_state) == orders_a3);
`endif

`ifdef PROVE_LEVEL
  // LEVEL AT ONE PRICE
  // The price is chosen freely with each operation and travels with it. A
  // kept level at that price after the operation holds what it held before
  // plus the change the decision makes at that price, or the values of an
  // appending fill at its price.
  wire [47:0] level_before = level_at(in_row, in_key_price);
  wire sub_here = in_sub_v && in_sub_price == in_key_price;
  wire add_here = in_add_v && in_add_price == in_key_price;
  wire [15:0] count_expected = level_before[47:32] + 16'(add_here && in_add_cnt) -
      16'(sub_here && in_sub_cnt);
  wire [31:0] level_qty_expected = level_before[31:0] + (add_here ? in_add_qty : 32'd0) -
      (sub_here ? in_sub_qty : 32'd0);
  wire [47:0] level_expected = !in_fill ? {count_expected, level_qty_expected} :
      (fill_appends && in_fill_price == in_key_price) ? {in_fill_cnt, in_fill_qty} : level_before;

  logic [31:0] key_a2;
  logic [31:0] key_a3;
  logic [47:0] level_a2;
  logic [47:0] level_a3;

  always @(posedge clk) begin
    key_a2 <= in_key_price;
    key_a3 <= key_a2;
    level_a2 <= level_expected;
    level_a3 <= level_a2;
  end

  p_side_level :
  assert property (@(posedge clk)
      !started || !out_valid || out_cleared || out_faulted || !kept_at(out_row, key_a3) ||
      level_at(out_row, key_a3) == level_a3);
`endif

`ifdef PROVE_QTY
  p_side_qty :
  assert property (@(posedge clk)
      !started || !out_valid || out_cleared || out_faulted || side_qty(out_row, out_state) == qty_a3);
`endif

endmodule
