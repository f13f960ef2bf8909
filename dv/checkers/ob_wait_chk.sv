// Issue wait checker: C2 to the issue bus, and the rules the wait proof takes from the units around ob_hzd.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_wait_chk (
    input logic                  clk,
    input logic                  book_rst,
    input logic                  chk_valid,
    input logic [  `OB_OP_W-1:0] chk_op,
    input logic                  chk_park,
    input logic                  chk_ready,
    input logic                  park_valid,
    input logic [`OB_INST_W-1:0] park_inst,
    input logic                  park_release,
    input logic                  park_hold,
    input logic                  replay_idle,
    input logic                  copy_req_valid,
    input logic [  `OB_OP_W-1:0] copy_req_op,
    input logic                  copy_req_ready,
    input logic                  mark_point,
    input logic                  push,
    input logic [           7:0] take_entry,
    input logic [           3:0] count_reg,
    input logic                  credit_any,
    input logic                  m_depth_tready,
    input logic                  m_bbo_tready,
    input logic [ `OB_OUTQ_W:0] depth_ram_count,
    input logic                  depth_inflight,
    input logic [           1:0] depth_head_count,
    input logic [ `OB_OUTQ_W:0] bbo_ram_count,
    input logic                  bbo_inflight,
    input logic [           1:0] bbo_head_count
);

  // A message issued within 31 cycles of leaving C2 has its result 7 cycles
  // later and its record on m_depth within 2 more, so it retires within 40.
  localparam int WaitLimit = 31;
  localparam int QueueDepth = 8;
  localparam int InstLsb = 16;  // low bit of the instrument field

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire idle = book_rst || !reset_seen;

  // OUTPUTS READY
  // The proofs start from empty output queues, so the outputs count as ready
  // from a cycle in which both queues are empty and both streams ready, until
  // either stream is not ready.
  logic ready_clean;
  wire queues_empty = depth_ram_count == '0 && !depth_inflight && depth_head_count == '0 &&
      bbo_ram_count == '0 && !bbo_inflight && bbo_head_count == '0;

  always_ff @(posedge clk) begin
    if (book_rst) ready_clean <= 1'b1;
    else ready_clean <= m_depth_tready && m_bbo_tready && (ready_clean || queues_empty);
  end

  // QUEUE AGES
  // The ages move with the entries of the issue queue: the taken one
  // leaves, those behind it move up, and a push lands behind the last.
  int age[QueueDepth];
  logic clean[QueueDepth];  // the outputs were ready for the whole wait
  int count_left;

  always_comb count_left = int'(count_reg) - ((take_entry != '0) ? 1 : 0);

  always_ff @(posedge clk) begin
    automatic int moved[QueueDepth];
    automatic logic moved_clean[QueueDepth];
    automatic int slot = 0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      moved[entry] = 0;
      moved_clean[entry] = 1'b0;
      if (entry < int'(count_reg) && !take_entry[entry]) begin
        moved[slot] = age[entry] + 1;
        moved_clean[slot] = clean[entry] && ready_clean;
        slot++;
      end
    end
    if (push) begin
      moved[count_left] = 1;
      moved_clean[count_left] = ready_clean;
    end
    for (int entry = 0; entry < QueueDepth; entry++) begin
      age[entry]   <= moved[entry];
      clean[entry] <= moved_clean[entry];
    end
  end

  logic [QueueDepth-1:0] over;
  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      over[entry] = entry < int'(count_reg) && clean[entry] && ready_clean && age[entry] >= WaitLimit - 1;
    end
  end

  // An entry taken at age a is on the bus a + 1 cycles after C2 handed it
  // over, which is the wait that p_wait counts.
  a_wait_issue :
  assert property (@(posedge clk) disable iff (idle) (over & ~take_entry) == '0)
  else $error("ob_wait_chk a_wait_issue: a queued message has waited %0d cycles", WaitLimit);

  // C2 HANDSHAKE
  // A waiting operation takes its path from the binding, so a copy ahead of
  // it can change its path and row use, and a marked point ends its parking.
  // Every other field that ob_hzd reads stays.
  logic [`OB_OP_W-1:0] held_fields;
  always_comb begin
    held_fields = '0;
    held_fields[`OB_OP_TYPE] = '1;
    held_fields[`OB_OP_IS_MSG] = 1'b1;
    held_fields[`OB_OP_KIND] = '1;
    held_fields[`OB_OP_INST] = '1;
    held_fields[`OB_OP_BUCKET] = '1;
    held_fields[`OB_OP_USE_OTAB] = 1'b1;
    held_fields[`OB_OP_SEQ] = '1;
  end

  a_wait_c2_hold :
  assert property (@(posedge clk) disable iff (idle)
      chk_valid && !chk_ready |=> chk_valid && ((chk_op ^ $past(chk_op)) & held_fields) == '0 &&
      (!chk_park || $past(chk_park)))
  else $error("ob_wait_chk a_wait_c2_hold: C2 changed before ob_hzd took it");

  a_wait_credit :
  assert property (@(posedge clk) disable iff (idle) ready_clean |-> credit_any)
  else $error("ob_wait_chk a_wait_credit: output credits short with the outputs ready");

  // With the outputs ready the m_depth queue keeps its records in the head
  // registers, so a record leaves at most two cycles after its result bus
  // (p_pub_wait of the publisher proof).
  a_wait_pub_head :
  assert property (@(posedge clk) disable iff (idle)
      ready_clean |-> depth_ram_count == '0 && !depth_inflight && depth_head_count <= 2'd1)
  else $error("ob_wait_chk a_wait_pub_head: m_depth queue past its head with the outputs ready");

  // MIGRATION RULES
  logic copied;
  wire [`OB_INST_W-1:0] chk_inst = chk_op[InstLsb+:`OB_INST_W];
  wire [`OB_INST_W-1:0] copy_inst = copy_req_op[InstLsb+:`OB_INST_W];
  wire chk_own = (chk_op[`OB_OP_INST] >> `OB_INST_W) == '0 && chk_op[`OB_OP_TYPE] != `OB_T_EPOCH;

  always_ff @(posedge clk) begin
    if (book_rst || !park_valid || mark_point) copied <= 1'b0;
    else if (copy_req_valid && copy_req_ready) copied <= 1'b1;
  end

  a_wait_park_inst :
  assert property (@(posedge clk) disable iff (idle)
      chk_valid && chk_park |-> park_valid && chk_inst == park_inst)
  else $error("ob_wait_chk a_wait_park_inst: parked operation of another instrument");

  a_wait_park_all :
  assert property (@(posedge clk) disable iff (idle)
      chk_valid && !chk_park && park_valid && chk_inst == park_inst |->
      !chk_own || chk_op[`OB_OP_REJ] == `OB_R_BAD_INST)
  else $error("ob_wait_chk a_wait_park_all: message of the moving instrument not parked");

  a_wait_copy :
  assert property (@(posedge clk) disable iff (idle)
      copy_req_valid |-> park_valid && !copied && copy_inst == park_inst)
  else $error("ob_wait_chk a_wait_copy: copy outside its migration or twice");

  a_wait_release :
  assert property (@(posedge clk) disable iff (idle) park_release || park_hold |-> park_valid && copied)
  else $error("ob_wait_chk a_wait_release: replay or drain hold before the copy");

  // A migration ends at its marked point, where the next one can start in
  // the same cycle.
  a_wait_end :
  assert property (@(posedge clk) disable iff (idle) mark_point |-> copied && replay_idle && !copy_req_valid)
  else $error("ob_wait_chk a_wait_end: marked point with the replay queue busy");

  a_wait_end_only :
  assert property (@(posedge clk) disable iff (idle)
      $past(park_valid) && !$past(mark_point) && !$past(book_rst) |-> park_valid && $stable(park_inst))
  else $error("ob_wait_chk a_wait_end_only: migration ended away from its marked point");

endmodule

bind ob_top ob_wait_chk u_wait_chk (
    .clk           (clk),
    .book_rst      (u_hzd.book_rst),
    .chk_valid     (chk_valid),
    .chk_op        (chk_op),
    .chk_park      (chk_park),
    .chk_ready     (chk_ready),
    .park_valid    (park_valid),
    .park_inst     (park_inst),
    .park_release  (park_release),
    .park_hold     (park_hold),
    .replay_idle   (replay_idle),
    .copy_req_valid(copy_req_valid),
    .copy_req_op   (copy_req_op),
    .copy_req_ready(copy_req_ready),
    .mark_point    (u_migr.mark_point),
    .push          (u_hzd.push),
    .take_entry    (u_hzd.take_entry),
    .count_reg     (u_hzd.count_reg),
    .credit_any    (u_hzd.credit_any),
    .m_depth_tready(m_depth_tready),
    .m_bbo_tready  (m_bbo_tready),
    .depth_ram_count (u_pub.u_depth_q.ram_count_reg),
    .depth_inflight  (u_pub.u_depth_q.inflight_reg),
    .depth_head_count(u_pub.u_depth_q.head_count_reg),
    .bbo_ram_count   (u_pub.u_bbo_q.ram_count_reg),
    .bbo_inflight    (u_pub.u_bbo_q.inflight_reg),
    .bbo_head_count  (u_pub.u_bbo_q.head_count_reg)
);
