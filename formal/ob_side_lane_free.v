// Stand-in for a side lane in proofs that only follow where rows go.
`include "ob_defs.vh"

module ob_side_lane (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  in_valid,
    input  wire                  in_side,
    input  wire                  in_clear,
    input  wire [ `OB_ROW_W-1:0] in_row,
    input  wire [`OB_BCNT_W-1:0] in_beyond_count,
    input  wire [          31:0] in_bound,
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
    output wire                  a1_best_valid,
    output wire                  a1_best_new,
    output wire                  a1_best_next,
    output wire                  a1_best_sub,
    output wire                  a1_best_add,
    input  wire [ `OB_ROW_W-1:0] a2_row,
    input  wire [`OB_SIDE_W-1:0] a2_state,
    output wire                  a2_valid,
    output wire [ `OB_ROW_W-1:0] a2_row_next,
    output wire [`OB_SIDE_W-1:0] a2_state_next,
    output wire [ `OB_CHG_W-1:0] a2_chg0,
    output wire [ `OB_CHG_W-1:0] a2_chg1,
    output wire [ `OB_CHG_W-1:0] a2_chg2,
    output wire [ `OB_LEVEL_W:0] a2_kept,
    output wire                  a2_fault,
    output wire [`OB_CAUSES-1:0] a2_fault_cause,
    output wire [          31:0] a2_sub_qty,
    output wire [          31:0] a2_add_qty,
    output wire [`OB_SRPT_W-1:0] a2_report
);

  // A2 VALID
  // The engine writes its rows when a2_valid is high, so this register is
  // kept as in ob_side_lane. Every other output is left undriven, and
  // SymbiYosys gives an undriven net a free value in every cycle.
  reg valid_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  assign a2_valid = valid_reg;

endmodule
