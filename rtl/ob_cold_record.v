// Cold-path m_depth and m_bbo record formatting, registered into T6.
`include "ob_defs.vh"

module ob_cold_record (
    input  wire                  clk,
    input  wire                  book_rst,
    input  wire                  in_msg,          // message in T5
    input  wire                  in_row_op,       // uses the rows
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
    output reg  [`OB_DREC_W-1:0] res_depth,
    output reg                   res_bbo_valid,
    output reg  [`OB_BREC_W-1:0] res_bbo,
    output reg                   fault_valid,
    output reg  [          15:0] fault_inst
);

  localparam integer CHG1 = `OB_DREC_CHG0 + `OB_CHG_W;
  localparam integer CHG2 = `OB_DREC_CHG0 + 2 * `OB_CHG_W;

  // RECORD KIND
  wire rejected = (in_reason != `OB_R_NONE);
  wire clear_type = (in_type == `OB_T_CLEAR) || (in_type == `OB_T_SNAP_BEGIN);
  wire info_type = (in_type == `OB_T_EPOCH) || (in_type == `OB_T_SNAP_END);
  wire level_kind = !rejected && !clear_type && !info_type;

  reg [2:0] kind;
  always @(*) begin
    if (rejected) begin
      kind = `OB_KIND_REJECT;
    end else if (clear_type) begin
      kind = `OB_KIND_CLEAR;
    end else if (info_type) begin
      kind = `OB_KIND_INFO;
    end else begin
      kind = `OB_KIND_LEVEL;
    end
  end

  wire with_changes = level_kind && in_level_v;

  reg [`OB_DREC_W-1:0] depth_next;
  always @(*) begin
    depth_next = {`OB_DREC_W{1'b0}};
    depth_next[`OB_DREC_KIND] = kind;
    depth_next[`OB_DREC_SIDE] = level_kind && in_side;
    depth_next[`OB_DREC_REASON] = in_reason;
    depth_next[`OB_DREC_TYPE] = in_type;
    depth_next[`OB_DREC_CHAN] = in_chan;
    depth_next[`OB_DREC_INST] = in_inst;
    depth_next[`OB_DREC_EPOCH] = in_epoch;
    depth_next[`OB_DREC_SEQ] = in_seq;
    if (with_changes) begin
      depth_next[`OB_DREC_CHG0+:`OB_CHG_W] = in_chg0;
      depth_next[CHG1+:`OB_CHG_W] = in_chg1;
      depth_next[CHG2+:`OB_CHG_W] = in_chg2;
    end
  end

  // BBO STATE BEFORE AND AFTER
  wire old_bid_v = (in_old_bid[`OB_LVL_COUNT] != 16'd0);
  wire old_ask_v = (in_old_ask[`OB_LVL_COUNT] != 16'd0);
  wire new_bid_v = (in_new_bid[`OB_LVL_COUNT] != 16'd0);
  wire new_ask_v = (in_new_ask[`OB_LVL_COUNT] != 16'd0);

  wire [31:0] new_bid_price = new_bid_v ? in_new_bid[`OB_LVL_PRICE] : 32'd0;
  wire [31:0] new_bid_qty = new_bid_v ? in_new_bid[`OB_LVL_QTY] : 32'd0;
  wire [31:0] new_ask_price = new_ask_v ? in_new_ask[`OB_LVL_PRICE] : 32'd0;
  wire [31:0] new_ask_qty = new_ask_v ? in_new_ask[`OB_LVL_QTY] : 32'd0;

  wire new_both = new_bid_v && new_ask_v;
  wire new_crossed = new_both && (new_bid_price > new_ask_price);
  wire new_locked = new_both && (new_bid_price == new_ask_price);

  wire old_same_bid = (old_bid_v == new_bid_v) &&
      (!new_bid_v || (in_old_bid[`OB_LVL_PRICE] == new_bid_price &&
                      in_old_bid[`OB_LVL_QTY] == new_bid_qty));
  wire old_same_ask = (old_ask_v == new_ask_v) &&
      (!new_ask_v || (in_old_ask[`OB_LVL_PRICE] == new_ask_price &&
                      in_old_ask[`OB_LVL_QTY] == new_ask_qty));
  wire old_same_flags = (in_old_crossed == new_crossed) && (in_old_locked == new_locked) &&
      (in_old_dinc == in_new_dinc) && (in_old_stale == in_new_stale);

  wire bbo_changed = !(old_same_bid && old_same_ask && old_same_flags);

  reg [`OB_BREC_W-1:0] bbo_next;
  always @(*) begin
    bbo_next = {`OB_BREC_W{1'b0}};
    bbo_next[`OB_BREC_INST] = in_inst;
    bbo_next[`OB_BREC_EPOCH] = in_epoch;
    bbo_next[`OB_BREC_CHAN] = in_chan;
    bbo_next[`OB_BREC_STALE] = in_new_stale;
    bbo_next[`OB_BREC_CROSSED] = new_crossed;
    bbo_next[`OB_BREC_LOCKED] = new_locked;
    bbo_next[`OB_BREC_DINC] = in_new_dinc;
    bbo_next[`OB_BREC_BID_V] = new_bid_v;
    bbo_next[`OB_BREC_ASK_V] = new_ask_v;
    bbo_next[`OB_BREC_SEQ] = in_seq;
    bbo_next[`OB_BREC_BID_PRICE] = new_bid_price;
    bbo_next[`OB_BREC_BID_QTY] = new_bid_qty;
    bbo_next[`OB_BREC_ASK_PRICE] = new_ask_price;
    bbo_next[`OB_BREC_ASK_QTY] = new_ask_qty;
  end

  // OUTPUT REGISTERS
  always @(posedge clk) begin
    if (book_rst) begin
      res_valid     <= 1'b0;
      res_bbo_valid <= 1'b0;
      fault_valid   <= 1'b0;
    end else begin
      res_valid     <= in_msg;
      res_bbo_valid <= in_msg && in_row_op && !rejected && bbo_changed;
      fault_valid   <= in_dec_fault || in_side_fault;
    end
  end

  always @(posedge clk) begin
    res_depth  <= depth_next;
    res_bbo    <= bbo_next;
    fault_inst <= in_inst;
  end

endmodule
