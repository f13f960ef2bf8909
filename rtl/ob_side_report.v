// Registered report of one book operation to the rescan, zero while idle.
`include "ob_defs.vh"

module ob_side_report (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  in_valid,        // a message or fill reached the book
    input  wire [`OB_INST_W-1:0] in_inst,
    input  wire                  in_side,
    input  wire                  in_fill,
    input  wire                  in_acted,        // the side datapath acted on in_side
    input  wire [ `OB_LEVEL_W:0] in_kept,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OB_SIDE_W-1:0] in_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  in_request,
    input  wire                  in_filled,       // the fill appended a level
    output reg                   rpt_valid,
    output reg  [`OB_INST_W-1:0] rpt_inst,
    output reg                   rpt_side,
    output reg                   rpt_acted,
    output reg                   rpt_request,
    output reg  [ `OB_LEVEL_W:0] rpt_kept,
    output reg                   rpt_beyond,
    output reg  [          31:0] rpt_bound,
    output reg                   rpt_fill,
    output reg                   rpt_fill_done
);

  localparam integer KEPT_W = `OB_LEVEL_W + 1;

  // Side values and flags are reported only when the operation acted on the
  // side, and every field is zero without an operation, so engine reports
  // can be merged with an OR.
  wire acted = in_valid && in_acted;

  always @(posedge clk) begin
    if (book_rst) begin
      rpt_valid <= 1'b0;
    end else begin
      rpt_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    rpt_inst    <= in_valid ? in_inst : {`OB_INST_W{1'b0}};
    rpt_side    <= in_valid && in_side;
    rpt_acted   <= acted;
    rpt_request <= acted && in_request;
    rpt_kept    <= acted ? in_kept : {KEPT_W{1'b0}};
    rpt_beyond  <= acted && (in_state[`OB_SIDE_BCNT] != {`OB_BCNT_W{1'b0}});
    rpt_bound   <= acted ? in_state[`OB_SIDE_BOUND] : 32'd0;
    rpt_fill    <= in_valid && in_fill;
    rpt_fill_done <= in_valid && in_fill && in_filled;
  end

endmodule
