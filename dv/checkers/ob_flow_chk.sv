// Issue, credit and record-count checker of ob_top, bound at the top level.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_flow_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  book_rst,
    // issue bus of ob_hzd
    input logic                  phase,
    input logic                  iss_valid,
    input logic [  `OB_OP_W-1:0] iss_op,
    // decision of ob_otab
    input logic                  dec_valid,
    input logic [  `OB_OP_W-1:0] dec_op,
    // results of the book path
    input logic                  res_valid,
    input logic [`OB_DREC_W-1:0] res_depth,
    input logic                  res_bbo_valid,
    // top-level handshakes
    input logic                  s_msg_tvalid,
    input logic                  s_msg_tready,
    input logic                  m_depth_tvalid,
    input logic                  m_depth_tready,
    input logic                  m_bbo_tvalid,
    input logic                  m_bbo_tready
);

  // T0 to T3 and T0 to T6 of the pipeline
  localparam int IssueToDecision = 3;
  localparam int IssueToResult = 6;

  wire rst = !rst_n || book_rst;

  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  wire msg_take = s_msg_tvalid && s_msg_tready;
  wire depth_take = m_depth_tvalid && m_depth_tready;
  wire bbo_take = m_bbo_tvalid && m_bbo_tready;
  wire res_no_bbo = res_valid && !res_bbo_valid;
  wire res_with_bbo = res_valid && res_bbo_valid;

  // CREDIT AND QUEUE COUNTERS
  int  depth_inflight;  // issued messages whose m_depth record is not taken
  int  bbo_inflight;  // issued messages that may still owe an m_bbo record
  int  depth_queued;  // results not yet taken on m_depth
  int  bbo_queued;  // m_bbo records produced and not yet taken
  int  beats_owed;  // beats taken on s_msg less records taken on m_depth
  int  beats_unissued;  // beats taken on s_msg less messages issued

  always_ff @(posedge clk) begin
    if (rst) begin
      depth_inflight <= 0;
      bbo_inflight <= 0;
      depth_queued <= 0;
      bbo_queued <= 0;
      beats_owed <= 0;
      beats_unissued <= 0;
    end else begin
      depth_inflight <= depth_inflight + int'(iss_msg) - int'(depth_take);
      bbo_inflight <= bbo_inflight + int'(iss_msg) - int'(res_no_bbo) - int'(bbo_take);
      depth_queued <= depth_queued + int'(res_valid) - int'(depth_take);
      bbo_queued <= bbo_queued + int'(res_with_bbo) - int'(bbo_take);
      beats_owed <= beats_owed + int'(msg_take) - int'(depth_take);
      beats_unissued <= beats_unissued + int'(msg_take) - int'(iss_msg);
    end
  end

  a_depth_credit :
  assert property (@(posedge clk) disable iff (rst)
      depth_inflight >= 0 && depth_inflight <= `OB_OUTQ)
  else $error("ob_flow_chk a_depth_credit: %0d m_depth records in flight", depth_inflight);

  a_bbo_credit :
  assert property (@(posedge clk) disable iff (rst) bbo_inflight >= 0 && bbo_inflight <= `OB_OUTQ)
  else $error("ob_flow_chk a_bbo_credit: %0d m_bbo records in flight", bbo_inflight);

  a_depth_queue :
  assert property (@(posedge clk) disable iff (rst) depth_queued >= 0 && depth_queued <= `OB_OUTQ)
  else $error("ob_flow_chk a_depth_queue: %0d results held for m_depth", depth_queued);

  a_bbo_queue :
  assert property (@(posedge clk) disable iff (rst) bbo_queued >= 0 && bbo_queued <= `OB_OUTQ)
  else $error("ob_flow_chk a_bbo_queue: %0d records held for m_bbo", bbo_queued);

  a_beats_owed :
  assert property (@(posedge clk) disable iff (rst) beats_owed >= 0)
  else $error("ob_flow_chk a_beats_owed: more m_depth records taken than s_msg beats");

  a_beats_unissued :
  assert property (@(posedge clk) disable iff (rst) beats_unissued >= 0)
  else $error("ob_flow_chk a_beats_unissued: more messages issued than s_msg beats");

  a_reject_no_bbo :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && res_depth[`OB_DREC_KIND] == `OB_KIND_REJECT |-> !res_bbo_valid)
  else $error("ob_flow_chk a_reject_no_bbo: a rejected message produced an m_bbo record");

  a_bbo_with_result :
  assert property (@(posedge clk) disable iff (rst) res_bbo_valid |-> res_valid)
  else $error("ob_flow_chk a_bbo_with_result: res_bbo_valid without res_valid");

  // ISSUE RULES
  // The row bank of an operation is bit 0 of its instrument.
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  logic phase_prev;
  logic row_prev;
  logic row_bank_prev;

  always_ff @(posedge clk) begin
    phase_prev <= phase;
    if (rst) begin
      row_prev <= 1'b0;
      row_bank_prev <= 1'b0;
    end else begin
      row_prev <= iss_valid && iss_op[`OB_OP_USE_ROW];
      row_bank_prev <= iss_inst[0];
    end
  end

  a_iss_bank :
  assert property (@(posedge clk) disable iff (rst)
      iss_valid && iss_op[`OB_OP_USE_OTAB] |-> phase == iss_op[`OB_OP_BANK])
  else $error("ob_flow_chk a_iss_bank: bank %0d issued in phase %0d", iss_op[`OB_OP_BANK], phase);

  a_iss_row :
  assert property (@(posedge clk) disable iff (rst)
      iss_valid && iss_op[`OB_OP_USE_ROW] && row_prev |-> iss_inst[0] != row_bank_prev)
  else
    $error("ob_flow_chk a_iss_row: row bank %0d issued in two consecutive cycles", row_bank_prev);

  a_phase_toggle :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> phase != phase_prev)
  else $error("ob_flow_chk a_phase_toggle: phase did not toggle");

  a_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(book_rst) && !book_rst |-> !phase)
  else $error("ob_flow_chk a_phase_start: phase is 1 in the first cycle after book_rst");

  // FIXED LATENCY, ONE RESULT PER MESSAGE
  logic [IssueToResult-1:0] pipe_valid;
  logic [`OB_OP_W-1:0] pipe_op[IssueToResult];

  always_ff @(posedge clk) begin
    if (rst) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[IssueToResult-2:0], iss_valid};
    pipe_op[0] <= iss_op;
    for (int k = 1; k < IssueToResult; k++) pipe_op[k] <= pipe_op[k-1];
  end

  wire dec_expected = pipe_valid[IssueToDecision-1];
  wire [`OB_OP_W-1:0] dec_issued = pipe_op[IssueToDecision-1];
  wire res_expected = pipe_valid[IssueToResult-1] && pipe_op[IssueToResult-1][`OB_OP_IS_MSG];
  wire [`OB_OP_W-1:0] res_issued = pipe_op[IssueToResult-1];

  a_dec_timing :
  assert property (@(posedge clk) disable iff (rst) dec_valid == dec_expected)
  else
    $error(
        "ob_flow_chk a_dec_timing: dec_valid %0b, issue three cycles earlier %0b",
        dec_valid,
        dec_expected
    );

  a_dec_order :
  assert property (@(posedge clk) disable iff (rst)
      dec_valid && dec_expected |->
      dec_op[`OB_OP_IS_MSG] == dec_issued[`OB_OP_IS_MSG] &&
      dec_op[`OB_OP_INST] == dec_issued[`OB_OP_INST] &&
      dec_op[`OB_OP_TYPE] == dec_issued[`OB_OP_TYPE] &&
      dec_op[`OB_OP_SEQ] == dec_issued[`OB_OP_SEQ])
  else
    $error(
        "ob_flow_chk a_dec_order: decision for instrument %0d seq %0d, issued %0d seq %0d",
        dec_op[`OB_OP_INST],
        dec_op[`OB_OP_SEQ],
        dec_issued[`OB_OP_INST],
        dec_issued[`OB_OP_SEQ]
    );

  a_res_timing :
  assert property (@(posedge clk) disable iff (rst) res_valid == res_expected)
  else
    $error(
        "ob_flow_chk a_res_timing: res_valid %0b, message issue six cycles earlier %0b",
        res_valid,
        res_expected
    );

  a_res_order :
  assert property (@(posedge clk) disable iff (rst)
      res_valid && res_expected |->
      res_depth[`OB_DREC_INST] == res_issued[`OB_OP_INST] &&
      res_depth[`OB_DREC_TYPE] == res_issued[`OB_OP_TYPE] &&
      res_depth[`OB_DREC_CHAN] == res_issued[`OB_OP_CHAN] &&
      res_depth[`OB_DREC_SEQ] == res_issued[`OB_OP_SEQ])
  else
    $error(
        "ob_flow_chk a_res_order: record for instrument %0d seq %0d, issued %0d seq %0d",
        res_depth[`OB_DREC_INST],
        res_depth[`OB_DREC_SEQ],
        res_issued[`OB_OP_INST],
        res_issued[`OB_OP_SEQ]
    );

  // COVERAGE
  c_depth_credit_full :
  cover property (@(posedge clk) disable iff (rst) depth_inflight == `OB_OUTQ);
  c_bbo_credit_full :
  cover property (@(posedge clk) disable iff (rst) bbo_inflight == `OB_OUTQ);
  c_issue_every_cycle :
  cover property (@(posedge clk) disable iff (rst) iss_valid ##1 iss_valid);
  c_walk_issue :
  cover property (@(posedge clk) disable iff (rst) iss_valid && !iss_op[`OB_OP_IS_MSG]);

endmodule

/* verilator lint_on UNUSEDSIGNAL */
