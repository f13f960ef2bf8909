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
  logic [3:0] last_type;
  logic [63:0] last_id;
  logic [31:0] last_qty;
  logic last_valid;

  always_ff @(posedge clk) begin
    if (off) begin
      recent_valid <= '0;
      last_valid   <= 1'b0;
    end else begin
      recent_valid <= {recent_valid[Recent-2:0], iss_msg};
      last_valid   <= iss_msg;
    end
    recent_inst[0] <= iss_inst;
    for (int k = 1; k < Recent; k++) recent_inst[k] <= recent_inst[k-1];
    last_type <= iss_type;
    last_id   <= iss_op[`OB_OP_ID];
    last_qty  <= iss_op[`OB_OP_QTY];
  end

  logic inflight_any;
  logic inflight_same;

  always_comb begin
    inflight_any  = |recent_valid;
    inflight_same = 1'b0;
    for (int k = 0; k < Recent; k++) begin
      if (recent_valid[k] && (recent_inst[k] == iss_inst)) inflight_same = 1'b1;
    end
  end

  // OUTPUT RECORDS
  wire depth_take = m_depth_tvalid && m_depth_tready;
  wire depth_reject = depth_take && (m_depth_tdata[`OB_DREC_KIND] == `OB_KIND_REJECT);
  wire [3:0] reject_reason = m_depth_tdata[`OB_DREC_REASON];
  wire [3:0] reject_type = m_depth_tdata[`OB_DREC_TYPE];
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
  p_hot_epoch :
  cover property (@(posedge clk) disable iff (off) iss_msg && !iss_cold && iss_type == `OB_T_EPOCH);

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

  // CORNER CASES
  // An EXECUTE of the whole order that an ADD issued in the cycle before
  p_exec_after_insert :
  cover property (@(posedge clk) disable iff (off)
      iss_msg && iss_type == `OB_T_EXECUTE && last_valid && last_type == `OB_T_ADD &&
      recent_inst[0] == iss_inst && last_id == iss_op[`OB_OP_ID] && last_qty == iss_op[`OB_OP_QTY]);
  p_delete_unknown :
  cover property (@(posedge clk) disable iff (off)
      depth_reject && reject_reason == `OB_R_UNKNOWN && reject_type == `OB_T_DELETE);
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
      depth_reject && reject_reason == `OB_R_TABLE_FULL && reject_type == `OB_T_ADD);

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
