// Array of hot-book engines with their shared load port and result bus.
`include "ob_defs.vh"

module ob_hot (
    input  wire                    clk,
    input  wire                    book_rst,
    input  wire                    bk_valid,
    input  wire [    `OB_OP_W-1:0] bk_op,
    input  wire [   `OB_DEC_W-1:0] bk_info,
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
    output reg  [   `OB_ROW_W-1:0] unload_bid_row,
    output reg  [   `OB_ROW_W-1:0] unload_ask_row,
    output reg  [  `OB_SIDE_W-1:0] unload_bid_state,
    output reg  [  `OB_SIDE_W-1:0] unload_ask_state,
    output reg                     res_valid,
    output reg                     res_none,
    output reg  [  `OB_DREC_W-1:0] res_depth,
    output reg                     res_bbo_valid,
    output reg  [  `OB_BREC_W-1:0] res_bbo,
    output reg                     fault_valid,
    output reg  [            15:0] fault_inst,
    output reg  [  `OB_CAUSES-1:0] fault_cause,
    output wire                    hrpt_valid,
    output wire [  `OB_INST_W-1:0] hrpt_inst,
    output wire                    hrpt_side,
    output wire                    hrpt_acted,
    output wire                    hrpt_request,
    output wire [   `OB_LEVEL_W:0] hrpt_kept,
    output wire                    hrpt_beyond,
    output wire [            31:0] hrpt_bound,
    output wire                    hrpt_fill,
    output wire                    hrpt_fill_done
);

  localparam integer ENGINES = `OB_ENGINES;
  localparam integer ROW_W = `OB_ROW_W;
  localparam integer SIDE_W = `OB_SIDE_W;
  localparam integer DREC_W = `OB_DREC_W;
  localparam integer BREC_W = `OB_BREC_W;
  localparam integer INST_W = `OB_INST_W;
  localparam integer CAUSES = `OB_CAUSES;
  localparam integer KEPT_W = `OB_LEVEL_W + 1;

  // One engine's report, packed for the merge: header, side after and fill.
  localparam integer RPT_W = (3 + INST_W + 1) + (KEPT_W + 1 + 32) + 2;

  // ENGINES
  wire [       ENGINES-1:0] engine_unload_valid;
  wire [ ENGINES*ROW_W-1:0] engine_unload_bid_row;
  wire [ ENGINES*ROW_W-1:0] engine_unload_ask_row;
  wire [ENGINES*SIDE_W-1:0] engine_unload_bid_state;
  wire [ENGINES*SIDE_W-1:0] engine_unload_ask_state;
  wire [       ENGINES-1:0] engine_res_valid;
  wire [       ENGINES-1:0] engine_res_none;
  wire [ ENGINES*RPT_W-1:0] engine_report;
  wire [ENGINES*DREC_W-1:0] engine_res_depth;
  wire [       ENGINES-1:0] engine_res_bbo_valid;
  wire [ENGINES*BREC_W-1:0] engine_res_bbo;
  wire [       ENGINES-1:0] engine_fault_valid;
  wire [    ENGINES*16-1:0] engine_fault_inst;
  wire [ENGINES*CAUSES-1:0] engine_fault_cause;

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      localparam [`OB_ENGINE_W-1:0] ENGINE_ID = e;

      wire                  rpt_valid;
      wire [`OB_INST_W-1:0] rpt_inst;
      wire                  rpt_side;
      wire                  rpt_acted;
      wire                  rpt_request;
      wire [ `OB_LEVEL_W:0] rpt_kept;
      wire                  rpt_beyond;
      wire [          31:0] rpt_bound;
      wire                  rpt_fill;
      wire                  rpt_fill_done;

      ob_hot_engine u_engine (
          .clk             (clk),
          .book_rst        (book_rst),
          .engine_id       (ENGINE_ID),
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
          .unload_valid    (engine_unload_valid[e]),
          .unload_bid_row  (engine_unload_bid_row[e*ROW_W+:ROW_W]),
          .unload_ask_row  (engine_unload_ask_row[e*ROW_W+:ROW_W]),
          .unload_bid_state(engine_unload_bid_state[e*SIDE_W+:SIDE_W]),
          .unload_ask_state(engine_unload_ask_state[e*SIDE_W+:SIDE_W]),
          .res_valid       (engine_res_valid[e]),
          .res_none        (engine_res_none[e]),
          .res_depth       (engine_res_depth[e*DREC_W+:DREC_W]),
          .res_bbo_valid   (engine_res_bbo_valid[e]),
          .res_bbo         (engine_res_bbo[e*BREC_W+:BREC_W]),
          .fault_valid     (engine_fault_valid[e]),
          .fault_inst      (engine_fault_inst[e*16+:16]),
          .fault_cause     (engine_fault_cause[e*CAUSES+:CAUSES]),
          .rpt_valid       (rpt_valid),
          .rpt_inst        (rpt_inst),
          .rpt_side        (rpt_side),
          .rpt_acted       (rpt_acted),
          .rpt_request     (rpt_request),
          .rpt_kept        (rpt_kept),
          .rpt_beyond      (rpt_beyond),
          .rpt_bound       (rpt_bound),
          .rpt_fill        (rpt_fill),
          .rpt_fill_done   (rpt_fill_done)
      );

      assign engine_report[e*RPT_W+:RPT_W] = {
        rpt_valid,
        rpt_inst,
        rpt_side,
        rpt_acted,
        rpt_request,
        rpt_kept,
        rpt_beyond,
        rpt_bound,
        rpt_fill,
        rpt_fill_done
      };
    end
  endgenerate

  // RESULT AND UNLOAD MERGE
  // At most one engine has a record or an unload in a cycle, and the others
  // drive zero, so the merge is an OR of registered outputs.
  integer i;
  reg [RPT_W-1:0] report;

  always @(*) begin
    unload_valid     = 1'b0;
    unload_bid_row   = {ROW_W{1'b0}};
    unload_ask_row   = {ROW_W{1'b0}};
    unload_bid_state = {SIDE_W{1'b0}};
    unload_ask_state = {SIDE_W{1'b0}};
    res_valid        = 1'b0;
    res_none         = 1'b0;
    report           = {RPT_W{1'b0}};
    res_depth        = {DREC_W{1'b0}};
    res_bbo_valid    = 1'b0;
    res_bbo          = {BREC_W{1'b0}};
    fault_valid      = 1'b0;
    fault_inst       = 16'd0;
    fault_cause      = {CAUSES{1'b0}};
    for (i = 0; i < ENGINES; i = i + 1) begin
      unload_valid     = unload_valid | engine_unload_valid[i];
      unload_bid_row   = unload_bid_row | engine_unload_bid_row[i*ROW_W+:ROW_W];
      unload_ask_row   = unload_ask_row | engine_unload_ask_row[i*ROW_W+:ROW_W];
      unload_bid_state = unload_bid_state | engine_unload_bid_state[i*SIDE_W+:SIDE_W];
      unload_ask_state = unload_ask_state | engine_unload_ask_state[i*SIDE_W+:SIDE_W];
      res_valid        = res_valid | engine_res_valid[i];
      res_none         = res_none | engine_res_none[i];
      report           = report | engine_report[i*RPT_W+:RPT_W];
      res_depth        = res_depth | engine_res_depth[i*DREC_W+:DREC_W];
      res_bbo_valid    = res_bbo_valid | engine_res_bbo_valid[i];
      res_bbo          = res_bbo | engine_res_bbo[i*BREC_W+:BREC_W];
      fault_valid      = fault_valid | engine_fault_valid[i];
      fault_inst       = fault_inst | engine_fault_inst[i*16+:16];
      fault_cause      = fault_cause | engine_fault_cause[i*CAUSES+:CAUSES];
    end
  end

  assign {
      hrpt_valid,
      hrpt_inst,
      hrpt_side,
      hrpt_acted,
      hrpt_request,
      hrpt_kept,
      hrpt_beyond,
      hrpt_bound,
      hrpt_fill,
      hrpt_fill_done
  } = report;

endmodule
