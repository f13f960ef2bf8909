// Row checker of ob_side.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_book_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  in_valid,
    input logic                  in_side,
    input logic                  in_clear,
    input logic [ `OB_ROW_W-1:0] in_row,
    input logic [`OB_SIDE_W-1:0] in_state,
    input logic                  in_sub_v,
    input logic [          31:0] in_sub_qty,
    input logic                  in_sub_cnt,
    input logic                  in_add_v,
    input logic [          31:0] in_add_qty,
    input logic                  in_add_cnt,
    input logic                  in_fill,
    input logic                  in_fill_append,
    input logic [          31:0] in_fill_price,
    input logic [          31:0] in_fill_qty,
    input logic [          15:0] in_fill_cnt,
    input logic                  out_valid,
    input logic [ `OB_ROW_W-1:0] out_row,
    input logic [`OB_SIDE_W-1:0] out_state,
    input logic [ `OB_LEVEL_W:0] out_kept,
    input logic                  out_fault,
    input logic [`OB_SRPT_W-1:0] out_report
);

  // A1 to A3
  localparam int Latency = 2;

  // The side sees no rst_n, so its rules wait for the first book_rst. This
  // keeps the random state of the first cycle out of the checks.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire off = book_rst || !reset_seen;

  // ORDER TOTALS OF ONE SIDE
  function automatic logic [63:0] total_orders(input logic [`OB_ROW_W-1:0] row,
                                               input logic [`OB_SIDE_W-1:0] state);
    logic [63:0] sum;
    logic [`OB_LVL_W-1:0] level;
    sum = 64'(state[`OB_SIDE_BCNT]);
    for (int i = 0; i < `OB_LEVELS; i++) begin
      level = row[i*`OB_LVL_W+:`OB_LVL_W];
      sum += 64'(level[`OB_LVL_COUNT]);
    end
    return sum;
  endfunction

  function automatic logic [63:0] total_qty(input logic [`OB_ROW_W-1:0] row,
                                            input logic [`OB_SIDE_W-1:0] state);
    logic [63:0] sum;
    logic [`OB_LVL_W-1:0] level;
    sum = 64'(state[`OB_SIDE_BQTY]);
    for (int i = 0; i < `OB_LEVELS; i++) begin
      level = row[i*`OB_LVL_W+:`OB_LVL_W];
      sum += 64'(level[`OB_LVL_QTY]);
    end
    return sum;
  endfunction

  // INPUT PIPELINE
  logic [Latency-1:0] pipe_valid;
  logic [Latency-1:0] pipe_side;
  logic [Latency-1:0] pipe_clear;
  logic [Latency-1:0] pipe_faulted;
  logic [Latency-1:0] pipe_modify;
  logic [63:0] pipe_orders[Latency];
  logic [63:0] pipe_qty[Latency];
  logic [63:0] pipe_bcnt[Latency];
  logic [63:0] pipe_bqty[Latency];
  logic [15:0] pipe_fill_cnt[Latency];
  logic [31:0] pipe_fill_qty[Latency];

  wire [63:0] orders_expected = total_orders(
      in_row, in_state
  ) + 64'(in_add_v && in_add_cnt) - 64'(in_sub_v && in_sub_cnt);
  wire [63:0] qty_expected = total_qty(
      in_row, in_state
  ) + (in_add_v ? 64'(in_add_qty) : 64'd0) - (in_sub_v ? 64'(in_sub_qty) : 64'd0);

  always_ff @(posedge clk) begin
    if (book_rst) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[Latency-2:0], in_valid};
    pipe_side <= {pipe_side[Latency-2:0], in_side};
    pipe_clear <= {pipe_clear[Latency-2:0], in_clear};
    pipe_faulted <= {pipe_faulted[Latency-2:0], in_state[`OB_SIDE_FAULT]};
    pipe_modify <= {pipe_modify[Latency-2:0], in_sub_v && in_add_v};
    pipe_orders[0] <= orders_expected;
    pipe_qty[0] <= qty_expected;
    pipe_bcnt[0] <= 64'(in_state[`OB_SIDE_BCNT]);
    pipe_bqty[0] <= 64'(in_state[`OB_SIDE_BQTY]);
    pipe_fill_cnt[0] <= in_fill_cnt;
    pipe_fill_qty[0] <= in_fill_qty;
    for (int k = 1; k < Latency; k++) begin
      pipe_orders[k] <= pipe_orders[k-1];
      pipe_qty[k] <= pipe_qty[k-1];
      pipe_bcnt[k] <= pipe_bcnt[k-1];
      pipe_bqty[k] <= pipe_bqty[k-1];
      pipe_fill_cnt[k] <= pipe_fill_cnt[k-1];
      pipe_fill_qty[k] <= pipe_fill_qty[k-1];
    end
  end

  wire out_side = pipe_side[Latency-1];
  wire out_cleared = pipe_clear[Latency-1];
  wire out_faulted = out_fault || out_state[`OB_SIDE_FAULT] ||
       (pipe_faulted[Latency-1] && !out_cleared);

  // BEYOND COUNTERS AND BOUNDARY
  // The beyond counters as the reported changes would leave them before any
  // pinning, and the kept levels against the boundary after the operation.
  wire [31:0] out_bound = out_state[`OB_SIDE_BOUND];
  wire out_beyond = out_state[`OB_SIDE_BCNT] != '0;
  wire signed [65:0] bcnt_free = 66'(pipe_bcnt[Latency-1]) -
      (out_report[`OB_SRPT_SUB_V] ? 66'(out_report[`OB_SRPT_SUB_CNT]) : 66'd0) -
      (out_report[`OB_SRPT_FILLED] ? 66'(pipe_fill_cnt[Latency-1]) : 66'd0) +
      (out_report[`OB_SRPT_ADD_V] ? 66'(out_report[`OB_SRPT_ADD_CNT]) : 66'd0) +
      (out_report[`OB_SRPT_PUSH_V] ? 66'(out_report[`OB_SRPT_PUSH_CNT]) : 66'd0);
  wire signed [65:0] bqty_free = 66'(pipe_bqty[Latency-1]) -
      (out_report[`OB_SRPT_SUB_V] ? 66'(out_report[`OB_SRPT_SUB_QTY]) : 66'd0) -
      (out_report[`OB_SRPT_FILLED] ? 66'(pipe_fill_qty[Latency-1]) : 66'd0) +
      (out_report[`OB_SRPT_ADD_V] ? 66'(out_report[`OB_SRPT_ADD_QTY]) : 66'd0) +
      (out_report[`OB_SRPT_PUSH_V] ? 66'(out_report[`OB_SRPT_PUSH_QTY]) : 66'd0);

  logic bound_ok;
  int bound_bad;
  always_comb begin
    logic [`OB_LVL_W-1:0] level;
    bound_ok  = 1'b1;
    bound_bad = -1;
    for (int i = 0; i < `OB_LEVELS; i++) begin
      level = out_row[i*`OB_LVL_W+:`OB_LVL_W];
      if (level[`OB_LVL_COUNT] != '0 &&
          (out_side == `OB_SIDE_BID ? level[`OB_LVL_PRICE] < out_bound :
                                      level[`OB_LVL_PRICE] > out_bound)) begin
        bound_ok = 1'b0;
        if (bound_bad < 0) bound_bad = i;
      end
    end
  end

  // ROW SHAPE
  logic sorted_ok;
  logic contiguous_ok;
  logic empty_zero_ok;
  logic qty_ok;
  logic [`OB_LEVEL_W:0] valid_levels;
  int first_bad;

  always_comb begin
    logic [`OB_LVL_W-1:0] level_a;
    logic [`OB_LVL_W-1:0] level_b;
    logic [31:0] price_a;
    logic [31:0] price_b;
    logic [31:0] qty_a;
    logic [15:0] count_a;
    logic [15:0] count_b;
    sorted_ok = 1'b1;
    contiguous_ok = 1'b1;
    empty_zero_ok = 1'b1;
    qty_ok = 1'b1;
    valid_levels = '0;
    first_bad = -1;
    for (int i = 0; i < `OB_LEVELS; i++) begin
      level_a = out_row[i*`OB_LVL_W+:`OB_LVL_W];
      price_a = level_a[`OB_LVL_PRICE];
      qty_a   = level_a[`OB_LVL_QTY];
      count_a = level_a[`OB_LVL_COUNT];
      if (count_a != '0) valid_levels += 1'b1;
      if (count_a == '0 && (price_a != '0 || qty_a != '0)) begin
        empty_zero_ok = 1'b0;
        if (first_bad < 0) first_bad = i;
      end
      if (count_a != '0 && qty_a == '0) begin
        qty_ok = 1'b0;
        if (first_bad < 0) first_bad = i;
      end
      if (i + 1 < `OB_LEVELS) begin
        level_b = out_row[(i+1)*`OB_LVL_W+:`OB_LVL_W];
        price_b = level_b[`OB_LVL_PRICE];
        count_b = level_b[`OB_LVL_COUNT];
        if (count_a == '0 && count_b != '0) begin
          contiguous_ok = 1'b0;
          if (first_bad < 0) first_bad = i;
        end
        if (count_a != '0 && count_b != '0) begin
          if (out_side == `OB_SIDE_BID ? (price_a <= price_b) : (price_a >= price_b)) begin
            sorted_ok = 1'b0;
            if (first_bad < 0) first_bad = i;
          end
        end
      end
    end
  end

  // FILL INPUT
  // An appending fill into a side with a free level brings at least one
  // order at a price behind every kept level. The proofs of the side take
  // this as their input rule.
  logic fill_behind_ok;
  always_comb begin
    logic [`OB_LVL_W-1:0] level;
    fill_behind_ok = in_fill_cnt != '0;
    for (int i = 0; i < `OB_LEVELS; i++) begin
      level = in_row[i*`OB_LVL_W+:`OB_LVL_W];
      if (level[`OB_LVL_COUNT] != '0 &&
          (in_side == `OB_SIDE_BID ? in_fill_price >= level[`OB_LVL_PRICE] :
                                     in_fill_price <= level[`OB_LVL_PRICE]))
        fill_behind_ok = 1'b0;
    end
  end

  wire in_full = in_row[(`OB_LEVELS-1)*`OB_LVL_W+64+:16] != '0;

  // ASSERTIONS
  a_side_fill_behind :
  assert property (@(posedge clk) disable iff (off)
      in_valid && !in_clear && in_fill && in_fill_append && !in_full |-> fill_behind_ok)
  else
    $error(
        "ob_book_chk a_side_fill_behind: side %0d fill at %0d with %0d orders not behind the kept levels",
        in_side,
        in_fill_price,
        in_fill_cnt
    );

  a_side_timing :
  assert property (@(posedge clk) disable iff (off) out_valid == pipe_valid[Latency-1])
  else
    $error(
        "ob_book_chk a_side_timing: out_valid %0b, in_valid two cycles earlier %0b",
        out_valid,
        pipe_valid[Latency-1]
    );

  a_side_sorted :
  assert property (@(posedge clk) disable iff (off) out_valid |-> sorted_ok)
  else
    $error(
        "ob_book_chk a_side_sorted: side %0d not strictly sorted at level %0d", out_side, first_bad
    );

  a_side_contiguous :
  assert property (@(posedge clk) disable iff (off) out_valid |-> contiguous_ok)
  else $error("ob_book_chk a_side_contiguous: empty level %0d ahead of a valid one", first_bad);

  a_side_empty_zero :
  assert property (@(posedge clk) disable iff (off) out_valid |-> empty_zero_ok)
  else $error("ob_book_chk a_side_empty_zero: empty level %0d not all zero", first_bad);

  a_side_qty :
  assert property (@(posedge clk) disable iff (off) out_valid && !out_faulted |-> qty_ok)
  else $error("ob_book_chk a_side_qty: valid level %0d with zero quantity", first_bad);

  a_side_kept :
  assert property (@(posedge clk) disable iff (off) out_valid |-> out_kept == valid_levels)
  else $error("ob_book_chk a_side_kept: out_kept %0d, valid levels %0d", out_kept, valid_levels);

  a_side_clear :
  assert property (@(posedge clk) disable iff (off)
      out_valid && out_cleared |->
      out_row == '0 && out_state[`OB_SIDE_BCNT] == '0 && out_state[`OB_SIDE_BQTY] == '0 &&
      !out_state[`OB_SIDE_FAULT])
  else $error("ob_book_chk a_side_clear: cleared side still holds orders");

  a_side_conserve :
  assert property (@(posedge clk) disable iff (off)
      out_valid && !out_cleared && !out_faulted |->
      total_orders(
      out_row, out_state
  ) == pipe_orders[Latency-1] && total_qty(
      out_row, out_state
  ) == pipe_qty[Latency-1])
  else
    $error(
        "ob_book_chk a_side_conserve: orders %0d qty %0d, expected %0d and %0d",
        total_orders(
            out_row, out_state
        ),
        total_qty(
            out_row, out_state
        ),
        pipe_orders[Latency-1],
        pipe_qty[Latency-1]
    );

  a_side_bound_kept :
  assert property (@(posedge clk) disable iff (off)
      out_valid && !out_cleared && !out_faulted && out_beyond |-> bound_ok)
  else
    $error(
        "ob_book_chk a_side_bound_kept: side %0d level %0d worse than the boundary %0d",
        out_side,
        bound_bad,
        out_bound
    );

  a_side_beyond_floor :
  assert property (@(posedge clk) disable iff (off)
      out_valid && !out_cleared && (bcnt_free < 0 || bqty_free < 0) |-> out_fault)
  else
    $error(
        "ob_book_chk a_side_beyond_floor: beyond counters would reach %0d orders and %0d quantity without a fault",
        bcnt_free,
        bqty_free
    );

  // COVERAGE
  c_side_full :
  cover property (@(posedge clk) disable iff (off) out_valid && valid_levels == `OB_LEVELS);
  c_side_beyond :
  cover property (@(posedge clk) disable iff (off) out_valid && out_state[`OB_SIDE_BCNT] != '0);
  c_side_modify :
  cover property (@(posedge clk) disable iff (off) in_valid && in_sub_v && in_add_v);
  c_side_fill :
  cover property (@(posedge clk) disable iff (off) out_valid && out_report[`OB_SRPT_FILLED]);
  c_side_request :
  cover property (@(posedge clk) disable iff (off) out_valid && out_report[`OB_SRPT_REQUEST]);

  // A MODIFY that moves one order between the kept levels and the beyond
  // counters, with the side ending one level either side of level 32, or of
  // level 64 (a push counts there too)
  wire out_modify = out_valid && pipe_modify[Latency-1] && !out_cleared;
  wire modify_moves = out_report[`OB_SRPT_SUB_V] != out_report[`OB_SRPT_ADD_V];
  localparam int Half = `OB_LEVELS / 2;

  p_modify_across_32 :
  cover property (@(posedge clk) disable iff (off)
      out_modify && modify_moves && (valid_levels == Half - 1 || valid_levels == Half));
  p_modify_across_64 :
  cover property (@(posedge clk) disable iff (off)
      out_modify && ((modify_moves && valid_levels >= `OB_LEVELS - 1) || out_report[`OB_SRPT_PUSH_V]));

endmodule

/* verilator lint_on UNUSEDSIGNAL */
