// m_depth and m_bbo record fields and the BBO change rule, shared by the book paths.
`include "ob_defs.vh"

module ob_record_format (
    input  wire                  in_fill,         // a fill, not a message
    input  wire [           3:0] in_type,
    input  wire [           3:0] in_reason,
    input  wire [           3:0] in_chan,
    input  wire [          15:0] in_inst,
    input  wire [          15:0] in_epoch,
    input  wire [          31:0] in_seq,
    input  wire                  in_side,
    input  wire                  in_level_v,      // changes from the side are valid
    input  wire [ `OB_CHG_W-1:0] in_chg0,
    input  wire [ `OB_CHG_W-1:0] in_chg1,
    input  wire [ `OB_CHG_W-1:0] in_chg2,
    input  wire                  in_bid_same,     // level 0 valid, price and quantity unchanged
    input  wire                  in_ask_same,
    input  wire                  in_old_crossed,
    input  wire                  in_old_locked,
    input  wire                  in_old_dinc,
    input  wire                  in_old_stale,
    input  wire [ `OB_LVL_W-1:0] in_new_bid,
    input  wire [ `OB_LVL_W-1:0] in_new_ask,
    input  wire                  in_new_dinc,
    input  wire                  in_new_stale,
    output reg  [`OB_DREC_W-1:0] out_depth,
    output reg  [`OB_BREC_W-1:0] out_bbo,
    output wire                  out_rejected,
    output wire                  out_bbo_changed
);

  localparam integer CHG1 = `OB_DREC_CHG0 + `OB_CHG_W;
  localparam integer CHG2 = `OB_DREC_CHG0 + 2 * `OB_CHG_W;

  // RECORD KIND
  // A fill has no type, reason, channel or sequence of its own.
  wire [3:0] type_field = in_fill ? 4'd0 : in_type;
  wire [3:0] reason_field = in_fill ? `OB_R_NONE : in_reason;
  wire [3:0] chan_field = in_fill ? 4'd0 : in_chan;
  wire [31:0] seq_field = in_fill ? 32'd0 : in_seq;

  wire rejected = (reason_field != `OB_R_NONE);
  wire clear_type = !in_fill && ((in_type == `OB_T_CLEAR) || (in_type == `OB_T_SNAP_BEGIN));
  wire info_type = !in_fill && ((in_type == `OB_T_EPOCH) || (in_type == `OB_T_SNAP_END));
  wire level_kind = !rejected && !clear_type && !info_type;

  reg [2:0] kind;
  always @(*) begin
    if (in_fill) begin
      kind = `OB_KIND_FILL;
    end else if (rejected) begin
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

  always @(*) begin
    out_depth = {`OB_DREC_W{1'b0}};
    out_depth[`OB_DREC_KIND] = kind;
    out_depth[`OB_DREC_SIDE] = level_kind && in_side;
    out_depth[`OB_DREC_REASON] = reason_field;
    out_depth[`OB_DREC_TYPE] = type_field;
    out_depth[`OB_DREC_CHAN] = chan_field;
    out_depth[`OB_DREC_INST] = in_inst;
    out_depth[`OB_DREC_EPOCH] = in_epoch;
    out_depth[`OB_DREC_SEQ] = seq_field;
    if (with_changes) begin
      out_depth[`OB_DREC_CHG0+:`OB_CHG_W] = in_chg0;
      out_depth[CHG1+:`OB_CHG_W] = in_chg1;
      out_depth[CHG2+:`OB_CHG_W] = in_chg2;
    end
  end

  // BBO STATE AFTER
  wire new_bid_v = (in_new_bid[`OB_LVL_COUNT] != 16'd0);
  wire new_ask_v = (in_new_ask[`OB_LVL_COUNT] != 16'd0);

  wire [31:0] new_bid_price = new_bid_v ? in_new_bid[`OB_LVL_PRICE] : 32'd0;
  wire [31:0] new_bid_qty = new_bid_v ? in_new_bid[`OB_LVL_QTY] : 32'd0;
  wire [31:0] new_ask_price = new_ask_v ? in_new_ask[`OB_LVL_PRICE] : 32'd0;
  wire [31:0] new_ask_qty = new_ask_v ? in_new_ask[`OB_LVL_QTY] : 32'd0;

  wire new_both = new_bid_v && new_ask_v;
  wire new_crossed = new_both && (new_bid_price > new_ask_price);
  wire new_locked = new_both && (new_bid_price == new_ask_price);

  // CHANGE RULE
  wire same_flags = (in_old_crossed == new_crossed) && (in_old_locked == new_locked) &&
      (in_old_dinc == in_new_dinc) && (in_old_stale == in_new_stale);

  assign out_rejected = rejected;
  assign out_bbo_changed = !(in_bid_same && in_ask_same && same_flags);

  always @(*) begin
    out_bbo = {`OB_BREC_W{1'b0}};
    out_bbo[`OB_BREC_INST] = in_inst;
    out_bbo[`OB_BREC_EPOCH] = in_epoch;
    out_bbo[`OB_BREC_CHAN] = chan_field;
    out_bbo[`OB_BREC_STALE] = in_new_stale;
    out_bbo[`OB_BREC_CROSSED] = new_crossed;
    out_bbo[`OB_BREC_LOCKED] = new_locked;
    out_bbo[`OB_BREC_DINC] = in_new_dinc;
    out_bbo[`OB_BREC_BID_V] = new_bid_v;
    out_bbo[`OB_BREC_ASK_V] = new_ask_v;
    out_bbo[`OB_BREC_SEQ] = seq_field;
    out_bbo[`OB_BREC_BID_PRICE] = new_bid_price;
    out_bbo[`OB_BREC_BID_QTY] = new_bid_qty;
    out_bbo[`OB_BREC_ASK_PRICE] = new_ask_price;
    out_bbo[`OB_BREC_ASK_QTY] = new_ask_qty;
  end

endmodule
