// One side of a book row and its beyond counters, compared in A1 and updated in A2.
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
    output reg                   out_valid,
    output reg  [ `OB_ROW_W-1:0] out_row,
    output reg  [`OB_SIDE_W-1:0] out_state,
    output reg  [ `OB_CHG_W-1:0] out_chg0,
    output reg  [ `OB_CHG_W-1:0] out_chg1,
    output reg  [ `OB_CHG_W-1:0] out_chg2,
    output reg  [ `OB_LEVEL_W:0] out_kept,
    output reg                   out_fault,
    output reg  [`OB_CAUSES-1:0] out_fault_cause,
    output reg  [`OB_SRPT_W-1:0] out_report
);

  // A1 ROW COPY
  // The row comes from RAM or forwarding, so A2 works on its own copy.
  reg [ `OB_ROW_W-1:0] row_reg;
  reg [`OB_SIDE_W-1:0] state_reg;

  always @(posedge clk) begin
    row_reg   <= in_row;
    state_reg <= in_state;
  end

  // LANE
  // Level 0 is only predicted for the hot engines.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  best_valid;
  wire                  best_new;
  wire                  best_next;
  wire                  best_sub;
  wire                  best_add;
  wire [          31:0] sub_qty_after;
  wire [          31:0] add_qty_after;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  valid;
  wire [ `OB_ROW_W-1:0] row_next;
  wire [`OB_SIDE_W-1:0] state_next;
  wire [ `OB_CHG_W-1:0] chg0;
  wire [ `OB_CHG_W-1:0] chg1;
  wire [ `OB_CHG_W-1:0] chg2;
  wire [ `OB_LEVEL_W:0] kept;
  wire                  fault;
  wire [`OB_CAUSES-1:0] fault_cause;
  wire [`OB_SRPT_W-1:0] report;

  ob_side_lane u_lane (
      .clk            (clk),
      .book_rst       (book_rst),
      .in_valid       (in_valid),
      .in_side        (in_side),
      .in_clear       (in_clear),
      .in_row         (in_row),
      .in_beyond_count(in_state[`OB_SIDE_BCNT]),
      .in_bound       (in_state[`OB_SIDE_BOUND]),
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
      .in_fill_over   (in_fill_over),
      .a1_best_valid  (best_valid),
      .a1_best_new    (best_new),
      .a1_best_next   (best_next),
      .a1_best_sub    (best_sub),
      .a1_best_add    (best_add),
      .a2_row         (row_reg),
      .a2_state       (state_reg),
      .a2_valid       (valid),
      .a2_row_next    (row_next),
      .a2_state_next  (state_next),
      .a2_chg0        (chg0),
      .a2_chg1        (chg1),
      .a2_chg2        (chg2),
      .a2_kept        (kept),
      .a2_fault       (fault),
      .a2_fault_cause (fault_cause),
      .a2_sub_qty     (sub_qty_after),
      .a2_add_qty     (add_qty_after),
      .a2_report      (report)
  );

  // A2 OUTPUT REGISTERS
  always @(posedge clk) begin
    if (book_rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid;
    end
  end

  always @(posedge clk) begin
    out_row <= row_next;
    out_state <= state_next;
    out_chg0 <= chg0;
    out_chg1 <= chg1;
    out_chg2 <= chg2;
    out_kept <= kept;
    out_fault <= fault;
    out_fault_cause <= fault_cause;
    out_report <= report;
  end

endmodule
