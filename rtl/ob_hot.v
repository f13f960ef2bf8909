// Array of hot-book engines with their shared load port and result bus.
`include "ob_defs.vh"

module ob_hot (
    input  wire                    clk,
    input  wire                    book_rst,
    input  wire                    bk_valid,
    input  wire [    `OB_OP_W-1:0] bk_op,
    input  wire [   `OB_DEC_W-1:0] bk_info,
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
    output reg  [  `OB_DREC_W-1:0] res_depth,
    output reg                     res_bbo_valid,
    output reg  [  `OB_BREC_W-1:0] res_bbo,
    output reg                     fault_valid,
    output reg  [            15:0] fault_inst
);

  localparam integer ENGINES = `OB_ENGINES;
  localparam integer ROW_W = `OB_ROW_W;
  localparam integer SIDE_W = `OB_SIDE_W;
  localparam integer DREC_W = `OB_DREC_W;
  localparam integer BREC_W = `OB_BREC_W;

  // ENGINES
  wire [       ENGINES-1:0] engine_unload_valid;
  wire [ ENGINES*ROW_W-1:0] engine_unload_bid_row;
  wire [ ENGINES*ROW_W-1:0] engine_unload_ask_row;
  wire [ENGINES*SIDE_W-1:0] engine_unload_bid_state;
  wire [ENGINES*SIDE_W-1:0] engine_unload_ask_state;
  wire [       ENGINES-1:0] engine_res_valid;
  wire [ENGINES*DREC_W-1:0] engine_res_depth;
  wire [       ENGINES-1:0] engine_res_bbo_valid;
  wire [ENGINES*BREC_W-1:0] engine_res_bbo;
  wire [       ENGINES-1:0] engine_fault_valid;
  wire [    ENGINES*16-1:0] engine_fault_inst;

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      localparam [`OB_ENGINE_W-1:0] ENGINE_ID = e;

      ob_hot_engine u_engine (
          .clk             (clk),
          .book_rst        (book_rst),
          .engine_id       (ENGINE_ID),
          .bk_valid        (bk_valid),
          .bk_op           (bk_op),
          .bk_info         (bk_info),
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
          .res_depth       (engine_res_depth[e*DREC_W+:DREC_W]),
          .res_bbo_valid   (engine_res_bbo_valid[e]),
          .res_bbo         (engine_res_bbo[e*BREC_W+:BREC_W]),
          .fault_valid     (engine_fault_valid[e]),
          .fault_inst      (engine_fault_inst[e*16+:16])
      );
    end
  endgenerate

  // RESULT AND UNLOAD MERGE
  // At most one engine has a record or an unload in a cycle, and the others
  // drive zero, so the merge is an OR of registered outputs.
  integer i;
  always @(*) begin
    unload_valid     = 1'b0;
    unload_bid_row   = {ROW_W{1'b0}};
    unload_ask_row   = {ROW_W{1'b0}};
    unload_bid_state = {SIDE_W{1'b0}};
    unload_ask_state = {SIDE_W{1'b0}};
    res_valid        = 1'b0;
    res_depth        = {DREC_W{1'b0}};
    res_bbo_valid    = 1'b0;
    res_bbo          = {BREC_W{1'b0}};
    fault_valid      = 1'b0;
    fault_inst       = 16'd0;
    for (i = 0; i < ENGINES; i = i + 1) begin
      unload_valid     = unload_valid | engine_unload_valid[i];
      unload_bid_row   = unload_bid_row | engine_unload_bid_row[i*ROW_W+:ROW_W];
      unload_ask_row   = unload_ask_row | engine_unload_ask_row[i*ROW_W+:ROW_W];
      unload_bid_state = unload_bid_state | engine_unload_bid_state[i*SIDE_W+:SIDE_W];
      unload_ask_state = unload_ask_state | engine_unload_ask_state[i*SIDE_W+:SIDE_W];
      res_valid        = res_valid | engine_res_valid[i];
      res_depth        = res_depth | engine_res_depth[i*DREC_W+:DREC_W];
      res_bbo_valid    = res_bbo_valid | engine_res_bbo_valid[i];
      res_bbo          = res_bbo | engine_res_bbo[i*BREC_W+:BREC_W];
      fault_valid      = fault_valid | engine_fault_valid[i];
      fault_inst       = fault_inst | engine_fault_inst[i*16+:16];
    end
  end

endmodule
