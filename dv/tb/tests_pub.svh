// PUBLISHER AND READ-PORT HELPERS
bit pub_feed = 0;
int pub_hot[$];
int pub_cold[$];
int pub_hot_at = 0;
int pub_cold_at = 0;
bit pub_turn = 0;  // the next slot is a hot one when clear
longint pub_sent = 0;
longint pub_id = 64'hB000_0000;
bit [63:0] pub_live[int][$];
bit [31:0] pub_oprice[bit [79:0]];
bit [31:0] pub_oqty[bit [79:0]];
bit pub_oside[bit [79:0]];
bit [63:0] pub_dels[int][$];  // deletes of deep orders waiting for a slot of their instrument
bit pub_deleted[bit [79:0]];
int pub_level0_pct = 50;

// Deep orders of the refill sides, as ID ranges per instrument
longint pub_deep_lo[int];
longint pub_deep_hi[int];

// Read-port answers and m_bbo records of the watched instruments
typedef struct {
  longint cyc;
  brec_t  ans;
} pub_answer_t;
bit pub_watch[int];
bit pub_watch_on = 0;
pub_answer_t pub_answers[int][$];
brec_t pub_records[int][$];
longint pub_rec_cyc[int][$];
longint pub_b2b = 0;  // watched records taken the cycle after another m_bbo record
int pub_poll_inst = -1;

// Answers during the init walk after a book reset
bit pub_init_watch = 0;
int pub_priced[$];
longint pub_init_answers = 0;
longint pub_init_stale = 0;
longint pub_init_empty = 0;
longint pub_init_priced = 0;

// Price near the top of a side, level 0 for pub_level0_pct of the draws
function automatic bit [31:0] pub_near(int inst, bit side);
  longint tick = longint'(model.active[inst].tick);
  longint mid = longint'(stim.mid_price(inst));
  int k = (($urandom() % 100) < pub_level0_pct) ? 0 : int'(1 + $urandom() % 5);
  return side ? 32'(mid + tick * (1 + k)) : 32'(mid - tick * k);
endfunction

// One valid order message of inst on orders of its own, or a waiting delete of a deep order
function automatic void pub_op(int inst);
  int live = pub_live.exists(inst) ? pub_live[inst].size() : 0;
  int r = int'($urandom() % 100);
  if (pub_dels.exists(inst) && pub_dels[inst].size() > 0) begin
    send_msg(`OB_T_DELETE, inst, 0, pub_dels[inst].pop_front(), 0, 0);
    return;
  end
  if (live == 0 || (live < 10 && r < 50) || (live < 24 && r < 35)) begin
    bit [63:0] id = 64'(pub_id++);
    bit side = 1'($urandom());
    bit [79:0] key = {16'(inst), id};
    pub_oprice[key] = pub_near(inst, side);
    pub_oqty[key] = 32'(1 + $urandom() % 100);
    pub_oside[key] = side;
    pub_live[inst].push_back(id);
    send_add(inst, side, id, pub_oprice[key], pub_oqty[key]);
  end else begin
    int at = int'($urandom() % live);
    bit [63:0] id = pub_live[inst][at];
    bit [79:0] key = {16'(inst), id};
    bit gone = 0;
    case ($urandom() % 10)
      0, 1, 2: begin
        pub_oprice[key] = pub_near(inst, pub_oside[key]);
        pub_oqty[key] = 32'(1 + $urandom() % 100);
        send_msg(`OB_T_MODIFY, inst, 0, id, pub_oprice[key], pub_oqty[key]);
      end
      3, 4, 5, 6: begin
        bit [31:0] q = 32'(1 + $urandom() % pub_oqty[key]);
        send_msg(($urandom() % 2) ? `OB_T_EXECUTE : `OB_T_CANCEL, inst, 0, id, 0, q);
        pub_oqty[key] -= q;
        gone = (pub_oqty[key] == 0);
      end
      default: begin
        send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
        gone = 1;
      end
    endcase
    if (gone) begin
      pub_live[inst][at] = pub_live[inst][live-1];
      void'(pub_live[inst].pop_back());
      pub_oprice.delete(key);
      pub_oqty.delete(key);
      pub_oside.delete(key);
    end
  end
endfunction

// Keeps the feed topped up with hot and cold messages in alternate slots. A cold slot goes to
// a cold instrument with deletes waiting, if there is one.
task automatic pub_feeder();
  forever begin
    @(posedge clk);
    while (pub_feed && stim.inj_data.size() < 48) begin
      int inst = -1;
      if (!pub_turn) begin
        inst = pub_hot[pub_hot_at % pub_hot.size()];
        pub_hot_at++;
      end else begin
        foreach (pub_cold[k])
        if (inst < 0 && pub_dels.exists(pub_cold[k]) && pub_dels[pub_cold[k]].size() > 0)
          inst = pub_cold[k];
        if (inst < 0) begin
          inst = pub_cold[pub_cold_at % pub_cold.size()];
          pub_cold_at++;
        end
      end
      pub_op(inst);
      pub_turn = !pub_turn;
      pub_sent++;
    end
  end
endtask

// Deep levels of one side, with their order IDs remembered so that only they are deleted
function automatic void pub_deep(int inst, int side, int levels);
  if (!pub_deep_lo.exists(inst)) pub_deep_lo[inst] = longint'(rescan_id);
  deep_side(inst, side, levels);
  pub_deep_hi[inst] = longint'(rescan_id);
