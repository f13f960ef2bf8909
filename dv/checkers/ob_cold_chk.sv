// Record and pipeline checker of ob_cold, bound to its ports.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_cold_chk (
    input logic                    clk,
    input logic                    book_rst,
    input logic                    phase,
    input logic                    iss_valid,
    input logic [    `OB_OP_W-1:0] iss_op,
    input logic                    bk_valid,
    input logic [    `OB_OP_W-1:0] bk_op,
    input logic [   `OB_DEC_W-1:0] bk_info,
    input logic                    res_valid,
    input logic                    res_none,
    input logic [  `OB_DREC_W-1:0] res_depth,
    input logic                    res_bbo_valid,
    input logic [  `OB_BREC_W-1:0] res_bbo,
    input logic                    fault_valid,
    input logic [            15:0] fault_inst,
    input logic                    rpt_valid,
    input logic [  `OB_INST_W-1:0] rpt_inst,
    input logic                    rpt_side,
    input logic                    rpt_request,
    input logic [   `OB_LEVEL_W:0] rpt_kept,
    input logic                    rpt_beyond,
    input logic [            31:0] rpt_bound,
    input logic                    rpt_fill,
    // side result and side states before the operation inside ob_cold in B0+2
    input logic                    side_out_valid,
    input logic [  `OB_SIDE_W-1:0] side_out_state,
    input logic [  `OB_SRPT_W-1:0] side_out_report,
    input logic                    b2_clr_reg,
    input logic                    b2_fill_reg,
    input logic                    b2_side_reg,
    input logic [  `OB_SIDE_W-1:0] b2_bid_state_reg,
    input logic [  `OB_SIDE_W-1:0] b2_ask_state_reg,
    input logic                    load_valid,
    input logic [`OB_ENGINE_W-1:0] load_engine,
    input logic                    unload_valid,
    input logic                    init_done,
    // row port requests inside ob_cold, two cycles ahead of the RAM
    input logic                    read_f2_early,
    input logic                    read_f3_early,
    input logic                    write_b2_early,
    input logic                    write_b3_early,
    input logic                    rd_valid_early,
    input logic [  `OB_INST_W-1:0] rd_inst_early,
    input logic                    wr_valid_early,
    input logic [  `OB_INST_W-1:0] wr_inst_early
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // F to B0, B0+1 and B0+3
  localparam int IssueToBook = 4;
  localparam int IssueToCopy = 5;
  localparam int IssueToResult = 7;
  localparam int Chg1 = `OB_DREC_CHG0 + `OB_CHG_W;
  localparam int Chg2 = `OB_DREC_CHG0 + 2 * `OB_CHG_W;

  // FIELD MASKS
  logic [`OB_DREC_W-1:0] depth_fields;
  logic [`OB_BREC_W-1:0] bbo_fields;

  always_comb begin
    depth_fields = '0;
    depth_fields[`OB_DREC_KIND] = '1;
    depth_fields[`OB_DREC_SIDE] = 1'b1;
    depth_fields[`OB_DREC_REASON] = '1;
    depth_fields[`OB_DREC_TYPE] = '1;
    depth_fields[`OB_DREC_CHAN] = '1;
    depth_fields[`OB_DREC_INST] = '1;
    depth_fields[`OB_DREC_EPOCH] = '1;
    depth_fields[`OB_DREC_SEQ] = '1;
    depth_fields[`OB_DREC_W-1:`OB_DREC_CHG0] = '1;
    bbo_fields = '0;
    bbo_fields[`OB_BREC_INST] = '1;
    bbo_fields[`OB_BREC_EPOCH] = '1;
    bbo_fields[`OB_BREC_CHAN] = '1;
    bbo_fields[`OB_BREC_STALE] = 1'b1;
    bbo_fields[`OB_BREC_CROSSED] = 1'b1;
    bbo_fields[`OB_BREC_LOCKED] = 1'b1;
    bbo_fields[`OB_BREC_DINC] = 1'b1;
    bbo_fields[`OB_BREC_BID_V] = 1'b1;
    bbo_fields[`OB_BREC_ASK_V] = 1'b1;
    bbo_fields[`OB_BREC_SEQ] = '1;
    bbo_fields[`OB_BREC_BID_PRICE] = '1;
    bbo_fields[`OB_BREC_BID_QTY] = '1;
    bbo_fields[`OB_BREC_ASK_PRICE] = '1;
    bbo_fields[`OB_BREC_ASK_QTY] = '1;
  end

  // ISSUE HISTORY
  function automatic bit row_user(logic [`OB_OP_W-1:0] op);
    return op[`OB_OP_USE_ROW] && (!op[`OB_OP_IS_MSG] || op[`OB_OP_PATH] == `OB_PATH_COLD);
  endfunction

  function automatic bit is_copy(logic [`OB_OP_W-1:0] op);
    return !op[`OB_OP_IS_MSG] && op[`OB_OP_KIND] == `OB_K_COPY;
  endfunction

  function automatic bit is_fill(logic [`OB_OP_W-1:0] op);
    return !op[`OB_OP_IS_MSG] && op[`OB_OP_KIND] == `OB_K_FILL && op[`OB_OP_USE_ROW];
  endfunction

  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  logic              valid_pipe[1:IssueToResult];
  logic [`OB_OP_W-1:0] op_pipe[1:IssueToResult];
  logic              row_last;
  logic              bank_last;
  logic              rst_last;

  always_ff @(posedge clk) begin
    rst_last <= book_rst;
    if (book_rst) begin
      for (int i = 1; i <= IssueToResult; i++) valid_pipe[i] <= 1'b0;
      row_last <= 1'b0;
    end else begin
      valid_pipe[1] <= iss_valid;
      for (int i = 2; i <= IssueToResult; i++) valid_pipe[i] <= valid_pipe[i-1];
      row_last <= iss_valid && row_user(iss_op);
    end
    op_pipe[1] <= iss_op;
    for (int i = 2; i <= IssueToResult; i++) op_pipe[i] <= op_pipe[i-1];
    bank_last <= iss_inst[0];
  end

  wire [`OB_OP_W-1:0] res_op = op_pipe[IssueToResult];
  wire res_msg = valid_pipe[IssueToResult] && res_op[`OB_OP_IS_MSG] &&
      res_op[`OB_OP_PATH] == `OB_PATH_COLD;
  wire res_fill = valid_pipe[IssueToResult] && is_fill(res_op);
  wire [`OB_OP_W-1:0] copy_op = op_pipe[IssueToCopy];
  wire copy_now = valid_pipe[IssueToCopy] && is_copy(copy_op) && copy_op[`OB_OP_USE_ROW];
  wire [15:0] res_op_inst = res_op[`OB_OP_INST];
  wire [2:0] depth_kind = res_depth[`OB_DREC_KIND];
  wire level_kind = (depth_kind == `OB_KIND_LEVEL) || (depth_kind == `OB_KIND_FILL);
  wire bid_v = res_bbo[`OB_BREC_BID_V];
  wire ask_v = res_bbo[`OB_BREC_ASK_V];
  wire [31:0] bid_price = res_bbo[`OB_BREC_BID_PRICE];
  wire [31:0] ask_price = res_bbo[`OB_BREC_ASK_PRICE];

  // INPUT CONTRACT
  a_phase_toggle :
  assert property (@(posedge clk) disable iff (checks_off) !rst_last |-> phase != $past(phase))
  else $error("ob_cold_chk a_phase_toggle: phase did not toggle");

  a_row_bank_spacing :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_valid && row_user(iss_op) && row_last |-> iss_inst[0] != bank_last)
  else $error("ob_cold_chk a_row_bank_spacing: one row bank issued in consecutive frames");

  a_row_after_init :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_valid && row_user(iss_op) |-> init_done)
  else $error("ob_cold_chk a_row_after_init: row operation issued before init_done");

  a_bk_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      bk_valid == valid_pipe[IssueToBook])
  else $error("ob_cold_chk a_bk_valid: book bus is not four cycles after issue");

  a_bk_op :
  assert property (@(posedge clk) disable iff (checks_off)
      bk_valid |-> bk_op == op_pipe[IssueToBook])
  else $error("ob_cold_chk a_bk_op: book bus carries another operation");

  a_unload_timing :
  assert property (@(posedge clk) disable iff (checks_off)
      unload_valid == (copy_now && copy_op[`OB_OP_TYPE] == `OB_COPY_UNBIND))
  else $error("ob_cold_chk a_unload_timing: unload_valid is not at B0+1 of an unbind copy");

  // A copy finds its instrument drained, so no row operation of the
  // instrument is within four frames of it on either side.
  logic [15:0] row_inst_hist[1:4];
  logic [1:4] row_use_hist;
  logic [1:4] row_copy_hist;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      row_use_hist <= '0;
    end else begin
      row_use_hist <= {bk_valid && row_user(bk_op), row_use_hist[1:3]};
    end
    row_copy_hist <= {is_copy(bk_op), row_copy_hist[1:3]};
    row_inst_hist[1] <= bk_op[`OB_OP_INST];
    for (int i = 2; i <= 4; i++) row_inst_hist[i] <= row_inst_hist[i-1];
  end

  logic copy_neighbour;
  always_comb begin
    copy_neighbour = 1'b0;
    for (int i = 1; i <= 4; i++) begin
      if (row_use_hist[i] && row_inst_hist[i] == bk_op[`OB_OP_INST] &&
          (is_copy(bk_op) || row_copy_hist[i])) begin
        copy_neighbour = 1'b1;
      end
    end
  end

  a_copy_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      bk_valid && row_user(bk_op) |-> !copy_neighbour)
  else $error("ob_cold_chk a_copy_alone: copy within four frames of its own instrument");

  // ROW PORTS
  // The access comes two cycles after these requests, in a cycle with the
  // phase of this one.
  a_read_once :
  assert property (@(posedge clk) disable iff (checks_off) !(read_f2_early && read_f3_early))
  else $error("ob_cold_chk a_read_once: two row reads placed in one cycle");

  a_write_once :
  assert property (@(posedge clk) disable iff (checks_off) !(write_b2_early && write_b3_early))
  else $error("ob_cold_chk a_write_once: two row writes placed in one cycle");

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      rd_valid_early && wr_valid_early |-> rd_inst_early[0] != wr_inst_early[0])
  else $error("ob_cold_chk a_read_write_apart: row bank %0d read and written in one cycle",
              rd_inst_early[0]);

  a_read_phase :
  assert property (@(posedge clk) disable iff (checks_off)
      rd_valid_early |-> rd_inst_early[0] == phase)
  else $error("ob_cold_chk a_read_phase: row bank read outside its read phase");

  a_write_phase :
  assert property (@(posedge clk) disable iff (checks_off)
      wr_valid_early |-> wr_inst_early[0] == !phase)
  else $error("ob_cold_chk a_write_phase: row bank written outside its write phase");

  // COPIES
  a_load :
  assert property (@(posedge clk) disable iff (checks_off)
      load_valid == (copy_now && copy_op[`OB_OP_TYPE] == `OB_COPY_BIND))
  else $error("ob_cold_chk a_load: load_valid is not at B0+1 of a bind copy");

  a_load_engine :
  assert property (@(posedge clk) disable iff (checks_off)
      load_valid |-> 4'(load_engine) == copy_op[`OB_OP_PATH] - 4'd1)
  else $error("ob_cold_chk a_load_engine: load_engine %0d for path %0d", load_engine,
              copy_op[`OB_OP_PATH]);

  // ONE RECORD PER COLD MESSAGE, ONE RECORD OR NONE PER FILL
  a_res_per_msg :
  assert property (@(posedge clk) disable iff (checks_off)
      (res_valid || res_none) == (res_msg || res_fill) && !(res_valid && res_none) &&
      (!res_none || res_fill))
  else
    $error(
        "ob_cold_chk a_res_per_msg: res_valid %0b res_none %0b seven cycles after a cold message %0b or fill %0b",
        res_valid,
        res_none,
        res_msg,
        res_fill
    );

  a_fill_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid |-> (depth_kind == `OB_KIND_FILL) == res_fill)
  else $error("ob_cold_chk a_fill_kind: FILL kind and fill operation disagree");

  a_bbo_with_res :
  assert property (@(posedge clk) disable iff (checks_off) res_bbo_valid |-> res_valid)
  else $error("ob_cold_chk a_bbo_with_res: res_bbo_valid without res_valid");

  a_bbo_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      res_bbo_valid |-> res_op[`OB_OP_USE_ROW] && depth_kind != `OB_KIND_REJECT)
  else $error("ob_cold_chk a_bbo_accepted: m_bbo record for a reject or a non-row operation");

  // DEPTH RECORD FORMAT
  a_fill_header :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid && res_fill |-> res_depth[`OB_DREC_TYPE] == '0 && res_depth[`OB_DREC_CHAN] == '0 &&
      res_depth[`OB_DREC_REASON] == '0 && res_depth[`OB_DREC_SEQ] == '0 &&
      res_depth[`OB_DREC_INST] == res_op_inst &&
      res_depth[`OB_DREC_EPOCH] == res_op[`OB_OP_EPOCH] &&
      res_depth[`OB_DREC_SIDE] == res_op[`OB_OP_SIDE] &&
      res_depth[`OB_DREC_CHG0+:`OB_CHG_W] == '0 && res_depth[Chg2+:`OB_CHG_W] == '0 &&
      res_depth[Chg1+:2] inside {`OB_CHG_NONE, `OB_CHG_INSERT})
  else $error("ob_cold_chk a_fill_header: FILL record fields differ from its fill");

  a_msg_header :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid && !res_fill |-> res_depth[`OB_DREC_TYPE] == res_op[`OB_OP_TYPE] &&
      res_depth[`OB_DREC_CHAN] == res_op[`OB_OP_CHAN] &&
      res_depth[`OB_DREC_INST] == res_op_inst &&
      res_depth[`OB_DREC_EPOCH] == res_op[`OB_OP_EPOCH] &&
      res_depth[`OB_DREC_SEQ] == res_op[`OB_OP_SEQ])
  else $error("ob_cold_chk a_msg_header: record header differs from its operation");

  a_depth_unused :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid |-> (res_depth & ~depth_fields) == '0)
  else $error("ob_cold_chk a_depth_unused: unused m_depth bits set");

  a_depth_reason :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid |-> (depth_kind == `OB_KIND_REJECT) == (res_depth[`OB_DREC_REASON] != `OB_R_NONE))
  else $error("ob_cold_chk a_depth_reason: reason and REJECT kind disagree");

  a_depth_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid |-> depth_kind <= `OB_KIND_FILL)
  else $error("ob_cold_chk a_depth_kind: kind out of range for the cold path");

  a_depth_no_changes :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid && !level_kind |->
      res_depth[`OB_DREC_W-1:`OB_DREC_CHG0] == '0 && !res_depth[`OB_DREC_SIDE])
  else $error("ob_cold_chk a_depth_no_changes: changes or side in a record that is not LEVEL");

  a_change_none_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid |->
      (res_depth[`OB_DREC_CHG0+:2] != `OB_CHG_NONE ||
       res_depth[`OB_DREC_CHG0+:`OB_CHG_W] == '0) &&
      (res_depth[Chg1+:2] != `OB_CHG_NONE || res_depth[Chg1+:`OB_CHG_W] == '0) &&
      (res_depth[Chg2+:2] != `OB_CHG_NONE || res_depth[Chg2+:`OB_CHG_W] == '0))
  else $error("ob_cold_chk a_change_none_zero: change with op none is not all zero");

  // BBO RECORD FORMAT
  a_bbo_header :
  assert property (@(posedge clk) disable iff (checks_off)
      res_bbo_valid |-> res_bbo[`OB_BREC_INST] == res_op_inst &&
      res_bbo[`OB_BREC_EPOCH] == res_op[`OB_OP_EPOCH] &&
      res_bbo[`OB_BREC_CHAN] == (res_fill ? 4'd0 : res_op[`OB_OP_CHAN]) &&
      res_bbo[`OB_BREC_SEQ] == (res_fill ? 32'd0 : res_op[`OB_OP_SEQ]))
  else $error("ob_cold_chk a_bbo_header: m_bbo header differs from its operation");

  a_bbo_unused :
  assert property (@(posedge clk) disable iff (checks_off)
      res_bbo_valid |-> (res_bbo & ~bbo_fields) == '0)
  else $error("ob_cold_chk a_bbo_unused: unused m_bbo bits set");

  a_bbo_empty_sides :
  assert property (@(posedge clk) disable iff (checks_off)
      res_bbo_valid |->
      (bid_v || (bid_price == 32'd0 && res_bbo[`OB_BREC_BID_QTY] == 32'd0)) &&
      (ask_v || (ask_price == 32'd0 && res_bbo[`OB_BREC_ASK_QTY] == 32'd0)))
  else $error("ob_cold_chk a_bbo_empty_sides: price or size of an empty side is not zero");

  a_bbo_crossed :
  assert property (@(posedge clk) disable iff (checks_off)
      res_bbo_valid |-> res_bbo[`OB_BREC_CROSSED] == (bid_v && ask_v && bid_price > ask_price))
  else $error("ob_cold_chk a_bbo_crossed: crossed flag wrong");

  a_bbo_locked :
  assert property (@(posedge clk) disable iff (checks_off)
      res_bbo_valid |-> res_bbo[`OB_BREC_LOCKED] == (bid_v && ask_v && bid_price == ask_price))
  else $error("ob_cold_chk a_bbo_locked: locked flag wrong");

  // FAULT REPORT
  a_fault_inst :
  assert property (@(posedge clk) disable iff (checks_off)
      fault_valid |-> res_valid && fault_inst == res_op_inst)
  else $error("ob_cold_chk a_fault_inst: fault without its operation or with another instrument");

  // REPORT TO THE RESCAN
  // One report per cold message or fill, beside its result. A beyond change
  // of a side in order is worse than its boundary: a sub than the boundary
  // before the operation, because an append that empties the beyond
  // counters can move the boundary past the order it took, and an add or a
  // push than the boundary after it.
  //
  // The beyond changes and the fill outcome come from the side datapath and
  // are registered here beside the report, which carries only what the
  // rescan reads.
  logic report_faulted;
  logic [31:0] bound_before;
  logic [`OB_SRPT_W-1:0] side_report;
  logic report_clear;
  logic report_filled;
  always_ff @(posedge clk) begin
    side_report <= side_out_valid ? side_out_report : '0;
    report_clear <= b2_clr_reg;
    report_filled <= b2_fill_reg && side_out_valid && side_out_report[`OB_SRPT_FILLED];
    report_faulted <= side_out_valid && side_out_state[`OB_SIDE_FAULT];
    bound_before <= b2_side_reg ? b2_ask_state_reg[`OB_SIDE_BOUND] :
        b2_bid_state_reg[`OB_SIDE_BOUND];
  end

  wire report_sub_v = side_report[`OB_SRPT_SUB_V];
  wire [31:0] report_sub_price = side_report[`OB_SRPT_SUB_PRICE];
  wire report_add_v = side_report[`OB_SRPT_ADD_V];
  wire [31:0] report_add_price = side_report[`OB_SRPT_ADD_PRICE];
  wire report_push_v = side_report[`OB_SRPT_PUSH_V];
  wire [31:0] report_push_price = side_report[`OB_SRPT_PUSH_PRICE];

  function automatic bit worse(logic side, logic [31:0] price, logic [31:0] bound);
    return side ? price > bound : price < bound;
  endfunction

  a_rpt_timing :
  assert property (@(posedge clk) disable iff (checks_off) rpt_valid == (res_msg || res_fill))
  else $error("ob_cold_chk a_rpt_timing: rpt_valid %0b beside a cold message %0b or fill %0b",
              rpt_valid, res_msg, res_fill);

  a_rpt_header :
  assert property (@(posedge clk) disable iff (checks_off)
      rpt_valid |-> rpt_inst == res_op_inst[`OB_INST_W-1:0] && rpt_fill == res_fill &&
      (!report_filled || (rpt_fill && res_valid)) && (!rpt_fill || report_filled || res_none))
  else $error("ob_cold_chk a_rpt_header: report instrument or fill flags differ from the result");

  a_rpt_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      rpt_valid && report_clear |->
      res_valid && depth_kind == `OB_KIND_CLEAR && !rpt_beyond && rpt_kept == '0 && !rpt_request)
  else $error("ob_cold_chk a_rpt_clear: clear report with side changes");

  a_rpt_request :
  assert property (@(posedge clk) disable iff (checks_off)
      rpt_valid && rpt_request |-> rpt_beyond && rpt_kept < `OB_PUB)
  else $error("ob_cold_chk a_rpt_request: refill request for a side with %0d levels, beyond %0b",
              rpt_kept, rpt_beyond);

  a_rpt_beyond_worse :
  assert property (@(posedge clk) disable iff (checks_off)
      rpt_valid && !report_faulted |->
      (!report_sub_v || worse(rpt_side, report_sub_price, bound_before)) &&
      (!report_add_v || worse(rpt_side, report_add_price, rpt_bound)) &&
      (!report_push_v || worse(rpt_side, report_push_price, rpt_bound)))
  else
    $error(
        "ob_cold_chk a_rpt_beyond_worse: beyond change at or better than the boundary %0d (sub %0b %0d add %0b %0d push %0b %0d)",
        rpt_bound,
        report_sub_v,
        report_sub_price,
        report_add_v,
        report_add_price,
        report_push_v,
        report_push_price
    );

  c_rpt_request :
  cover property (@(posedge clk) disable iff (checks_off) rpt_valid && rpt_request);
  c_rpt_fill_none :
  cover property (@(posedge clk) disable iff (checks_off) rpt_valid && rpt_fill && !report_filled);

endmodule
