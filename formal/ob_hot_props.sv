// Proof wrapper of one hot engine at the formal size.
`include "ob_defs.vh"

module ob_hot_props (
    input logic                    clk,
    input logic                    book_rst,
    input logic                    bk_valid,
    input logic [    `OB_OP_W-1:0] bk_op,
    input logic [   `OB_DEC_W-1:0] bk_info,
    input logic                    fill_append,
    input logic [            31:0] fill_price,
    input logic [            31:0] fill_qty,
    input logic [            15:0] fill_cnt,
    input logic                    fill_end,
    input logic                    load_valid,
    input logic [`OB_ENGINE_W-1:0] load_engine,
    input logic [   `OB_ROW_W-1:0] load_bid_row,
    input logic [   `OB_ROW_W-1:0] load_ask_row,
    input logic [  `OB_SIDE_W-1:0] load_bid_state,
    input logic [  `OB_SIDE_W-1:0] load_ask_state,
    input logic [            31:0] key_price  // symbolic price of the level proof
);

`include "ob_formal_shape.svh"

  // The proof takes engine 0. Every engine is the same module with its
  // number compared only against the path field and the load engine.
  localparam [`OB_ENGINE_W-1:0] ENGINE = '0;

  // DESIGN
  logic                  unload_valid;
  logic [ `OB_ROW_W-1:0] unload_bid_row;
  logic [ `OB_ROW_W-1:0] unload_ask_row;
  logic [`OB_SIDE_W-1:0] unload_bid_state;
  logic [`OB_SIDE_W-1:0] unload_ask_state;
  logic                  res_valid;
  logic                  res_none;
  logic [`OB_DREC_W-1:0] res_depth;
  logic                  res_bbo_valid;
  logic [`OB_BREC_W-1:0] res_bbo;
  logic                  fault_valid;
  logic [          15:0] fault_inst;
  logic [`OB_CAUSES-1:0] fault_cause;
  logic                  rpt_valid;
  logic [`OB_INST_W-1:0] rpt_inst;
  logic                  rpt_side;
  logic                  rpt_request;
  logic [ `OB_LEVEL_W:0] rpt_kept;
  logic                  rpt_beyond;
  logic [          31:0] rpt_bound;
  logic                  rpt_fill;
  logic                  rpt_fill_done;

  ob_hot_engine u_engine (
      .clk             (clk),
      .book_rst        (book_rst),
      .engine_id       (ENGINE),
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
      .rpt_fill_done   (rpt_fill_done)
  );

  wire [ `OB_ROW_W-1:0] bid_row = u_engine.bid_row_reg;
  wire [ `OB_ROW_W-1:0] ask_row = u_engine.ask_row_reg;

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || book_rst);

  // OPERATIONS OF THE ENGINE
  wire mine = bk_valid && (bk_op[`OB_OP_PATH] == 4'd1);
  wire op_msg = mine && bk_op[`OB_OP_IS_MSG];
  wire op_copy = mine && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_COPY);
  wire op_fill = mine && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_FILL);
  wire op_bind = op_copy && (bk_op[`OB_OP_TYPE] == `OB_COPY_BIND);
  wire op_unbind = op_copy && (bk_op[`OB_OP_TYPE] == `OB_COPY_UNBIND);
  wire op_any = op_msg || op_copy || op_fill;
  wire load_here = load_valid && (load_engine == ENGINE);
  wire op_side = bk_info[`OB_DEC_SIDE];

  logic any_last;
  logic bind_last;
  logic bound;

  always @(posedge clk) begin
    if (book_rst) begin
      any_last <= 1'b0;
      bind_last <= 1'b0;
      bound <= 1'b0;
    end else begin
      any_last <= op_any;
      bind_last <= op_bind;
      if (load_here) bound <= 1'b1;
      else if (op_unbind) bound <= 1'b0;
    end
  end

  // INPUT CONTRACT
  // The bus rules of ob_hot_chk (spacing, load after bind, operations only
  // on a bound engine), a load in shape, decisions that add one order, and
  // fills into a side with a free level that append behind every kept level
  // with at least one order (a_hot_fill_behind).
  assume property (@(posedge clk) !started || book_rst || !op_any || !any_last);
  assume property (@(posedge clk) !started || book_rst || !load_here || (bind_last && !op_any));
  assume property (@(posedge clk) !started || book_rst || !op_bind || !bound);
  assume property (@(posedge clk)
      !started || book_rst || !(op_msg || op_fill || op_unbind) || bound);
  assume property (@(posedge clk)
      !load_here || (row_in_shape(load_bid_row, `OB_SIDE_BID) &&
                     row_in_shape(load_ask_row, `OB_SIDE_ASK)));
  assume property (@(posedge clk) !bk_info[`OB_DEC_ADD_V] || bk_info[`OB_DEC_ADD_CNT]);
  wire [`OB_ROW_W-1:0] fill_row = op_side ? ask_row : bid_row;

  assume property (@(posedge clk)
      !(op_fill && fill_append && !row_full(fill_row)) ||
      (fill_cnt != 16'd0 &&
       behind_row(fill_row, op_side, fill_price)));

  // PROPERTIES
`ifdef PROVE_SHAPE
  p_hot_bid_shape :
  assert property (@(posedge clk) !started || !bound || row_in_shape(bid_row, `OB_SIDE_BID));

  p_hot_ask_shape :
  assert property (@(posedge clk) !started || !bound || row_in_shape(ask_row, `OB_SIDE_ASK));
`endif

`ifdef PROVE_LEVEL
  // LEVEL AT ONE PRICE
  // An operation on the book bus writes its side at the end of B0+1, and the
  // spacing rule keeps the next one away until then. A kept level at the
  // price two cycles later holds what it held before plus the change the
  // decision makes at that price, or the values of an appending fill there.
  // Only an accepted order message carries a change (a_pass_through and
  // a_reject_no_change of ob_otab_chk), and a CLEAR empties the side.
  wire [3:0] msg_type = bk_op[`OB_OP_TYPE];
  wire order_type = msg_type == `OB_T_ADD || msg_type == `OB_T_MODIFY ||
      msg_type == `OB_T_EXECUTE || msg_type == `OB_T_CANCEL || msg_type == `OB_T_DELETE ||
      msg_type == `OB_T_SNAP_LEVEL;

  assume property (@(posedge clk)
      !(bk_info[`OB_DEC_SUB_V] || bk_info[`OB_DEC_ADD_V]) ||
      (bk_op[`OB_OP_IS_MSG] && order_type && bk_info[`OB_DEC_REJ] == `OB_R_NONE &&
       bk_op[`OB_OP_REJ] == `OB_R_NONE));

  // SMALL PRICES
  // As for the side, the engine only compares and moves prices, so prices
  // below 16 stand for any run with at most sixteen prices in play.
`ifdef PRICE_SMALL
  localparam int PriceBits = 4;

  assume property (@(posedge clk)
      (key_price >> PriceBits) == 32'd0 && (fill_price >> PriceBits) == 32'd0 &&
      (bk_info[`OB_DEC_SUB_PRICE] >> PriceBits) == 32'd0 &&
      (bk_info[`OB_DEC_ADD_PRICE] >> PriceBits) == 32'd0 &&
      (bk_op[`OB_OP_PRICE] >> PriceBits) == 32'd0 && row_prices_below(load_bid_row, PriceBits) &&
      row_prices_below(load_ask_row, PriceBits) &&
      (load_bid_state[`OB_SIDE_BOUND] >> PriceBits) == 32'd0 &&
      (load_ask_state[`OB_SIDE_BOUND] >> PriceBits) == 32'd0);

  p_hot_prices_small :
  assert property (@(posedge clk)
      !started || !bound ||
      (row_prices_below(bid_row, PriceBits) && row_prices_below(ask_row, PriceBits)));
