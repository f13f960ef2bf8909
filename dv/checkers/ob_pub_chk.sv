// Publisher rules: result merge, output streams, credits and the BBO read port.
`include "ob_defs.vh"

module ob_pub_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  reset_hold,
    input logic                  book_hold,
    input logic                  res_valid,
    input logic                  res_none,
    input logic [`OB_DREC_W-1:0] res_depth,
    input logic                  res_bbo_valid,
    input logic [`OB_BREC_W-1:0] res_bbo,
    input logic                  hres_valid,
    input logic                  hres_none,
    input logic [`OB_DREC_W-1:0] hres_depth,
    input logic                  hres_bbo_valid,
    input logic [`OB_BREC_W-1:0] hres_bbo,
    input logic                  hot_valid_reg,
    input logic                  hot_none_reg,
    input logic                  push_valid,
    input logic [`OB_DREC_W-1:0] push_depth,
    input logic                  push_bbo_valid,
    input logic [`OB_BREC_W-1:0] push_bbo,
    input logic                  m_depth_tvalid,
    input logic                  m_depth_tready,
    input logic [`OB_DREC_W-1:0] m_depth_tdata,
    input logic                  m_depth_tlast,
    input logic                  m_bbo_tvalid,
    input logic                  m_bbo_tready,
    input logic [`OB_BREC_W-1:0] m_bbo_tdata,
    input logic                  m_bbo_tlast,
    input logic                  s_bbo_rd_valid,
    input logic [          15:0] s_bbo_rd_instrument,
    input logic                  m_bbo_rd_valid,
    input logic [`OB_BREC_W-1:0] m_bbo_rd_data,
    input logic [   `OB_INST-1:0] live_stale,
    input logic [           1:0] credit_depth_ret,
    input logic [           1:0] credit_bbo_ret,
    input logic                  init_done
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  localparam int CreditsEach = `OB_OUTQ;

  // INTAKE
  a_bbo_with_record :
  assert property (@(posedge clk) disable iff (checks_off) res_bbo_valid |-> res_valid)
  else $error("ob_pub_chk a_bbo_with_record: m_bbo record without its m_depth record");

  a_record_after_init :
  assert property (@(posedge clk) disable iff (checks_off) res_valid |-> init_done)
  else $error("ob_pub_chk a_record_after_init: record before the BBO table is initialized");

  a_bbo_instrument :
  assert property (@(posedge clk) disable iff (checks_off)
      res_valid && res_bbo_valid |-> res_bbo[`OB_BREC_INST] < `OB_INST)
  else $error("ob_pub_chk a_bbo_instrument: record for instrument %0d", res_bbo[`OB_BREC_INST]);

  a_hot_bbo_with_record :
  assert property (@(posedge clk) disable iff (checks_off) hres_bbo_valid |-> hres_valid)
  else $error("ob_pub_chk a_hot_bbo_with_record: hot m_bbo record without its m_depth record");

  a_hot_after_init :
  assert property (@(posedge clk) disable iff (checks_off) hres_valid |-> init_done)
  else $error("ob_pub_chk a_hot_after_init: hot record before the BBO table is initialized");

  a_hot_bbo_instrument :
  assert property (@(posedge clk) disable iff (checks_off)
      hres_valid && hres_bbo_valid |-> hres_bbo[`OB_BREC_INST] < `OB_INST)
  else
    $error("ob_pub_chk a_hot_bbo_instrument: record for instrument %0d", hres_bbo[`OB_BREC_INST]);

  // MERGE
  // Both paths reach the merge at F+7, the hot bus one cycle after it leaves
  // the engines, so at most one result or fill without a record arrives in a
  // cycle and none waits.
  logic                  hot_late_valid;
  logic                  hot_late_none;
  logic [`OB_DREC_W-1:0] hot_late_depth;
  logic                  hot_late_bbo_valid;
  logic [`OB_BREC_W-1:0] hot_late_bbo;
  always_ff @(posedge clk) begin
    hot_late_valid     <= hres_valid && !book_rst;
    hot_late_none      <= hres_none && !book_rst;
    hot_late_depth     <= hres_depth;
    hot_late_bbo_valid <= hres_bbo_valid;
    hot_late_bbo       <= hres_bbo;
  end

  wire arrival_valid = hot_late_valid || res_valid;
  wire [`OB_DREC_W-1:0] arrival_depth = hot_late_valid ? hot_late_depth : res_depth;
  wire arrival_bbo_valid = hot_late_valid ? hot_late_bbo_valid : res_bbo_valid;
  wire [`OB_BREC_W-1:0] arrival_bbo = hot_late_valid ? hot_late_bbo : res_bbo;

  a_one_arrival :
  assert property (@(posedge clk) disable iff (checks_off)
      $onehot0({hot_late_valid, hot_late_none, res_valid, res_none}))
  else $error("ob_pub_chk a_one_arrival: two results at the merge in one cycle");

  a_hot_aligned :
  assert property (@(posedge clk) disable iff (checks_off)
      hot_valid_reg == hot_late_valid && hot_none_reg == hot_late_none)
  else $error("ob_pub_chk a_hot_aligned: hot result not at the merge one cycle after its bus");

  a_push_at_arrival :
  assert property (@(posedge clk) disable iff (checks_off)
      push_valid == arrival_valid &&
      (!arrival_valid || push_depth == arrival_depth && push_bbo_valid == arrival_bbo_valid &&
       (!arrival_bbo_valid || push_bbo == arrival_bbo)))
  else $error("ob_pub_chk a_push_at_arrival: result not pushed in its arrival cycle");

  // Each stream leaves in arrival order, and a record that arrives at an
  // empty stream is presented in its arrival cycle unless the book reset is
  // held.
  logic [`OB_DREC_W-1:0] depth_order[$];
  logic [`OB_BREC_W-1:0] bbo_order[$];
  logic depth_order_bad;
  logic bbo_order_bad;
  logic depth_late;
  logic bbo_late;

  always_ff @(posedge clk) begin
    if (checks_off) begin
      depth_order.delete();
      bbo_order.delete();
      depth_order_bad <= 1'b0;
      bbo_order_bad <= 1'b0;
      depth_late <= 1'b0;
      bbo_late <= 1'b0;
    end else begin
      depth_late <= arrival_valid && depth_order.size() == 0 && !book_hold &&
          !(m_depth_tvalid && m_depth_tdata == arrival_depth);
      bbo_late <= arrival_valid && arrival_bbo_valid && bbo_order.size() == 0 && !book_hold &&
          !(m_bbo_tvalid && m_bbo_tdata == arrival_bbo);
      if (arrival_valid) depth_order.push_back(arrival_depth);
      if (arrival_valid && arrival_bbo_valid) bbo_order.push_back(arrival_bbo);
      depth_order_bad <= 1'b0;
      bbo_order_bad <= 1'b0;
      if (m_depth_tvalid && m_depth_tready) begin
        if (depth_order.size() == 0 || depth_order[0] != m_depth_tdata) depth_order_bad <= 1'b1;
        if (depth_order.size() != 0) void'(depth_order.pop_front());
      end
      if (m_bbo_tvalid && m_bbo_tready) begin
        if (bbo_order.size() == 0 || bbo_order[0] != m_bbo_tdata) bbo_order_bad <= 1'b1;
        if (bbo_order.size() != 0) void'(bbo_order.pop_front());
      end
    end
  end

  a_depth_order :
  assert property (@(posedge clk) disable iff (checks_off) !depth_order_bad)
  else $error("ob_pub_chk a_depth_order: m_depth record out of arrival order");

  a_bbo_order :
  assert property (@(posedge clk) disable iff (checks_off) !bbo_order_bad)
  else $error("ob_pub_chk a_bbo_order: m_bbo record out of arrival order");

  a_depth_in_time :
  assert property (@(posedge clk) disable iff (checks_off) !depth_late)
  else $error("ob_pub_chk a_depth_in_time: record on an empty m_depth not presented at arrival");

  a_bbo_in_time :
  assert property (@(posedge clk) disable iff (checks_off) !bbo_late)
  else $error("ob_pub_chk a_bbo_in_time: record on an empty m_bbo not presented at arrival");

  c_merge_hot_after_cold :
  cover property (@(posedge clk) disable iff (checks_off) res_valid ##1 hot_late_valid);
  c_merge_cold_after_hot :
  cover property (@(posedge clk) disable iff (checks_off) hot_late_valid ##1 res_valid);

  // OUTPUT STREAMS
  // Holding the book reset drops the records not yet taken.
  a_depth_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_depth_tvalid && !m_depth_tready |=>
      book_hold || (m_depth_tvalid && $stable(m_depth_tdata)))
  else $error("ob_pub_chk a_depth_hold: m_depth record dropped or changed before the handshake");

  a_bbo_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_bbo_tvalid && !m_bbo_tready |=>
      book_hold || (m_bbo_tvalid && $stable(m_bbo_tdata)))
  else $error("ob_pub_chk a_bbo_hold: m_bbo record dropped or changed before the handshake");

  a_last :
  assert property (@(posedge clk) m_depth_tlast && m_bbo_tlast)
  else $error("ob_pub_chk a_last: tlast low");

  a_quiet_in_reset :
  assert property (@(posedge clk) book_rst |=> !m_depth_tvalid && !m_bbo_tvalid)
  else $error("ob_pub_chk a_quiet_in_reset: record presented during book reset");

  a_quiet_in_hold :
  assert property (@(posedge clk) disable iff (!reset_seen)
      book_hold |-> !m_depth_tvalid && !m_bbo_tvalid)
  else $error("ob_pub_chk a_quiet_in_hold: record presented while the book reset is held");

  // CREDITS
  // Each message returns exactly one BBO credit, and a fill without a record
  // one credit of each kind.
  a_none_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      !(res_none && res_valid) && !(hres_none && hres_valid))
  else $error("ob_pub_chk a_none_alone: result and fill without a record on one bus");

  a_bbo_credit_range :
  assert property (@(posedge clk) disable iff (checks_off)
      !$past(book_rst) |-> credit_bbo_ret == $past(
      2'(m_bbo_tvalid && m_bbo_tready) + 2'(push_valid && !push_bbo_valid) + 2'(res_none) +
          2'(hot_late_none)
  ))
  else $error("ob_pub_chk a_bbo_credit_range: %0d BBO credits in one cycle", credit_bbo_ret);

  a_depth_credit :
  assert property (@(posedge clk) disable iff (checks_off)
      !$past(book_rst) |-> credit_depth_ret == $past(
      2'(m_depth_tvalid && m_depth_tready) + 2'(res_none) + 2'(hot_late_none)
  ))
  else $error("ob_pub_chk a_depth_credit: %0d depth credits, not the takes and fills without a record",
              credit_depth_ret);

  int outstanding_depth;
  int outstanding_bbo;
  always_ff @(posedge clk) begin
    if (book_rst) begin
      outstanding_depth <= 0;
      outstanding_bbo   <= 0;
    end else begin
      outstanding_depth <= outstanding_depth + int'(res_valid) + int'(hres_valid) +
          int'(res_none) + int'(hres_none) - int'(credit_depth_ret);
      outstanding_bbo <= outstanding_bbo + int'(res_valid) + int'(hres_valid) + int'(res_none) +
          int'(hres_none) - int'(credit_bbo_ret);
    end
  end

  a_credit_balance :
  assert property (@(posedge clk) disable iff (checks_off)
      outstanding_depth >= 0 && outstanding_depth <= CreditsEach + 1 &&
      outstanding_bbo >= 0 && outstanding_bbo <= CreditsEach + 1)
  else
    $error(
        "ob_pub_chk a_credit_balance: %0d depth and %0d BBO credits held",
        outstanding_depth,
        outstanding_bbo
    );

  // READ PORT
  // A request is answered two cycles later unless its own cycle was held in
  // reset, and the rule holds through book reset as well.
  logic [1:0] rd_pipe;
  logic [1:0] rd_primed;
  initial rd_primed = 2'b00;
  always @(posedge clk) begin
    rd_pipe <= {rd_pipe[0], s_bbo_rd_valid && !reset_hold};
    if (reset_hold) rd_primed <= {rd_primed[0], 1'b1};
    else if (rd_primed[0]) rd_primed <= {rd_primed[0], 1'b1};
  end

  a_rd_latency :
  assert property (@(posedge clk) rd_primed[1] |-> m_bbo_rd_valid == rd_pipe[1])
  else $error("ob_pub_chk a_rd_latency: answer not two cycles after its request");

  // The answer is the last m_bbo record of the instrument that arrived
  // before the request's cycle, with the live stale state of the next cycle
  // ORed in. Entries that the init walk, one instrument per cycle from the
  // end of book_rst, has not yet passed read as stale and empty.
  localparam int Insts = `OB_INST;
  logic [`OB_BREC_W-1:0] last_record[int];
  int walk_index;
  logic [`OB_BREC_W-1:0] rd_expect_0;
  logic [`OB_BREC_W-1:0] rd_expect_1;
  logic [`OB_BREC_W-1:0] rd_stale_expect;
  logic rd_check_0;
  logic rd_check_1;
  logic [15:0] rd_inst_0;
  logic [15:0] rd_inst_1;

  function automatic logic [`OB_BREC_W-1:0] empty_entry(int inst, bit stale);
    logic [`OB_BREC_W-1:0] entry = '0;
    entry[`OB_BREC_INST]  = 16'(inst);
    entry[`OB_BREC_STALE] = stale;
    return entry;
  endfunction

  always_ff @(posedge clk) begin
    int inst;
    if (book_rst) begin
      last_record.delete();
      walk_index <= 0;
    end else if (walk_index < Insts) begin
      walk_index <= walk_index + 1;
    end

    inst = int'(s_bbo_rd_instrument);
    if (inst >= Insts) rd_expect_0 <= '0;
    else if (book_rst || inst >= walk_index) rd_expect_0 <= empty_entry(inst, 1'b1);
    else if (last_record.exists(inst)) rd_expect_0 <= last_record[inst];
    else rd_expect_0 <= empty_entry(inst, 1'b0);
    rd_check_0 <= s_bbo_rd_valid && !reset_hold && reset_seen;
    rd_inst_0  <= s_bbo_rd_instrument;

    rd_expect_1 <= rd_expect_0;
    if (rd_inst_0 < Insts && live_stale[rd_inst_0[`OB_INST_W-1:0]])
      rd_expect_1[`OB_BREC_STALE] <= 1'b1;
    rd_check_1 <= rd_check_0;
    rd_inst_1  <= rd_inst_0;

    if (!book_rst && arrival_valid && arrival_bbo_valid)
      last_record[int'(arrival_bbo[`OB_BREC_INST])] = arrival_bbo;
  end

  a_rd_answer :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rd_check_1 && m_bbo_rd_valid |-> m_bbo_rd_data == rd_expect_1)
  else
    $error(
        "ob_pub_chk a_rd_answer: instrument %0d reads %h, expected %h",
        rd_inst_1,
        m_bbo_rd_data,
        rd_expect_1
    );

  c_rd_walk :
  cover property (@(posedge clk) disable iff (!reset_seen)
      rd_check_1 && m_bbo_rd_valid && m_bbo_rd_data[`OB_BREC_STALE] && walk_index < Insts);

endmodule

bind ob_pub ob_pub_chk u_pub_chk (.*);
