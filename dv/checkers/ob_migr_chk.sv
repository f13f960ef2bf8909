// Migration rules: unique bindings, order of migrations, one switch each, marked point and bounds.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_migr_chk (
    input logic                              clk,
    input logic                              book_rst,
    input logic [           `OB_ENGINES-1:0] hot_valid,
    input logic [`OB_ENGINES*`OB_INST_W-1:0] hot_inst,
    input logic                              hot_apply,
    input logic [           `OB_ENGINES-1:0] bind_valid,
    input logic [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input logic                              bind_busy,
    input logic                              copy_req_valid,
    input logic [              `OB_OP_W-1:0] copy_req_op,
    input logic                              copy_req_ready,
    input logic                              park_valid,
    input logic [            `OB_INST_W-1:0] park_inst,
    input logic [                       3:0] park_path,
    input logic                              park_release,
    input logic                              park_hold,
    input logic                              replay_idle,
    input logic                              park_stall,
    input logic                              chk_wait_valid,
    input logic [            `OB_INST_W-1:0] chk_wait_inst,
    input logic                              iss_valid,
    input logic [              `OB_OP_W-1:0] iss_op,
    input logic                              credit_ok,
    input logic                              migr_busy,
    input logic [                      15:0] migr_inst,
    input logic                              migr_pending,
    input logic                              migr_done,
    input logic [                      15:0] migr_length,
    input logic [                      15:0] migr_stall,
    input logic                              s_msg_tvalid,
    input logic                              s_msg_tready,
    input logic [             `OB_MSG_W-1:0] s_msg_tdata,
    input logic                              fifo_rd_valid,
    input logic                              fifo_rd_ready
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // The length bound holds for the block under its rated input, and
  // ob_top_chk checks the stall bound where the input is seen. The ob_migr
  // unit bench parks faster than that on purpose and turns the length
  // bound off with +migr_unit_bench.
  bit bounds_on;
  initial bounds_on = !$test$plusargs("migr_unit_bench");

  localparam int Engines = `OB_ENGINES;
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int CopyWritten = 9;  // cycles from taking a copy to the end of its F+7 write
  localparam int StartLimit = 4;  // cycles from a settled mismatch to the next start
  localparam int StallLimit = 32;  // issue cycles one migration costs its instrument
  localparam int MigrLimit = 4096;  // cycles from the marker to the marked point
  localparam int ApplyLimit = 200;  // counted cycles from hot_apply to bind_busy low

  wire copy_fire = copy_req_valid && copy_req_ready;
  wire [3:0] copy_path = copy_req_op[`OB_OP_PATH];
  wire [3:0] copy_type = copy_req_op[`OB_OP_TYPE];
  wire [15:0] copy_inst = copy_req_op[`OB_OP_INST];
  wire copy_is_bind = copy_type == `OB_COPY_BIND;
  wire [`OB_ENGINE_W-1:0] copy_engine = copy_path[`OB_ENGINE_W-1:0] - 1'b1;

  // A migration is seen starting when its copy is first offered, one cycle
  // after ob_migr decided it, so the rules below read the hot list of that
  // cycle.
  logic copy_valid_q;
  logic [Engines-1:0] hot_valid_q;
  logic [Engines*InstW-1:0] hot_inst_q;
  always_ff @(posedge clk) begin
    copy_valid_q <= copy_req_valid && !checks_off;
    hot_valid_q  <= hot_valid;
    hot_inst_q   <= hot_inst;
  end
  wire start = copy_req_valid && !copy_valid_q;
  wire hot_same = (hot_valid == hot_valid_q) && (hot_inst == hot_inst_q);

  function automatic logic [InstW-1:0] inst_of(input logic [Engines*InstW-1:0] list, input int k);
    return list[k*InstW+:InstW];
  endfunction

  // UNIQUE BINDINGS
  logic inst_twice;
  always_comb begin
    inst_twice = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      for (int f = e + 1; f < Engines; f++) begin
        if (bind_valid[e] && bind_valid[f] && inst_of(bind_inst, e) == inst_of(bind_inst, f))
          inst_twice = 1'b1;
      end
    end
  end

  a_inst_once :
  assert property (@(posedge clk) disable iff (checks_off) !inst_twice)
  else $error("ob_migr_chk a_inst_once: one instrument bound to two engines");

  a_bind_free_engine :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_fire && copy_is_bind |-> !bind_valid[copy_engine])
  else
    $error("ob_migr_chk a_bind_free_engine: bind copy to engine %0d, which is bound", copy_engine);

  a_unbind_own_inst :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_fire && !copy_is_bind |->
      bind_valid[copy_engine] && inst_of(
      bind_inst, int'(copy_engine)
  ) == copy_inst[InstW-1:0])
  else
    $error(
        "ob_migr_chk a_unbind_own_inst: unbind copy of %0d from engine %0d", copy_inst, copy_engine
    );

  a_table_at_copy :
  assert property (@(posedge clk) disable iff (checks_off) !copy_fire |=> $stable(
      bind_valid
  ) && $stable(
      bind_inst
  ))
  else $error("ob_migr_chk a_table_at_copy: binding table changed without a copy");

  // COPY PORT
  a_copy_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_req_valid && !copy_req_ready |=> copy_req_valid && $stable(
      copy_req_op
  ))
  else $error("ob_migr_chk a_copy_hold: copy request dropped or changed before it issued");

  a_copy_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_req_valid |-> !copy_req_op[`OB_OP_IS_MSG] && copy_req_op[`OB_OP_KIND] == `OB_K_COPY &&
      (copy_type == `OB_COPY_BIND || copy_type == `OB_COPY_UNBIND) &&
      copy_req_op[`OB_OP_USE_ROW] && !copy_req_op[`OB_OP_USE_OTAB] &&
      copy_path >= 4'd1 && copy_path <= 4'(Engines) && copy_inst < `OB_INST)
  else $error("ob_migr_chk a_copy_fields: malformed copy operation");

  // PARKING AND THE SWITCH
  // A copy is presented only while its instrument parks, and parking names
  // the instrument and the path of the copy.
  a_copy_parks :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_req_valid |-> park_valid && !park_release && park_inst == copy_inst[InstW-1:0] &&
      park_path == (copy_is_bind ? copy_path : `OB_PATH_COLD))
  else $error("ob_migr_chk a_copy_parks: copy of %0d without its parking", copy_inst);

  // One switch per migration: the copy is taken once, and replays are
  // released only after it.
  a_switch_once :
  assert property (@(posedge clk) disable iff (checks_off) copy_fire |=> !copy_req_valid)
  else $error("ob_migr_chk a_switch_once: copy offered again after it was taken");

  a_release_after_copy :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      park_release
  ) |-> $past(
      copy_fire
  ))
  else $error("ob_migr_chk a_release_after_copy: replays released without a copy");

  a_park_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      park_valid && $past(park_valid) && !start |-> $stable(park_inst) && $stable(park_path))
  else $error("ob_migr_chk a_park_stable: parked instrument changed during a migration");

  a_busy_outputs :
  assert property (@(posedge clk) disable iff (checks_off)
      migr_busy == park_valid && (!migr_busy || migr_inst == 16'(park_inst)))
  else $error("ob_migr_chk a_busy_outputs: migr_busy or migr_inst differs from the parking");

  // MARKED POINT
  // It comes with the replay queue idle and the copy written, and parking
  // ends with it unless the next migration starts in the same cycle.
  int since_copy;
  always_ff @(posedge clk) begin
    if (checks_off) since_copy <= CopyWritten;
    else if (copy_fire) since_copy <= 0;
    else if (since_copy < CopyWritten) since_copy <= since_copy + 1;
  end

  a_mark_point :
  assert property (@(posedge clk) disable iff (checks_off)
      migr_done |-> park_release && replay_idle && since_copy >= CopyWritten - 1)
  else $error("ob_migr_chk a_mark_point: marked point %0d cycles after the copy", since_copy + 1);

  a_mark_ends :
  assert property (@(posedge clk) disable iff (checks_off)
      migr_done |=> !park_release && (!park_valid || copy_req_valid))
  else $error("ob_migr_chk a_mark_ends: parking went on past the marked point");

  // The drain hold runs from the copy write to the marked point.
  a_hold_window :
  assert property (@(posedge clk) disable iff (checks_off)
      park_hold == (park_release && since_copy >= CopyWritten - 1))
  else $error("ob_migr_chk a_hold_window: drain hold %0d cycles after the copy", since_copy + 1);

  a_release_to_mark :
  assert property (@(posedge clk) disable iff (checks_off)
      park_release && !migr_done |=> park_release)
  else $error("ob_migr_chk a_release_to_mark: replays withdrawn before the marked point");

  // ORDER OF MIGRATIONS
  // Each owed move keeps the cycle of the list change that made it owed. The
  // owed moves are those of the binding as it will be when the running
  // migration ends, so a move that a marker makes owed during that
  // migration counts from that marker.
  function automatic void compare(
      input logic [Engines-1:0] list_valid, input logic [Engines*InstW-1:0] list_inst,
      output logic is_mismatch, output int first_free);
    is_mismatch = 1'b0;
    first_free  = -1;
    for (int e = 0; e < Engines; e++) begin
      logic listed;
      listed = 1'b0;
      for (int k = 0; k < Engines; k++)
      if (list_valid[k] && inst_of(list_inst, k) == inst_of(bind_inst, e)) listed = 1'b1;
      if (bind_valid[e] && !listed) is_mismatch = 1'b1;
      if (!bind_valid[e] && first_free < 0) first_free = e;
    end
    for (int k = 0; k < Engines; k++) begin
      logic served;
      served = 1'b0;
      for (int e = 0; e < Engines; e++)
      if (bind_valid[e] && inst_of(list_inst, k) == inst_of(bind_inst, e)) served = 1'b1;
      if (list_valid[k] && !served) is_mismatch = 1'b1;
    end
  endfunction

  logic mismatch;  // against the hot list now
  logic mismatch_q;  // against the hot list of the cycle before
  int first_free;
  int unused_free;

  always_comb begin
    compare(hot_valid_q, hot_inst_q, mismatch_q, first_free);
    compare(hot_valid, hot_inst, mismatch, unused_free);
  end

  longint unsigned now;
  longint unsigned last_change;
  initial now = 0;
  initial last_change = 0;
  always @(posedge clk) begin
    now <= now + 1;
    if (!hot_same || hot_apply) last_change <= now;
  end
  wire [63:0] change_now = (!hot_same || hot_apply) ? now : last_change;

  logic [Engines-1:0] target_valid;
  logic [InstW-1:0] target_inst[Engines];
  logic [Engines-1:0] unbind_owed;
  logic [Engines-1:0] unbind_owed_q;
  logic [InstW-1:0] unbind_inst_q[Engines];
  longint unsigned unbind_since[Engines];
  longint unsigned unbind_since_q[Engines];
  logic [Engines-1:0] bind_owed;
  logic [Engines-1:0] bind_owed_q;
  logic [InstW-1:0] bind_inst_q[Engines];
  longint unsigned bind_since[Engines];
  longint unsigned bind_since_q[Engines];

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      target_valid[e] = bind_valid[e];
      target_inst[e]  = inst_of(bind_inst, e);
      if (park_valid && park_path == `OB_PATH_COLD && bind_valid[e] &&
          inst_of(bind_inst, e) == park_inst)
        target_valid[e] = 1'b0;
      if (park_valid && park_path != `OB_PATH_COLD && int'(park_path) - 1 == e) begin
        target_valid[e] = 1'b1;
        target_inst[e]  = park_inst;
      end
    end
    for (int e = 0; e < Engines; e++) begin
      logic listed;
      listed = 1'b0;
      for (int k = 0; k < Engines; k++)
      if (hot_valid[k] && inst_of(hot_inst, k) == target_inst[e]) listed = 1'b1;
      unbind_owed[e]  = target_valid[e] && !listed;
      unbind_since[e] = (unbind_owed_q[e] && unbind_inst_q[e] == target_inst[e]) ?
          unbind_since_q[e] : change_now;
    end
    for (int k = 0; k < Engines; k++) begin
      logic served;
      served = 1'b0;
      for (int e = 0; e < Engines; e++)
      if (target_valid[e] && target_inst[e] == inst_of(hot_inst, k)) served = 1'b1;
      bind_owed[k]  = hot_valid[k] && !served;
      bind_since[k] = change_now;
      for (int j = 0; j < Engines; j++)
      if (bind_owed_q[j] && bind_inst_q[j] == inst_of(hot_inst, k)) bind_since[k] = bind_since_q[j];
    end
  end

  always_ff @(posedge clk) begin
    unbind_owed_q <= checks_off ? '0 : unbind_owed;
    bind_owed_q   <= checks_off ? '0 : bind_owed;
    for (int e = 0; e < Engines; e++) begin
      unbind_inst_q[e]  <= target_inst[e];
      unbind_since_q[e] <= unbind_since[e];
      bind_inst_q[e]    <= inst_of(hot_inst, e);
      bind_since_q[e]   <= bind_since[e];
    end
  end

  // At a start the owed moves are those of the cycle before, in which
  // ob_migr decided. The older move goes first. Among moves of one change,
  // unbinds go first, lowest engine first, then the lowest instrument binds
  // to the lowest free engine. A bind with no free engine lets the oldest
  // unbind go first.
  int oldest_unbind;
  int oldest_bind;
  logic expect_bind;
  always_comb begin
    oldest_unbind = -1;
    oldest_bind   = -1;
    for (int e = 0; e < Engines; e++)
    if (unbind_owed_q[e] && (oldest_unbind < 0 || unbind_since_q[e] < unbind_since_q[oldest_unbind]))
      oldest_unbind = e;
    for (int k = 0; k < Engines; k++)
    if (bind_owed_q[k] && (oldest_bind < 0 || bind_since_q[k] < bind_since_q[oldest_bind] ||
        (bind_since_q[k] == bind_since_q[oldest_bind] && bind_inst_q[k] < bind_inst_q[oldest_bind])))
      oldest_bind = k;
    expect_bind = oldest_bind >= 0 && first_free >= 0 &&
        (oldest_unbind < 0 || bind_since_q[oldest_bind] < unbind_since_q[oldest_unbind]);
  end

  a_start_order :
  assert property (@(posedge clk) disable iff (checks_off)
      start |-> expect_bind ?
      (copy_is_bind && copy_inst[InstW-1:0] == bind_inst_q[oldest_bind] &&
       int'(copy_engine) == first_free) :
      (!copy_is_bind && oldest_unbind >= 0 && int'(copy_engine) == oldest_unbind))
  else
    $error(
        "ob_migr_chk a_start_order: migration of %0d on engine %0d out of order",
        copy_inst,
        copy_engine
    );

  // A migration never starts in a cycle in which C2 holds an operation of its
  // instrument. The start is seen one cycle after it was decided.
  logic chk_wait_q;
  logic [InstW-1:0] chk_wait_inst_q;
  always_ff @(posedge clk) begin
    chk_wait_q <= chk_wait_valid;
    chk_wait_inst_q <= chk_wait_inst;
  end

  a_start_not_held :
  assert property (@(posedge clk) disable iff (checks_off)
      start |-> !(chk_wait_q && (chk_wait_inst_q == copy_inst[InstW-1:0])))
  else $error("ob_migr_chk a_start_not_held: migration of %0d started with it held in C2",
              copy_inst);

  // PROGRESS
  // A cycle in which C2 holds an operation may hold the start back.
  int settled_wait;
  always_ff @(posedge clk) begin
    if (checks_off || park_valid || !mismatch || !hot_same || chk_wait_valid) settled_wait <= 0;
    else settled_wait <= settled_wait + 1;
  end

  a_start_progress :
  assert property (@(posedge clk) disable iff (checks_off) settled_wait <= StartLimit)
  else $error("ob_migr_chk a_start_progress: binding differs and no migration starts");

  a_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      (park_valid || mismatch) |-> migr_pending)
  else $error("ob_migr_chk a_pending: MIGR_STATUS.BUSY low with a migration owed");

  // FIGURES
  // The budget of a migration is the cycles from its start to the first
  // message of its instrument on the new path, or to the marked point, in
  // which the instrument held output credit, did not issue and had not
  // issued in the cycle before. The check-stage hold is only watched, because
  // a backlog at the marker lengthens it without costing the instrument a
  // slot.
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_TYPE] != `OB_T_EPOCH);
  logic open_q;
  logic iss_msg_q;
  logic [15:0] iss_inst_q;
  int lost_count;
  int hold_count;

  // The start is seen a cycle late, when park_inst already names the new
  // instrument, so the issue of the cycle before is kept by instrument.
  wire moving_issue = iss_msg && iss_inst == 16'(park_inst);
  wire moved_before = iss_msg_q && iss_inst_q == 16'(park_inst);
  wire lost_now = (start || open_q) && !moving_issue && !moved_before && credit_ok;

  always_ff @(posedge clk) begin
    iss_msg_q  <= iss_msg;
    iss_inst_q <= iss_inst;
    if (checks_off) begin
      open_q <= 1'b0;
      lost_count <= 0;
      hold_count <= 0;
    end else if (start) begin
      open_q <= 1'b1;
      lost_count <= lost_now ? 1 : 0;
      hold_count <= park_stall ? 1 : 0;
    end else begin
      if (migr_done || (park_release && moving_issue)) open_q <= 1'b0;
      if (lost_now) lost_count <= lost_count + 1;
      if (park_stall) hold_count <= hold_count + 1;
    end
  end
  int lost_total;
  assign lost_total = lost_count + ((lost_now && !start) ? 1 : 0);

  a_stall_figure :
  assert property (@(posedge clk) disable iff (checks_off)
      migr_done |-> int'(migr_stall) == lost_total)
  else
    $error("ob_migr_chk a_stall_figure: %0d cycles lost reported as %0d", lost_total, migr_stall);

  a_migr_bound :
  assert property (@(posedge clk) disable iff (checks_off || !bounds_on)
      migr_done |-> int'(migr_length) <= MigrLimit)
  else $error("ob_migr_chk a_migr_bound: migration of %0d cycles from its marker", migr_length);

  // APPLY
  a_apply_busy :
  assert property (@(posedge clk) disable iff (checks_off) hot_apply |-> bind_busy)
  else $error("ob_migr_chk a_apply_busy: bind_busy low in the cycle of hot_apply");

  a_match_at_end :
  assert property (@(posedge clk) disable iff (checks_off)
      $fell(bind_busy) |-> !mismatch_q && !park_valid)
  else $error("ob_migr_chk a_match_at_end: binding differs from the hot list when busy fell");

  // The bound counts every cycle of bind_busy but those without output credit
  // in which a message of a moving instrument (owed a move or parked since
  // the APPLY) is past the input FIFO and has not issued. The FIFO head does
  // not move while bind_busy is high, so those messages left it before the
  // APPLY. Messages leave the FIFO in the order s_msg took them.
  wire [15:0] msg_inst = s_msg_tdata[`OB_MSG_INST];
  wire msg_take = s_msg_tvalid && s_msg_tready;
  wire msg_owned = s_msg_tdata[`OB_MSG_TYPE] != `OB_T_EPOCH && 32'(msg_inst) < Insts;
  wire fifo_pop = fifo_rd_valid && fifo_rd_ready;
  wire iss_owned = iss_msg && 32'(iss_inst) < Insts;
  wire [InstW-1:0] iss_index = iss_inst[InstW-1:0];

  int stream_q[$];  // instrument of every message taken and still in the FIFO, -1 for none
  int unsigned past_fifo[Insts];  // left the FIFO, not issued
  logic [Insts-1:0] moving_seen;  // owed or parked since the last APPLY

  int pop_inst;
  always_comb pop_inst = (fifo_pop && stream_q.size() != 0) ? stream_q[0] : -1;

  logic apply_wait;
  always_comb begin
    apply_wait = 1'b0;
    if (bind_busy && !credit_ok) begin
      for (int e = 0; e < Engines; e++) begin
        if (unbind_owed[e] && past_fifo[target_inst[e]] != 0) apply_wait = 1'b1;
        if (bind_owed[e] && past_fifo[inst_of(hot_inst, e)] != 0) apply_wait = 1'b1;
      end
      if (park_valid && past_fifo[park_inst] != 0) apply_wait = 1'b1;
      if (!hot_apply) begin
        for (int i = 0; i < Insts; i++) if (moving_seen[i] && past_fifo[i] != 0) apply_wait = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (checks_off) begin
      stream_q.delete();
      for (int i = 0; i < Insts; i++) past_fifo[i] <= 0;
      moving_seen <= '0;
    end else begin
      if (fifo_pop && stream_q.size() != 0) void'(stream_q.pop_front());
      if (msg_take) stream_q.push_back(msg_owned ? int'(msg_inst) : -1);
      if (pop_inst >= 0 && !(iss_owned && int'(iss_index) == pop_inst))
        past_fifo[pop_inst] <= past_fifo[pop_inst] + 1;
      if (iss_owned && past_fifo[iss_index] != 0 && int'(iss_index) != pop_inst)
        past_fifo[iss_index] <= past_fifo[iss_index] - 1;
      if (hot_apply) moving_seen <= '0;
      for (int e = 0; e < Engines; e++) begin
        if (unbind_owed[e]) moving_seen[target_inst[e]] <= 1'b1;
        if (bind_owed[e]) moving_seen[inst_of(hot_inst, e)] <= 1'b1;
      end
      if (park_valid) moving_seen[park_inst] <= 1'b1;
    end
  end

  int busy_cycles;
  always_ff @(posedge clk) begin
    if (checks_off) busy_cycles <= 0;
    else if (!bind_busy) busy_cycles <= 0;
    else if (!apply_wait) busy_cycles <= busy_cycles + 1;
  end

  a_apply_bound :
  assert property (@(posedge clk) disable iff (checks_off) busy_cycles <= ApplyLimit)
  else
    $error(
        "ob_migr_chk a_apply_bound: bind_busy high for more than %0d cycles outside the credit waits",
        ApplyLimit
    );

  p_migr_unbind :
  cover property (@(posedge clk) disable iff (checks_off) copy_fire && !copy_is_bind);
  p_migr_bind :
  cover property (@(posedge clk) disable iff (checks_off) copy_fire && copy_is_bind);
  c_copy_wait :
  cover property (@(posedge clk) disable iff (checks_off) copy_req_valid && !copy_req_ready);
  c_chained :
  cover property (@(posedge clk) disable iff (checks_off) $past(migr_done) && start);
  c_stall :
  cover property (@(posedge clk) disable iff (checks_off) park_stall);
  c_hold_stall :
  cover property (@(posedge clk) disable iff (checks_off) park_stall && park_hold);
  c_hold_over_budget :
  cover property (@(posedge clk) disable iff (checks_off) migr_done && hold_count > StallLimit);
  c_start_waits :
  cover property (@(posedge clk) disable iff (checks_off)
      migr_done && mismatch && chk_wait_valid && (chk_wait_inst == park_inst));

endmodule