`endif

  wire [`OB_SIDE_W-1:0] op_state = op_side ? u_engine.ask_state_reg : u_engine.bid_state_reg;
  wire op_accepted = bk_info[`OB_DEC_REJ] == `OB_R_NONE && bk_op[`OB_OP_REJ] == `OB_R_NONE;
  wire [47:0] level_before = level_at(fill_row, key_price);
  wire sub_here = op_accepted && bk_info[`OB_DEC_SUB_V] && bk_info[`OB_DEC_SUB_PRICE] == key_price;
  wire add_here = op_accepted && bk_info[`OB_DEC_ADD_V] && bk_info[`OB_DEC_ADD_PRICE] == key_price;
  wire [15:0] count_expected = level_before[47:32] + 16'(add_here && bk_info[`OB_DEC_ADD_CNT]) -
      16'(sub_here && bk_info[`OB_DEC_SUB_CNT]);
  wire [31:0] qty_expected = level_before[31:0] +
      (add_here ? bk_info[`OB_DEC_ADD_QTY] : 32'd0) - (sub_here ? bk_info[`OB_DEC_SUB_QTY] : 32'd0);
  wire fill_appends = fill_append && !row_full(fill_row);
  wire [47:0] level_expected = !op_fill ? {count_expected, qty_expected} :
      (fill_appends && fill_price == key_price) ? {fill_cnt, fill_qty} : level_before;

  logic [1:0] level_pending;
  logic [1:0] level_side;
  logic [1:0] level_faulted;
  logic [31:0] key_b1;
  logic [31:0] key_b2;
  logic [47:0] level_b1;
  logic [47:0] level_b2;

  always @(posedge clk) begin
    if (book_rst) begin
      level_pending <= '0;
    end else begin
      level_pending <= {level_pending[0], op_msg || op_fill};
    end
    level_side <= {level_side[0], op_side};
    level_faulted <= {level_faulted[0], op_state[`OB_SIDE_FAULT] || bk_info[`OB_DEC_FAULT]};
    key_b1 <= key_price;
    key_b2 <= key_b1;
    level_b1 <= level_expected;
    level_b2 <= level_b1;
  end

  wire [`OB_ROW_W-1:0] level_row = level_side[1] ? ask_row : bid_row;
  wire [`OB_SIDE_W-1:0] level_state = level_side[1] ? u_engine.ask_state_reg :
      u_engine.bid_state_reg;
  wire level_skip = level_faulted[1] || level_state[`OB_SIDE_FAULT] || fault_valid;

  p_hot_level :
  assert property (@(posedge clk)
      !started || book_rst || !level_pending[1] || level_skip ||
      !kept_at(level_row, key_b2) || level_at(level_row, key_b2) == level_b2);
`endif

endmodule
