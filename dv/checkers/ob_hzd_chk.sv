// Issue-rule, queue-order and credit checker of ob_hzd.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_hzd_chk (
    input logic                      clk,
    input logic                      book_rst,
    input logic                      chk_valid,
    input logic [      `OB_OP_W-1:0] chk_op,
    input logic                      chk_park,
    input logic                      chk_ready,
    input logic [               1:0] walk_req_valid,
    input logic [`OB_BANK_ROW_W-1:0] walk_req_row0,
    input logic [`OB_BANK_ROW_W-1:0] walk_req_row1,
    input logic [               1:0] walk_req_ready,
    input logic                      copy_req_valid,
    input logic [      `OB_OP_W-1:0] copy_req_op,
    input logic                      copy_req_ready,
    input logic                      park_release,
    input logic                      park_hold,
    input logic                      replay_idle,
    input logic                      park_stall,
    input logic [               1:0] credit_depth_ret,
    input logic [               1:0] credit_bbo_ret,
    input logic                      iss_valid,
    input logic [      `OB_OP_W-1:0] iss_op,
    input logic                      phase,
    input logic [               7:0] inflight,
    input logic                      guard_spent,
    input logic                      cold_ahead,
    input logic                      chk_next_hot,
    input logic                      chk_next_valid,
    input logic                      fill_req_valid,
    input logic                      fill_req_ready
);

  // F to F+7, the frames counted in flight
  localparam int TrackStages = 8;
  localparam int QueueDepth = 8;
  // Operations accepted and not yet presented: the queue and the issue register
  localparam int PendingMax = 9;

  // Nothing is checked before the first book_rst, because the state is
  // random until then.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire idle = book_rst || !reset_seen;

  wire iss_walk = iss_valid && !iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_KIND] == `OB_K_WALK);
  wire iss_copy = iss_valid && !iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_KIND] == `OB_K_COPY);
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_KIND] == `OB_K_FILL);
  wire iss_queued = iss_valid && !iss_walk && !iss_copy && !iss_fill;
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  wire iss_credit = iss_msg || iss_fill;
  wire chk_take = chk_valid && chk_ready && !chk_park;
  wire park_take = chk_valid && chk_ready && chk_park;
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  logic row_last;  // the previous cycle presented a row user
  logic row_bank_last;

  always_ff @(posedge clk) begin
    row_last <= !book_rst && iss_valid && iss_op[`OB_OP_USE_ROW];
    row_bank_last <= iss_inst[0];
  end

  // PHASE
  a_phase_start :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(book_rst) && !book_rst |-> !phase)
  else $error("ob_hzd_chk a_phase_start: phase is 1 after book_rst");

  a_phase_toggle :
  assert property (@(posedge clk) disable iff (idle) !$past(book_rst) |-> phase != $past(phase))
  else $error("ob_hzd_chk a_phase_toggle: phase did not toggle");

  // ISSUE RULES
  // The late operation of the previous frame holds the lookup of this cycle.
  logic late_last;
  wire table_now = iss_valid && iss_op[`OB_OP_USE_OTAB] && iss_op[`OB_OP_BANK] == phase;

  always_ff @(posedge clk) begin
    late_last <= !book_rst && iss_valid &&
        (iss_op[`OB_OP_USE_OTAB] ? iss_op[`OB_OP_BANK] != phase : late_last);
  end

  a_read_slot :
  assert property (@(posedge clk) disable iff (idle) table_now |-> !late_last)
  else $error("ob_hzd_chk a_read_slot: bank %0d read twice in one cycle", iss_op[`OB_OP_BANK]);

  a_row_spacing :
  assert property (@(posedge clk) disable iff (idle)
      iss_valid && iss_op[`OB_OP_USE_ROW] && row_last |-> iss_inst[0] != row_bank_last)
  else $error("ob_hzd_chk a_row_spacing: row bank used in two consecutive frames");

  logic owned_last;
  logic [15:0] inst_last;
  wire iss_owner = iss_valid && !iss_walk;
  // The copy waits for the operations of its instrument only: EPOCH markers
  // and instrument fields at or above INST_COUNT belong to none.
  wire iss_owned = iss_owner && owned(iss_op);

  always_ff @(posedge clk) begin
    owned_last <= !book_rst && iss_owned;
    inst_last  <= iss_inst;
  end

  a_inst_spacing :
  assert property (@(posedge clk) disable iff (idle)
      iss_owned && owned_last |-> iss_inst != inst_last)
  else $error("ob_hzd_chk a_inst_spacing: instrument %0d in two consecutive frames", iss_inst);

  // WALK HANDSHAKE
  a_walk_ready_valid :
  assert property (@(posedge clk) disable iff (idle) (walk_req_ready & ~walk_req_valid) == 2'b00)
  else $error("ob_hzd_chk a_walk_ready_valid: ready without a request");

  a_walk_ready_one :
  assert property (@(posedge clk) disable iff (idle) walk_req_ready != 2'b11)
  else $error("ob_hzd_chk a_walk_ready_one: both banks granted");

  // Grant of the previous cycle and the bucket it names
  logic [ 1:0] grant_last;
  logic [15:0] grant_bucket;

  always_ff @(posedge clk) begin
    grant_last   <= book_rst ? 2'b00 : walk_req_ready;
    grant_bucket <= walk_req_ready[1] ? 16'({walk_req_row1, 1'b1}) : 16'({walk_req_row0, 1'b0});
  end

  a_walk_issue :
  assert property (@(posedge clk) disable iff (idle)
      grant_last != 2'b00 |-> iss_walk && iss_op[`OB_OP_BUCKET] == grant_bucket)
  else $error("ob_hzd_chk a_walk_issue: granted visit not presented");

  a_walk_grant_only :
  assert property (@(posedge clk) disable iff (idle) iss_walk |-> grant_last != 2'b00)
  else $error("ob_hzd_chk a_walk_grant_only: visit presented without a grant");

  // Every field of a visit but the fixed ones and the bucket is zero.
  logic [`OB_OP_W-1:0] walk_fields;
  always_comb begin
    walk_fields = '0;
    walk_fields[`OB_OP_KIND] = '1;
    walk_fields[`OB_OP_IS_MSG] = 1'b1;
    walk_fields[`OB_OP_USE_OTAB] = 1'b1;
    walk_fields[`OB_OP_USE_ROW] = 1'b1;
    walk_fields[`OB_OP_BUCKET] = '1;
  end

  a_walk_format :
  assert property (@(posedge clk) disable iff (idle)
      iss_walk |-> iss_op[`OB_OP_USE_OTAB] && !iss_op[`OB_OP_USE_ROW] &&
      (iss_op & ~walk_fields) == '0 &&
      iss_op[`OB_OP_BUCKET] >> `OB_BUCKET_W == '0)
  else $error("ob_hzd_chk a_walk_format: malformed visit");

  // The order rule of ob_hzd compares only the bucket bits below OB_BUCKET_W.
  a_chk_bucket_range :
  assert property (@(posedge clk) disable iff (idle)
      chk_valid |-> chk_op[`OB_OP_BUCKET] >> `OB_BUCKET_W == '0)
  else $error("ob_hzd_chk a_chk_bucket_range: C2 bucket field beyond OB_BUCKET_W");

  // CHECK-STAGE HANDSHAKE
  // The wait field counts the cycles of the hold.
  logic [`OB_OP_W-1:0] wait_bits;
  always_comb begin
    wait_bits = '0;
    wait_bits[`OB_OP_WAIT] = '1;
  end

  a_chk_hold :
  assert property (@(posedge clk) disable iff (idle)
      chk_valid && !chk_ready |=> chk_valid && $stable(
      chk_op & ~wait_bits
  ))
  else $error("ob_hzd_chk a_chk_hold: chk_op dropped or changed while stalled");

  // QUEUE ORDER
  // Every accepted operation is presented once. It may pass older operations
  // of other instruments, but never one of its own instrument, one on its
  // bucket or an older epoch marker. Two messages of no instrument with one
  // field keep their order too.
  logic [`OB_OP_W-1:0] pending[$];
  int pending_count;
  int match_index;
  bit match_conflict;

  function automatic bit owned(logic [`OB_OP_W-1:0] op);
    if (!op[`OB_OP_IS_MSG]) return 1'b1;
    return op[`OB_OP_TYPE] != `OB_T_EPOCH && op[`OB_OP_INST] < `OB_INST;
  endfunction

  function automatic bit conflict(logic [`OB_OP_W-1:0] older, logic [`OB_OP_W-1:0] younger);
    return (older[`OB_OP_INST] == younger[`OB_OP_INST] && owned(older) == owned(younger)) ||
        (older[`OB_OP_USE_OTAB] && younger[`OB_OP_USE_OTAB] &&
         older[`OB_OP_BUCKET] == younger[`OB_OP_BUCKET]) ||
        (older[`OB_OP_IS_MSG] && younger[`OB_OP_IS_MSG] &&
         older[`OB_OP_TYPE] == `OB_T_EPOCH && younger[`OB_OP_TYPE] == `OB_T_EPOCH);
  endfunction

  always_comb begin
    pending_count = pending.size();
    match_index = -1;
    match_conflict = 0;
    for (int i = 0; i < pending.size(); i++) begin
      if (match_index < 0 && pending[i] == iss_op) match_index = i;
    end
    for (int i = 0; i < pending.size(); i++) begin
      if (i < match_index && conflict(pending[i], iss_op)) match_conflict = 1;
    end
  end

  // REPLAY ORDER
  // Parked operations are held apart. Each one is presented exactly once, in
  // the order it was parked, only after the replays were released, and once
  // they are released no other operation of its instrument goes while any
  // is left. Older ones still queued go before the copy.
  logic [`OB_OP_W-1:0] parked[$];
  logic release_last;
  wire iss_replay = iss_queued && parked.size() != 0 && iss_op == parked[0] && release_last;
  wire iss_from_queue = iss_queued && !iss_replay;
  // The queue lets go of a replay when it is chosen, a cycle before the bus
  // shows it.
  wire [31:0] parked_left = parked.size() - (iss_replay ? 1 : 0);

  always_ff @(posedge clk) begin
    release_last <= !book_rst && park_release;
    if (book_rst) begin
      pending.delete();
      parked.delete();
    end else begin
      if (iss_from_queue && match_index >= 0) begin
        pending.delete(match_index);
      end
      if (iss_replay) begin
        void'(parked.pop_front());
      end
      if (chk_take) begin
        pending.push_back(chk_op);
      end
      if (park_take) begin
        parked.push_back(chk_op);
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (idle)
      iss_from_queue |-> match_index >= 0 && !match_conflict)
  else $error("ob_hzd_chk a_order: presented operation passed an older one it must follow");

  a_replay_in_order :
  assert property (@(posedge clk) disable iff (idle)
      iss_owner && !iss_copy && !(iss_msg && iss_op[`OB_OP_TYPE] == `OB_T_EPOCH) &&
      release_last && parked.size() != 0 && iss_inst == parked[0][`OB_OP_INST] |-> iss_replay)
  else $error("ob_hzd_chk a_replay_in_order: instrument %0d issued ahead of its parked operations",
              iss_inst);

  a_replay_one_instrument :
  assert property (@(posedge clk) disable iff (idle)
      park_take && parked.size() != 0 |-> chk_op[`OB_OP_INST] == parked[0][`OB_OP_INST])
  else $error("ob_hzd_chk a_replay_one_instrument: two instruments parked at once");

  a_replay_bound :
  assert property (@(posedge clk) disable iff (idle) parked.size() <= `OB_REPLAY)
  else $error("ob_hzd_chk a_replay_bound: %0d operations parked", parked.size());

  // C2 parks while the queue has room, and the drain hold keeps it from
  // parking from the copy write to the marked point.
  a_replay_ready :
  assert property (@(posedge clk) disable iff (idle)
      chk_park |-> chk_ready == (parked_left < `OB_REPLAY && !park_hold))
  else $error("ob_hzd_chk a_replay_ready: parked operation refused or taken wrongly");

  a_hold_released :
  assert property (@(posedge clk) disable iff (idle) park_hold |-> park_release)
  else $error("ob_hzd_chk a_hold_released: drain hold before the replays were released");

  a_replay_idle :
  assert property (@(posedge clk) disable iff (idle)
      replay_idle == (parked_left == 0 && !park_take))
  else $error("ob_hzd_chk a_replay_idle: replay_idle disagrees with the parked operations");

  a_park_stall :
  assert property (@(posedge clk) disable iff (idle)
      park_stall == (chk_valid && chk_park && !chk_ready))
  else $error("ob_hzd_chk a_park_stall: stall flag disagrees with the handshake");

  // Nothing stays parked once the replays are withdrawn at the marked point.
  a_replay_drained :
  assert property (@(posedge clk) disable iff (idle) $fell(park_release) |-> parked.size() == 0)
  else $error("ob_hzd_chk a_replay_drained: %0d parked operations left at the marked point",
              parked.size());

  c_replay :
  cover property (@(posedge clk) disable iff (idle) iss_replay);
  c_replay_full :
  cover property (@(posedge clk) disable iff (idle) park_stall);

  a_pending_bound :
  assert property (@(posedge clk) disable iff (idle) pending_count <= PendingMax)
  else $error("ob_hzd_chk a_pending_bound: %0d operations held", pending_count);

  // The last entry is kept for an engine message.
  wire chk_engine = chk_op[`OB_OP_IS_MSG] && chk_op[`OB_OP_PATH] != `OB_PATH_COLD;

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (idle)
      !chk_park && (pending_count < QueueDepth - 1 || (chk_engine && pending_count < QueueDepth))
      |-> chk_ready)
  else $error("ob_hzd_chk a_ready_not_full: chk_ready low with room in the queue");

  // COPY HANDSHAKE
  logic copy_grant_last;
  logic [`OB_OP_W-1:0] copy_grant_op;

  always_ff @(posedge clk) begin
    copy_grant_last <= !book_rst && copy_req_ready;
    copy_grant_op   <= copy_req_op;
  end

  a_copy_ready_valid :
  assert property (@(posedge clk) disable iff (idle) copy_req_ready |-> copy_req_valid)
  else $error("ob_hzd_chk a_copy_ready_valid: copy ready without a request");

  a_copy_issue :
  assert property (@(posedge clk) disable iff (idle)
      copy_grant_last |-> iss_copy && iss_op == copy_grant_op)
  else $error("ob_hzd_chk a_copy_issue: granted copy not presented");

  a_copy_grant_only :
  assert property (@(posedge clk) disable iff (idle) iss_copy |-> copy_grant_last)
  else $error("ob_hzd_chk a_copy_grant_only: copy presented without a grant");

  // A copy goes only once no operation of its instrument is waiting here or
  // in flight to F+7, and its instrument issues nothing until it is done.
  localparam int CopyWindow = TrackStages;
  logic [CopyWindow:1] hist_owner;
  logic [CopyWindow:1] hist_owned;
  logic [CopyWindow:1] hist_copy;
  logic [15:0] hist_inst[1:CopyWindow];

  always_ff @(posedge clk) begin
    if (book_rst) begin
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

  logic copy_in_flight;
  logic after_copy;
  logic copy_queued;
  always_comb begin
    copy_in_flight = 1'b0;
    after_copy = 1'b0;
    copy_queued = 1'b0;
    for (int k = 1; k <= CopyWindow; k++) begin
      if (hist_owned[k] && hist_inst[k] == iss_inst) copy_in_flight = 1'b1;
      if (hist_owner[k] && hist_copy[k] && hist_inst[k] == iss_inst) after_copy = 1'b1;
    end
    foreach (pending[i]) begin
      if (owned(pending[i]) && pending[i][`OB_OP_INST] == iss_inst) copy_queued = 1'b1;
    end
  end

  a_copy_drained :
  assert property (@(posedge clk) disable iff (idle) iss_copy |-> !copy_in_flight && !copy_queued)
  else $error("ob_hzd_chk a_copy_drained: copy of %0d issued with its instrument busy", iss_inst);

  a_copy_first :
  assert property (@(posedge clk) disable iff (idle) iss_owned |-> !after_copy)
  else $error("ob_hzd_chk a_copy_first: instrument %0d issued behind its own copy", iss_inst);

  c_copy :
  cover property (@(posedge clk) disable iff (idle) iss_copy);

  // CREDITS
  int credit_depth;
  int credit_bbo;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      credit_depth <= `OB_OUTQ;
      credit_bbo   <= `OB_OUTQ;
    end else begin
      credit_depth <= credit_depth - int'(iss_credit) + int'(credit_depth_ret);
      credit_bbo   <= credit_bbo - int'(iss_credit) + int'(credit_bbo_ret);
    end
  end

  a_credit_range :
  assert property (@(posedge clk) disable iff (idle)
      credit_depth >= 0 && credit_depth <= `OB_OUTQ && credit_bbo >= 0 && credit_bbo <= `OB_OUTQ)
  else $error("ob_hzd_chk a_credit_range: credits %0d and %0d", credit_depth, credit_bbo);

  a_credit_issue :
  assert property (@(posedge clk) disable iff (idle) iss_credit |-> credit_depth > 0 && credit_bbo > 0)
  else $error("ob_hzd_chk a_credit_issue: message or fill issued without credit");

  // During the hold the replays leave two cycles apart while output credits
  // last, so the hold lasts two cycles per parked operation. A replay slips
  // only behind a message of another instrument, a fill or a walk visit,
  // which takes its frame or holds its read. The credits here count at the
  // bus, up to two operations behind the issue stage.
  wire other_msg = (iss_msg && !iss_replay) || iss_fill || iss_walk;
  int replay_gap;  // cycles since the last replay or message of another instrument

  always_ff @(posedge clk) begin
    if (book_rst || !park_hold) replay_gap <= -1;
    else if (iss_replay || (other_msg && replay_gap >= 0)) replay_gap <= 0;
    else if (replay_gap >= 0 && replay_gap < 7) replay_gap <= replay_gap + 1;
  end

  a_replay_pace :
  assert property (@(posedge clk) disable iff (idle)
      park_hold && parked.size() != 0 && credit_depth > 2 && credit_bbo > 2 |->
      replay_gap < 2 || iss_replay || other_msg)
  else $error("ob_hzd_chk a_replay_pace: replay slipped a frame during the drain hold");

  // ENGINE MESSAGE WAIT
  // A prompt engine message (one that has lost no cycle on its way to C2)
  // taken from C2 while the queue is empty is on the bus in one of
  // the next two cycles while output credits last. The exceptions are a
  // message offered in the cycle after a protected one, because only every
  // other cycle protects a message, and one that meets the guard of ob_hzd
  // lapsed (guard_spent) as it arrives or in the cycle after, once the
  // guard has held the copy or a replay back twice.
  wire engine_offer = chk_valid && !chk_park && chk_ready && chk_op[`OB_OP_IS_MSG] &&
      chk_op[`OB_OP_PATH] != `OB_PATH_COLD && chk_op[`OB_OP_WAIT] == '0;
  logic protect_last;
  wire protect_now = engine_offer && !protect_last;
  wire engine_take = chk_take && protect_now;

  always_ff @(posedge clk) protect_last <= !book_rst && protect_now;
  wire queue_empty = pending_count == ((iss_from_queue && match_index >= 0) ? 1 : 0);
  logic [2:1] fresh_valid;
  logic [`OB_OP_W-1:0] fresh_op[1:2];

  always_ff @(posedge clk) begin
    if (book_rst) begin
      fresh_valid <= '0;
    end else begin
      fresh_valid[1] <= engine_take && queue_empty && !guard_spent && credit_depth > 2 &&
          credit_bbo > 2;
      fresh_valid[2] <= fresh_valid[1] && !(iss_valid && iss_op == fresh_op[1]) && !guard_spent;
    end
    fresh_op[1] <= chk_op;
    fresh_op[2] <= fresh_op[1];
  end

  a_engine_wait :
  assert property (@(posedge clk) disable iff (idle)
      fresh_valid[2] |-> iss_valid && iss_op == fresh_op[2])
  else $error("ob_hzd_chk a_engine_wait: engine message of %0d waited more than one cycle",
              fresh_op[2][`OB_OP_INST]);

  c_engine_wait :
  cover property (@(posedge clk) disable iff (idle) fresh_valid[2]);

  // COLD GUARD
  // A prompt cold message near its limit takes a frame that the budget work
  // of a migration could use (cold_ahead) at most twice per migration,
  // counted from the rise of its copy request.
  localparam int ColdGuard = 2;
  logic copy_req_last;
  int cold_ahead_count;
  wire copy_req_rise = copy_req_valid && !copy_req_last;
  wire [31:0] cold_ahead_before = copy_req_rise ? 0 : cold_ahead_count;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      copy_req_last <= 1'b0;
      cold_ahead_count <= 0;
    end else begin
      copy_req_last <= copy_req_valid;
      cold_ahead_count <= cold_ahead_before + (cold_ahead ? 1 : 0);
    end
  end

  a_cold_guard :
  assert property (@(posedge clk) disable iff (idle) cold_ahead |-> cold_ahead_before < ColdGuard)
  else $error("ob_hzd_chk a_cold_guard: prompt cold message ahead of the budget work %0d times",
              cold_ahead_before + 1);

  c_cold_guard :
  cover property (@(posedge clk) disable iff (idle) cold_ahead && cold_ahead_before == ColdGuard - 1);

  // ENGINE LOOKUP
  // A protected engine message that reads early in its first frame was in
  // C1 in the cycle before, and a walk visit or fill taken then does not
  // read late into its lookup. The copy, replays and queued messages may,
  // at one cycle's cost. Without output credit no message can go, so spare
  // work may take the lookup then. The credit count here follows the issue
  // bus, a cycle behind that of ob_hzd, so the check keeps a credit of
  // margin.
  logic offer_waited;  // C2 held an operation that ob_hzd did not take
  logic next_kept;  // C1 held an engine message whose lookup was kept
  logic spare_taken;  // a walk visit or fill was granted in the last cycle
  always_ff @(posedge clk) begin
    offer_waited <= !book_rst && chk_valid && !chk_ready;
    next_kept <= !book_rst && chk_next_hot;
    spare_taken <= !book_rst && (walk_req_ready != 2'b00 || fill_req_ready) &&
        credit_depth > 1 && credit_bbo > 1;
  end

  wire frame_late = iss_valid && (iss_op[`OB_OP_USE_OTAB] ? iss_op[`OB_OP_BANK] != phase : late_last);
  wire early_offer = engine_offer && protect_now && chk_op[`OB_OP_USE_OTAB] &&
      chk_op[`OB_OP_BANK] != phase && !offer_waited;
  wire lookup_kept = early_offer && next_kept;

  a_engine_lookup :
  assert property (@(posedge clk) disable iff (idle) lookup_kept |-> !(frame_late && spare_taken))
  else $error("ob_hzd_chk a_engine_lookup: engine message of %0d lost its lookup to spare work",
              chk_op[`OB_OP_INST]);

  c_engine_lookup :
  cover property (@(posedge clk) disable iff (idle) lookup_kept && iss_valid && !iss_msg);

  // IN-FLIGHT COUNT
  logic [TrackStages-2:0] issue_history;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      issue_history <= '0;
    end else begin
      issue_history <= {issue_history[TrackStages-3:0], iss_valid};
    end
  end

  a_inflight :
  assert property (@(posedge clk) disable iff (idle) int'(inflight) == $countones(
      {issue_history, iss_valid}
  ))
  else $error("ob_hzd_chk a_inflight: inflight %0d", inflight);

  // WALK PROGRESS
  // Visits take only frames that no operation can use, so they have no
  // bound of their own. A visit still waits at most two cycles while
  // nothing is queued, offered, in C1, parked or granted, because one of
  // any two cycles in a row has a frame whose read it can take.
  int walk_idle;  // cycles in a row with a visit waiting and nothing else about

  wire nothing_else = pending.size() == 0 && !chk_valid && !chk_next_valid &&
      parked.size() == 0 && !copy_req_valid && !fill_req_valid;

  always_ff @(posedge clk) begin
    if (book_rst || walk_req_valid == 2'b00 || walk_req_ready != 2'b00 || !nothing_else) begin
      walk_idle <= 0;
    end else begin
      walk_idle <= walk_idle + 1;
    end
  end

  a_walk_idle :
  assert property (@(posedge clk) disable iff (idle) walk_idle <= 2)
  else $error("ob_hzd_chk a_walk_idle: visit waited %0d cycles with nothing else to issue",
              walk_idle);

endmodule

bind ob_hzd ob_hzd_chk u_hzd_chk (
    .clk             (clk),
    .book_rst        (book_rst),
    .chk_valid       (chk_valid),
    .chk_op          (chk_op),
    .chk_park        (chk_park),
    .chk_ready       (chk_ready),
    .walk_req_valid  (walk_req_valid),
    .walk_req_row0   (walk_req_row0),
    .walk_req_row1   (walk_req_row1),
    .walk_req_ready  (walk_req_ready),
    .copy_req_valid  (copy_req_valid),
    .copy_req_op     (copy_req_op),
    .copy_req_ready  (copy_req_ready),
    .park_release    (park_release),
    .park_hold       (park_hold),
    .replay_idle     (replay_idle),
    .park_stall      (park_stall),
    .credit_depth_ret(credit_depth_ret),
    .credit_bbo_ret  (credit_bbo_ret),
    .iss_valid       (iss_valid),
    .iss_op          (iss_op),
    .phase           (phase),
    .inflight        (inflight),
    .guard_spent     (copy_spent || drain_spent),
    .cold_ahead      (cold_first && budget_ok),
    .chk_next_hot    (chk_next_hot),
    .chk_next_valid  (chk_next_valid),
    .fill_req_valid  (fill_req_valid),
    .fill_req_ready  (fill_req_ready)
);
