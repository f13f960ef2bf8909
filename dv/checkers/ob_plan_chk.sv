// Cover points of the test plan that are seen from the top of the block.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_plan_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  book_rst,
    input logic                  iss_valid,
    input logic [  `OB_OP_W-1:0] iss_op,
    input logic                  m_depth_tvalid,
    input logic                  m_depth_tready,
    input logic [`OB_DREC_W-1:0] m_depth_tdata,
    input logic                  m_bbo_tvalid,
    input logic                  m_bbo_tready,
    input logic [`OB_BREC_W-1:0] m_bbo_tdata,
    input logic                  migr_busy,
    input logic [          15:0] migr_inst,
    input logic                  fault_valid,
    input logic [`OB_CAUSES-1:0] fault_cause,
    input logic                  hfault_valid,
    input logic [`OB_CAUSES-1:0] hfault_cause,
    input logic [           3:0] rescan_state,
    input logic                  rescan_tracking,
    input logic                  rescan_abort_clear,
    input logic [  `OB_OP_W-1:0] rescan_dec_op,
    input logic                  rescan_side_done,
    input logic                  rescan_probe_report,
    input logic [ `OB_LEVEL_W:0] rescan_mine_kept,
    input logic                  rescan_mine_beyond,
    input logic                  rescan_fill_last,
    input logic                  rescan_migrating
);

  wire off = !rst_n || book_rst;

  // ISSUE BUS
  wire [3:0] iss_type = iss_op[`OB_OP_TYPE];
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_REJ] == `OB_R_NONE);
  wire iss_cold = iss_op[`OB_OP_PATH] == `OB_PATH_COLD;
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];

  // Messages issued in the last four cycles, all of them still short of retirement
  localparam int Recent = 4;
  logic [Recent-1:0] recent_valid;
  logic [15:0] recent_inst[Recent];
  logic [Recent-1:0] recent_hot;
  logic [Recent-1:0] recent_any;  // any operation, fills and copies included

  always_ff @(posedge clk) begin
    if (off) begin
      recent_valid <= '0;
      recent_hot   <= '0;
      recent_any   <= '0;
    end else begin
      recent_valid <= {recent_valid[Recent-2:0], iss_msg};
      recent_hot   <= {recent_hot[Recent-2:0], iss_msg && !iss_cold};
      recent_any   <= {recent_any[Recent-2:0], iss_valid};
    end
    recent_inst[0] <= iss_inst;
    for (int k = 1; k < Recent; k++) recent_inst[k] <= recent_inst[k-1];
  end

  logic inflight_any;
  logic inflight_hot;
  logic inflight_same;

  always_comb begin
    inflight_any  = |recent_valid;
    inflight_hot  = |recent_hot;
    inflight_same = 1'b0;
    for (int k = 0; k < Recent; k++) begin
      if (recent_valid[k] && (recent_inst[k] == iss_inst)) inflight_same = 1'b1;
    end
  end

  // OUTPUT RECORDS
  wire depth_take = m_depth_tvalid && m_depth_tready;
  wire depth_reject = depth_take && (m_depth_tdata[`OB_DREC_KIND] == `OB_KIND_REJECT);
  wire [3:0] reject_reason = m_depth_tdata[`OB_DREC_REASON];
  wire [3:0] record_type = m_depth_tdata[`OB_DREC_TYPE];
  wire bbo_take = m_bbo_tvalid && m_bbo_tready;

  // MESSAGE TYPES ON EACH PATH
  p_cold_add :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_ADD);
  p_cold_modify :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_MODIFY);
  p_cold_execute :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_EXECUTE);
  p_cold_cancel :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_CANCEL);
  p_cold_delete :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_DELETE);
  p_cold_clear :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_CLEAR);
  p_cold_snap_begin :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_SNAP_BEGIN);
  p_cold_snap_level :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_SNAP_LEVEL);
  p_cold_snap_end :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_SNAP_END);
  p_cold_epoch :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_cold && iss_type == `OB_T_EPOCH);
  p_hot_add :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_ADD);
  p_hot_modify :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_MODIFY);
  p_hot_execute :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_EXECUTE);
  p_hot_cancel :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_CANCEL);
  p_hot_delete :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_DELETE);
  p_hot_clear :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_CLEAR);
  p_hot_snap_begin :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_SNAP_BEGIN);
  p_hot_snap_level :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_SNAP_LEVEL);
  p_hot_snap_end :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_SNAP_END);
  // An EPOCH belongs to no instrument and always takes the cold path, so its
  // hot case is a marker issued while a message of an engine is in flight.
  p_hot_epoch :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_type == `OB_T_EPOCH && inflight_hot);

  // REJECT REASONS
  p_reject_bad_type :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_BAD_TYPE);
  p_reject_seq_stale :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_SEQ_STALE);
  p_reject_bad_inst :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_BAD_INST);
  p_reject_disabled :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_DISABLED);
  p_reject_price_band :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_PRICE_BAND);
  p_reject_tick :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_TICK);
  p_reject_bad_qty :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_BAD_QTY);
  p_reject_dup_order :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_DUP_ORDER);
  p_reject_unknown :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_UNKNOWN);
  p_reject_table_full :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_TABLE_FULL);
  p_reject_snap_state :
  cover property (@(posedge clk) disable iff (off) depth_reject && reject_reason == `OB_R_SNAP_STATE);

  // EXECUTE RIGHT AFTER THE INSERT
  // One instrument issues at most every other cycle, so an EXECUTE two cycles
  // after an ADD, with no operation of the instrument between, is its next
  // operation. The pair is kept by channel and sequence until its records
  // show that the ADD inserted the best level and the EXECUTE deleted it.
  localparam int Pairs = 8;
  logic        add_back_valid[2];  // accepted ADD one and two cycles ago
  logic [63:0] add_back_id   [2];
  logic [31:0] add_back_qty  [2];
  logic [31:0] add_back_seq  [2];
  logic        pair_valid    [Pairs];
  logic        pair_inserted [Pairs];
  logic [15:0] pair_inst     [Pairs];
  logic [ 3:0] pair_chan     [Pairs];
  logic [31:0] pair_add_seq  [Pairs];
  logic [31:0] pair_exec_seq [Pairs];
  logic [$clog2(Pairs)-1:0] pair_next;

  wire pair_issue = iss_msg && iss_type == `OB_T_EXECUTE && add_back_valid[1] &&
      recent_inst[1] == iss_inst && add_back_id[1] == iss_op[`OB_OP_ID] &&
      add_back_qty[1] == iss_op[`OB_OP_QTY] && !(recent_any[0] && recent_inst[0] == iss_inst);

  wire [`OB_CHG_W-1:0] depth_chg0 = m_depth_tdata[`OB_DREC_CHG0+:`OB_CHG_W];
  wire [`OB_CHG_W-1:0] depth_chg1 = m_depth_tdata[`OB_DREC_CHG0+`OB_CHG_W+:`OB_CHG_W];
  wire depth_level = depth_take && (m_depth_tdata[`OB_DREC_KIND] == `OB_KIND_LEVEL);
  wire best_insert = depth_chg1[`OB_CHG_OP] == `OB_CHG_INSERT && depth_chg1[`OB_CHG_INDEX] == 0;
  wire best_delete = depth_chg0[`OB_CHG_OP] == `OB_CHG_DELETE && depth_chg0[`OB_CHG_INDEX] == 0;

  logic [Pairs-1:0] pair_add_rec;
  logic [Pairs-1:0] pair_exec_rec;
  logic pair_emptied;

  always_comb begin
    pair_emptied = 1'b0;
    for (int k = 0; k < Pairs; k++) begin
      logic mine;
      mine = pair_valid[k] && depth_level && m_depth_tdata[`OB_DREC_INST] == pair_inst[k] &&
          m_depth_tdata[`OB_DREC_CHAN] == pair_chan[k];
      pair_add_rec[k] = mine && record_type == `OB_T_ADD &&
          m_depth_tdata[`OB_DREC_SEQ] == pair_add_seq[k];
      pair_exec_rec[k] = mine && record_type == `OB_T_EXECUTE &&
          m_depth_tdata[`OB_DREC_SEQ] == pair_exec_seq[k];
      if (pair_exec_rec[k] && pair_inserted[k] && best_delete) pair_emptied = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (off) begin
      add_back_valid <= '{1'b0, 1'b0};
      pair_valid     <= '{default: 1'b0};
      pair_next      <= '0;
    end else begin
      add_back_valid[0] <= iss_msg && iss_type == `OB_T_ADD;
      add_back_valid[1] <= add_back_valid[0];
      for (int k = 0; k < Pairs; k++) begin
        if (pair_add_rec[k]) pair_inserted[k] <= best_insert;
        if (pair_exec_rec[k]) pair_valid[k] <= 1'b0;
      end
      if (pair_issue) begin
        pair_valid[pair_next]    <= 1'b1;
        pair_inserted[pair_next] <= 1'b0;
        pair_inst[pair_next]     <= iss_inst;
        pair_chan[pair_next]     <= iss_op[`OB_OP_CHAN];
        pair_add_seq[pair_next]  <= add_back_seq[1];
        pair_exec_seq[pair_next] <= iss_op[`OB_OP_SEQ];
        pair_next                <= pair_next + 1'b1;
      end
    end
    add_back_id[0]  <= iss_op[`OB_OP_ID];
    add_back_qty[0] <= iss_op[`OB_OP_QTY];
    add_back_seq[0] <= iss_op[`OB_OP_SEQ];
    add_back_id[1]  <= add_back_id[0];
    add_back_qty[1] <= add_back_qty[0];
    add_back_seq[1] <= add_back_seq[0];
  end

  // CORNER CASES
  p_exec_after_insert :
  cover property (@(posedge clk) disable iff (off) pair_emptied);
  p_delete_unknown :
  cover property (@(posedge clk) disable iff (off)
      depth_reject && reject_reason == `OB_R_UNKNOWN && record_type == `OB_T_DELETE);
  p_snap_inflight :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_type == `OB_T_SNAP_BEGIN && inflight_same);
  p_clear_migrating :
  cover property (@(posedge clk) disable iff (off)
      iss_msg && iss_type == `OB_T_CLEAR && migr_busy && migr_inst == iss_inst);
  p_epoch_inflight :
  cover property (@(posedge clk) disable iff (off) iss_msg && iss_type == `OB_T_EPOCH && inflight_any);
  p_book_crossed :
  cover property (@(posedge clk) disable iff (off) bbo_take && m_bbo_tdata[`OB_BREC_CROSSED]);
  p_book_locked :
  cover property (@(posedge clk) disable iff (off) bbo_take && m_bbo_tdata[`OB_BREC_LOCKED]);
  // TABLE_FULL is given only when the bucket and the overflow CAM are both full
  p_bucket_cam_full :
  cover property (@(posedge clk) disable iff (off)
      depth_reject && reject_reason == `OB_R_TABLE_FULL && record_type == `OB_T_ADD);

  // REFILL ENDINGS
  localparam logic [3:0] RescanIdle = 4'd0;
  wire rescan_open = rescan_state != RescanIdle;
  wire [3:0] abort_type = rescan_dec_op[`OB_OP_TYPE];
  wire side_full = rescan_mine_kept == `OB_LEVELS;

  p_refill_fills :
  cover property (@(posedge clk) disable iff (off) rescan_fill_last);
  p_refill_clear :
  cover property (@(posedge clk) disable iff (off) rescan_abort_clear && abort_type == `OB_T_CLEAR);
  p_refill_snap_begin :
  cover property (@(posedge clk) disable iff (off) rescan_abort_clear && abort_type == `OB_T_SNAP_BEGIN);
  p_refill_book_reset :
  cover property (@(posedge clk) rst_n && book_rst && rescan_open);
  p_refill_migration :
  cover property (@(posedge clk) disable iff (off) rescan_migrating && rescan_open);
  p_refill_full_side :
  cover property (@(posedge clk) disable iff (off)
      (rescan_side_done || rescan_probe_report) && side_full);
  p_refill_no_beyond :
  cover property (@(posedge clk) disable iff (off)
      (rescan_side_done || rescan_probe_report) && !rescan_mine_beyond);

  // INTEGRITY FAULTS
  wire [`OB_CAUSES-1:0] cause_seen = (fault_valid ? fault_cause : '0) | (hfault_valid ? hfault_cause : '0);

  p_fault_level_over :
  cover property (@(posedge clk) disable iff (off) cause_seen[`OB_CAUSE_LEVEL_OVER]);
  p_fault_level_under :
  cover property (@(posedge clk) disable iff (off) cause_seen[`OB_CAUSE_LEVEL_UNDER]);
  p_fault_beyond_over :
  cover property (@(posedge clk) disable iff (off) cause_seen[`OB_CAUSE_BEYOND_OVER]);
  p_fault_beyond_under :
  cover property (@(posedge clk) disable iff (off) cause_seen[`OB_CAUSE_BEYOND_UNDER]);
  p_fault_dup_key :
  cover property (@(posedge clk) disable iff (off) cause_seen[`OB_CAUSE_DUP_KEY]);

endmodule

/* verilator lint_on UNUSEDSIGNAL */
