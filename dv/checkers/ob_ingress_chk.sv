// Handshake, occupancy and order checker of ob_ingress.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_ingress_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  s_msg_tvalid,
    input logic                  s_msg_tready,
    input logic [ `OB_MSG_W-1:0] s_msg_tdata,
    input logic                  s_msg_tlast,
    input logic                  cfg_intake_en,
    input logic                  init_done_all,
    input logic [          15:0] cfg_inst_count,
    input logic [         127:0] cfg_hash_key,
    input logic                  dir_rd_valid,
    input logic [`OB_INST_W-1:0] dir_rd_inst,
    input logic [ `OB_DIR_W-1:0] dir_rd_entry,
    input logic [ `OB_INC_W-1:0] st_inc,
    input logic                  st_stale,
    input logic                  st_snap_open,
    input logic                  epoch_flip,
    input logic                  st_upd_valid,
    input logic [`OB_INST_W-1:0] st_upd_inst,
    input logic                  st_upd_open,
    input logic                  st_upd_close,
    input logic                  st_upd_adv_inc,
    input logic                  gap_valid,
    input logic [           3:0] gap_chan,
    input logic                  clr_req_valid,
    input logic [`OB_INST_W-1:0] clr_req_inst,
    input logic [ `OB_INC_W-1:0] clr_req_inc,
    input logic                  clr_req_ready,
    input logic                  chk_valid,
    input logic [  `OB_OP_W-1:0] chk_op,
    input logic                  chk_ready,
    input logic [     16*32-1:0] seq_last,
    input logic [          15:0] seq_sync,
    input logic [          15:0] epoch_cur
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // Beats the unit can hold: the stages ahead of the FIFO, the FIFO with its
  // two prefetch registers, and C0 to C2.
  localparam int Capacity = `OB_PRE_FIFO + `OB_FIFO + 2 + 3;
  localparam int TrackDepth = 1024;
  localparam int TrackW = 10;

  // ACCEPTED BEATS IN ORDER
  typedef struct packed {
    logic [3:0]  msg_type;
    logic [31:0] seq;
    logic [15:0] inst;
    logic [63:0] id;
    logic [31:0] price;
    logic [31:0] qty;
  } beat_t;

  beat_t              track_mem                                 [TrackDepth];
  logic  [TrackW-1:0] track_wr;
  logic  [TrackW-1:0] track_rd;
  int                 held;

  wire                msg_take = s_msg_tvalid && s_msg_tready;
  wire                chk_take = chk_valid && chk_ready;
  wire                clr_take = clr_req_valid && clr_req_ready;

  beat_t              beat_in;
  assign beat_in = '{
          msg_type: s_msg_tdata[`OB_MSG_TYPE],
          seq: s_msg_tdata[`OB_MSG_SEQ],
          inst: s_msg_tdata[`OB_MSG_INST],
          id: s_msg_tdata[`OB_MSG_ID],
          price: s_msg_tdata[`OB_MSG_PRICE],
          qty: s_msg_tdata[`OB_MSG_QTY]
      };

  beat_t oldest;
  assign oldest = track_mem[track_rd];

  always_ff @(posedge clk) begin
    if (book_rst) begin
      track_wr <= '0;
      track_rd <= '0;
      held <= 0;
    end else begin
      if (msg_take) begin
        track_mem[track_wr] <= beat_in;
        track_wr <= track_wr + 1'b1;
      end
      if (chk_take && (held > 0)) begin
        track_rd <= track_rd + 1'b1;
      end
      held <= held + int'(msg_take) - int'(chk_take && (held > 0));
    end
  end

  wire oldest_match = (chk_op[`OB_OP_TYPE] == oldest.msg_type) &&
                      (chk_op[`OB_OP_SEQ] == oldest.seq) &&
                      (chk_op[`OB_OP_INST] == oldest.inst) &&
                      (chk_op[`OB_OP_ID] == oldest.id) &&
                      (chk_op[`OB_OP_PRICE] == oldest.price) &&
                      (chk_op[`OB_OP_QTY] == oldest.qty);

  // INTAKE
  a_tready_gated :
  assert property (@(posedge clk) s_msg_tready |-> (cfg_intake_en && init_done_all && !book_rst));

  // FIFO OCCUPANCY
  a_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) chk_valid |-> (held > 0));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off) held <= Capacity);

  a_in_order :
  assert property (@(posedge clk) disable iff (checks_off) chk_valid |-> oldest_match);

  // CHECK HANDSHAKE
  a_chk_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && !chk_ready) |=> (chk_valid && $stable(
      chk_op
  )));

  a_chk_message :
  assert property (@(posedge clk) disable iff (checks_off)
      chk_valid |-> (chk_op[`OB_OP_IS_MSG] && (chk_op[`OB_OP_KIND] == 2'd0) &&
                     (chk_op[`OB_OP_PATH] == 4'd0)));

  a_chk_reject_unused :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && (chk_op[`OB_OP_REJ] != `OB_R_NONE)) |->
      (!chk_op[`OB_OP_USE_OTAB] && !chk_op[`OB_OP_USE_ROW]));

  // PURGE RESERVATION
  a_clr_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      (clr_req_valid && !clr_req_ready) |=>
      (clr_req_valid && $stable(
      clr_req_inst
  ) && $stable(
      clr_req_inc
  )));

  a_clr_with_update :
  assert property (@(posedge clk) disable iff (checks_off)
      clr_take |-> (st_upd_valid && st_upd_adv_inc && (st_upd_inst == clr_req_inst)));

  a_advance_needs_clr :
  assert property (@(posedge clk) disable iff (checks_off) st_upd_adv_inc |-> clr_take);

  // STATE UPDATE
  a_update_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      st_upd_valid |-> ((st_upd_open || st_upd_close || st_upd_adv_inc) &&
                        !(st_upd_open && st_upd_close) &&
                        !(st_upd_close && st_upd_adv_inc) &&
                        (!st_upd_open || st_upd_adv_inc)));

  a_update_flags_gated :
  assert property (@(posedge clk) disable iff (checks_off)
      !st_upd_valid |-> !(st_upd_open || st_upd_close || st_upd_adv_inc));

  // DIRECTORY READ AND EPOCH
  a_read_spacing :
  assert property (@(posedge clk) disable iff (checks_off) dir_rd_valid |=> !dir_rd_valid);

  a_flip_without_read :
  assert property (@(posedge clk) disable iff (checks_off) epoch_flip |-> !dir_rd_valid);

  a_epoch_only_on_flip :
  assert property (@(posedge clk) disable iff (checks_off) !epoch_flip |=> $stable(epoch_cur));

  // STATUS
  if (`OB_CHANNELS < 16) begin : g_unused_channels
    a_unused_channels :
    assert property (@(posedge clk) (seq_sync[15:`OB_CHANNELS] == '0) &&
                                    (seq_last[16*32-1:32*`OB_CHANNELS] == '0));
  end

endmodule

bind ob_ingress ob_ingress_chk u_ingress_chk (
    .clk           (clk),
    .book_rst      (book_rst),
    .s_msg_tvalid  (s_msg_tvalid),
    .s_msg_tready  (s_msg_tready),
    .s_msg_tdata   (s_msg_tdata),
    .s_msg_tlast   (s_msg_tlast),
    .cfg_intake_en (cfg_intake_en),
    .init_done_all (init_done_all),
    .cfg_inst_count(cfg_inst_count),
    .cfg_hash_key  (cfg_hash_key),
    .dir_rd_valid  (dir_rd_valid),
    .dir_rd_inst   (dir_rd_inst),
    .dir_rd_entry  (dir_rd_entry),
    .st_inc        (st_inc),
    .st_stale      (st_stale),
    .st_snap_open  (st_snap_open),
    .epoch_flip    (epoch_flip),
    .st_upd_valid  (st_upd_valid),
    .st_upd_inst   (st_upd_inst),
    .st_upd_open   (st_upd_open),
    .st_upd_close  (st_upd_close),
    .st_upd_adv_inc(st_upd_adv_inc),
    .gap_valid     (gap_valid),
    .gap_chan      (gap_chan),
    .clr_req_valid (clr_req_valid),
    .clr_req_inst  (clr_req_inst),
    .clr_req_inc   (clr_req_inc),
    .clr_req_ready (clr_req_ready),
    .chk_valid     (chk_valid),
    .chk_op        (chk_op),
    .chk_ready     (chk_ready),
    .seq_last      (seq_last),
    .seq_sync      (seq_sync),
    .epoch_cur     (epoch_cur)
);
