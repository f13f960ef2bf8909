// Cold-path m_depth and m_bbo record formatting, registered into B0+3.
`include "ob_defs.vh"

module ob_cold_record (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  in_msg,          // message in B0+2
    input  wire                  in_row_op,       // uses the rows
    input  wire                  in_fill,         // fill in B0+2
    input  wire                  in_filled,       // the fill appended a level
    input  wire                  in_dec_fault,
    input  wire [           3:0] in_type,
    input  wire [           3:0] in_reason,
    input  wire [           3:0] in_chan,
    input  wire [          15:0] in_inst,
    input  wire [          15:0] in_epoch,
    input  wire [          31:0] in_seq,
    input  wire                  in_side,
    input  wire                  in_level_v,      // changes from ob_side are valid
    input  wire [ `OB_CHG_W-1:0] in_chg0,
    input  wire [ `OB_CHG_W-1:0] in_chg1,
    input  wire [ `OB_CHG_W-1:0] in_chg2,
    input  wire                  in_side_fault,
    input  wire [`OB_CAUSES-1:0] in_side_cause,
    input  wire [ `OB_LVL_W-1:0] in_old_bid,
    input  wire [ `OB_LVL_W-1:0] in_old_ask,
    input  wire                  in_old_crossed,
    input  wire                  in_old_locked,
    input  wire                  in_old_dinc,
    input  wire                  in_old_stale,
    input  wire [ `OB_LVL_W-1:0] in_new_bid,
    input  wire [ `OB_LVL_W-1:0] in_new_ask,
    input  wire                  in_new_dinc,
    input  wire                  in_new_stale,
    output reg                   res_valid,
    output reg                   res_none,
    output reg  [`OB_DREC_W-1:0] res_depth,
    output reg                   res_bbo_valid,
    output reg  [`OB_BREC_W-1:0] res_bbo,
    output reg                   fault_valid,
    output reg  [          15:0] fault_inst,
    output reg  [`OB_CAUSES-1:0] fault_cause
);

  // BEST LEVELS BEFORE AND AFTER
  wire old_bid_v = (in_old_bid[`OB_LVL_COUNT] != 16'd0);
  wire old_ask_v = (in_old_ask[`OB_LVL_COUNT] != 16'd0);
  wire new_bid_v = (in_new_bid[`OB_LVL_COUNT] != 16'd0);
  wire new_ask_v = (in_new_ask[`OB_LVL_COUNT] != 16'd0);

  wire bid_same = (old_bid_v == new_bid_v) &&
      (!new_bid_v || (in_old_bid[`OB_LVL_PRICE] == in_new_bid[`OB_LVL_PRICE] &&
                      in_old_bid[`OB_LVL_QTY] == in_new_bid[`OB_LVL_QTY]));
  wire ask_same = (old_ask_v == new_ask_v) &&
      (!new_ask_v || (in_old_ask[`OB_LVL_PRICE] == in_new_ask[`OB_LVL_PRICE] &&
                      in_old_ask[`OB_LVL_QTY] == in_new_ask[`OB_LVL_QTY]));

  // FORMAT
  wire [`OB_DREC_W-1:0] depth_next;
  wire [`OB_BREC_W-1:0] bbo_next;
  wire rejected;
  wire bbo_changed;

  ob_record_format u_format (
      .in_fill        (in_fill),
      .in_type        (in_type),
      .in_reason      (in_reason),
      .in_chan        (in_chan),
      .in_inst        (in_inst),
      .in_epoch       (in_epoch),
      .in_seq         (in_seq),
      .in_side        (in_side),
      .in_level_v     (in_level_v),
      .in_chg0        (in_chg0),
      .in_chg1        (in_chg1),
      .in_chg2        (in_chg2),
      .in_bid_same    (bid_same),
      .in_ask_same    (ask_same),
      .in_old_crossed (in_old_crossed),
      .in_old_locked  (in_old_locked),
      .in_old_dinc    (in_old_dinc),
      .in_old_stale   (in_old_stale),
      .in_new_bid     (in_new_bid),
      .in_new_ask     (in_new_ask),
      .in_new_dinc    (in_new_dinc),
      .in_new_stale   (in_new_stale),
      .out_depth      (depth_next),
      .out_bbo        (bbo_next),
      .out_rejected   (rejected),
      .out_bbo_changed(bbo_changed)
  );

  // The order-table decision flags a key found in a way and in the CAM.
  localparam [`OB_CAUSES-1:0] DUP_CAUSE = 1 << `OB_CAUSE_DUP_KEY;
  wire [`OB_CAUSES-1:0] dec_cause = in_dec_fault ? DUP_CAUSE : {`OB_CAUSES{1'b0}};

  // OUTPUT REGISTERS
  // A fill that appended nothing has no record and gives its credits back.
  wire fill_record = in_fill && in_filled;

  always @(posedge clk) begin
    if (book_rst) begin
      res_valid     <= 1'b0;
      res_none      <= 1'b0;
      res_bbo_valid <= 1'b0;
      fault_valid   <= 1'b0;
    end else begin
      res_valid     <= in_msg || fill_record;
      res_none      <= in_fill && !in_filled;
      res_bbo_valid <= ((in_msg && in_row_op && !rejected) || fill_record) && bbo_changed;
      fault_valid   <= in_dec_fault || in_side_fault;
    end
  end

  always @(posedge clk) begin
    res_depth  <= depth_next;
    res_bbo    <= bbo_next;
    fault_inst <= in_inst;
    fault_cause <= dec_cause | in_side_cause;
  end

endmodule