endfunction

// Queues deletes of deep kept levels of a side, best first and clear of the prices that the
// random orders use, until keep levels would be left. Returns the levels queued.
function automatic int pub_cut(int inst, int side, int keep);
  ob_book_side s = model.book[inst][side];
  longint tick = longint'(model.active[inst].tick);
  longint mid = longint'(stim.mid_price(inst));
  int n = s.lv.size() - keep;
  int cut = 0;
  if (s.bcnt == 0 || n <= 0) return 0;
  for (int k = 0; k < s.lv.size() && cut < n; k++) begin
    bit [31:0] p = s.lv[k].price;
    bit any = 0;
    if (side ? (longint'(p) < mid + 9 * tick) : (longint'(p) > mid - 8 * tick)) continue;
    foreach (model.pool[inst][j]) begin
      bit [63:0] id = model.pool[inst][j];
      bit [79:0] key = model.okey(16'(inst), id);
      order_t o = model.orders[key];
      if (longint'(id) < pub_deep_lo[inst] || longint'(id) >= pub_deep_hi[inst]) continue;
      if (o.side != side || o.price != p || pub_deleted.exists(key)) continue;
      pub_deleted[key] = 1;
      pub_dels[inst].push_back(id);
      any = 1;
    end
    if (any) cut++;
  end
  return cut;
endfunction

// Runs the feed for n more messages. A deep side loses levels whenever no refill is open or
// waiting, taking the sides in turn, so refills stay open. Returns the status polls that
// found a scan open.
int pub_sides[$];  // 2 * inst + side
int pub_side_turn = 0;
longint pub_next_cut = 0;
task automatic pub_run(longint n, output int busy_polls, output int polls);
  longint target = pub_sent + n;
  int guard = 0;
  bit [31:0] v;
  busy_polls = 0;
  polls = 0;
  while (pub_sent < target) begin
    wait_cycles(64);
    csr_read(`OB_A_RESCAN_STATUS, v);
    polls++;
    if (v[0]) busy_polls++;
    if (!v[0] && v[27:16] == 0 && pub_sides.size() > 0 && cyc >= pub_next_cut) begin
      bit idle = 1;
      foreach (pub_dels[i]) if (pub_dels[i].size() > 0) idle = 0;
      if (idle) begin
        int code = pub_sides[pub_side_turn % pub_sides.size()];
        void'(pub_cut(code / 2, code % 2, 28));
        pub_side_turn++;
        pub_next_cut = cyc + 2000;
      end
    end
    if (++guard > 1000000) begin
      error("feed of the interleave never advanced");
      return;
    end
  end
endtask

// Waits until FIFO_LEVEL reads 0, pausing the feed after limit cycles at the rated rate.
// Returns the cycles waited and whether the feed had to pause.
task automatic pub_fifo_empty(int limit, output longint waited, output bit paused,
                              output int first, output int at_pause);
  int now;
  int high;
  longint start = cyc;
  paused = 0;
  first = -1;
  at_pause = -1;
  do begin
    wait_cycles(32);
    fifo_level(now, high);
    if (first < 0) first = now;
    if (now != 0 && !paused && cyc - start > limit) begin
      paused = 1;
      at_pause = now;
      drv_pause = 1;
    end
    if (cyc - start > 200000) begin
      error($sformatf("FIFO_LEVEL still %0d after %0d cycles", now, cyc - start));
      break;
    end
  end while (now != 0);
  drv_pause = 0;
  waited = cyc - start;
endtask

// Answers of the watched instruments two cycles after their requests, and their m_bbo records
task automatic pub_watcher();
  bit req_v[4];
  bit [15:0] req_inst[4];
  longint n = 0;
  bit taken_last = 0;
  forever begin
    @(posedge clk);
    if (pub_watch_on && rst_n) begin
      int slot = int'((n + 2) % 4);
      if (req_v[slot] && m_bbo_rd_valid && pub_watch.exists(int'(req_inst[slot])))
        pub_answers[int'(req_inst[slot])].push_back('{cyc: cyc - 2, ans: m_bbo_rd_data});
      if (m_bbo_tvalid && m_bbo_tready) begin
        int inst = int'(m_bbo_tdata[`OB_BREC_INST]);
        if (pub_watch.exists(inst)) begin
          pub_records[inst].push_back(m_bbo_tdata);
          pub_rec_cyc[inst].push_back(cyc);
          if (taken_last) pub_b2b++;
        end
      end
    end
    taken_last = m_bbo_tvalid && m_bbo_tready && rst_n;
    req_v[n%4] = s_bbo_rd_valid && rst_n;
    req_inst[n%4] = s_bbo_rd_instrument;
    n++;
  end
endtask

// Every request polls pub_poll_inst while it is set
task automatic pub_poller();
  forever begin
    @(posedge clk);
    if (pub_poll_inst >= 0 && rd_sweep.size() < 32)
      for (int k = 0; k < 64; k++) rd_sweep.push_back(pub_poll_inst);
  end
endtask

