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
    input logic [  `OB_SIDE_W-1:0] load_ask_state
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

endmodule
