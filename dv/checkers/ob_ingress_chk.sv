// Handshake, occupancy and order checker of ob_ingress.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_ingress_chk #(
    parameter int EntryW = 220
) (
    input logic                              clk,
    input logic                              book_rst,
    input logic                              book_hold,
    input logic                              s_msg_tvalid,
    input logic                              s_msg_tready,
    input logic [             `OB_MSG_W-1:0] s_msg_tdata,
    input logic                              s_msg_tlast,
    input logic                              cfg_intake_en,
    input logic                              init_done_all,
    input logic [                      15:0] cfg_inst_count,
    input logic [                     127:0] cfg_hash_key,
    input logic                              dir_rd_valid,
    input logic [            `OB_INST_W-1:0] dir_rd_inst,
    input logic [             `OB_DIR_W-1:0] dir_rd_entry,
    input logic [             `OB_INC_W-1:0] st_inc,
    input logic                              st_stale,
    input logic                              st_snap_open,
    input logic                              st_dirty,
    input logic                              dir_rd_hold,
    input logic                              epoch_flip,
    input logic                              st_upd_valid,
    input logic [            `OB_INST_W-1:0] st_upd_inst,
    input logic                              st_upd_open,
    input logic                              st_upd_close,
    input logic                              st_upd_adv_inc,
    input logic                              st_upd_mark,
    input logic                              st_upd_fresh,
    input logic                              gap_valid,
    input logic [                       3:0] gap_chan,
    input logic [             `OB_INC_W-1:0] st_base,
    input logic [           `OB_ENGINES-1:0] bind_valid,
    input logic [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input logic                              bind_busy,
    input logic                              park_valid,
    input logic [            `OB_INST_W-1:0] park_inst,
    input logic [                       3:0] park_path,
    input logic                              chk_valid,
    input logic [              `OB_OP_W-1:0] chk_op,
    input logic                              chk_park,
    input logic                              chk_ready,
    input logic [                 16*32-1:0] seq_last,
    input logic [                      15:0] seq_sync,
    input logic [                      15:0] epoch_cur,
    input logic [                       9:0] fifo_level,
    // message FIFO
    input logic                              fifo_wr_valid,
    input logic [                EntryW-1:0] fifo_wr_data,
    input logic                              fifo_rd_valid,
    input logic                              fifo_rd_ready,
    input logic [                EntryW-1:0] fifo_rd_data,
    input logic [              `OB_FIFO_W:0] fifo_count,
    input logic                              fifo_fetch,
    input logic                              fifo_store_bank,
    input logic [            `OB_FIFO_W-1:0] fifo_wr_ptr,
    input logic [            `OB_FIFO_W-1:0] fifo_rd_ptr,
    input logic [                       1:0] fifo_stash_valid,
    // check stage
    input logic                              c0_valid,
    input logic                              c1_valid,
    input logic                              c1_first,
    input logic                              c1_leave,
    input logic                              c1_wrap_wait,
    input logic                              c1_uses_state,
    input logic                              c1_take_clear,
    input logic [                      15:0] c1_inst,
    input logic [             `OB_INC_W-1:0] c1_op_inc,
    input logic                              c1_snap_after
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // Beats the unit can hold: the two stages ahead of the FIFO, the FIFO with
  // its read in flight and three prefetch entries, and C0 to C2.
  localparam int PreFifo = 2;
  localparam int Capacity = PreFifo + `OB_FIFO + 1 + 3 + 3;
  localparam int TrackDepth = 1024;
  localparam int TrackW = 10;
  localparam int Engines = `OB_ENGINES;
  localparam int InstW = `OB_INST_W;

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
  assert property (@(posedge clk)
      s_msg_tready |-> (cfg_intake_en && init_done_all && !book_hold && !book_rst));

  // FIFO OCCUPANCY
  a_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) chk_valid |-> (held > 0));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off) held <= Capacity);

  a_in_order :
  assert property (@(posedge clk) disable iff (checks_off) chk_valid |-> oldest_match);

  // CHECK HANDSHAKE
  // The path follows the binding table of the cycle, so it may change while
  // the operation waits when the table changes under it.
  logic [`OB_OP_W-1:0] path_bits;
  always_comb begin
    path_bits = '0;
    path_bits[`OB_OP_PATH] = '1;
    path_bits[`OB_OP_USE_ROW] = 1'b1;
    path_bits[`OB_OP_WAIT] = '1;
  end

  logic [`OB_OP_W-1:0] wait_bits;
  always_comb begin
    wait_bits = '0;
    wait_bits[`OB_OP_WAIT] = '1;
  end

  // While C2 holds a message its wait field counts up, saturating.
  a_chk_wait :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && !chk_ready) |=> chk_op[`OB_OP_WAIT] == (($past(chk_op[`OB_OP_WAIT]) == '1) ?
      $past(chk_op[`OB_OP_WAIT]) : $past(chk_op[`OB_OP_WAIT]) + 1'b1))
  else $error("ob_ingress_chk a_chk_wait: wait field did not count the hold");

  a_chk_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && !chk_ready) |=> (chk_valid && (chk_op & ~path_bits) == $past(
      chk_op & ~path_bits
  ) && ((chk_op & ~wait_bits) == $past(
      chk_op & ~wait_bits
  ) || !$stable(
      {bind_valid, bind_inst}
  ))));

  a_chk_message :
  assert property (@(posedge clk) disable iff (checks_off)
      chk_valid |-> (chk_op[`OB_OP_IS_MSG] && (chk_op[`OB_OP_KIND] == 2'd0)));

  // A TICK reject still reads its bucket and row, because the tick test is
  // left out of the table and row use for timing.
  a_chk_reject_unused :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && (chk_op[`OB_OP_REJ] != `OB_R_NONE) && (chk_op[`OB_OP_REJ] != `OB_R_TICK)) |->
      (!chk_op[`OB_OP_USE_OTAB] && !chk_op[`OB_OP_USE_ROW]));

  // An EPOCH marker belongs to no instrument and touches no book.
  a_chk_epoch_unused :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && (chk_op[`OB_OP_TYPE] == `OB_T_EPOCH)) |->
      (!chk_op[`OB_OP_USE_OTAB] && !chk_op[`OB_OP_USE_ROW]));

  // STEERING
  logic [3:0] expect_path;
  logic       path_fixed_cold;
  always_comb begin
    logic [15:0] op_inst;
    op_inst = chk_op[`OB_OP_INST];
    path_fixed_cold = (chk_op[`OB_OP_TYPE] == `OB_T_EPOCH) || (op_inst >= cfg_inst_count) ||
        (op_inst >= `OB_INST);
    expect_path = `OB_PATH_COLD;
    if (!path_fixed_cold) begin
      for (int engine = Engines - 1; engine >= 0; engine--) begin
        if (bind_valid[engine] && bind_inst[engine*InstW+:InstW] == op_inst[InstW-1:0])
          expect_path = 4'(engine + 1);
      end
      // An operation of the migrating instrument is parked with the path of
      // the migration.
      if (park_valid && op_inst[InstW-1:0] == park_inst) expect_path = park_path;
    end
  end

  a_chk_park :
  assert property (@(posedge clk) disable iff (checks_off)
      chk_valid |-> chk_park == (park_valid && !path_fixed_cold &&
                                 chk_op[`OB_OP_INST] == 16'(park_inst)))
  else $error("ob_ingress_chk a_chk_park: operation of %0d parked wrongly", chk_op[`OB_OP_INST]);

  a_chk_path :
  assert property (@(posedge clk) disable iff (checks_off)
      chk_valid |-> chk_op[`OB_OP_PATH] == expect_path)
  else
    $error(
        "ob_ingress_chk a_chk_path: path %0d, binding gives %0d", chk_op[`OB_OP_PATH], expect_path
    );

  a_hot_no_row :
  assert property (@(posedge clk) disable iff (checks_off)
      (chk_valid && chk_op[`OB_OP_PATH] != `OB_PATH_COLD) |-> !chk_op[`OB_OP_USE_ROW]);

  a_bind_busy_holds_head :
  assert property (@(posedge clk) disable iff (checks_off) bind_busy |-> !(fifo_rd_valid &&
                                                                           fifo_rd_ready));

  // INCARNATION WRAP
  // A CLEAR or SNAP_BEGIN leaves C1 only when its new incarnation is not the
  // oldest one that may still have slots. A message in C1 waits only for
  // that, or behind C2 while C2 is refused by the queue it needs (the issue
  // queue, or the replay queue for a parked operation), whose ready
  // ob_hzd_chk checks against the queue counts. The wrap test is ignored
  // while C1 is empty, because it is formed from the held view of the last
  // message and a walk retirement can match it then.
  a_wrap_leave :
  assert property (@(posedge clk) disable iff (checks_off)
      c1_leave && c1_take_clear |-> c1_op_inc != st_base)
  else $error("ob_ingress_chk a_wrap_leave: incarnation %0d wrapped onto the base", c1_op_inc);

  a_wrap_wait_only :
  assert property (@(posedge clk) disable iff (checks_off)
      c1_valid && !c1_leave |->
      (c1_wrap_wait && c1_take_clear && c1_op_inc == st_base) || (chk_valid && !chk_ready))
  else $error("ob_ingress_chk a_wrap_wait_only: C1 held without a wrap or a held C2");

  a_advance_on_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      st_upd_adv_inc |-> c1_leave && c1_take_clear);

  // STATE UPDATE
  a_update_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      st_upd_valid |-> ((st_upd_open || st_upd_close || st_upd_adv_inc || st_upd_mark) &&
                        !(st_upd_open && st_upd_close) &&
                        !(st_upd_close && st_upd_adv_inc) &&
                        (!st_upd_open || st_upd_adv_inc) &&
                        (!st_upd_mark || !(st_upd_open || st_upd_close || st_upd_adv_inc)) &&
                        (!st_upd_fresh || st_upd_close)));

  a_update_flags_gated :
  assert property (@(posedge clk) disable iff (checks_off)
      !st_upd_valid |-> !(st_upd_open || st_upd_close || st_upd_adv_inc || st_upd_mark ||
                          st_upd_fresh));

  a_update_on_leave :
  assert property (@(posedge clk) disable iff (checks_off)
      (st_upd_valid || gap_valid) |-> c1_leave);

  // FORWARDING
  // Incarnation and snapshot state change only with messages of their own
  // instrument, so each message must read exactly what the one before it on
  // the instrument left, whatever their spacing.
  logic [`OB_INC_W-1:0] left_inc                     [`OB_INST];
  logic                 left_snap                    [`OB_INST];
  wire  [    InstW-1:0] c1_slot = c1_inst[InstW-1:0];

  always_ff @(posedge clk) begin
    if (book_rst) begin
      for (int inst = 0; inst < `OB_INST; inst++) begin
        left_inc[inst]  <= '0;
        left_snap[inst] <= 1'b0;
      end
    end else if (c1_leave && c1_uses_state) begin
      left_inc[c1_slot]  <= c1_op_inc;
      left_snap[c1_slot] <= c1_snap_after;
    end
  end

  wire [`OB_INC_W-1:0] expect_inc = left_inc[c1_slot];
  wire expect_snap = left_snap[c1_slot];

  a_forward_inc :
  assert property (@(posedge clk) disable iff (checks_off)
      (c1_valid && c1_first && c1_uses_state) |-> st_inc == expect_inc)
  else
    $error(
        "ob_ingress_chk a_forward_inc: instrument %0d read incarnation %0d, left %0d",
        c1_inst,
        st_inc,
        expect_inc
    );

  a_forward_snap :
  assert property (@(posedge clk) disable iff (checks_off)
      (c1_valid && c1_first && c1_uses_state) |-> st_snap_open == expect_snap)
  else
    $error(
        "ob_ingress_chk a_forward_snap: instrument %0d read snapshot %0d, left %0d",
        c1_inst,
        st_snap_open,
        expect_snap
    );

  c_back_to_back_same :
  cover property (@(posedge clk) disable iff (checks_off)
      c1_leave && c1_uses_state && c0_valid && dir_rd_valid &&
      dir_rd_inst == c1_inst[`OB_INST_W-1:0]);

  // MESSAGE FIFO
  // Every entry written leaves in order with its data, the level is the
  // number held, and the banks never take more than the FIFO size.
  logic [EntryW-1:0] fifo_model[$];
  wire fifo_pop = fifo_rd_valid && fifo_rd_ready;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      fifo_model.delete();
    end else begin
      if (fifo_wr_valid) fifo_model.push_back(fifo_wr_data);
      if (fifo_pop && (fifo_model.size() > 0 || fifo_wr_valid)) void'(fifo_model.pop_front());
    end
  end

  logic [EntryW-1:0] fifo_expect;
  int fifo_held;
  always_comb begin
    fifo_held   = fifo_model.size();
    fifo_expect = (fifo_held > 0) ? fifo_model[0] : fifo_wr_data;
  end

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off)
      fifo_pop |-> (fifo_held > 0 || fifo_wr_valid));

  a_fifo_order :
  assert property (@(posedge clk) disable iff (checks_off) fifo_pop |-> fifo_rd_data == fifo_expect)
  else $error("ob_ingress_chk a_fifo_order: head differs from the oldest entry written");

  a_fifo_level :
  assert property (@(posedge clk) disable iff (checks_off) int'(fifo_level) == fifo_held)
  else $error("ob_ingress_chk a_fifo_level: level %0d, entries held %0d", fifo_level, fifo_held);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      (fifo_count <= `OB_FIFO) &&
      !(fifo_store_bank && !fifo_fetch && (fifo_count == `OB_FIFO)));

  a_fifo_fetch_held :
  assert property (@(posedge clk) disable iff (checks_off) fifo_fetch |-> fifo_count != '0);

  // A stash drains in the cycle after it fills, never against a read or a
  // write of its own bank.
  for (genvar bank = 0; bank < 2; bank++) begin : g_stash
    a_stash_free :
    assert property (@(posedge clk) disable iff (checks_off)
        fifo_stash_valid[bank] |-> !(fifo_fetch && fifo_rd_ptr[0] == bank) &&
                                   !(fifo_store_bank && fifo_wr_ptr[0] == bank));
  end

  c_fifo_stash :
  cover property (@(posedge clk) disable iff (checks_off) fifo_stash_valid != 2'b00);

  c_fifo_full_rate :
  cover property (@(posedge clk) disable iff (checks_off)
      fifo_pop && fifo_held > 4 ##1 fifo_pop ##1 fifo_pop);

  // DIRECTORY READ AND EPOCH
  a_read_held :
  assert property (@(posedge clk) disable iff (checks_off) dir_rd_hold |-> !dir_rd_valid);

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

bind ob_ingress ob_ingress_chk #(
    .EntryW(ENTRY_W)
) u_ingress_chk (
    .clk             (clk),
    .book_rst        (book_rst),
    .book_hold       (book_hold),
    .s_msg_tvalid    (s_msg_tvalid),
    .s_msg_tready    (s_msg_tready),
    .s_msg_tdata     (s_msg_tdata),
    .s_msg_tlast     (s_msg_tlast),
    .cfg_intake_en   (cfg_intake_en),
    .init_done_all   (init_done_all),
    .cfg_inst_count  (cfg_inst_count),
    .cfg_hash_key    (cfg_hash_key),
    .dir_rd_valid    (dir_rd_valid),
    .dir_rd_inst     (dir_rd_inst),
    .dir_rd_entry    (dir_rd_entry),
    .st_inc          (st_inc),
    .st_stale        (st_stale),
    .st_snap_open    (st_snap_open),
    .st_dirty        (st_dirty),
    .dir_rd_hold     (dir_rd_hold),
    .epoch_flip      (epoch_flip),
    .st_upd_valid    (st_upd_valid),
    .st_upd_inst     (st_upd_inst),
    .st_upd_open     (st_upd_open),
    .st_upd_close    (st_upd_close),
    .st_upd_adv_inc  (st_upd_adv_inc),
    .st_upd_mark     (st_upd_mark),
    .st_upd_fresh    (st_upd_fresh),
    .gap_valid       (gap_valid),
    .gap_chan        (gap_chan),
    .st_base         (st_base),
    .bind_valid      (bind_valid),
    .bind_inst       (bind_inst),
    .bind_busy       (bind_busy),
    .park_valid      (park_valid),
    .park_inst       (park_inst),
    .park_path       (park_path),
    .chk_valid       (chk_valid),
    .chk_op          (chk_op),
    .chk_park        (chk_park),
    .chk_ready       (chk_ready),
    .seq_last        (seq_last),
    .seq_sync        (seq_sync),
    .epoch_cur       (epoch_cur),
    .fifo_level      (fifo_level),
    .fifo_wr_valid   (u_fifo.wr_valid),
    .fifo_wr_data    (u_fifo.wr_data),
    .fifo_rd_valid   (u_fifo.rd_valid),
    .fifo_rd_ready   (u_fifo.rd_ready),
    .fifo_rd_data    (u_fifo.rd_data),
    .fifo_count      (u_fifo.count_reg),
    .fifo_fetch      (u_fifo.fetch),
    .fifo_store_bank (u_fifo.store_bank),
    .fifo_wr_ptr     (u_fifo.wr_ptr_reg),
    .fifo_rd_ptr     (u_fifo.rd_ptr_reg),
    .fifo_stash_valid(u_fifo.stash_valid_reg),
    .c0_valid        (u_check.c0_valid_reg),
    .c1_valid        (u_check.c1_valid_reg),
    .c1_first        (u_check.c1_first_reg),
    .c1_leave        (u_check.c1_leave),
    .c1_wrap_wait    (u_check.c1_wrap_wait),
    .c1_uses_state   (u_check.c1_uses_state),
    .c1_take_clear   (u_check.c1_take_clear),
    .c1_inst         (u_check.c1_inst_reg),
    .c1_op_inc       (u_check.c1_op_inc),
    .c1_snap_after   (u_check.c1_snap_after)
);