// The answers of one instrument must walk forward through its m_bbo records: the answer is
// the last record queued before the request, which never moves back. The stale bit is left
// out, because the live state is ORed into it. Returns the answers that differ from the one
// before.
function automatic int pub_walk(int inst);
  brec_t nostale = ~(brec_t'(1) << `OB_BREC_STALE);
  brec_t recs[$];
  brec_t first = '0;
  int at = 0;
  int changes = 0;
  first[`OB_BREC_INST] = 16'(inst);
  recs.push_back(first);
  if (pub_records.exists(inst)) foreach (pub_records[inst][k]) recs.push_back(pub_records[inst][k]);
  if (!pub_answers.exists(inst)) return 0;
  foreach (pub_answers[inst][k]) begin
    brec_t a = pub_answers[inst][k].ans & nostale;
    int q = at;
    if (k > 0 && a != (pub_answers[inst][k-1].ans & nostale)) changes++;
    while (q < recs.size() && (recs[q] & nostale) != a) q++;
    if (q == recs.size()) begin
      error($sformatf(
            "read port inst %0d at %0d answered %s, which is no m_bbo record at or after the one answered before (%s)",
            inst, pub_answers[inst][k].cyc, brec_str(pub_answers[inst][k].ans),
            brec_str(recs[at])));
      return changes;
    end
    at = q;
  end
  return changes;
endfunction

// The rule for an answer during the init walk after a book reset, with r the first cycle after
// the reset whose request is answered: a request in cycle t for instrument i reads as the
// instrument with the stale bit and nothing else while t <= r + 1 + i, and as an instrument
// with no record since reset from r + 2 + i on, so that a pre-reset price never reads as live.
// Past the instrument count only the valid bits, prices and sizes are held to zero. Cycles are
// counted here, because this process and the clocked block of the testbench run on the same edge.
task automatic pub_init_checker();
  bit req_v[4];
  bit req_init[4];
  bit [15:0] req_inst[4];
  longint req_n[4];
  longint n = 0;
  longint first = -1;  // r of the present walk, -1 until it is seen
  bit held = 0;  // a request went unanswered, so the next answered one is r
  forever begin
    @(posedge clk);
    begin
      int slot = int'((n + 2) % 4);
      if (!pub_init_watch) begin
        first = -1;
        held  = 0;
      end else if (req_v[slot] && !m_bbo_rd_valid) begin
        first = -1;
        held  = 1;
      end else if (req_v[slot] && held) begin
        first = req_n[slot];
        held  = 0;
      end
      if (pub_init_watch && first >= 0 && req_init[slot] && req_v[slot] && m_bbo_rd_valid) begin
        int inst = int'(req_inst[slot]);
        longint t = req_n[slot] - first;
        brec_t a = m_bbo_rd_data;
        brec_t want = '0;
        bit no_price = !a[`OB_BREC_BID_V] && !a[`OB_BREC_ASK_V] && a[`OB_BREC_BID_PRICE] == 0 &&
            a[`OB_BREC_BID_QTY] == 0 && a[`OB_BREC_ASK_PRICE] == 0 && a[`OB_BREC_ASK_QTY] == 0;
        want[`OB_BREC_INST] = req_inst[slot];
        want[`OB_BREC_STALE] = (t <= 1 + inst);
        if (inst >= INSTS) begin
          if (!no_price)
            error($sformatf("read of inst %0d, %0d cycles into the init walk, answered %s", inst,
                            t, brec_str(a)));
        end else begin
          pub_init_answers++;
          if (listed(pub_priced, inst)) pub_init_priced++;
          if (want[`OB_BREC_STALE]) pub_init_stale++;
          else pub_init_empty++;
          if (a != want)
            error($sformatf(
                  "read of inst %0d, %0d cycles into the init walk, answered %s, expected %s",
                  inst, t, brec_str(a), brec_str(want)));
        end
      end
      req_v[n%4] = s_bbo_rd_valid && rst_n;
      req_init[n%4] = rst_n && !book_rst_held && !init_seen;
      req_inst[n%4] = s_bbo_rd_instrument;
      req_n[n%4] = n;
      n++;
    end
  end
endtask

// Bring-up of the listed instruments alone, with those of hot_list bound
task automatic pub_bringup(int insts[$]);
  wait_init();
  foreach (insts[k]) begin
    dir_t e = default_entry(insts[k]);
    e.hot = listed(hot_list, insts[k]);
    dir_commit(insts[k], e);
  end
  apply_dir();
  foreach (hot_list[k])
    if (model.engine_of(hot_list[k]) < 0)
      error($sformatf("model left hot instrument %0d unbound", hot_list[k]));
  stim.insts = insts;
  stim.disabled_insts.delete();
  for (int i = 8; i < 16; i++) stim.disabled_insts.push_back(i);
  open_intake();
endtask

