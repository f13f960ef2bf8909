// One book side from the A1 compare to the A2 result, shared by the cold and hot paths.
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
    input  wire [ `OB_ROW_W-1:0] a2_row,           // the row of A1, seen in A2
    input  wire [`OB_SIDE_W-1:0] a2_state,         // the state of A1, seen in A2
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

  localparam integer LEVELS = `OB_LEVELS;

  // A1 COMPARE AND DECISIONS
  wire              clear;
  wire              same;
  wire [LEVELS-1:0] cell_valid;
  wire [LEVELS-1:0] sub_better;
  wire [LEVELS-1:0] add_better;
  wire [LEVELS-1:0] sub_equal;
  wire [LEVELS-1:0] add_equal;
  wire [      31:0] sub_level_qty;
  wire [      15:0] sub_level_count;
  wire [      31:0] add_level_qty;
  wire [      15:0] add_level_count;
  wire              sub_kept;
  wire              sub_delete;
  wire              add_kept;
  wire              insert;
  wire              push;
  wire              push_sub;
  wire              fill_insert;
  wire              sub_beyond;
  wire              add_beyond;
  wire              index_shift;

  ob_side_decide u_decide (
      .in_valid           (in_valid),
      .in_side            (in_side),
      .in_clear           (in_clear),
      .in_row             (in_row),
      .in_beyond_count    (in_beyond_count),
      .in_bound           (in_bound),
      .in_fill            (in_fill),
      .in_fill_append     (in_fill_append),
      .in_sub_v           (in_sub_v),
      .in_sub_price       (in_sub_price),
      .in_sub_cnt         (in_sub_cnt),
      .in_add_v           (in_add_v),
      .in_add_price       (in_add_price),
      .in_add_cnt         (in_add_cnt),
      .out_clear          (clear),
      .out_same           (same),
      .out_cell_valid     (cell_valid),
      .out_sub_better     (sub_better),
      .out_add_better     (add_better),
      .out_best_valid     (a1_best_valid),
      .out_sub_equal      (sub_equal),
      .out_add_equal      (add_equal),
      .out_sub_level_qty  (sub_level_qty),
      .out_sub_level_count(sub_level_count),
      .out_add_level_qty  (add_level_qty),
      .out_add_level_count(add_level_count),
      .out_sub_kept       (sub_kept),
      .out_sub_delete     (sub_delete),
      .out_add_kept       (add_kept),
      .out_insert         (insert),
      .out_push           (push),
      .out_push_sub       (push_sub),
      .out_fill_insert    (fill_insert),
      .out_sub_beyond     (sub_beyond),
      .out_add_beyond     (add_beyond),
      .out_index_shift    (index_shift),
      .out_best_new       (a1_best_new),
      .out_best_next      (a1_best_next),
      .out_best_sub       (a1_best_sub),
      .out_best_add       (a1_best_add)
  );

  // A1 TO A2 REGISTERS
  // The compare vectors cross the register instead of their ranks. This keeps
  // the rank trees out of A1, where they followed the price compares.
  reg              valid_reg;
  reg              clear_reg;
  reg [LEVELS-1:0] sub_equal_reg;
  reg [LEVELS-1:0] add_equal_reg;
  reg [      31:0] sub_price_reg;
  reg [      31:0] sub_qty_reg;
  reg              sub_cnt_reg;
  reg [      31:0] add_price_reg;
  reg [      31:0] add_qty_reg;
  reg              add_cnt_reg;
  reg              same_reg;
  reg [      31:0] sub_level_qty_reg;
  reg [      15:0] sub_level_count_reg;
  reg [      31:0] add_level_qty_reg;
  reg [      15:0] add_level_count_reg;
  reg [LEVELS-1:0] cell_valid_reg;
  reg [LEVELS-1:0] sub_better_reg;
  reg [LEVELS-1:0] add_better_reg;
  reg              sub_kept_reg;
  reg              sub_delete_reg;
  reg              add_kept_reg;
  reg              insert_reg;
  reg              push_reg;
  reg              push_sub_reg;
  reg              fill_reg;
  reg              fill_insert_reg;
  reg              fill_end_reg;
  reg [      15:0] fill_cnt_reg;
  reg              fill_over_reg;
  reg              sub_beyond_reg;
  reg              add_beyond_reg;
  reg              index_shift_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    clear_reg           <= clear;
    sub_equal_reg       <= sub_equal;
    add_equal_reg       <= add_equal;
    sub_price_reg       <= in_sub_price;
    sub_qty_reg         <= in_sub_qty;
    sub_cnt_reg         <= in_sub_cnt;
    add_price_reg       <= in_fill ? in_fill_price : in_add_price;
    add_qty_reg         <= in_fill ? in_fill_qty : in_add_qty;
    add_cnt_reg         <= in_add_cnt;
    same_reg            <= same;
    sub_level_qty_reg   <= sub_level_qty;
    sub_level_count_reg <= sub_level_count;
    add_level_qty_reg   <= add_level_qty;
    add_level_count_reg <= add_level_count;
    cell_valid_reg      <= cell_valid;
    sub_better_reg      <= sub_better;
    add_better_reg      <= add_better;
    sub_kept_reg        <= sub_kept;
    sub_delete_reg      <= sub_delete;
    add_kept_reg        <= add_kept;
    insert_reg          <= insert;
    push_reg            <= push;
    push_sub_reg        <= push_sub;
    fill_reg            <= in_valid & in_fill;
    fill_insert_reg     <= fill_insert;
    fill_end_reg        <= in_fill_end;
    fill_cnt_reg        <= in_fill_cnt;
    fill_over_reg       <= in_fill_over;
    sub_beyond_reg      <= sub_beyond;
    add_beyond_reg      <= add_beyond;
    index_shift_reg     <= index_shift;
  end

  assign a2_valid = valid_reg;

  // A2 UPDATE
  ob_side_update u_update (
      .in_row            (a2_row),
      .in_state          (a2_state),
      .in_valid          (valid_reg),
      .in_clear          (clear_reg),
      .in_fill           (fill_reg),
      .in_fill_insert    (fill_insert_reg),
      .in_fill_end       (fill_end_reg),
      .in_fill_cnt       (fill_cnt_reg),
      .in_fill_over      (fill_over_reg),
      .in_sub_equal      (sub_equal_reg),
      .in_add_equal      (add_equal_reg),
      .in_sub_price      (sub_price_reg),
      .in_sub_qty        (sub_qty_reg),
      .in_sub_cnt        (sub_cnt_reg),
      .in_add_price      (add_price_reg),
      .in_add_qty        (add_qty_reg),
      .in_add_cnt        (add_cnt_reg),
      .in_same           (same_reg),
      .in_sub_level_qty  (sub_level_qty_reg),
      .in_sub_level_count(sub_level_count_reg),
      .in_add_level_qty  (add_level_qty_reg),
      .in_add_level_count(add_level_count_reg),
      .in_cell_valid     (cell_valid_reg),
      .in_sub_better     (sub_better_reg),
      .in_add_better     (add_better_reg),
      .in_sub_kept       (sub_kept_reg),
      .in_sub_delete     (sub_delete_reg),
      .in_add_kept       (add_kept_reg),
      .in_insert         (insert_reg),
      .in_push           (push_reg),
      .in_push_sub       (push_sub_reg),
      .in_sub_beyond     (sub_beyond_reg),
      .in_add_beyond     (add_beyond_reg),
      .in_index_shift    (index_shift_reg),
      .out_row           (a2_row_next),
      .out_state         (a2_state_next),
      .out_chg0          (a2_chg0),
      .out_chg1          (a2_chg1),
      .out_chg2          (a2_chg2),
      .out_kept          (a2_kept),
      .out_fault         (a2_fault),
      .out_fault_cause   (a2_fault_cause),
      .out_sub_qty       (a2_sub_qty),
      .out_add_qty       (a2_add_qty),
      .out_report        (a2_report)
  );

endmodule
