// Publisher rules: result merge, output streams, credits and the BBO read port.
`include "ob_defs.vh"

module ob_pub_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  reset_hold,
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
    input logic                  skid_valid_reg,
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
    input logic                  m_bbo_rd_valid,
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

  // Two results of one cycle are never for one instrument, because their
  // order could not be told from their arrival.
  a_meet_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      hres_valid && res_valid |-> hres_depth[`OB_DREC_INST] != res_depth[`OB_DREC_INST])
  else
    $error(
        "ob_pub_chk a_meet_apart: hot and cold results of instrument %0d in one cycle",
        res_depth[`OB_DREC_INST]
    );

  // MERGE
  a_skid_room :
  assert property (@(posedge clk) disable iff (checks_off)
      !(skid_valid_reg && hres_valid && res_valid))
  else $error("ob_pub_chk a_skid_room: three results in one cycle with one skid entry");

  a_hot_first :
  assert property (@(posedge clk) disable iff (checks_off)
      hres_valid && !skid_valid_reg |-> push_valid && push_depth == hres_depth)
  else $error("ob_pub_chk a_hot_first: hot result not pushed in its own cycle past an empty skid");

  // Every result is pushed exactly once, in the order of its instrument,
  // within one cycle of its arrival. Arrivals wait here, keyed by the
  // instrument field of the m_depth record, and each push must match the
  // oldest waiting result of its instrument.
  typedef struct packed {
    logic [15:0]           inst;
    logic [`OB_DREC_W-1:0] depth;
    logic                  bbo_valid;
    logic [`OB_BREC_W-1:0] bbo;
  } result_t;

  localparam int MaxWait = 1;  // cycles a result may wait in the skid

  result_t waiting[$];
  int waiting_age[$];
  logic merge_order_bad;  // a push that matches no waiting result of its instrument
  logic merge_lost;  // a result that waited too long
  logic [15:0] merge_fault_inst;

  always_ff @(posedge clk) begin
    result_t arrival;
    result_t pushed;
    int hit;
    if (checks_off) begin
      waiting.delete();
      waiting_age.delete();
      merge_order_bad <= 1'b0;
      merge_lost <= 1'b0;
    end else begin
      if (hres_valid) begin
        arrival = '{hres_depth[`OB_DREC_INST], hres_depth, hres_bbo_valid, hres_bbo};
        waiting.push_back(arrival);
        waiting_age.push_back(0);
      end
      if (res_valid) begin
        arrival = '{res_depth[`OB_DREC_INST], res_depth, res_bbo_valid, res_bbo};
        waiting.push_back(arrival);
        waiting_age.push_back(0);
      end
      merge_order_bad <= 1'b0;
      if (push_valid) begin
        pushed = '{push_depth[`OB_DREC_INST], push_depth, push_bbo_valid, push_bbo};
        hit = -1;
        for (int k = 0; k < waiting.size(); k++) begin
          if (hit < 0 && waiting[k].inst == pushed.inst) hit = k;
        end
        if (hit < 0 || waiting[hit] != pushed) begin
          merge_order_bad  <= 1'b1;
          merge_fault_inst <= pushed.inst;
        end
        if (hit >= 0) begin
          waiting.delete(hit);
          waiting_age.delete(hit);
        end
      end
      merge_lost <= 1'b0;
      for (int k = 0; k < waiting_age.size(); k++) begin
        waiting_age[k] = waiting_age[k] + 1;
        if (waiting_age[k] > MaxWait) begin
          merge_lost <= 1'b1;
          merge_fault_inst <= waiting[k].inst;
        end
      end
    end
  end

  a_merge_order :
  assert property (@(posedge clk) disable iff (checks_off) !merge_order_bad)
  else
    $error(
        "ob_pub_chk a_merge_order: record of instrument %0d pushed out of order or twice",
        merge_fault_inst
    );

  a_merge_lost :
  assert property (@(posedge clk) disable iff (checks_off) !merge_lost)
  else
    $error(
        "ob_pub_chk a_merge_lost: result of instrument %0d not pushed within %0d cycle",
        merge_fault_inst,
        MaxWait
    );

  c_merge_meet :
  cover property (@(posedge clk) disable iff (checks_off) hres_valid && res_valid);
  c_merge_skid_hot :
  cover property (@(posedge clk) disable iff (checks_off) skid_valid_reg && hres_valid);

  // OUTPUT STREAMS
  a_depth_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_depth_tvalid && !m_depth_tready |=> m_depth_tvalid && $stable(
      m_depth_tdata
  ))
  else $error("ob_pub_chk a_depth_hold: m_depth record dropped or changed before the handshake");

  a_bbo_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      m_bbo_tvalid && !m_bbo_tready |=> m_bbo_tvalid && $stable(
      m_bbo_tdata
  ))
  else $error("ob_pub_chk a_bbo_hold: m_bbo record dropped or changed before the handshake");

  a_last :
  assert property (@(posedge clk) m_depth_tlast && m_bbo_tlast)
  else $error("ob_pub_chk a_last: tlast low");

  a_quiet_in_reset :
  assert property (@(posedge clk) book_rst |=> !m_depth_tvalid && !m_bbo_tvalid)
  else $error("ob_pub_chk a_quiet_in_reset: record presented during book reset");

  // CREDITS
  // Each message returns exactly one BBO credit, and a fill without a record
  // one credit of each kind. A take, a pushed result without a record and a
  // fill without a record meet at most, because both result buses carry one
  // issue per cycle over fixed latencies.
  a_none_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      !(res_none && res_valid) && !(hres_none && hres_valid))
  else $error("ob_pub_chk a_none_alone: result and fill without a record on one bus");

  a_bbo_credit_range :
  assert property (@(posedge clk) disable iff (checks_off)
      !$past(book_rst) |-> credit_bbo_ret == $past(
      2'(m_bbo_tvalid && m_bbo_tready) + 2'(push_valid && !push_bbo_valid) + 2'(res_none) +
          2'(hres_none)
  ))
  else $error("ob_pub_chk a_bbo_credit_range: %0d BBO credits in one cycle", credit_bbo_ret);

  a_depth_credit :
  assert property (@(posedge clk) disable iff (checks_off)
      !$past(book_rst) |-> credit_depth_ret == $past(
      2'(m_depth_tvalid && m_depth_tready) + 2'(res_none) + 2'(hres_none)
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

endmodule

bind ob_pub ob_pub_chk u_pub_chk (.*);