// TESTS
// Hot and cold messages in alternate slots out of a FIFO backlog and at the rated rate, with
// refills open on a deep side of the engine's instrument and of a cold one, then random
// tready, then a bind and an unbind of a cold instrument with the outputs held
task automatic t_hot_cold_interleave();
  int hot = 0;
  int cold = 1;
  int busy;
  int polls;
  int busy_total = 0;
  int polls_total = 0;
  int now;
  int high;
  int moved;
  longint waited;
  bit paused;
  int level_first;
  int level_paused;
  longint fills_before;
  longint fills_measured = 0;
  longint marker;
  bit [31:0] done0;
  bit [31:0] aborted0;
  bit [31:0] done;
  bit [31:0] aborted;
  hot_list = '{hot};
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  pub_deep(hot, 0, 200);
  pub_deep(cold, 1, 200);
  wait_sent();
  drain();
  pub_sides = '{2 * hot, 2 * cold + 1};
  pub_hot = '{hot};
  pub_cold = '{cold, 7, 8};
  rescan_counts(done0, aborted0);
  fork
    pub_feeder();
  join_none
  measure_start();
  lat_on = 0;
  pub_feed = 1;

  // Outputs ready: a burst into the FIFO, then the rated rate with the FIFO empty
  for (int round = 0; round < 3; round++) begin
    drv_period = 1;
    pub_run(800, busy, polls);
    drv_period = 2;
    pub_fifo_empty(2000, waited, paused, level_first, level_paused);
    $display("NOTE hot_cold_interleave: round %0d, FIFO at %0d after the burst, %0d after 2,000 cycles at the rated rate, empty after %0d cycles%s",
             round, level_first, level_paused, waited, paused ? " with the feed paused" : "");
    csr_write(`OB_A_FIFO_LEVEL, 0);
    wait_cycles(64);
    fills_before = fills_seen;
    lat_on = 1;
    pub_run(15000, busy, polls);
    lat_on = 0;
    busy_total += busy;
    polls_total += polls;
    fills_measured += fills_seen - fills_before;
    fifo_level(now, high);
    $display("NOTE hot_cold_interleave: round %0d at the rated rate, FIFO high-water mark %0d, scan open in %0d of %0d polls",
             round, high, busy, polls);
  end

  // Random tready
  bp_depth_mode = 2;
  bp_bbo_mode = 2;
  drv_period = 1;
  pub_run(1000, busy, polls);
  drv_period = 2;
  pub_run(5000, busy, polls);
  bp_depth_mode = 0;
  bp_bbo_mode = 0;

  // Bind and unbind with the outputs held low around the marker
  migr_limits = 0;
  pub_cold = '{cold, 7, cold, 8};
  migr_start();
  for (int leg = 0; leg < 2; leg++) begin
    migr_request(cold, leg == 0);
    bp_depth_mode = 3;
    bp_bbo_mode = 3;
    marker = epoch_hs;
    migr_marker();
    for (int guard = 0; epoch_hs == marker && guard < 20000; guard++) @(posedge clk);
    if (epoch_hs == marker) error("the marker was never taken with the outputs held");
    wait_cycles(150);
    bp_depth_mode = 2;
    bp_bbo_mode = 2;
    wait_cycles(300);
    bp_depth_mode = 0;
    bp_bbo_mode = 0;
    migr_settle(1, 1, (leg == 0) ? "bind" : "unbind", moved);
    if ((model.engine_of(cold) >= 0) != (leg == 0))
      error($sformatf("model binding of inst %0d after the %s", cold, (leg == 0) ? "bind" : "unbind"));
    pub_run(2000, busy, polls);
  end
  migr_limits = 1;

  pub_feed = 0;
  drain();
  rescan_counts(done, aborted);
  $display("NOTE hot_cold_interleave: hot worst %0d cycles over %0d m_bbo records", lat_max[1],
           lat_n[1]);
  $display("NOTE hot_cold_interleave: cold worst %0d cycles over %0d m_bbo records", lat_max[0],
           lat_n[0]);
  $display("NOTE hot_cold_interleave: %0d FILL records in the measured windows, scan open in %0d of %0d polls there, RESCAN_COUNT %0d to %0d",
           fills_measured, busy_total, polls_total, done0, done);
  if (busy_total == 0) error("no scan was open while latency was measured");
  if (fills_measured == 0) error("no FILL record came while latency was measured");
  if (done == done0) error("no refill appended a level during the run");
  if (lat_n[0] < 500 || lat_n[1] < 500)
    error($sformatf("only %0d cold and %0d hot m_bbo records measured", lat_n[0], lat_n[1]));
  check_latency(1, 1);
endtask

// The read port polled every cycle on a hot and a cold instrument whose messages come in
// bursts, so that their records enter the output queue back to back
task automatic t_rd_poll_b2b();
  int hot = 3;
  int cold = 1;
  int targets[4] = '{hot, cold, hot, cold};
  int changes;
  hot_list = '{hot};
  bringup(8);
  rd_on = 0;
  pub_watch[hot] = 1;
  pub_watch[cold] = 1;
  pub_watch_on = 1;
  fork
    pub_watcher();
    pub_poller();
    pub_feeder();
  join_none
  pub_hot = '{hot};
  pub_cold = '{cold};
  pub_level0_pct = 70;
  drv_period = 1;
  burst_len = 200;
  burst_gap = 500;
  pub_feed = 1;
  for (int phase = 0; phase < 4; phase++) begin
    longint target = pub_sent + 4000;
    pub_poll_inst = targets[phase];
    if (phase >= 2) begin
      bp_depth_mode = 1;
      bp_bbo_mode = 2;
    end
    while (pub_sent < target) wait_cycles(16);
  end
  pub_feed = 0;
  drain();
  pub_poll_inst = -1;
  wait_cycles(8);
  pub_watch_on = 0;
  bp_depth_mode = 0;
  bp_bbo_mode = 0;
  foreach (pub_watch[inst]) begin
    if (!pub_answers.exists(inst)) pub_answers[inst] = {};
    if (!pub_records.exists(inst)) pub_records[inst] = {};
    changes = pub_walk(inst);
    $display("NOTE rd_poll_b2b: inst %0d, %0d answers, %0d m_bbo records, %0d answer changes",
             inst, pub_answers[inst].size(), pub_records[inst].size(), changes);
    if (pub_answers[inst].size() < 10000)
      error($sformatf("only %0d read answers of inst %0d", pub_answers[inst].size(), inst));
    if (changes < 200) error($sformatf("answers of inst %0d changed only %0d times", inst, changes));
  end
  $display("NOTE rd_poll_b2b: %0d records of the polled instruments taken the cycle after another m_bbo record",
           pub_b2b);
  if (pub_b2b < 200) error($sformatf("only %0d back-to-back m_bbo records", pub_b2b));
endtask

// Book resets under traffic with the read port polled through each init walk, mostly on
// instruments that had a price before the reset. Half of the traffic goes to the last
// instruments, which the walk passes last.
task automatic t_rd_reset_stale();
  int busy[$] = '{0, 1, 2, 3, INSTS - 8, INSTS - 7, INSTS - 6, INSTS - 5, INSTS - 4, INSTS - 3,
                  INSTS - 2, INSTS - 1};
  fork
    pub_init_checker();
  join_none
  hot_list = '{INSTS - 2};
  for (int round = 0; round < 2; round++) begin
    pub_bringup(busy);
    rd_on = 1;
    rd_pct = 100;
    drv_period = 1;
    drv_idle_pct = 20;
    bp_depth_mode = 2;
    bp_bbo_mode = 1;
    bp_pct = 50;
    drv_pause = 0;
    start_gen(100000);
    wait_taken(3000);
    pub_priced.delete();
    foreach (busy[k]) begin
      brec_t st = model.bbo_state(busy[k]);
      if (st[`OB_BREC_BID_V] || st[`OB_BREC_ASK_V]) pub_priced.push_back(busy[k]);
    end
    if (pub_priced.size() < 4)
      error($sformatf("only %0d instruments have a price before the book reset", pub_priced.size()));
    pause_feed();
    gen_left = 0;
    pub_init_watch = 1;
    book_reset({$urandom(), $urandom(), $urandom(), $urandom()});
    for (int k = 0; k < 12000; k++)
      rd_sweep.push_back((k % 5 == 4) ? busy[k%busy.size()] : pub_priced[k%pub_priced.size()]);
    wait_init();
    rd_sweep.delete();
    wait_cycles(8);
    pub_init_watch = 0;
    bp_depth_mode = 0;
    bp_bbo_mode = 0;
  end
  pub_bringup(busy);
  drv_pause = 0;
  start_gen(4000);
  wait_sent();
  $display("NOTE rd_reset_stale: %0d answers during the init walks, %0d on instruments priced before the reset, %0d stale without price, %0d empty",
           pub_init_answers, pub_init_priced, pub_init_stale, pub_init_empty);
  if (pub_init_priced < 1000)
    error($sformatf("only %0d answers during init on instruments priced before the reset",
                    pub_init_priced));
  if (pub_init_stale < 100)
    error($sformatf("only %0d stale answers during init, the walk passed the last instruments early",
                    pub_init_stale));
endtask

// Two beyond orders at one price whose quantities sum past 2^32-1, then deletes that open a
// refill of the side. The appended level is pinned at the limit, the side is faulted and FAULT
// captures the instrument with LEVEL_OVER.
task automatic t_refill_field_limit();
  int inst = 1;
  int fills_before;
  bit [31:0] done0;
  bit [31:0] aborted0;
  bit [31:0] beyond;
  ob_book_side s;
  use_hot('{inst});
  bringup(4);
  rd_on = 1;
  drv_period = 2;
  model.check_cause = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  deep_side(inst, 0, LEVELS);
  beyond = rescan_price(inst, 0, LEVELS + 6);
  send_add(inst, 0, 64'(rescan_id++), beyond, 32'hFFFF_FFF0);
  send_add(inst, 0, 64'(rescan_id++), beyond, 32'hFFFF_FFF0);
  drain();
  s = model.book[inst][0];
  if (s.bcnt != 2 || s.lv.size() != LEVELS)
    error($sformatf("model: %0d kept levels and %0d beyond orders before the deletes", s.lv.size(),
                    s.bcnt));
  if (model.fault_valid) error("model: a fault before the refill");
  irq_status_check("before the refill");

  rescan_counts(done0, aborted0);
  fills_before = fills_of(inst, 0);
  delete_best(inst, 0, LEVELS - PUB + 1);
  wait_sent();
  expect_refill(inst, 0, fills_before, done0, "refill at the field limit");
  s = model.book[inst][0];
  if (fills_of(inst, 0) != fills_before + 1)
    error($sformatf("%0d FILL records, expected one", fills_of(inst, 0) - fills_before));
  if (s.lv.size() != PUB || s.lv[PUB-1].price != beyond || s.lv[PUB-1].qty != 32'hFFFF_FFFF ||
      s.lv[PUB-1].count != 2)
    error($sformatf("model: %0d kept levels after the fill, last not pinned at price %0d",
                    s.lv.size(), beyond));
  if (!s.fault) error("model: the bid side is not faulted");
  if (model.fault_cause != CAUSE_LEVEL_OVER || model.fault_inst != inst)
    error("model: FAULT does not hold the refill's LEVEL_OVER");
  irq_status_check("after the pinned fill");
  expect_stale(inst, 1, 1, "side faulted by its fill");

  // Recovery by CLEAR, then the status is cleared
  send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
  send_add(inst, 0, 64'(rescan_id++), rescan_price(inst, 0, 0), 5);
  drain();
  expect_stale(inst, 0, 1, "after the CLEAR of the faulted side");
  irq_clear("the refill fault");
endtask

// A refill of two collected prices, p1 better than p2, where p2 holds two beyond orders of
// 0x8000_0000, so its total passes the quantity field. One p2 order is deleted between the two
// FILL records, which the trials steer to as the fill race does. The model then appends
// 0x8000_0000 with count 1 at p2 and raises no fault. Trial 0 has no DELETE and calibrates the
// offsets, and its fill is pinned with LEVEL_OVER. +TRIALS sets the trials after it.
task automatic t_refill_pin_sub();
  int inst = 2;
  int trials = 6;
  int hits = 0;
  longint tick;
  bit [31:0] base;
  bit [31:0] p1;
  bit [31:0] p2;
  longint first = -1;
  longint t0;
  longint steer = 0;
  int step = 4;
  int turn = 0;
  void'($value$plusargs("TRIALS=%d", trials));
  use_hot('{inst});
  bringup(4);
  rd_on = 1;
  drv_period = 2;
  model.check_cause = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  tick = longint'(model.active[inst].tick);
  base = stim.mid_price(inst) - 32'(100 * tick);
  p1 = 32'(base - tick * 10);
  p2 = 32'(base - tick * 11);

  for (int trial = 0; trial <= trials; trial++) begin
    int lead;
    int trail;
    longint faults_before;
    ob_book_side s;
    int at;
    bit found;
    bit [63:0] id;

    // 64 kept levels from base, p1 and p2 beyond
    send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
    for (int k = 63; k >= 0; k--) send_add(inst, 0, 64'(rescan_id++), 32'(base + tick * k), 10);
    send_add(inst, 0, 64'(rescan_id++), p1, 10);
    send_add(inst, 0, 64'(rescan_id++), p2, 32'h8000_0000);
    send_add(inst, 0, 64'(rescan_id++), p2, 32'h8000_0000);
    drain();
    s = model.book[inst][0];
    if (s.bcnt != 3 || s.lv.size() != LEVELS)
      error($sformatf("trial %0d: model keeps %0d levels with %0d beyond orders before the deletes",
                      trial, s.lv.size(), s.bcnt));
    faults_before = model.total_fault;

    // Every kept level but base goes, and the refill collects p1 and p2
    watch_inst = inst;
    watch_log.delete();
    watch_fill_cyc = -1;
    watch_fill_last = -1;
    for (int k = 63; k >= 1; k--) delete_level(inst, 0, 32'(base + tick * k));
    wait_sent();
    t0 = last_hs;
    if (trial > 0) begin
      while (cyc < t0 + steer) @(posedge clk);
      id = order_priced(inst, 0, p2, found);
      if (!found) error($sformatf("trial %0d: no order at p2", trial));
      else send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
      wait_sent();
    end
    wait_refills();
    drain();
    watch_inst = -1;
    if (watch_fill_cyc < 0) begin
      error($sformatf("trial %0d: the refill produced no FILL record", trial));
      return;
    end

    // The level at p2 as the model appended it and changed it after
    s = model.book[inst][0];
    at = s.find(p2);
    if (trial == 0) begin
      first = watch_fill_cyc - t0;
      steer = first - 16;
      $display("NOTE refill_pin_sub: FILL records from %0d to %0d cycles after the trigger", first,
               watch_fill_last - t0);
      if (at < 0 || s.lv[at].qty != 32'hFFFF_FFFF || s.lv[at].count != 2 || !s.fault)
        error("trial 0: model did not pin the fill at p2 and fault the side");
    end else begin
      fills_around(`OB_T_DELETE, lead, trail);
      $display("NOTE refill_pin_sub trial %0d offset %0d: %0d FILL records before the DELETE, %0d after",
               trial, steer, lead, trail);
      if (lead > 0 && trail > 0) begin
        hits++;
        if (at < 0 || s.lv[at].qty != 32'h8000_0000 || s.lv[at].count != 1)
          error($sformatf("trial %0d: model appended p2 as %0d x %0d, expected 0x80000000 x 1",
                          trial, (at < 0) ? 0 : s.lv[at].qty, (at < 0) ? 0 : s.lv[at].count));
        if (s.fault || model.total_fault != faults_before)
          error($sformatf("trial %0d: model faulted the side of the fill at p2", trial));
      end else begin
        int dir = (lead == 0) ? 1 : -1;
        if (turn != 0 && dir != turn && step > 1) step = step / 2;
        turn = dir;
        steer = steer + dir * step;
      end
    end

    // The fault registers against the model, then cleared for the next trial
    irq_status_check($sformatf("trial %0d", trial));
    if (model.irq()) irq_clear($sformatf("the fault of trial %0d", trial));
  end
  $display("NOTE refill_pin_sub: %0d of %0d trials between the two FILL records", hits, trials);
  if (hits == 0) error("no DELETE landed between the two FILL records");
endtask

// Book reset at the ports. The watcher finds the cycle in which the write response of a
// CONTROL write that sets BOOK_RESET is presented, and from then until the test releases the
// reset it requires s_msg_tready, m_depth_tvalid and m_bbo_tvalid low. Cycles are counted from
// the later of the AW and W handshakes of the write.
int brp_state = 0;  // 0 off, 1 the write is on the bus, 2 the reset is held
bit brp_aw = 0;
bit brp_w = 0;
longint brp_taken = -1;
longint brp_from = -1;
bit brp_before[3];  // s_msg handshake, m_depth_tvalid and m_bbo_tvalid in the cycle before bvalid
int brp_busy[3] = '{0, 0, 0};  // rounds with each of them high in that cycle
int brp_high[3];  // cycles of the hold with each signal high, this round
longint brp_first[3];
string brp_names[3] = '{"s_msg_tready", "m_depth_tvalid", "m_bbo_tvalid"};

task automatic brp_watcher();
  longint n = 0;
  bit last[3] = '{0, 0, 0};
  bit last_offered = 0;
  forever begin
    bit now[3];
    @(posedge clk);
    n++;
    now = '{s_msg_tready, m_depth_tvalid, m_bbo_tvalid};
    if (brp_state == 1) begin
      if (s_csr_bvalid && brp_aw && brp_w) begin
        brp_state = 2;
        brp_from = n;
        brp_before = '{last[0] && last_offered, last[1], last[2]};
        for (int k = 0; k < 3; k++) begin
          brp_high[k]  = 0;
          brp_first[k] = -1;
        end
      end else begin
        if (s_csr_awvalid && s_csr_awready && s_csr_awaddr == `OB_A_CONTROL) begin
          brp_aw = 1;
          brp_taken = n;
        end
        if (s_csr_wvalid && s_csr_wready && s_csr_wdata[1]) begin
          brp_w = 1;
          brp_taken = n;
        end
      end
    end
    if (brp_state == 2) begin
      for (int k = 0; k < 3; k++) begin
        if (!now[k]) continue;
        brp_high[k]++;
        if (brp_first[k] < 0) brp_first[k] = n - brp_taken;
      end
    end
    last = now;
    last_offered = s_msg_tvalid;
  end
endtask

// Sets BOOK_RESET with INTAKE_EN kept at 1 under the traffic that runs, holds it for hold cycles
// and releases it, leaving the block in its init walk
task automatic brp_reset(int round, int hold);
  int guard = 0;
  while ((bus_b_owed || s_csr_bvalid || bus_w_lock) && guard++ < 1000) @(posedge clk);
  brp_aw = 0;
  brp_w = 0;
  brp_state = 1;
  csr_write(`OB_A_CONTROL, 3);

  // The model is reset with the write, so the records still due are dropped with it
  drv_pause = 1;
  gen_left = 0;
  intake_ok = 0;
  flush_tracks();
  stim.snap_left.delete();
  wait_cycles(hold);
  csr_check(`OB_A_CONTROL);
  wait_cycles(8);
  if (brp_state != 2) begin
    error($sformatf("round %0d: no write response seen for the CONTROL write", round));
    brp_state = 0;
    return;
  end
  brp_state = 0;
  $display("NOTE book_reset_ports round %0d: bvalid %0d cycles after the write was taken, in the cycle before it s_msg handshake %0d, m_depth_tvalid %0d, m_bbo_tvalid %0d",
           round, brp_from - brp_taken, brp_before[0], brp_before[1], brp_before[2]);
  for (int k = 0; k < 3; k++) begin
    if (brp_before[k]) brp_busy[k]++;
    if (brp_high[k] > 0)
      error($sformatf("round %0d: %s high in %0d cycles while BOOK_RESET was held, first %0d cycles after the write was taken (bvalid after %0d)",
                      round, brp_names[k], brp_high[k], brp_first[k], brp_from - brp_taken));
  end
  csr_write(`OB_A_CONTROL, 0);
  wait_cycles(2);

  // Registers that start again as after reset, read before intake opens
  csr_check(`OB_A_EPOCH);
  csr_check(`OB_A_FAULT);
  csr_check(`OB_A_SEQ_SYNC);
  csr_check(12'(`OB_A_REJ_BASE));
  csr_check(12'(`OB_A_REJ_BASE + 4 * (`OB_R_UNKNOWN - 1)));
  csr_check(A_ACC_BASE);
  csr_check(A_STALE_COUNT);
endtask

// Traffic at one beat per cycle, with the outputs ready or stalled, meets CONTROL writes of 0x3
// at varied times. After each release the block starts again as after reset.
task automatic t_book_reset_ports();
  int rounds = 8;
  void'($value$plusargs("TRIALS=%d", rounds));
  hot_list = '{1, 5};
  fork
    brp_watcher();
  join_none
  for (int round = 0; round <= rounds; round++) begin
    bringup(16 + 4 * (round % 3));
    if (round == rounds) break;
    rd_on = 1;
    stim.p_error = 10;
    drv_period = 1;
    drv_idle_pct = (round % 3 == 2) ? 50 : 0;
    case (round % 4)
      1: bp_depth_mode = 2;
      2: bp_bbo_mode = 2;
      3: begin
        bp_depth_mode = 1;
        bp_bbo_mode = 1;
      end
      default: ;
    endcase
    drv_pause = 0;
    start_gen(100000);
    wait_taken(40 + $urandom() % 700);
    wait_cycles($urandom() % 4);
    brp_reset(round, 16 + $urandom() % 48);
    bp_depth_mode = 0;
    bp_bbo_mode = 0;
  end
  $display("NOTE book_reset_ports: rounds with a beat taken, m_depth_tvalid and m_bbo_tvalid in the cycle before bvalid: %0d, %0d, %0d of %0d",
           brp_busy[0], brp_busy[1], brp_busy[2], rounds);
  for (int k = 0; k < 3; k++)
    if (brp_busy[k] == 0)
      error($sformatf("no round had %s high in the cycle before the write response", brp_names[k]));
  drv_pause = 0;
  start_gen(3000);
endtask

// STALE_COUNT read once no message has been checked for the lag of the register
task automatic stale_count_check(string what);
  bit [31:0] v;
  wait_cycles(STALE_LAG + 8);
  csr_read(A_STALE_COUNT, v);
  if (v[11:0] != 12'(model.stale_count()))
    error($sformatf("%s: STALE_COUNT %0d, expected %0d", what, v[11:0], model.stale_count()));
endtask

// Disables or enables inst by a commit and a marker on its own channel
bit [15:0] pub_epoch = 1;
task automatic snap_enable(int inst, bit en);
  dir_t e = entry(1, chan_of(inst), 1, 1000000, 1);
  e.hot = listed(hot_list, inst);
  e.en  = en;
  wait_sent();
  dir_commit(inst, e);
  send_epoch(chan_of(inst), pub_epoch++);
  wait_epochs();
endtask

// A message of an open snapshot rejected as DISABLED leaves the snapshot unclean, so its SNAP_END
// leaves the instrument stale until a snapshot that lost nothing closes. The band starts at 1 so
// that the lost bid at 100 and the ask at 200 are valid prices.
task automatic t_snap_disabled_level();
  int inst = 6;
  brec_t b;
  use_hot('{inst});
  bringup(16);
  snap_enable(inst, 1);
  rd_on = 1;
  drv_period = 2;
  send_add(inst, 0, 64'h10, 5000, 10);
  drain();
  expect_stale(inst, 0, 1, "before the snapshots");
  stale_count_check("before the snapshots");

  // The sequence of the fault: SNAP_LEVEL lost to DISABLED, then SNAP_END and an ADD accepted
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  snap_enable(inst, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h20, 100, 1);
  snap_enable(inst, 1);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  send_add(inst, 1, 64'h21, 200, 1);
  drain();
  if (model.rej_count[`OB_R_DISABLED] != 1)
    error("model: the SNAP_LEVEL was not rejected DISABLED");
  if (last_bbo(inst, b) && (b[`OB_BREC_BID_V] || b[`OB_BREC_ASK_PRICE] != 200))
    error($sformatf("the book after the lost SNAP_LEVEL is not the ask alone: %s", brec_str(b)));
  expect_stale(inst, 1, 1, "ADD after a snapshot that lost a SNAP_LEVEL to DISABLED");
  stale_count_check("after a snapshot that lost a SNAP_LEVEL to DISABLED");

  // A complete snapshot closes clean
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h22, 100, 1);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  send_add(inst, 1, 64'h23, 200, 1);
  drain();
  expect_stale(inst, 0, 1, "ADD after a complete snapshot");
  stale_count_check("after a complete snapshot");

  // An ADD lost inside the snapshot, with its levels in the band of the other instruments
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h24, 5000, 3);
  snap_enable(inst, 0);
  send_add(inst, 0, 64'h25, 5010, 4);
  snap_enable(inst, 1);
  send_msg(`OB_T_SNAP_LEVEL, inst, 1, 64'h26, 5020, 5);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 1, 1, "SNAP_END after an ADD lost to DISABLED");
  stale_count_check("after an ADD lost to DISABLED");

  // The SNAP_END itself rejected, and the snapshot closed by a later one
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h27, 5000, 3);
  snap_enable(inst, 0);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  snap_enable(inst, 1);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  send_add(inst, 1, 64'h28, 5020, 2);
  drain();
  if (model.rej_count[`OB_R_DISABLED] != 3) error("model: a message of the snapshots was not rejected DISABLED");
  expect_stale(inst, 1, 1, "ADD after a SNAP_END rejected DISABLED");

  // A DISABLED reject before the SNAP_BEGIN does not make the snapshot unclean
  snap_enable(inst, 0);
  send_msg(`OB_T_DELETE, inst, 0, 64'h27, 0, 0);
  snap_enable(inst, 1);
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h29, 5000, 3);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  send_add(inst, 1, 64'h2A, 5020, 2);
  drain();
  expect_stale(inst, 0, 1, "snapshot after a DISABLED reject that came before its SNAP_BEGIN");
  stale_count_check("after the last clean snapshot");

  // A gap and a DISABLED reject in one snapshot, then a clean one
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  skip_seq(chan_of(inst), 1);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h2B, 5000, 3);
  snap_enable(inst, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h2C, 5005, 3);
  snap_enable(inst, 1);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 1, 1, "snapshot with a gap and a DISABLED reject");
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 64'h2D, 5000, 3);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "clean snapshot at the end");
  stale_count_check("at the end");
endtask

task automatic run_pub_test(string name, output bit found);
  found = 1;
  case (name)
    "hot_cold_interleave": t_hot_cold_interleave();
    "rd_poll_b2b": t_rd_poll_b2b();
    "rd_reset_stale": t_rd_reset_stale();
    "refill_field_limit": t_refill_field_limit();
    "refill_field_limit_hot": begin
      hot_mode = 1;
      t_refill_field_limit();
    end
    "refill_pin_sub": t_refill_pin_sub();
    "refill_pin_sub_hot": begin
      hot_mode = 1;
      t_refill_pin_sub();
    end
    default: found = 0;
  endcase
endtask
