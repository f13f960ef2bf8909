// Registered report of one book operation to the rescan, zero while idle.
`include "ob_defs.vh"

module ob_side_report (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  in_valid,        // a message or fill reached the book
    input  wire [`OB_INST_W-1:0] in_inst,
    input  wire                  in_side,
    input  wire [           2:0] in_inc,
    input  wire                  in_clear,
    input  wire                  in_fill,
    input  wire                  in_acted,        // the side datapath acted on in_side
    input  wire [ `OB_LEVEL_W:0] in_kept,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OB_SIDE_W-1:0] in_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`OB_SRPT_W-1:0] in_report,
    output reg                   rpt_valid,
    output reg  [`OB_INST_W-1:0] rpt_inst,
    output reg                   rpt_side,
    output reg  [           2:0] rpt_inc,
    output reg                   rpt_clear,
    output reg                   rpt_request,
    output reg  [ `OB_LEVEL_W:0] rpt_kept,
    output reg                   rpt_beyond,
    output reg  [          31:0] rpt_bound,
    output reg                   rpt_sub_v,
    output reg  [          31:0] rpt_sub_price,
    output reg  [          31:0] rpt_sub_qty,
    output reg                   rpt_sub_cnt,
    output reg                   rpt_add_v,
    output reg  [          31:0] rpt_add_price,
    output reg  [          31:0] rpt_add_qty,
    output reg                   rpt_add_cnt,
    output reg                   rpt_push_v,
    output reg  [          31:0] rpt_push_price,
    output reg  [          31:0] rpt_push_qty,
    output reg  [          15:0] rpt_push_cnt,
    output reg                   rpt_fill,
    output reg                   rpt_fill_done
);

  localparam integer KEPT_W = `OB_LEVEL_W + 1;
  localparam integer SRPT_W = `OB_SRPT_W;

  // Side values and flags are reported only when the operation acted on the
  // side, and every field is zero without an operation, so engine reports
  // can be merged with an OR.
  wire              acted = in_valid && in_acted;
  wire [SRPT_W-1:0] report = acted ? in_report : {SRPT_W{1'b0}};

  always @(posedge clk) begin
    if (book_rst) begin
      rpt_valid <= 1'b0;
    end else begin
      rpt_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    rpt_inst       <= in_valid ? in_inst : {`OB_INST_W{1'b0}};
    rpt_side       <= in_valid && in_side;
    rpt_inc        <= in_valid ? in_inc : 3'd0;
    rpt_clear      <= in_valid && in_clear;
    rpt_request    <= report[`OB_SRPT_REQUEST];
    rpt_kept       <= acted ? in_kept : {KEPT_W{1'b0}};
    rpt_beyond     <= acted && (in_state[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});
    rpt_bound      <= acted ? in_state[`OB_SIDE_BOUND] : 32'd0;
    rpt_sub_v      <= report[`OB_SRPT_SUB_V];
    rpt_sub_price  <= report[`OB_SRPT_SUB_PRICE];
    rpt_sub_qty    <= report[`OB_SRPT_SUB_QTY];
    rpt_sub_cnt    <= report[`OB_SRPT_SUB_CNT];
    rpt_add_v      <= report[`OB_SRPT_ADD_V];
    rpt_add_price  <= report[`OB_SRPT_ADD_PRICE];
    rpt_add_qty    <= report[`OB_SRPT_ADD_QTY];
    rpt_add_cnt    <= report[`OB_SRPT_ADD_CNT];
    rpt_push_v     <= report[`OB_SRPT_PUSH_V];
    rpt_push_price <= report[`OB_SRPT_PUSH_PRICE];
    rpt_push_qty   <= report[`OB_SRPT_PUSH_QTY];
    rpt_push_cnt   <= report[`OB_SRPT_PUSH_CNT];
    rpt_fill       <= in_valid && in_fill;
    rpt_fill_done  <= in_valid && in_fill && report[`OB_SRPT_FILLED];
  end

endmodule
