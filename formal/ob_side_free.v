// Stand-in for the cold side datapath in proofs that only follow where rows go.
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
    input  wire                  in_fill,
    input  wire                  in_fill_append,
    input  wire                  in_fill_end,
    input  wire [          31:0] in_fill_price,
    input  wire [          31:0] in_fill_qty,
    input  wire [          15:0] in_fill_cnt,
    input  wire                  in_fill_over,
    output wire                  out_valid,
    output wire [ `OB_ROW_W-1:0] out_row,
    output wire [`OB_SIDE_W-1:0] out_state,
    output wire [ `OB_CHG_W-1:0] out_chg0,
    output wire [ `OB_CHG_W-1:0] out_chg1,
    output wire [ `OB_CHG_W-1:0] out_chg2,
    output wire [ `OB_LEVEL_W:0] out_kept,
    output wire                  out_fault,
    output wire [`OB_CAUSES-1:0] out_fault_cause,
    output wire [`OB_SRPT_W-1:0] out_report
);

  // Every output is left undriven, and SymbiYosys gives an undriven net a
  // free value in every cycle. ob_cold places the row writes and forwarding
  // from its own stage tags, so a free result row and state stand for any
  // operation the real datapath could make.

endmodule
