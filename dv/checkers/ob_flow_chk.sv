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
    // book bus of ob_otab
    input logic                  bk_valid,
    input logic [  `OB_OP_W-1:0] bk_op,
    // results of the book path
    input logic                  res_valid,
    input logic                  res_none,
    input logic [`OB_DREC_W-1:0] res_depth,
    input logic                  res_bbo_valid,
    input logic                  hres_none,
    input logic                  hres_valid,
    input logic [`OB_DREC_W-1:0] hres_depth,
    input logic                  hres_bbo_valid,
    // top-level handshakes
    input logic                  s_msg_tvalid,
    input logic                  s_msg_tready,
    input logic                  m_depth_tvalid,
    input logic                  m_depth_tready,
    input logic                  m_bbo_tvalid,
    input logic                  m_bbo_tready
);

  // F to B0 and F to the cold result in B0+3
  localparam int IssueToBook = 4;
  localparam int IssueToResult = 7;
  // Frames an instrument stays busy after a copy, and before one
  localparam int CopyWindow = 8;

  wire rst = !rst_n || book_rst;

  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  // A fill takes both credits at issue like a message.
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_FILL;
  wire iss_credit = iss_msg || iss_fill;
  wire msg_take = s_msg_tvalid && s_msg_tready;
  wire depth_take = m_depth_tvalid && m_depth_tready;
  wire bbo_take = m_bbo_tvalid && m_bbo_tready;
  // Both result buses, cold and hot, feed the queues.
  wire [1:0] res_count = 2'(res_valid) + 2'(hres_valid);
  wire [1:0] res_no_bbo = 2'(res_valid && !res_bbo_valid) + 2'(hres_valid && !hres_bbo_valid);
  wire [1:0] res_with_bbo = 2'(res_valid && res_bbo_valid) + 2'(hres_valid && hres_bbo_valid);
  // Fills without a record give both credits back, and FILL records come
  // from no beat.
  wire [1:0] res_none_count = 2'(res_none) + 2'(hres_none);
  wire [1:0] fill_records = 2'(res_valid && res_depth[`OB_DREC_KIND] == `OB_KIND_FILL) +
      2'(hres_valid && hres_depth[`OB_DREC_KIND] == `OB_KIND_FILL);

  // CREDIT AND QUEUE COUNTERS
  int  depth_inflight;  // issued messages and fills whose m_depth record is not taken
  int  bbo_inflight;  // issued messages and fills that may still owe an m_bbo record
  int  depth_queued;  // results not yet taken on m_depth
  int  bbo_queued;  // m_bbo records produced and not yet taken
  int  beats_owed;  // beats taken on s_msg and FILL records less records taken on m_depth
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
      depth_inflight <= depth_inflight + int'(iss_credit) - int'(depth_take) -
          int'(res_none_count);
      bbo_inflight <= bbo_inflight + int'(iss_credit) - int'(res_no_bbo) - int'(bbo_take) -
          int'(res_none_count);
      depth_queued <= depth_queued + int'(res_count) - int'(depth_take);
      bbo_queued <= bbo_queued + int'(res_with_bbo) - int'(bbo_take);
      beats_owed <= beats_owed + int'(msg_take) + int'(fill_records) - int'(depth_take);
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

  a_reject_no_bbo_hot :
  assert property (@(posedge clk) disable iff (rst)
      hres_valid && hres_depth[`OB_DREC_KIND] == `OB_KIND_REJECT |-> !hres_bbo_valid)
  else $error("ob_flow_chk a_reject_no_bbo_hot: a rejected hot message produced an m_bbo record");

  a_bbo_with_result_hot :
  assert property (@(posedge clk) disable iff (rst) hres_bbo_valid |-> hres_valid)
  else $error("ob_flow_chk a_bbo_with_result_hot: hot res_bbo_valid without res_valid");

  a_bbo_with_result :
  assert property (@(posedge clk) disable iff (rst) res_bbo_valid |-> res_valid)
  else $error("ob_flow_chk a_bbo_with_result: res_bbo_valid without res_valid");

  // ISSUE FRAMES
  // The row bank of an operation is bit 0 of its instrument. A table
  // operation reads its bank in F when phase equals the bank and in F+1
  // otherwise, and any other operation takes F+1 only behind a late one.
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire iss_table = iss_valid && iss_op[`OB_OP_USE_OTAB];
  wire iss_row = iss_valid && iss_op[`OB_OP_USE_ROW];
  wire iss_owner = iss_valid && (iss_op[`OB_OP_IS_MSG] || iss_op[`OB_OP_KIND] != `OB_K_WALK);
  wire iss_copy = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_COPY;
  // EPOCH markers and instrument fields at or above INST_COUNT belong to no
  // instrument, so a copy does not wait for them.
  wire iss_owned = iss_owner &&
      !(iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_TYPE] == `OB_T_EPOCH || iss_inst >= `OB_INST));
  logic phase_prev;
  logic row_prev;
  logic row_bank_prev;
  logic late_prev;  // the operation of the previous frame reads in this cycle
  logic late_table_prev;
  logic late_bank_prev;
  logic owned_prev;
  logic [15:0] inst_prev;

  wire read_now_table = iss_table && iss_op[`OB_OP_BANK] == phase;
  wire iss_late = iss_valid && (iss_op[`OB_OP_USE_OTAB] ? iss_op[`OB_OP_BANK] != phase : late_prev);

  always_ff @(posedge clk) begin
    phase_prev <= phase;
    if (rst) begin
      row_prev <= 1'b0;
      row_bank_prev <= 1'b0;
      late_prev <= 1'b0;
      late_table_prev <= 1'b0;
      owned_prev <= 1'b0;
    end else begin
      row_prev <= iss_row;
      row_bank_prev <= iss_inst[0];
      late_prev <= iss_late;
      late_table_prev <= iss_late && iss_table;
      owned_prev <= iss_owned;
    end
    late_bank_prev <= iss_op[`OB_OP_BANK];
    inst_prev <= iss_inst;
  end

  a_iss_read_once :
  assert property (@(posedge clk) disable iff (rst) !(read_now_table && late_prev))
  else $error("ob_flow_chk a_iss_read_once: two operations take the lookup of one cycle");

  a_iss_bank_once :
  assert property (@(posedge clk) disable iff (rst)
      late_table_prev && read_now_table |-> iss_op[`OB_OP_BANK] != late_bank_prev)
  else $error("ob_flow_chk a_iss_bank_once: bank %0d read twice in one cycle", late_bank_prev);

  a_late_read_phase :
  assert property (@(posedge clk) disable iff (rst) late_table_prev |-> late_bank_prev == phase)
  else $error("ob_flow_chk a_late_read_phase: late read of bank %0d in phase %0d",
              late_bank_prev, phase);

  a_iss_row :
  assert property (@(posedge clk) disable iff (rst)
      iss_row && row_prev |-> iss_inst[0] != row_bank_prev)
  else
    $error("ob_flow_chk a_iss_row: row bank %0d issued in two consecutive frames", row_bank_prev);

  // A message of no instrument is spaced from nothing, so it must touch no
  // book state.
  a_iss_unowned_unused :
  assert property (@(posedge clk) disable iff (rst)
      iss_valid && iss_op[`OB_OP_IS_MSG] && !iss_owned |->
      !iss_op[`OB_OP_USE_OTAB] && !iss_op[`OB_OP_USE_ROW])
  else $error("ob_flow_chk a_iss_unowned_unused: message of no instrument (field %0d) uses a book",
              iss_inst);

  a_iss_inst_spacing :
  assert property (@(posedge clk) disable iff (rst)
      iss_owned && owned_prev |-> iss_inst != inst_prev)
  else $error("ob_flow_chk a_iss_inst_spacing: instrument %0d issued in consecutive frames",
              iss_inst);

  // COPY DRAIN
  // Owner operations of the last CopyWindow frames
  logic [CopyWindow:1] hist_owner;
  logic [CopyWindow:1] hist_owned;
  logic [CopyWindow:1] hist_copy;
  logic [15:0] hist_inst[1:CopyWindow];

  always_ff @(posedge clk) begin
    if (rst) begin
      hist_owner <= '0;
      hist_owned <= '0;
      hist_copy  <= '0;
    end else begin
      hist_owner <= {hist_owner[CopyWindow-1:1], iss_owner};
      hist_owned <= {hist_owned[CopyWindow-1:1], iss_owned};
      hist_copy  <= {hist_copy[CopyWindow-1:1], iss_copy};
    end
    hist_inst[1] <= iss_inst;
    for (int k = 2; k <= CopyWindow; k++) hist_inst[k] <= hist_inst[k-1];
  end

  logic copy_early;  // a copy issued with its instrument in flight
  logic after_copy;  // an operation issued while a copy of its instrument is in flight
  always_comb begin
    copy_early = 1'b0;
    after_copy = 1'b0;
    for (int k = 1; k <= CopyWindow; k++) begin
      if (hist_owned[k] && hist_inst[k] == iss_inst && iss_copy) copy_early = 1'b1;
      if (hist_owner[k] && hist_copy[k] && hist_inst[k] == iss_inst) after_copy = 1'b1;
    end
  end

  a_copy_drained :
  assert property (@(posedge clk) disable iff (rst) iss_copy |-> !copy_early)
  else $error("ob_flow_chk a_copy_drained: copy of %0d issued with its instrument in flight",
              iss_inst);

  a_copy_alone :
  assert property (@(posedge clk) disable iff (rst) iss_owned |-> !after_copy)
  else $error("ob_flow_chk a_copy_alone: instrument %0d issued behind its own copy", iss_inst);

  a_phase_toggle :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> phase != phase_prev)
  else $error("ob_flow_chk a_phase_toggle: phase did not toggle");

  a_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(book_rst) && !book_rst |-> !phase)
  else $error("ob_flow_chk a_phase_start: phase is 1 in the first cycle after book_rst");

  // BOOK BUS AT F+4, ONE RESULT PER COLD MESSAGE AT F+7
  logic [IssueToResult-1:0] pipe_valid;
  logic [`OB_OP_W-1:0] pipe_op[IssueToResult];

  always_ff @(posedge clk) begin
    if (rst) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[IssueToResult-2:0], iss_valid};
    pipe_op[0] <= iss_op;
    for (int k = 1; k < IssueToResult; k++) pipe_op[k] <= pipe_op[k-1];
  end

  wire bk_expected = pipe_valid[IssueToBook-1];
  wire [`OB_OP_W-1:0] bk_issued = pipe_op[IssueToBook-1];
  wire [`OB_OP_W-1:0] res_issued = pipe_op[IssueToResult-1];
  wire res_expected = pipe_valid[IssueToResult-1] && res_issued[`OB_OP_IS_MSG] &&
      res_issued[`OB_OP_PATH] == `OB_PATH_COLD;
  wire fill_expected = pipe_valid[IssueToResult-1] && !res_issued[`OB_OP_IS_MSG] &&
      res_issued[`OB_OP_KIND] == `OB_K_FILL && res_issued[`OB_OP_PATH] == `OB_PATH_COLD;

  a_bk_timing :
  assert property (@(posedge clk) disable iff (rst) bk_valid == bk_expected)
  else
    $error(
        "ob_flow_chk a_bk_timing: bk_valid %0b, issue four cycles earlier %0b", bk_valid, bk_expected
    );

  a_bk_op :
  assert property (@(posedge clk) disable iff (rst) bk_valid && bk_expected |-> bk_op == bk_issued)
  else
    $error(
        "ob_flow_chk a_bk_op: book bus has instrument %0d seq %0d, issued %0d seq %0d",
        bk_op[`OB_OP_INST],
        bk_op[`OB_OP_SEQ],
        bk_issued[`OB_OP_INST],
        bk_issued[`OB_OP_SEQ]
    );

  // Two book-bus operations of one instrument are at least two cycles apart.
  logic bk_owned_prev;
  logic [15:0] bk_inst_prev;
  wire bk_owned = bk_valid && (bk_op[`OB_OP_IS_MSG] ?
      (bk_op[`OB_OP_TYPE] != `OB_T_EPOCH && bk_op[`OB_OP_INST] < `OB_INST) :
      bk_op[`OB_OP_KIND] != `OB_K_WALK);

  always_ff @(posedge clk) begin
    bk_owned_prev <= !rst && bk_owned;
    bk_inst_prev  <= bk_op[`OB_OP_INST];
  end

  a_bk_inst_spacing :
  assert property (@(posedge clk) disable iff (rst)
      bk_owned && bk_owned_prev |-> bk_op[`OB_OP_INST] != bk_inst_prev)
  else
    $error("ob_flow_chk a_bk_inst_spacing: instrument %0d on the book bus in consecutive cycles",
           bk_op[`OB_OP_INST]);

  a_res_timing :
  assert property (@(posedge clk) disable iff (rst)
      (res_valid || res_none) == (res_expected || fill_expected) && (!res_none || fill_expected))
  else
    $error(
        "ob_flow_chk a_res_timing: res_valid %0b res_none %0b, cold message %0b or fill %0b issued seven cycles earlier",
        res_valid,
        res_none,
        res_expected,
        fill_expected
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
  c_late_read :
  cover property (@(posedge clk) disable iff (rst) late_table_prev && iss_table);

endmodule

/* verilator lint_on UNUSEDSIGNAL */
