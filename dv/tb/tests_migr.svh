// MIGRATION LIMITS
localparam int MIGR_LIMIT = 4096;  // cycles from a marker to the end of its last replay
localparam int MIGR_STALL_LIMIT = 32;  // issue cycles one migration may cost its instrument
// The marker reaches the check stage a few cycles after its handshake, and a status read takes
// a few more, so a BUSY bit is judged late only past this margin.
localparam int MIGR_SLACK = 64;
// Share of the messages, in percent, on the migrating instrument in the second half of
// migr_busy_inst. The first half puts every message on it.
localparam int MIGR_SHARE_PCT = 90;

// The limits hold at the rated input with the FIFO empty at the marker, whatever share of the
// messages the migrating instrument takes. Tests outside those conditions clear this and still
// check the outcome, the count and the binding.
bit migr_limits = 1;
bit [31:0] migr_count_seen = 0;
longint migr_total = 0;
longint migr_markers = 0;
int migr_worst_time = 0;
int migr_worst_stall = 0;
bit [15:0] migr_epoch = 16'h4000;

// MIGRATION HELPERS
function automatic bit migr_hot_request(int inst);
  return model.pend[inst] ? model.shadow[inst].hot : model.active[inst].hot;
endfunction

// Migrations that the next marker must run, by the rule of the specification: every engine whose
// instrument loses its request is unbound, and every requesting instrument without one is bound
function automatic int migr_moves();
  int n = 0;
  for (int e = 0; e < ENGINES; e++)
  if (model.bind_v[e] && !migr_hot_request(int'(model.bind_i[e]))) n++;
  for (int i = 0; i < INSTS; i++) if (migr_hot_request(i) && model.engine_of(i) < 0) n++;
  return n;
endfunction

function automatic void migr_bound(output int insts[$]);
  insts.delete();
  for (int e = 0; e < ENGINES; e++) if (model.bind_v[e]) insts.push_back(int'(model.bind_i[e]));
endfunction

// Counts from here on, so that the binding made by APPLY at bring-up is left out
task automatic migr_start();
  bit [31:0] v;
  csr_read(`OB_A_MIGR_COUNT, migr_count_seen);
  csr_write(`OB_A_MIGR_WORST, 0);
  csr_read(`OB_A_MIGR_WORST, v);
  if (v != 0) error($sformatf("MIGR_WORST read 0x%08x after it was cleared", v));
  migr_worst_time  = 0;
  migr_worst_stall = 0;
endtask

task automatic migr_request(int inst, bit hot);
  dir_t e = model.pend[inst] ? model.shadow[inst] : model.active[inst];
  e.hot = hot;
  dir_commit(inst, e);
  if (model.dir_error != 0)
    error($sformatf("hot request %0d of inst %0d refused, error %0d", hot, inst, model.dir_error));
endtask

function automatic void migr_marker();
  send_epoch(int'($urandom() % CHANNELS), migr_epoch++);
endfunction

// Waits for the migrations of the latest marker, then checks their number, their duration and
// stall, and the binding against the rule of the specification
task automatic migr_settle(int want_lo, int want_hi, string what, output int moved);
  bit [31:0] v;
  longint marker;
  longint asked;
  int guard = 0;
  bit late = 0;
  wait_epochs();
  marker = epoch_hs;
  do begin
    asked = cyc;
    csr_read(`OB_A_MIGR_STATUS, v);
    if (v[0] && migr_limits && !late && asked > marker + MIGR_LIMIT + MIGR_SLACK) begin
      error($sformatf(
            "%s: MIGR_STATUS.BUSY still high %0d cycles after the marker", what, asked - marker));
      late = 1;
    end
    if (++guard > 20000) begin
      error($sformatf("%s: MIGR_STATUS.BUSY never fell", what));
      break;
    end
  end while (v[0]);

  csr_read(`OB_A_MIGR_COUNT, v);
  moved = int'(v - migr_count_seen);
  migr_count_seen = v;
  if (moved < want_lo || moved > want_hi)
    error($sformatf(
          "%s: MIGR_COUNT rose by %0d, expected %0d to %0d", what, moved, want_lo, want_hi));

  csr_read(`OB_A_MIGR_WORST, v);
  if (moved > 0 && v[15:0] == 0)
    error($sformatf("%s: MIGR_WORST shows no duration after %0d migrations", what, moved));
  if (moved == 0 && v != 0)
    error($sformatf("%s: MIGR_WORST read 0x%08x with no migration since it was cleared", what, v));
  if (migr_limits && v[15:0] > MIGR_LIMIT)
    error($sformatf("%s: migration took %0d cycles, limit %0d", what, v[15:0], MIGR_LIMIT));
  if (migr_limits && v[31:16] > MIGR_STALL_LIMIT)
    error($sformatf(
          "%s: migration stalled the check stage %0d cycles, limit %0d",
          what,
          v[31:16],
          MIGR_STALL_LIMIT
          ));
  if (int'(v[15:0]) > migr_worst_time) migr_worst_time = int'(v[15:0]);
  if (int'(v[31:16]) > migr_worst_stall) migr_worst_stall = int'(v[31:16]);
  csr_write(`OB_A_MIGR_WORST, 0);

  ctl.check_bind();
  migr_total += moved;
  migr_markers++;
endtask

// Commits the requests of one move, releases first so that the count stays in range, then sends
// the marker and checks the result
task automatic migr_move(int leave[$], int enter[$], string what);
  int want;
  int moved;
  foreach (leave[k]) migr_request(leave[k], 0);
  foreach (enter[k]) migr_request(enter[k], 1);
  want = migr_moves();
  if (want != leave.size() + enter.size())
    error($sformatf(
          "%s: %0d migrations predicted for %0d requests", what, want, leave.size() + enter.size()));
  migr_marker();
  migr_settle(want, want, what, moved);
endtask

task automatic migr_toggle(int inst, string what);
  int leave[$];
  int enter[$];
  if (migr_hot_request(inst)) leave.push_back(inst);
  else enter.push_back(inst);
  migr_move(leave, enter, what);
endtask

task automatic wait_injected();
  int guard = 0;
  while (stim.inj_data.size() > 0) begin
    @(posedge clk);
    if (++guard > 1000000) begin
      error("directed messages never left the feed");
      return;
    end
  end
  wait_cycles(4);
endtask

task automatic migr_report(string what);
  $display(
      "NOTE %s: %0d migrations at %0d markers, worst duration %0d cycles, worst stall %0d cycles (MIGR_WORST)",
      what, migr_total, migr_markers, migr_worst_time, migr_worst_stall);
endtask

// Directed messages queued from index from on are spread round-robin over their instruments,
// keeping the order of each, so that no instrument takes more than its share of the input
function automatic void interleave_from(int from);
  beat_t groups[int][$];
  bit lasts[int][$];
  int order[$];
  while (stim.inj_data.size() > from) begin
    beat_t d = stim.inj_data[from];
    int key = int'(d[`OB_MSG_INST]);
    if (!groups.exists(key)) order.push_back(key);
    groups[key].push_back(d);
    lasts[key].push_back(stim.inj_last[from]);
    stim.inj_data.delete(from);
    stim.inj_last.delete(from);
  end
  for (bit more = 1; more;) begin
    more = 0;
    foreach (order[k]) begin
      if (groups[order[k]].size() == 0) continue;
      stim.inject(groups[order[k]].pop_front(), lasts[order[k]].pop_front());
      more = 1;
    end
  end
endfunction

// A generated message of the background instruments after every directed message from index
// from on, so that the directed instrument takes half of the input
function automatic void filler_from(int from);
  beat_t tail[$];
  bit tail_last[$];
  while (stim.inj_data.size() > from) begin
    tail.push_back(stim.inj_data[from]);
    tail_last.push_back(stim.inj_last[from]);
    stim.inj_data.delete(from);
    stim.inj_last.delete(from);
  end
  foreach (tail[k]) begin
    beat_t d;
    bit last;
    stim.inject(tail[k], tail_last[k]);
    stim.next(d, last);
    stim.inject(d, last);
  end
endfunction

// Live orders of one side that lie beyond the kept levels
function automatic void beyond_orders(int inst, int side, output bit [63:0] ids[$]);
  ids.delete();
  foreach (model.pool[inst][n]) begin
    bit [63:0] id = model.pool[inst][n];
    order_t o = model.orders[model.okey(16'(inst), id)];
    if (o.side == side && model.book[inst][side].find(o.price) < 0) ids.push_back(id);
  end
endfunction

// Deletes every live order of an instrument, worst price first on each side, so that the beyond
// counters are empty before the kept depth falls and no refill is needed
function automatic void empty_worst_first(int inst);
  for (int side = 0; side < 2; side++) begin
    bit [63:0] ids[$];
    bit [31:0] prices[$];
    foreach (model.pool[inst][n]) begin
      bit [63:0] id = model.pool[inst][n];
      order_t o = model.orders[model.okey(16'(inst), id)];
      int at = 0;
      if (o.side != side) continue;
      while (at < ids.size() && (side ? prices[at] >= o.price : prices[at] <= o.price)) at++;
      ids.insert(at, id);
      prices.insert(at, o.price);
    end
    foreach (ids[k]) send_msg(`OB_T_DELETE, inst, 0, ids[k], 0, 0);
  end
endfunction

// TARGET (C)
// One mix of target (c): random moves at markers until the wanted number of migrations is done.
// With busy set, that instrument takes the mix's hot share and stays bound except every eighth
// marker, which unbinds it for one round.
task automatic migr_mix(int want, int busy, string what);
  longint first = migr_total;
  longint markers_first = migr_markers;
  int asked = 0;
  int round = 0;
  migr_worst_time  = 0;
  migr_worst_stall = 0;
  while (asked < want) begin
    int hot_set[$];
    int pool_out[$];
    int leave[$];
    int enter[$];
    int room;
    int n_out = int'($urandom() % 4);
    int n_in = int'($urandom() % 4);
    bit busy_leaves = (busy >= 0) && (round % 8 == 7);
    int guard = 0;
    migr_bound(hot_set);

    // Instruments that give up their engine
    foreach (hot_set[k]) if (hot_set[k] != busy) pool_out.push_back(hot_set[k]);
    if (busy_leaves && listed(hot_set, busy)) leave.push_back(busy);
    while (leave.size() < n_out && pool_out.size() > 0) begin
      int at = int'($urandom() % pool_out.size());
      leave.push_back(pool_out[at]);
      pool_out.delete(at);
    end

    // Instruments that take one, the busy one first when it has none
    if (busy >= 0 && !busy_leaves && !listed(hot_set, busy)) enter.push_back(busy);
    room = ENGINES - (hot_set.size() - leave.size());
    while (enter.size() > room && pool_out.size() > 0) begin
      int at = int'($urandom() % pool_out.size());
      leave.push_back(pool_out[at]);
      pool_out.delete(at);
      room++;
    end
    while (enter.size() < n_in && enter.size() < room && guard++ < 1000) begin
      int c = stim.insts[$urandom()%stim.insts.size()];
      if (c == busy || listed(hot_set, c) || listed(enter, c)) continue;
      enter.push_back(c);
    end
    if (leave.size() + enter.size() == 0) begin
      if (pool_out.size() > 0) leave.push_back(pool_out[0]);
      else begin
        int c = stim.insts[$urandom()%stim.insts.size()];
        if (c != busy && !listed(hot_set, c)) enter.push_back(c);
      end
    end
    if (leave.size() + enter.size() == 0) continue;

    migr_move(leave, enter, $sformatf("%s round %0d", what, round));
    mlat_wait_drained();
    asked += leave.size() + enter.size();
    wait_taken(100 + $urandom() % 400);
    round++;
  end
  $display(
      "NOTE migr_target %s: %0d migrations at %0d markers, worst duration %0d cycles, worst stall %0d cycles (MIGR_WORST)",
      what, migr_total - first, migr_markers - markers_first, migr_worst_time, migr_worst_stall);
endtask

// Target (c) at the rated input, first uniform over every instrument, then with 60% of the
// messages on one instrument. The m_bbo records outside the migration holds are held to the
// limits of their paths (mlat_finish), so target (b) is checked on the same traffic.
task automatic t_migr_target();
  int per_mix = 100;
  int worst_time;
  int worst_stall;
  void'($value$plusargs("MIGRATIONS=%d", per_mix));
  bringup(INSTS);
  migr_start();
  mlat_start(1, 1, migr_count_seen);
  rd_on = 1;
  drv_period = 2;
  stim.w_add = 400;
  stim.w_modify = 120;
  stim.w_execute = 120;
  stim.w_cancel = 80;
  stim.w_delete = 140;
  stim.w_clear = 1;
  stim.w_snap = 1;
  stim.live_target = 16;
  stim.span = 60;
  stim.snap_max = 8;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  watch_tready = 1;
  tready_low = 0;

  migr_mix(per_mix, -1, "uniform");
  worst_time = migr_worst_time;
  worst_stall = migr_worst_stall;

  stim.hot_inst = 0;
  stim.hot_pct = 60;
  stim.clear_hot_ok = 0;
  stim.insts.delete(0);
  migr_mix(per_mix, 0, "60% on inst 0");
  if (migr_worst_time > worst_time) worst_time = migr_worst_time;
  if (migr_worst_stall > worst_stall) worst_stall = migr_worst_stall;

  gen_left = 0;
  watch_tready = 0;
  $display(
      "NOTE migr_target: %0d migrations, worst duration %0d cycles, worst stall %0d cycles, s_msg_tready low in %0d cycles",
      migr_total, worst_time, worst_stall, tready_low);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
  if (migr_total < 2 * per_mix)
    error($sformatf("%0d migrations done, %0d wanted", migr_total, 2 * per_mix));
endtask

// DIRECTED TESTS
// A CLEAR, or a whole snapshot, of an instrument while it migrates, with older messages of its
// orders ahead of it and reused order IDs behind it
task automatic t_migr_midstream(bit snapshot);
  int movers[4] = '{3, 9, 10, 11};
  string what = snapshot ? "migr_snapshot" : "migr_clear";
  hot_list = '{1, 2};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{0, 1, 2, 4, 5, 6, 7, 8};
  start_gen(64'd1 << 40);
  for (int round = 0; round < 12; round++) begin
    int x = movers[round%4];
    bit [63:0] base = 64'h7000_0000 + (64'(round) << 12);
    bit [31:0] mid = stim.mid_price(x);
    bit [31:0] tick = model.active[x].tick;
    int leave[$];
    int enter[$];
    int moved;
    int from;

    // A book to move
    for (int k = 0; k < 24; k++)
    send_add(x, k[0], base + 64'(k), k[0] ? mid + tick * (1 + k) : mid - tick * k, 32'(5 + k));
    wait_injected();
    if (migr_hot_request(x)) leave.push_back(x);
    else enter.push_back(x);
    foreach (leave[k]) migr_request(leave[k], 0);
    foreach (enter[k]) migr_request(enter[k], 1);

    // Older messages right behind the marker, then the CLEAR or snapshot
    from = stim.inj_data.size();
    migr_marker();
    for (int k = 0; k < round % 6; k++) send_msg(`OB_T_EXECUTE, x, 0, base + 64'(k), 0, 1);
    if (snapshot) begin
      send_msg(`OB_T_SNAP_BEGIN, x, 0, 0, 0, 0);
      send_msg(`OB_T_EXECUTE, x, 0, base + 2, 0, 1);
      for (int k = 0; k < 8; k++)
      send_msg(`OB_T_SNAP_LEVEL, x, k[0], base + 64'(100 + k),
               k[0] ? mid + tick * (1 + k) : mid - tick * k, 32'(3 + k));
      send_msg(`OB_T_SNAP_LEVEL, x, 0, base + 1, mid - 20 * tick, 4);
      send_msg(`OB_T_EXECUTE, x, 0, base + 101, 0, 1);
      send_msg(`OB_T_SNAP_END, x, 0, 0, 0, 0);
      send_msg(`OB_T_DELETE, x, 0, base + 100, 0, 0);
    end else begin
      send_msg(`OB_T_CLEAR, x, 0, 0, 0, 0);
      send_add(x, 1, base, mid + 3 * tick, 9);
      send_msg(`OB_T_EXECUTE, x, 0, base + 1, 0, 1);
      send_add(x, 0, base + 50, mid - 2 * tick, 6);
      send_msg(`OB_T_EXECUTE, x, 0, base, 0, 2);
      send_msg(`OB_T_MODIFY, x, 0, base + 50, mid - 4 * tick, 8);
    end
    filler_from(from);
    migr_settle(1, 1, $sformatf("%s round %0d", what, round), moved);
    wait_taken(200);
  end
  gen_left = 0;
  migr_report(what);
endtask

// Messages in flight on both sides of a marker that moves two instruments and changes the
// entries of both and of one that stays
task automatic t_migr_epoch_inflight();
  int bound[$] = '{1, 2, 3, 4};
  int free_set[$] = '{5, 6, 7, 8};
  hot_list = bound;
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 1;
  stim.insts = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  start_gen(2000);
  wait_sent();
  stim.insts = '{0, 12, 13, 14, 15};
  drv_period = 2;
  start_gen(64'd1 << 40);
  for (int round = 0; round < 8; round++) begin
    int u = bound[round%bound.size()];
    int b = free_set[round%free_set.size()];
    int c = 9 + round % 3;
    bit [63:0] base = 64'h3000_0000 + (64'(round) << 8);
    dir_t eu = epoch_variant(u, (round + 1) % 3);
    dir_t eb = epoch_variant(b, (round + 2) % 3);
    dir_t ec = epoch_variant(c, round % 3);
    int moved;
    eu.hot = 0;
    eb.hot = 1;
    dir_commit(u, eu);
    dir_commit(b, eb);
    dir_commit(c, ec);
    if (model.dir_error != 0) error($sformatf("round %0d commit refused", round));
    if (migr_moves() != 2) error($sformatf("round %0d predicts %0d migrations", round,
                                           migr_moves()));
    epoch_probe(u, base);
    epoch_probe(b, base + 8);
    epoch_probe(c, base + 16);
    migr_marker();
    epoch_probe(u, base + 32);
    epoch_probe(b, base + 40);
    epoch_probe(c, base + 48);
    migr_settle(2, 2, $sformatf("migr_epoch_inflight round %0d", round), moved);
    csr_check(`OB_A_EPOCH);
    csr_check(`OB_A_DIR_PENDING);
    bound[round%bound.size()] = b;
    free_set[round%free_set.size()] = u;
  end
  gen_left = 0;
  migr_report("migr_epoch_inflight");
  if (model.rej_count[`OB_R_PRICE_BAND] == 0 || model.rej_count[`OB_R_TICK] == 0 ||
      model.rej_count[`OB_R_DISABLED] == 0)
    error("probe messages did not tell the entries apart");
endtask

// An instrument with a book and no messages, moved both ways under traffic on the others, then
// read back through its own messages and the read port
task automatic t_migr_quiet();
  int q = 40;
  brec_t ans;
  hot_list = '{0};
  bringup(64);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{q};
  stim.live_target = 40;
  start_gen(400);
  wait_sent();
  stim.insts.delete();
  for (int i = 0; i < 64; i++) if (i != q) stim.insts.push_back(i);
  stim.live_target = 16;
  start_gen(64'd1 << 40);
  for (int round = 0; round < 8; round++) begin
    // Back-to-back beats in the second half, so the copy competes with a FIFO backlog. The
    // limits do not hold with a backlog at the marker, so they are checked in the first half.
    drv_period  = (round < 4) ? 2 : 1;
    migr_limits = (round < 4);
    migr_toggle(q, $sformatf("migr_quiet round %0d", round));
    probe_read(q, ans);
    wait_taken(300);
  end
  drv_period = 2;
  migr_limits = 1;
  stim.insts = '{q};
  wait_taken(400);
  gen_left = 0;
  migr_report("migr_quiet");
endtask

// Lets the input FIFO empty before a marker, which the migration limits assume. The feed stops
// until FIFO_LEVEL reads zero, so the share of each instrument in the messages is unchanged.
task automatic migr_fifo_empty(string what);
  int now;
  int high;
  int guard = 0;
  pause_feed();
  do begin
    fifo_level(now, high);
    if (++guard > 2000) begin
      error($sformatf("%s: input FIFO never emptied, %0d entries", what, now));
      break;
    end
  end while (now != 0);
  drv_pause = 0;
endtask

// One instrument takes every message at the rated input while it moves back and forth, then
// MIGR_SHARE_PCT of them. Its replays leave the queue no faster than its own messages come, so
// every migration reaches its marked point only by the drain hold. Each one must end within
// MIGR_LIMIT cycles of its marker with at most MIGR_STALL_LIMIT issue cycles lost to its instrument, and
// the instrument keeps taking every message until it has ended. The FIFO is emptied before each
// marker, and the backlog that each hold leaves is read from FIFO_LEVEL.
task automatic t_migr_busy_inst();
  int x = 6;
  int others[$] = '{0, 1, 2, 3, 4, 5, 7, 8};
  int now;
  int high;
  int backlog_worst = 0;
  int every_stall;
  hot_list = '{0, 1};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{x};
  stim.live_target = 40;
  stim.span = 60;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  watch_tready = 1;
  tready_low = 0;
  for (int round = 0; round < 8; round++) begin
    string what = $sformatf("migr_busy_inst every message, round %0d", round);
    migr_fifo_empty(what);
    wait_taken(100 + $urandom() % 200);
    csr_write(`OB_A_FIFO_LEVEL, 0);
    migr_toggle(x, what);
    fifo_level(now, high);
    if (high > backlog_worst) backlog_worst = high;
  end
  every_stall = migr_worst_stall;
  migr_report("migr_busy_inst, every message");
  $display("NOTE migr_busy_inst every message: FIFO high-water %0d entries after a marker",
           backlog_worst);
  if (every_stall == 0)
    error("no migration held the check stage while its instrument took every message");

  stim.insts = others;
  stim.hot_inst = x;
  stim.hot_pct = MIGR_SHARE_PCT;
  for (int round = 0; round < 8; round++) begin
    string what = $sformatf("migr_busy_inst %0d%%, round %0d", MIGR_SHARE_PCT, round);
    migr_fifo_empty(what);
    wait_taken(100 + $urandom() % 300);
    migr_toggle(x, what);
  end
  watch_tready = 0;
  gen_left = 0;
  migr_report("migr_busy_inst");
  $display("NOTE migr_busy_inst: s_msg_tready low in %0d cycles", tready_low);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
endtask

// Every engine unbound and rebound to other instruments at one marker, the last time with deep
// books moving both ways and their messages around the marker
task automatic t_migr_all_engines();
  int set_a[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  int set_b[$];
  for (int k = 0; k < ENGINES; k++) set_b.push_back(8 + k);
  hot_list = set_a;
  bringup(32);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts.delete();
  for (int i = 0; i < 32; i++) stim.insts.push_back(i);
  start_gen(64'd1 << 40);
  wait_taken(3000);
  for (int round = 0; round < 4; round++) begin
    int leave[$];
    int enter[$];
    leave = (round % 2 == 0) ? set_a : set_b;
    enter = (round % 2 == 0) ? set_b : set_a;
    if (round == 3) begin
      stim.insts.delete();
      for (int i = 2 * ENGINES; i < 32; i++) stim.insts.push_back(i);
      foreach (leave[k]) deep_book(leave[k]);
      interleave_from(0);
      wait_injected();
      foreach (leave[k]) migr_request(leave[k], 0);
      foreach (enter[k]) migr_request(enter[k], 1);
      migr_marker();
      foreach (enter[k]) deep_book(enter[k]);
      interleave_from(1);
      begin
        int moved;
        migr_settle(2 * ENGINES, 2 * ENGINES, "migr_all_engines deep round", moved);
      end
    end else migr_move(leave, enter, $sformatf("migr_all_engines round %0d", round));
    wait_taken(500);
  end
  gen_left = 0;
  migr_report("migr_all_engines");
endtask

// Hot requests past the number of engines are refused with ERROR 2 and change no entry,
// counting the pending copy of pending entries
task automatic t_migr_over_engines();
  int first[$];
  dir_t e;
  int leave[$];
  int enter[$];
  for (int k = 0; k < ENGINES; k++) first.push_back(k);
  hot_list = first;
  bringup(32);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts.delete();
  for (int i = 0; i < 32; i++) stim.insts.push_back(i);
  start_gen(64'd1 << 40);
  wait_taken(1000);

  // One request more than engines
  e = model.active[ENGINES + 1];
  e.hot = 1;
  dir_commit(ENGINES + 1, e);
  if (model.dir_error != 2) error($sformatf("model gave error %0d, expected 2", model.dir_error));
  csr_check(`OB_A_DIR_PENDING);

  // A released request in the pending copy makes room for exactly one
  migr_request(3, 0);
  migr_request(ENGINES + 1, 1);
  e = model.active[ENGINES + 2];
  e.hot = 1;
  dir_commit(ENGINES + 2, e);
  if (model.dir_error != 2) error($sformatf("model gave error %0d, expected 2", model.dir_error));
  csr_check(`OB_A_DIR_PENDING);
  begin
    int moved;
    if (migr_moves() != 2) error($sformatf("%0d migrations predicted, expected 2", migr_moves()));
    migr_marker();
    migr_settle(2, 2, "migr_over_engines", moved);
  end

  // Still refused with every engine bound, and the refused entry reads back unchanged
  dir_commit(ENGINES + 2, e);
  if (model.dir_error != 2) error($sformatf("model gave error %0d, expected 2", model.dir_error));
  csr_write(`OB_A_DIR_INDEX, ENGINES + 2);
  csr_write(`OB_A_DIR_CMD, 4);
  wait_dir();
  csr_check(`OB_A_RB_CTRL);
  begin
    int moved;
    migr_marker();
    migr_settle(0, 0, "migr_over_engines, nothing pending", moved);
  end

  // Two released and two taken at one marker, and while they migrate the limit again, which a
  // marker's migrations must not turn into ERROR 5
  leave = '{0, 1};
  enter = '{ENGINES + 2, ENGINES + 3};
  foreach (leave[k]) migr_request(leave[k], 0);
  foreach (enter[k]) migr_request(enter[k], 1);
  begin
    longint seen_hs = epoch_hs;
    int guard = 0;
    int moved;
    migr_marker();
    while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
    e = model.active[ENGINES + 4];
    e.hot = 1;
    dir_commit(ENGINES + 4, e);
    if (model.dir_error != 2)
      error($sformatf("model gave error %0d, expected 2", model.dir_error));
    migr_settle(4, 4, "migr_over_engines swap", moved);
  end
  csr_check(`OB_A_DIR_PENDING);
  gen_left = 0;
  migr_report("migr_over_engines");
endtask

// A book with levels beyond 64 moved both ways, with messages that cross level 64 while it moves
task automatic t_migr_deep_book();
  int x = 4;
  hot_list = '{1};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  deep_book(x);
  wait_injected();
  stim.insts = '{0, 1, 2, 3, 5, 6, 7, 8};
  start_gen(64'd1 << 40);
  for (int round = 0; round < 6; round++) begin
    int side = round % 2;
    bit [31:0] tick = model.active[x].tick;
    bit [31:0] mid = stim.mid_price(x);
    int depth = model.book[x][side].lv.size();
    bit found_low;
    bit found_last;
    bit [63:0] at_low = order_at(x, side, depth - 4, found_low);
    bit [63:0] at_last = order_at(x, side, depth - 1, found_last);
    bit [31:0] p10 = level_price(x, side, 10);
    bit [63:0] far[$];
    int leave[$];
    int enter[$];
    int moved;
    int from;
    beyond_orders(x, side, far);
    if (depth < 56 || !found_low || !found_last || far.size() < 2)
      error($sformatf(
            "round %0d: book of inst %0d keeps %0d levels and %0d beyond orders on side %0d",
            round,
            x,
            depth,
            far.size(),
            side
            ));
    if (migr_hot_request(x)) leave.push_back(x);
    else enter.push_back(x);
    foreach (leave[k]) migr_request(leave[k], 0);
    foreach (enter[k]) migr_request(enter[k], 1);
    from = stim.inj_data.size();
    migr_marker();

    // Across level 64 both ways while the book moves
    send_msg(`OB_T_MODIFY, x, 0, at_low, side ? mid + tick * 90 : mid - tick * 90, 7);
    if (far.size() >= 2) begin
      send_msg(`OB_T_MODIFY, x, 0, far[0], p10, 11);
      send_msg(`OB_T_EXECUTE, x, 0, far[1], 0, 1);
    end
    send_msg(`OB_T_DELETE, x, 0, at_last, 0, 0);
    send_add(x, side[0], 64'(deep_id++), side ? mid + tick * 95 : mid - tick * 95, 3);
    send_add(x, side[0], 64'(deep_id++), p10, 2);
    filler_from(from);
    migr_settle(1, 1, $sformatf("migr_deep_book round %0d", round), moved);
    wait_taken(300);
  end
  empty_worst_first(x);
  wait_injected();
  gen_left = 0;
  migr_report("migr_deep_book");
endtask

// A marker unbinds a hot instrument and the next one, one message of it later, binds it again,
// with its messages every two cycles throughout. The first marker is sent a swept number of
// cycles after the rebinding commit, so the commit lands after the second marker (a third binds
// it again), at the second (the case under test) or at the first (no migration). The messages
// stop 60 messages after the markers, because with every message on one instrument its replays
// cannot drain, and the limits are not checked for the same reason.
task automatic t_migr_rebind();
  int x = 2;
  int at_first = 0;
  int at_second = 0;
  int at_later = 0;
  longint commit_len;
  hot_list = '{0, 1, 2};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{x};
  stim.live_target = 30;
  start_gen(64'd1 << 40);
  wait_taken(1000);
  dir_stage(x, model.active[x]);
  busy_measure(1, commit_len);
  send_epoch(0, migr_epoch++);
  wait_epochs();
  $display("NOTE migr_rebind: COMMIT keeps BUSY high at least %0d cycles", commit_len);
  migr_limits = 0;
  for (int offset = 0; offset <= int'(commit_len) + 24; offset++) begin
    dir_t off = model.active[x];
    dir_t on;
    bit [31:0] status;
    bit [31:0] mid = stim.mid_price(x);
    bit [31:0] poll;
    longint last_busy;
    bit pending;
    int moved;
    off.hot = 0;
    start_gen(64'd1 << 40);
    dir_commit(x, off);
    on = off;
    on.hot = 1;
    dir_stage(x, on);
    fork
      begin
        csr_write(`OB_A_DIR_CMD, 1);
        dir_poll(poll, last_busy);
      end
      begin
        wait_cycles(offset);
        migr_marker();
        send_add(x, 0, 64'(deep_id++), mid - model.active[x].tick, 1);
        migr_marker();
      end
    join
    wait_epochs();
    wait_taken(60);
    gen_left = 0;
    csr_read(`OB_A_DIR_STATUS, status);
    pending = status[8];
    if (pending) begin
      migr_marker();
      at_later++;
    end
    wait_epochs();

    // The model took the commit when its write was answered, so it follows the outcome here,
    // binding included, before the binding is read
    if (model.pend[x]) begin
      model.active[x] = model.shadow[x];
      model.pend[x]   = 0;
      model.apply_binding();
    end
    if (!model.active[x].hot) error("model: rebinding request not active");

    migr_settle(0, 2, $sformatf("migr_rebind offset %0d", offset), moved);
    if (moved == 1) error($sformatf("offset %0d: one migration, expected none or two", offset));
    if (pending && moved != 2)
      error($sformatf("offset %0d: %0d migrations after a third marker, expected 2", offset,
                      moved));
    if (!pending && moved == 2) at_second++;
    if (!pending && moved == 0) at_first++;
    csr_check(`OB_A_DIR_PENDING);
  end
  migr_report("migr_rebind");
  $display("NOTE migr_rebind: commit active at the first marker %0d, at the second %0d, later %0d",
           at_first, at_second, at_later);
  if (at_second == 0) error("no trial rebound the instrument at the second marker");
endtask

// A marker binds (or unbinds) an instrument, and its messages start a swept number of cycles
// after the marker and then come every two cycles, so that they meet the copy and the replays
// at every offset. The instrument takes every message of its train, so the limits are not checked.
task automatic t_migr_offset(bit unbind);
  int x = 5;
  int offsets[int];
  string what = unbind ? "migr_unbind_replay" : "migr_park_at_copy";
  if (unbind) hot_list = '{x};
  else hot_list = '{0};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{x};
  stim.live_target = 30;
  start_gen(600);
  wait_sent();
  migr_limits = 0;
  for (int gap = 0; gap < 48; gap++) begin
    longint seen_hs = epoch_hs;
    longint taken;
    int moved;
    int guard = 0;

    // The move under test
    migr_request(x, !unbind);
    migr_marker();
    while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
    hold_until = epoch_hs + gap;
    taken = msgs_taken;
    start_gen(40);
    while (msgs_taken == taken && guard++ < 100000) @(posedge clk);
    offsets[int'(last_hs - epoch_hs)] = 1;
    wait_sent();
    migr_settle(1, 1, $sformatf("%s gap %0d", what, gap), moved);

    // Back again with no messages of the instrument in flight
    migr_request(x, unbind);
    migr_marker();
    migr_settle(1, 1, $sformatf("%s gap %0d, return", what, gap), moved);
  end
  migr_report(what);
  $display("NOTE %s: %0d distinct offsets from the marker to the first message", what,
           offsets.num());
  if (offsets.num() < 40)
    error($sformatf("sweep reached %0d distinct offsets, expected at least 40", offsets.num()));
endtask

// MIGR_WORST against the times seen at the ports. With m_depth held, the ADDs of a cold
// instrument take every output credit but one, and a first marker takes the last, so the
// messages of x parked behind it cannot be replayed and its migration stays open. A second
// marker 1,500 cycles later binds y, which waits behind x. m_depth then lets a record through
// now and then, so x ends, MIGR_WORST is cleared, and y ends later. MIGR_WORST then holds the
// length of y, which must run from the second marker and not from the first.
task automatic t_migr_worst();
  int x = 5;
  int y = 6;
  int z = 3;
  longint first_hs;
  longint second_hs;
  longint released;
  longint x_seen;
  longint ended;
  longint seen_hs;
  bit [31:0] v;
  bit [31:0] count0;
  bit [31:0] after;
  bit [31:0] mid;
  bit [31:0] tick;
  int guard;
  int moved;
  hot_list = '{0};
  bringup(16);
  migr_start();
  count0 = migr_count_seen;
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{x, y, z};
  stim.live_target = 30;
  start_gen(3000);
  wait_sent();
  drain();
  migr_limits = 0;

  // Every output credit taken, the last one by the marker of x
  bp_depth_mode = 3;
  mid = stim.mid_price(z);
  tick = model.active[z].tick;
  for (int k = 0; k < `OB_OUTQ - 1; k++)
  send_add(z, k[0], 64'h5e00_0000 + 64'(k), k[0] ? mid + tick * (1 + k % 8) : mid - tick * (k % 8),
           32'(3 + k));
  migr_request(x, 1);
  seen_hs = epoch_hs;
  migr_marker();
  mid = stim.mid_price(x);
  tick = model.active[x].tick;
  for (int k = 0; k < 3; k++) send_add(x, 0, 64'h5e10_0000 + 64'(k), mid - tick * k, 32'(4 + k));
  guard = 0;
  while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
  first_hs = epoch_hs;
  wait_cycles(1500);
  csr_read(`OB_A_MIGR_COUNT, v);
  if (v != count0) error($sformatf("migration of inst %0d ended with no output credit", x));

  // y is requested by a second marker while x still migrates, with messages of its own
  migr_request(y, 1);
  seen_hs = epoch_hs;
  migr_marker();
  mid = stim.mid_price(y);
  tick = model.active[y].tick;
  for (int k = 0; k < 4; k++) send_add(y, 1, 64'h5e20_0000 + 64'(k), mid + tick * (1 + k), 32'(2 + k));
  guard = 0;
  while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
  second_hs = epoch_hs;
  wait_cycles(500);
  csr_read(`OB_A_MIGR_COUNT, v);
  if (v != count0) error($sformatf("migration of inst %0d ended with no output credit", x));

  // A record now and then, so x ends and the clear lands before y ends
  bp_pct = 3;
  bp_depth_mode = 1;
  released = cyc;
  guard = 0;
  do begin
    csr_read(`OB_A_MIGR_COUNT, v);
    if (++guard > 20000) begin
      error("migration of x never ended once m_depth moved");
      break;
    end
  end while (v == count0);
  x_seen = cyc;
  if (v != count0 + 1) error($sformatf("MIGR_COUNT rose by %0d, expected 1", v - count0));
  // y may end between the clear and the read, and then shows its own figures
  csr_write(`OB_A_MIGR_WORST, 0);
  csr_read(`OB_A_MIGR_WORST, v);
  csr_read(`OB_A_MIGR_COUNT, after);
  if (v != 0 && after == count0 + 1)
    error($sformatf("MIGR_WORST read 0x%08x after it was cleared", v));

  // y ends once its replays find credits
  guard = 0;
  do begin
    csr_read(`OB_A_MIGR_STATUS, v);
    if (++guard > 20000) begin
      error("MIGR_STATUS.BUSY never fell");
      break;
    end
  end while (v[0]);
  ended = cyc;
  bp_depth_mode = 0;
  bp_pct = 70;
  csr_read(`OB_A_MIGR_WORST, v);
  $display(
      "NOTE migr_worst: markers %0d cycles apart, MIGR_WORST %0d cycles, y owed from %0d, x seen ended at %0d, y ended by %0d",
      second_hs - first_hs, v[15:0], second_hs, x_seen, ended);
  if (v[15:0] == 0) error("MIGR_WORST shows no length for y");
  if (longint'(v[15:0]) < x_seen - second_hs - MIGR_SLACK)
    error($sformatf("MIGR_WORST %0d cycles, y waited at least %0d", v[15:0],
                    x_seen - second_hs - MIGR_SLACK));
  if (longint'(v[15:0]) > ended - second_hs + MIGR_SLACK)
    error($sformatf("MIGR_WORST %0d cycles, more than the %0d from the marker of y to its end",
                    v[15:0], ended - second_hs));
  migr_settle(2, 2, "migr_worst", moved);
  migr_report("migr_worst");
endtask

// FAULT and the interrupt, which the background traffic never changes, so they can be read
// while it runs (the sequence registers cannot)
task automatic fault_status();
  csr_check(`OB_A_FAULT);
  csr_check(`OB_A_IRQ_STATUS);
  if (!model.fault_valid || irq !== 1) error("fault not shown in FAULT and the interrupt");
endtask

// A side marked faulted moves both ways under traffic. Its records must stay stale on the new
// path until a CLEAR, and FAULT and the interrupt must name the first fault only.
task automatic t_migr_fault_side();
  int x = 3;
  int y = 9;
  hot_list = '{1};
  bringup(16);
  migr_start();
  rd_on = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  drv_period = 2;
  stim.insts = '{0, 1, 2, 4, 5, 6, 7, 8};
  start_gen(64'd1 << 40);
  for (int round = 0; round < 6; round++) begin
    int inst = (round < 4) ? x : y;
    bit [31:0] mid = stim.mid_price(inst);
    bit [31:0] tick = model.active[inst].tick;
    bit [63:0] base = 64'h5100_0000 + (64'(round) << 8);
    int from;
    int moved;
    int leave[$];
    int enter[$];

    // A book with one side pinned by a quantity overflow, on the path it has now
    if (round % 2 == 0) begin
      for (int k = 0; k < 12; k++)
      send_add(inst, k[0], base + 64'(k), k[0] ? mid + tick * (1 + k) : mid - tick * k,
               32'(3 + k));
      send_add(inst, round[1], base + 20, mid + (round[1] ? tick : 0), 32'hFFFF_FFFF);
      send_add(inst, round[1], base + 21, mid + (round[1] ? tick : 0), 32'hFFFF_FFFF);
      wait_injected();
    end

    // The move, with messages of the faulted side around the marker
    if (migr_hot_request(inst)) leave.push_back(inst);
    else enter.push_back(inst);
    foreach (leave[k]) migr_request(leave[k], 0);
    foreach (enter[k]) migr_request(enter[k], 1);
    from = stim.inj_data.size();
    migr_marker();
    send_msg(`OB_T_EXECUTE, inst, 0, base + 20, 0, 5);
    send_add(inst, round[1], base + 30, mid + (round[1] ? tick : 0), 9);
    send_add(inst, !round[1], base + 31, round[1] ? mid - 3 * tick : mid + 3 * tick, 4);
    send_msg(`OB_T_CANCEL, inst, 0, base + 30, 0, 2);
    filler_from(from);
    migr_settle(1, 1, $sformatf("migr_fault_side round %0d", round), moved);
    fault_status();

    // After the return trip the book is cleared, which ends the fault of its sides
    if (round % 2 == 1) begin
      send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
      send_add(inst, 0, base + 40, mid - tick, 6);
      wait_injected();
      if (round == 1) begin
        csr_write(`OB_A_IRQ_STATUS, 1);
        csr_check(`OB_A_FAULT);
        csr_check(`OB_A_IRQ_STATUS);
      end
    end
    wait_taken(200);
  end
  csr_write(`OB_A_IRQ_ENABLE, 0);
  gen_left = 0;
  migr_report("migr_fault_side");
endtask

// A side with a refill open moves both ways: its scan goes on across the copy, and its fills
// come after the marked point on the new path
task automatic t_migr_rescan();
  int x = 3;
  hot_list = '{1};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  for (int round = 0; round < 2; round++) begin
    bit [31:0] done;
    bit [31:0] aborted;
    int fills;
    int moved;
    int leave[$];
    int enter[$];
    deep_side(x, round, 130);
    wait_sent();
    drain();
    rescan_counts(done, aborted);
    fills = fills_of(x, round);
    delete_best(x, round, 40);
    wait_sent();
    expect_scan_pending($sformatf("migr_rescan round %0d", round));
    stim.insts = '{0, 2, 4, 5};
    start_gen(64'd1 << 40);
    if (migr_hot_request(x)) leave.push_back(x);
    else enter.push_back(x);
    foreach (leave[k]) migr_request(leave[k], 0);
    foreach (enter[k]) migr_request(enter[k], 1);
    migr_marker();
    send_add(x, round[0], 64'(rescan_id++), rescan_price(x, round, 30), 5);
    send_msg(`OB_T_DELETE, x, 0, 64'(rescan_id - 1), 0, 0);
    migr_settle(1, 1, $sformatf("migr_rescan round %0d", round), moved);
    gen_left = 0;
    wait_sent();
    expect_refill(x, round, fills, done, $sformatf("migr_rescan round %0d", round));
  end
  migr_report("migr_rescan");
endtask

// Book reset while migrations run under traffic, at several points of a migration: every
// migration and held message is dropped, every engine reads unbound and the migration registers
// read 0, and after bring-up the binding follows the requests again
task automatic t_migr_book_reset();
  int first[$] = '{0, 1, 2, 3};
  for (int round = 0; round < 4; round++) begin
    bit [31:0] v;
    int guard = 0;
    int moved;
    int leave[$];
    int enter[$];
    hot_list = first;
    bringup(32);
    migr_start();
    rd_on = 1;
    drv_period = 2;
    start_gen(64'd1 << 40);
    wait_taken(1500);

    // Four unbinds and four binds, reset after a swept delay once the first has started
    leave = first;
    enter = '{8, 9, 10, 11};
    foreach (leave[k]) migr_request(leave[k], 0);
    foreach (enter[k]) migr_request(enter[k], 1);
    migr_marker();
    do begin
      csr_read(`OB_A_MIGR_STATUS, v);
      if (++guard > 20000) begin
        error("MIGR_STATUS.BUSY never rose after the marker");
        break;
      end
    end while (!v[0]);
    wait_cycles(7 * round);
    csr_read(`OB_A_MIGR_COUNT, v);
    $display("NOTE migr_book_reset round %0d: book reset after %0d marked points", round,
             v - migr_count_seen);
    pause_feed();
    book_reset({$urandom(), $urandom(), $urandom(), $urandom()});
    gen_left = 0;
    for (int e = 0; e < ENGINES; e++) csr_check(12'(`OB_A_BIND_BASE + 4 * e));
    csr_read(`OB_A_MIGR_STATUS, v);
    if (v != 0) error($sformatf("MIGR_STATUS 0x%08x after book reset", v));
    csr_read(`OB_A_MIGR_COUNT, v);
    if (v != 0) error($sformatf("MIGR_COUNT %0d after book reset", v));
    csr_read(`OB_A_MIGR_WORST, v);
    if (v != 0) error($sformatf("MIGR_WORST 0x%08x after book reset", v));
    drv_pause = 0;

    // The binding follows the requests again after bring-up
    hot_list = '{4, 5};
    bringup(32);
    migr_start();
    start_gen(64'd1 << 40);
    wait_taken(500);
    migr_move('{4}, '{12, 13}, $sformatf("migr_book_reset round %0d, after the reset", round));
    gen_left = 0;
    wait_sent();
    drain();
    if (round < 3) begin
      pause_feed();
      book_reset({$urandom(), $urandom(), $urandom(), $urandom()});
      drv_pause = 0;
    end
  end
  migr_report("migr_book_reset");
endtask

// ISSUE WATCH
// Cycle at which each of two messages, named by instrument and order ID, first issues
bit issue_watch_on = 0;
bit [15:0] issue_watch_inst[2];
bit [63:0] issue_watch_id[2];
longint issue_watch_at[2];

always @(posedge clk) begin
  if (issue_watch_on && dut.u_hzd.iss_valid && dut.u_hzd.iss_op[`OB_OP_IS_MSG]) begin
    for (int k = 0; k < 2; k++)
    if (issue_watch_at[k] < 0 && dut.u_hzd.iss_op[`OB_OP_INST] == issue_watch_inst[k] &&
        dut.u_hzd.iss_op[`OB_OP_ID] == issue_watch_id[k])
      issue_watch_at[k] = cyc;
  end
end

// A marker moves x, and once x parks a message of x and then one of y go in back to back. The
// message of x is held until the copy has been written, so the one of y reaches the order table
// first, and the model takes the two in that order.
task automatic table_order_trial(int x, bit hot, bit [3:0] type_x, bit [63:0] id_x, int y,
                                 bit [3:0] type_y, bit [63:0] id_y, string what);
  int guard = 0;
  int moved;
  bit [31:0] full_before = model.rej_count[`OB_R_TABLE_FULL];
  // The two go in once ob_migr has seen the marker's new hot list, so that the message of x
  // reaches C2 a few cycles after the start and well before the copy has been written.
  migr_request(x, hot);
  migr_marker();
  while (dut.u_migr.settle_reg == 0 && !dut.u_migr.park_valid && guard++ < 100000)
    @(posedge clk);
  if (guard >= 100000) begin
    error($sformatf("%s: ob_migr never saw the marker", what));
    return;
  end
  issue_watch_inst = '{16'(x), 16'(y)};
  issue_watch_id = '{id_x, id_y};
  issue_watch_at = '{-1, -1};
  issue_watch_on = 1;
  defer_inst = x;
  stim.send_msg(type_x, x, 0, id_x, (type_x == `OB_T_ADD) ? 400000 : 0,
                (type_x == `OB_T_ADD) ? 5 : 0);
  stim.send_msg(type_y, y, 0, id_y, (type_y == `OB_T_ADD) ? 400000 : 0,
                (type_y == `OB_T_ADD) ? 5 : 0);
  migr_settle(1, 1, what, moved);
  drain();
  issue_watch_on = 0;
  if (defer_inst >= 0 || defer_full) error($sformatf("%s: the model never took the held message", what));
  if (issue_watch_at[0] < 0 || issue_watch_at[1] < 0)
    error($sformatf("%s: a watched message never issued", what));
  else if (issue_watch_at[1] >= issue_watch_at[0])
    error($sformatf("%s: the message of %0d issued %0d cycles after the held one of %0d", what, y,
                    issue_watch_at[1] - issue_watch_at[0], x));
  $display("NOTE %s: the message of %0d issued %0d cycles ahead of the held one, %0d TABLE_FULL",
           what, y, issue_watch_at[0] - issue_watch_at[1],
           model.rej_count[`OB_R_TABLE_FULL] - full_before);
endtask

// Held messages of a migrating instrument against later messages of another instrument on a
// full bucket with the CAM full, where the table's order decides the outcome (design review
// R36, Meeting points). In stream order the three trials give the opposite outcome each time.
task automatic t_migr_table_order();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  int x = 5;
  int y = 6;
  int k = 7;
  int target;
  int other;
  bit [63:0] probe = {$urandom(), $urandom()};
  bit [63:0] ids_x[$];
  bit [63:0] ids_y[$];
  bit [63:0] ids_k[$];
  bit [63:0] ids_other[$];
  bit [31:0] full_before;
  wait_init();
  book_reset(key);
  hot_list = '{};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 1;

  // Keys of x, y and k in one bucket, and keys of y in a second one
  target = bucket_of(key, 16'(x), probe);
  while (ids_x.size() < 3) begin
    if (bucket_of(key, 16'(x), probe) == target) ids_x.push_back(probe);
    probe++;
  end
  while (ids_y.size() < 3) begin
    if (bucket_of(key, 16'(y), probe) == target) ids_y.push_back(probe);
    probe++;
  end
  while (ids_k.size() < WAYS - 2 + CAM) begin
    if (bucket_of(key, 16'(k), probe) == target) ids_k.push_back(probe);
    probe++;
  end
  other = (target + 1) % (1 << `OB_BUCKET_W);
  while (ids_other.size() < WAYS + 1) begin
    if (bucket_of(key, 16'(y), probe) == other) ids_other.push_back(probe);
    probe++;
  end
  $display("NOTE migr_table_order: buckets %0d and %0d", target, other);

  // Bucket full with one order of x and one of y, and the CAM full
  send_add(x, 0, ids_x[0], 400000, 5);
  send_add(y, 0, ids_y[0], 400000, 5);
  foreach (ids_k[n]) send_add(k, n[0], ids_k[n], 32'(400000 + 100 * (n % 40)), 5);
  drain();
  if (model.cam_used != CAM) error($sformatf("setup left %0d CAM entries used", model.cam_used));

  // A held DELETE of x frees a way that a later ADD of y misses
  full_before = model.rej_count[`OB_R_TABLE_FULL];
  table_order_trial(x, 1, `OB_T_DELETE, ids_x[0], y, `OB_T_ADD, ids_y[1],
                    "migr_table_order, held DELETE against a later ADD");
  if (model.rej_count[`OB_R_TABLE_FULL] != full_before + 1 || model.is_live(16'(y), ids_y[1]))
    error("held DELETE against a later ADD: the later ADD was not rejected");

  // The bucket full again, then a held ADD of x takes the way that a later DELETE of y frees
  send_add(y, 0, ids_y[2], 400000, 5);
  drain();
  full_before = model.rej_count[`OB_R_TABLE_FULL];
  table_order_trial(x, 0, `OB_T_ADD, ids_x[1], y, `OB_T_DELETE, ids_y[0],
                    "migr_table_order, held ADD against a later DELETE");
  if (model.rej_count[`OB_R_TABLE_FULL] != full_before)
    error("held ADD against a later DELETE: the held ADD was not placed");
  if (!model.is_live(16'(x), ids_x[1])) error("held ADD against a later DELETE: order not live");

  // A second full bucket and one free CAM entry, which a later ADD of y takes from a held ADD
  // of x
  for (int n = 0; n < WAYS; n++) send_add(y, 0, ids_other[n], 400000, 5);
  send_msg(`OB_T_DELETE, k, 0, ids_k[WAYS], 0, 0);
  drain();
  if (model.cam_used != CAM - 1) error($sformatf("%0d CAM entries used, expected %0d",
                                               model.cam_used, CAM - 1));
  full_before = model.rej_count[`OB_R_TABLE_FULL];
  table_order_trial(x, 1, `OB_T_ADD, ids_x[2], y, `OB_T_ADD, ids_other[WAYS],
                    "migr_table_order, two full buckets and one CAM entry");
  if (model.rej_count[`OB_R_TABLE_FULL] != full_before + 1 || model.is_live(16'(x), ids_x[2]))
    error("two full buckets and one CAM entry: the held ADD was not the one rejected");
  if (defer_done != 3) error($sformatf("%0d held messages taken out of order, expected 3",
                                       defer_done));
  migr_report("migr_table_order");
endtask

// FILL WATCH
// Starts of a migration of the watched instrument with one of its fills in flight, and cycles in
// which its copy waits while such a fill is in flight
int fill_watch_inst = -1;
int fill_watch_starts = 0;
int fill_watch_waits = 0;

always @(posedge clk) begin
  if (fill_watch_inst >= 0 && dut.u_rescan.fill_flight_reg &&
      int'(dut.u_rescan.inst_reg) == fill_watch_inst) begin
    if (dut.u_migr.start && int'(dut.u_migr.next_inst) == fill_watch_inst) fill_watch_starts++;
    if (dut.u_migr.copy_req_valid && !dut.u_migr.copy_req_ready &&
        int'(dut.u_migr.copy_inst_reg) == fill_watch_inst)
      fill_watch_waits++;
  end
end

// Markers move an instrument back and forth while its refill issues fills, each sent a swept
// number of cycles after a fill issued, so that migrations start with a fill in flight on the
// old path (design review R37). The copy waits for it, and the FILL records and the records of
// later messages, checked against the model, show the level it appended on the new path.
task automatic t_migr_fill_copy();
  int x = 3;
  int side = 0;
  int trials = 0;
  hot_list = '{1};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  fill_watch_inst = x;
  for (int round = 0; round < 8 && fill_watch_waits == 0 || round < 3; round++) begin
    int fills_before;
    int guard = 0;
    if (round > 0) send_msg(`OB_T_CLEAR, x, 0, 0, 0, 0);
    deep_side(x, side, 130);
    drain();
    fills_before = fills_of(x, side);
    delete_best(x, side, 40);
    wait_sent();
    while (fills_of(x, side) == fills_before && guard++ < 200000) @(posedge clk);
    if (fills_of(x, side) == fills_before) begin
      error($sformatf("migr_fill_copy round %0d: the refill issued no fill", round));
      break;
    end
    for (int n = 0; n < 4; n++) begin
      int moved;
      bit issued = 0;
      migr_request(x, !migr_hot_request(x));
      guard = 0;
      while (!issued && guard++ < 2000) begin
        @(posedge clk);
        issued = dut.u_hzd.fill_req_valid && dut.u_hzd.fill_req_ready &&
            int'(dut.u_hzd.fill_req_op[`OB_OP_INST]) == x;
      end
      if (!issued) begin
        migr_marker();
        migr_settle(1, 1, $sformatf("migr_fill_copy round %0d after the fills", round), moved);
        break;
      end
      wait_cycles(trials % 8);
      migr_marker();
      migr_settle(1, 1, $sformatf("migr_fill_copy round %0d trial %0d", round, n), moved);
      trials++;
    end
    wait_refills();
  end
  drain();
  $display("NOTE migr_fill_copy: %0d trials, %0d starts with a fill in flight, %0d cycles of a copy waiting for it",
           trials, fill_watch_starts, fill_watch_waits);
  if (fill_watch_starts == 0 || fill_watch_waits == 0)
    error("no migration started with a fill of its instrument in flight");
  fill_watch_inst = -1;
  migr_report("migr_fill_copy");
endtask

// MIGRATION WINDOWS
// With the FIFO empty and the check stages moving at its handshake, a marker acts in the third
// cycle after it and the move starts at most four cycles later. A message of the moving
// instrument taken more than this many cycles after the marker's handshake leaves C0 three
// cycles after its own handshake, so it leaves the check stage after the start.
localparam int MIGR_START_MARGIN = 4;
localparam int MIGR_IDLE_WAIT = 40;  // cycles for the issue queue to empty after the FIFO

// Handshake cycles of directed messages of two instruments, by order ID, and of the latest
// SNAP_END of the first
int window_inst = -1;
int window_other = -1;
longint window_hs[bit [63:0]];
longint window_snap_end = -1;

always @(posedge clk) begin
  if (window_inst >= 0 && s_msg_tvalid && s_msg_tready) begin
    if (int'(s_msg_tdata[`OB_MSG_INST]) == window_inst &&
        s_msg_tdata[`OB_MSG_TYPE] == `OB_T_SNAP_END)
      window_snap_end = cyc;
    else if (int'(s_msg_tdata[`OB_MSG_INST]) == window_inst ||
             int'(s_msg_tdata[`OB_MSG_INST]) == window_other)
      window_hs[s_msg_tdata[`OB_MSG_ID]] = cyc;
  end
end

// Engine of the next move of inst with no other move owed: its own engine for an unbind, and
// the lowest free one for a bind
function automatic int move_engine(int inst);
  int e = model.engine_of(inst);
  if (e >= 0) return e;
  for (int k = 0; k < ENGINES; k++) if (!model.bind_v[k]) return k;
  return -1;
endfunction

// Reads BIND e until its BOUND bit differs from was_bound, and gives the cycle at which the last
// read that still showed the old value was asked. The copy was taken after that cycle.
task automatic copy_seen(int e, bit was_bound, output longint last_old, input string what);
  bit [31:0] v;
  longint asked;
  int guard = 0;
  last_old = -1;
  forever begin
    asked = cyc;
    csr_read(12'(`OB_A_BIND_BASE + 4 * e), v);
    if (v[31] != was_bound) break;
    last_old = asked;
    if (++guard > 5000) begin
      error($sformatf("%s: BIND %0d never changed after the marker", what, e));
      break;
    end
  end
endtask

// True when a watched message was taken after the start and before the copy was taken
function automatic bit in_window(bit [63:0] id, longint marker, longint last_old);
  if (!window_hs.exists(id)) return 0;
  return window_hs[id] > marker + MIGR_START_MARGIN && window_hs[id] < last_old;
endfunction

// Reads FIFO_LEVEL until it is zero, with nothing entering meanwhile
task automatic fifo_wait_empty(string what);
  int now;
  int high;
  int guard = 0;
  do begin
    fifo_level(now, high);
    if (++guard > 2000) begin
      error($sformatf("%s: input FIFO never emptied, %0d entries", what, now));
      break;
    end
  end while (now != 0);
endtask

// Waits until the queued messages have been sent, the FIFO reads empty and the issue queue has
// had time to empty
task automatic wait_idle(string what);
  while (stim.inj_data.size() > 0 || s_msg_tvalid) @(posedge clk);
  fifo_wait_empty(what);
  wait_cycles(MIGR_IDLE_WAIT);
endtask

// ORDER BY MARKER AGE
localparam int ORDER_AGE_SHARE = 60;  // percent of the messages on a in the second part
localparam int ORDER_POLL = 128;  // cycles between the reads of BIND 0 and 1

bit order_stop = 0;
longint order_b_seen = -1;

// Design review R48. First a deterministic case: with m_depth
// held, the unbind of a, owed from a marker that also owes the bind of b, cannot end, and a
// second marker requests a again. Once m_depth moves, the bind of b (the older marker) must
// take engine 0 ahead of the bind of a, although a is the lower instrument. Then the case of
// the review at the rated input with the outputs ready: a takes most messages and software
// toggles its request as fast as COMMIT allows after a marker in which b is requested with an
// engine free. The bind of b must be seen within MIGR_LIMIT cycles of its marker, and the
// binding must end as the model has it, b on engine 0 and a on engine 1. Whether a toggle came
// while a migration ran is only counted, because a COMMIT and its marker can take longer than
// a migration of a.
task automatic t_migr_order_age();
  int a = 1;
  int b = 100;
  int z = 3;
  bit [31:0] v;
  bit [31:0] bind0;
  bit [31:0] bind1;
  bit [31:0] count0;
  bit [31:0] mid;
  bit [31:0] tick;
  longint seen_hs;
  longint m1_hs;
  int guard;
  int moved;
  int toggles = 0;
  int toggles_busy = 0;
  longint toggle_first = 0;
  hot_list = '{a};
  bringup(128);
  migr_start();
  count0 = migr_count_seen;
  rd_on = 1;
  drv_period = 2;
  drain();
  migr_limits = 0;

  // HELD UNBIND
  // Every output credit taken, the last one by the marker
  bp_depth_mode = 3;
  mid = stim.mid_price(z);
  tick = model.active[z].tick;
  for (int k = 0; k < `OB_OUTQ - 1; k++)
  send_add(z, k[0], 64'h6100_0000 + 64'(k), k[0] ? mid + tick * (1 + k % 8) : mid - tick * (k % 8),
           32'(3 + k));
  migr_request(b, 1);
  migr_request(a, 0);
  if (migr_moves() != 2) error($sformatf("%0d moves predicted at the first marker", migr_moves()));
  // Messages of a right behind the marker, held with no credit to replay them
  seen_hs = epoch_hs;
  migr_marker();
  mid = stim.mid_price(a);
  tick = model.active[a].tick;
  for (int k = 0; k < 3; k++) send_add(a, 0, 64'h6110_0000 + 64'(k), mid - tick * k, 32'(4 + k));
  guard = 0;
  while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
  wait_cycles(300);
  csr_read(`OB_A_MIGR_COUNT, v);
  if (v != count0) error("the unbind of a ended with m_depth held");

  // The second marker acts while that unbind runs
  migr_request(a, 1);
  seen_hs = epoch_hs;
  migr_marker();
  guard = 0;
  while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
  wait_cycles(300);
  csr_read(`OB_A_EPOCH, v);
  if (v[15:0] != 16'(migr_epoch - 1))
    error($sformatf("EPOCH reads %0d with m_depth held, the second marker %0d has not acted",
                    v[15:0], 16'(migr_epoch - 1)));
  csr_read(`OB_A_MIGR_COUNT, v);
  if (v != count0) error("the unbind of a ended before the second marker acted");

  // m_depth moves again, and the first engine bound must be engine 0 with b. Engine 0 can
  // still show a until the unbind takes its copy, which waits for the messages of a queued on
  // the engine, so the binding is read only once MIGR_COUNT shows that the unbind has ended.
  csr_read(`OB_A_BIND_BASE, bind0);
  $display("NOTE migr_order_age: BIND 0 0x%08x with m_depth held", bind0);
  bp_depth_mode = 0;
  guard = 0;
  do begin
    csr_read(`OB_A_MIGR_COUNT, v);
    if (++guard > 20000) begin
      error("the unbind of a never ended after m_depth moved");
      break;
    end
  end while (v == count0);
  guard = 0;
  do begin
    csr_read(`OB_A_BIND_BASE, bind0);
    csr_read(`OB_A_BIND_BASE + 4, bind1);
    if (++guard > 20000) begin
      error("no engine was bound after m_depth moved");
      break;
    end
  end while (!bind0[31] && !bind1[31]);
  $display("NOTE migr_order_age: first binding seen after the held unbind, BIND 0 0x%08x, BIND 1 0x%08x",
           bind0, bind1);
  if (bind0 != {1'b1, 15'h0, 16'(b)})
    error($sformatf(
          "BIND 0 reads 0x%08x, expected inst %0d, whose bind is owed from the earlier marker",
          bind0, b));
  if (bind1[31] && !bind0[31])
    error($sformatf("inst %0d bound to engine 1 ahead of inst %0d", int'(bind1[15:0]), b));
  migr_settle(3, 3, "migr_order_age, held unbind", moved);

  // TOGGLES AT THE RATED INPUT
  migr_request(b, 0);
  migr_marker();
  migr_settle(1, 1, "migr_order_age, b released", moved);
  stim.insts.delete();
  for (int i = 0; i < 16; i++) if (i != a) stim.insts.push_back(i);
  stim.hot_inst = a;
  stim.hot_pct = ORDER_AGE_SHARE;
  stim.clear_hot_ok = 0;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  migr_request(b, 1);
  migr_request(a, 0);
  pause_feed();
  fifo_wait_empty("migr_order_age, first marker");
  seen_hs = epoch_hs;
  migr_marker();
  drv_pause = 0;
  guard = 0;
  while (epoch_hs == seen_hs && guard++ < 100000) @(posedge clk);
  m1_hs = epoch_hs;
  order_stop = 0;
  order_b_seen = -1;
  fork
    begin
      while (!order_stop) begin
        bit [31:0] r0;
        bit [31:0] r1;
        csr_read(`OB_A_BIND_BASE, r0);
        csr_read(`OB_A_BIND_BASE + 4, r1);
        if (order_b_seen < 0 && ((r0[31] && r0[15:0] == 16'(b)) || (r1[31] && r1[15:0] == 16'(b))))
          order_b_seen = cyc;
        wait_cycles(ORDER_POLL);
      end
    end
    begin
      toggle_first = cyc;
      // Each toggle waits until its marker has acted (EPOCH), so that the commit lands after it
      while (cyc < m1_hs + 3 * MIGR_LIMIT / 2 || !migr_hot_request(a)) begin
        guard = 0;
        do begin
          csr_read(`OB_A_EPOCH, v);
          if (++guard > 20000) begin
            error("a marker never acted");
            break;
          end
        end while (v[15:0] != 16'(migr_epoch - 1));
        migr_request(a, !migr_hot_request(a));
        csr_read(`OB_A_MIGR_STATUS, v);
        if (v[0]) toggles_busy++;
        migr_marker();
        toggles++;
      end
      order_stop = 1;
    end
  join
  $display(
      "NOTE migr_order_age: %0d toggles of inst %0d, one every %0d cycles, %0d sent with MIGR_STATUS.BUSY high, bind of %0d first seen %0d cycles after its marker",
      toggles, a, (cyc - toggle_first) / (toggles > 0 ? toggles : 1), toggles_busy, b,
      (order_b_seen < 0) ? -1 : order_b_seen - m1_hs);
  if (order_b_seen < 0) error($sformatf("bind of inst %0d never seen during the toggles", b));
  else if (order_b_seen > m1_hs + MIGR_LIMIT + ORDER_POLL + MIGR_SLACK)
    error($sformatf("bind of inst %0d first seen %0d cycles after its marker, limit %0d", b,
                    order_b_seen - m1_hs, MIGR_LIMIT));
  migr_settle(2, toggles + 2, "migr_order_age, toggles", moved);
  gen_left = 0;
  migr_report("migr_order_age");
endtask

// HELD REJECTS
// BAD_TYPE and SEQ_STALE messages that name a migrating instrument are held with its other
// messages, so their REJECT records keep their place among its records, which the scoreboard
// checks in order. Each round waits until the FIFO and the issue queue are empty, then sends
// the marker and messages of x at the rated input, a few accepted ones first and then rejects
// among accepted ones, and counts the rejects taken between the start and the copy. The
// migration bounds are measured by migr_backlog_hold and not checked here.
task automatic t_migr_held_rejects();
  int x = 5;
  int held = 0;
  int sent = 0;
  hot_list = '{1};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  migr_limits = 0;
  stim.insts = '{0, 1, 2, 3, 4, 6, 7, 8};
  window_inst = x;
  for (int round = 0; round < 8; round++) begin
    string what = $sformatf("migr_held_rejects round %0d", round);
    bit [63:0] base = 64'h6a00_0000 + (64'(round) << 12);
    bit [31:0] mid = stim.mid_price(x);
    bit [31:0] tick = model.active[x].tick;
    int c = chan_of(x);
    int e;
    bit was_bound;
    longint marker;
    longint last_old;
    longint seen_hs;
    int moved;
    int in_round = 0;
    bit [63:0] tags[$];

    // A book and background traffic, then the burst
    for (int k = 0; k < 8; k++)
    send_add(x, k[0], base + 64'(k), k[0] ? mid + tick * (1 + k) : mid - tick * k, 32'(5 + k));
    for (int k = 0; k < 40; k++) begin
      beat_t d;
      bit last;
      stim.next(d, last);
      stim.inject(d, last);
    end
    wait_injected();
    if (migr_hot_request(x)) migr_request(x, 0);
    else migr_request(x, 1);
    e = move_engine(x);
    was_bound = model.engine_of(x) >= 0;
    wait_idle(what);

    // The marker, then messages of x with rejects among them
    window_hs.delete();
    seen_hs = epoch_hs;
    migr_marker();
    for (int k = 0; k < 24; k++) begin
      bit [63:0] id = base + 64'h200 + 64'(k);
      case ((k < 2) ? 0 : k % 3)
        0: send_add(x, 0, id, mid - tick * 32'(30 + k), 2);
        1: begin
          bit [3:0] typ = (round % 3 == 0) ? 4'd0 : (round % 3 == 1) ? 4'(11 + k % 5) : `OB_T_ADD;
          stim.inject(mk_beat(typ, 4'(c), peek_seq(c), 16'(x), 0, id, mid - tick * 40, 3, 0),
                      typ != `OB_T_ADD);
          tags.push_back(id);
          if (k % 4 == 0) send_msg(`OB_T_EXECUTE, x, 0, base + 64'(k % 8), 0, 1);
        end
        default: begin
          // A stale sequence on the channel of x, or on that of inst 0 once it is synchronized
          int sc = (k % 4 == 3 && model.sync[chan_of(0)]) ? chan_of(0) : c;
          stim.inject(mk_beat(`OB_T_ADD, 4'(sc), peek_seq(sc) - 1, 16'(x), 1, id, mid + tick * 40,
                              3, 0), 1);
          tags.push_back(id);
        end
      endcase
    end
    copy_seen(e, was_bound, last_old, what);
    marker = epoch_hs;
    if (marker == seen_hs) error($sformatf("%s: the marker was not taken before the copy", what));
    migr_settle(1, 1, what, moved);
    drain();
    foreach (tags[k]) if (in_window(tags[k], marker, last_old)) in_round++;
    sent += tags.size();
    held += in_round;
    $display("NOTE %s: %0d of %0d rejects of inst %0d taken between the start and the copy", what,
             in_round, tags.size(), x);
  end
  window_inst = -1;
  migr_report("migr_held_rejects");
  $display("NOTE migr_held_rejects: %0d of %0d rejects taken between the start and the copy", held,
           sent);
  if (model.rej_count[`OB_R_BAD_TYPE] == 0 || model.rej_count[`OB_R_SEQ_STALE] == 0)
    error("no BAD_TYPE or no SEQ_STALE reject was made");
  if (held == 0) error("no reject was taken between the start of a migration and its copy");
endtask

// STALE ACROSS THE COPY
// Changes of the stale state of x taken between the start of its migration and the copy: a gap
// on its channel carried by another instrument, by a held ADD of x and by a held reject of x,
// and snapshots, one of them with a gap inside it. Each held message carries the stale flag of
// its own check stage, and the copy carries that of the last m_bbo record of x, so the first
// held message after the change makes an m_bbo record although it changes no price. The
// scoreboard checks every record against the model, and each round ends with the stale flag of
// the model, of the last m_bbo record and of the read port against the rule.
task automatic t_migr_stale_copy();
  int x = 4;
  int y = 20;  // on the channel of x
  int landed = 0;
  bit want[6] = '{1, 0, 1, 1, 0, 1};
  hot_list = '{1};
  bringup(32);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  migr_limits = 0;
  stim.insts = '{0, 2, 3, 5, 6, 7, 8};
  window_inst = x;
  window_other = y;
  for (int round = 0; round < 6; round++) begin
    string what = $sformatf("migr_stale_copy round %0d", round);
    bit [63:0] base = 64'h6c00_0000 + (64'(round) << 12);
    bit [63:0] carrier = base + 64'h300;
    bit [31:0] mid = stim.mid_price(x);
    bit [31:0] tick = model.active[x].tick;
    int c = chan_of(x);
    bit snapshot = (round == 1 || round == 3 || round == 4);
    int e;
    bit was_bound;
    longint marker;
    longint last_old;
    longint seen_hs;
    longint at;
    int moved;

    // A book on the path x has now, background traffic, then the burst
    if (round == 0)
      for (int k = 0; k < 10; k++)
      send_add(x, k[0], base + 64'(k), k[0] ? mid + tick * (1 + k) : mid - tick * k, 32'(5 + k));
    for (int k = 0; k < 40; k++) begin
      beat_t d;
      bit last;
      stim.next(d, last);
      stim.inject(d, last);
    end
    wait_injected();
    migr_request(x, !migr_hot_request(x));
    e = move_engine(x);
    was_bound = model.engine_of(x) >= 0;
    wait_idle(what);

    // The marker, deep ADDs of x, the change of stale state as the third message, and deep ADDs
    // that change no price
    window_hs.delete();
    window_snap_end = -1;
    seen_hs = epoch_hs;
    migr_marker();
    for (int k = 0; k < (snapshot ? 0 : 2); k++)
    send_add(x, 0, base + 64'h200 + 64'(k), mid - tick * 32'(30 + k), 2);
    case (round)
      0: begin
        skip_seq(c, 3);
        send_add(y, 0, carrier, stim.mid_price(y) - model.active[y].tick * 5, 4);
      end
      2: begin
        skip_seq(c, 2);
        send_add(x, 0, carrier, mid - tick * 33, 4);
      end
      5: begin
        // Rejected for its price band, reason 5, which still marks the gap
        skip_seq(c, 4);
        send_add(x, 1, carrier, model.active[x].hi + tick, 4);
      end
      default: begin
        // The SNAP_END is the third message, and the book is filled again by ADDs after it
        send_msg(`OB_T_SNAP_BEGIN, x, 0, 0, 0, 0);
        if (round == 3) begin
          skip_seq(c, 3);
          send_add(y, 0, carrier, stim.mid_price(y) - model.active[y].tick * 5, 4);
        end else send_msg(`OB_T_SNAP_LEVEL, x, 0, base + 64'h310, mid - tick, 7);
        send_msg(`OB_T_SNAP_END, x, 0, 0, 0, 0);
        send_add(x, 0, base + 64'h311, mid - 2 * tick, 3);
        send_add(x, 1, base + 64'h312, mid + tick, 6);
      end
    endcase
    for (int k = 0; k < 8; k++)
    send_add(x, 0, base + 64'h400 + 64'(k), mid - tick * 32'(30 + k % 6), 1);
    copy_seen(e, was_bound, last_old, what);
    marker = epoch_hs;
    if (marker == seen_hs) error($sformatf("%s: the marker was not taken before the copy", what));
    migr_settle(1, 1, what, moved);
    drain();

    // Where the change landed against the start and the copy
    at = snapshot ? window_snap_end : (window_hs.exists(carrier) ? window_hs[carrier] : -1);
    if (at > marker + MIGR_START_MARGIN && at < last_old) landed++;
    $display("NOTE %s: change taken %0d cycles after the marker, copy seen after %0d, stale %0d",
             what, at - marker, last_old - marker, want[round]);
    expect_stale(x, want[round], 1, what);
  end
  window_inst = -1;
  window_other = -1;
  migr_report("migr_stale_copy");
  $display("NOTE migr_stale_copy: %0d of 6 changes taken between the start and the copy", landed);
  if (landed == 0) error("no change of stale state was taken between the start and the copy");
endtask

// BACKLOG AT A MARKER WITH THE FIFO EMPTY
// Design review R49. Every message is on x at the rated input, so each drain hold leaves a
// backlog of x in the FIFO. The commit of the next move is made while a migration runs, and
// once MIGR_COUNT shows its end the input stops until FIFO_LEVEL bits 9:0 read 0, and the next
// marker is the first beat after that read. The FIFO is then empty at the marker's handshake, as
// the migration bounds require, while the issue queue and the check stages can still hold
// messages of x. For each migration the test reads MIGR_WORST and checks bits 31:16 (cycles in
// which it held the check stage) against MIGR_STALL_LIMIT and bits 15:0 against MIGR_LIMIT,
// and gives the FIFO level read right after its end.
task automatic t_migr_backlog_hold();
  int x = 6;
  int rounds = 24;
  int backlog_worst = 0;
  int over = 0;
  int moved;
  bit [31:0] count;
  hot_list = '{0};
  bringup(16);
  migr_start();
  count = migr_count_seen;
  rd_on = 1;
  drv_period = 2;
  stim.insts = '{x};
  stim.live_target = 40;
  stim.span = 60;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  migr_request(x, !migr_hot_request(x));
  for (int round = 0; round < rounds; round++) begin
    string what = $sformatf("migr_backlog_hold round %0d", round);
    bit [31:0] v;
    int now;
    int high;
    int guard = 0;
    pause_feed();
    fifo_wait_empty(what);
    migr_marker();
    drv_pause = 0;

    // The next commit once the marker has acted, then the end of this migration
    do begin
      csr_read(`OB_A_EPOCH, v);
      if (++guard > 20000) begin
        error($sformatf("%s: the marker never acted", what));
        break;
      end
    end while (v[15:0] != 16'(migr_epoch - 1));
    if (round < rounds - 1) migr_request(x, !migr_hot_request(x));
    guard = 0;
    do begin
      csr_read(`OB_A_MIGR_COUNT, v);
      if (++guard > 20000) begin
        error($sformatf("%s: the migration never ended", what));
        break;
      end
    end while (v == count);
    fifo_level(now, high);
    if (v != count + 1) error($sformatf("%s: MIGR_COUNT rose by %0d, expected 1", what, v - count));
    count = v;
    csr_read(`OB_A_MIGR_WORST, v);
    csr_write(`OB_A_MIGR_WORST, 0);
    $display("NOTE %s: held the check stage %0d cycles, length %0d cycles, FIFO level %0d after the end",
             what, v[31:16], v[15:0], now);
    if (v[31:16] > MIGR_STALL_LIMIT) begin
      error($sformatf("%s: migration held the check stage %0d cycles, limit %0d", what, v[31:16],
                      MIGR_STALL_LIMIT));
      over++;
    end
    if (v[15:0] > MIGR_LIMIT)
      error($sformatf("%s: migration took %0d cycles, limit %0d", what, v[15:0], MIGR_LIMIT));
    if (int'(v[31:16]) > migr_worst_stall) migr_worst_stall = int'(v[31:16]);
    if (int'(v[15:0]) > migr_worst_time) migr_worst_time = int'(v[15:0]);
    if (now > backlog_worst) backlog_worst = now;
  end
  migr_count_seen = count;
  migr_limits = 0;
  migr_settle(0, 0, "migr_backlog_hold, end", moved);
  gen_left = 0;
  migr_total += rounds;
  migr_report("migr_backlog_hold");
  $display("NOTE migr_backlog_hold: FIFO level after an end up to %0d, %0d of %0d holds over %0d cycles",
           backlog_worst, over, rounds, MIGR_STALL_LIMIT);
  if (backlog_worst == 0) error("no drain hold left a backlog in the FIFO");
endtask

// SHARE OF ONE INSTRUMENT
localparam int SHARE_MIGRATIONS = 50;  // migrations at least, in every share (+MIGRATIONS)
localparam int SHARE_AFTER_FULL = 30;  // migrations at 100% once the FIFO has filled
localparam int SHARE_MAX = 400;  // migrations at most at 100% while the FIFO fills
localparam int SHARE_FULL_MARGIN = 8;  // FIFO entries below its size that count as full
localparam int SHARE_INSTS = 64;

// Waits until the EPOCH register shows the latest marker, which then has acted
task automatic migr_wait_acted(string what);
  bit [31:0] v;
  int guard = 0;
  do begin
    csr_read(`OB_A_EPOCH, v);
    if (++guard > 20000) begin
      error($sformatf("%s: the marker never acted", what));
      break;
    end
  end while (v[15:0] != 16'(migr_epoch - 1));
endtask

// Waits until MIGR_COUNT moves on from count, and gives its new value
task automatic migr_wait_end(bit [31:0] count, output bit [31:0] now, input string what);
  int guard = 0;
  do begin
    csr_read(`OB_A_MIGR_COUNT, now);
    if (++guard > 20000) begin
      error($sformatf("%s: the migration never ended", what));
      break;
    end
  end while (now == count);
endtask

// Instrument x takes pct percent of the messages at the rated input, the rest spread evenly
// over the other instruments, and moves between the cold path and an engine at every marker.
// Each marker goes in as soon as MIGR_COUNT shows the end of the previous migration, behind
// whatever backlog its drain hold left, and the commit of the next move is made once the marker
// has acted. At 100% the backlog never drains, so the run goes on until the FIFO is full and
// for SHARE_AFTER_FULL migrations after that. At each end the test checks both fields of
// MIGR_WORST, the cycles from the marker's handshake to the read that showed the end, and the
// cycles with s_msg_tready low since the traffic started with the FIFO empty against
// MIGR_STALL_LIMIT for each migration started since. The cycles of low s_msg_tready and of a
// beat waiting since the previous end are given for each migration.
task automatic t_migr_share(int pct);
  int x = 6;
  string what = $sformatf("migr_share_%0d", pct);
  bit [31:0] count;
  bit [31:0] v;
  int migrations = 0;
  int after_full = 0;
  int full_first = -1;
  int level_min_full = `OB_FIFO + 8;
  int level_worst = 0;
  longint stall_mark;
  longint low_mark;
  longint stall_worst = 0;
  longint low_worst = 0;
  longint span_worst = 0;
  int hold_worst = 0;
  int length_worst = 0;
  int over_input = 0;
  int over_hold = 0;
  int over_length = 0;
  int over_span = 0;
  int want = SHARE_MIGRATIONS;
  int moved;
  void'($value$plusargs("MIGRATIONS=%d", want));
  hot_list = '{1, 2, 3};
  bringup(SHARE_INSTS);
  migr_start();
  mlat_start(1, pct < 100, migr_count_seen);
  count = migr_count_seen;
  rd_on = 1;
  drv_period = 2;
  stim.live_target = 40;
  stim.span = 60;
  if (pct >= 100) stim.insts = '{x};
  else begin
    stim.insts.delete();
    for (int i = 0; i < SHARE_INSTS; i++) if (i != x) stim.insts.push_back(i);
    stim.hot_inst = x;
    stim.hot_pct  = pct;
  end
  wait_cycles(8);
  watch_tready = 1;
  tready_low = 0;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  migr_request(x, !migr_hot_request(x));
  stall_mark = input_stall;
  low_mark = tready_low;

  forever begin
    string step = $sformatf("%s migration %0d", what, migrations);
    longint marker_seen = epoch_hs;
    longint hs;
    longint span;
    longint stall;
    longint low;
    int now;
    int high;
    int guard = 0;

    // Marker behind the backlog, then the next commit once it has acted
    migr_marker();
    while (epoch_hs == marker_seen && guard++ < 100000) @(posedge clk);
    hs = epoch_hs;
    migr_wait_acted(step);
    migr_request(x, !migr_hot_request(x));

    // End of this migration and its figures
    migr_wait_end(count, v, step);
    span = cyc - hs;
    stall = input_stall - stall_mark;
    low = tready_low - low_mark;
    stall_mark = input_stall;
    low_mark = tready_low;
    if (v != count + 1) error($sformatf("%s: MIGR_COUNT rose by %0d, expected 1", step, v - count));
    count = v;
    fifo_level(now, high);
    csr_read(`OB_A_MIGR_WORST, v);
    csr_write(`OB_A_MIGR_WORST, 0);
    migrations++;
    $display("MIGR %s: input stall %0d cycles (s_msg_tready low %0d), MIGR_WORST stall %0d, length %0d, marker to end %0d, FIFO %0d",
             step, stall, low, v[31:16], v[15:0], span, now);

    if (tready_low > longint'(MIGR_STALL_LIMIT) * migrations) begin
      if (over_input == 0)
        error($sformatf("%s: s_msg_tready low in %0d cycles over %0d migrations, limit %0d each",
                        step, tready_low, migrations, MIGR_STALL_LIMIT));
      over_input++;
    end
    if (v[31:16] > MIGR_STALL_LIMIT) begin
      if (over_hold == 0)
        error($sformatf("%s: MIGR_WORST stall field read %0d cycles, limit %0d", step,
                        v[31:16], MIGR_STALL_LIMIT));
      over_hold++;
    end
    if (v[15:0] == 0 || v[15:0] > MIGR_LIMIT) begin
      if (over_length == 0)
        error($sformatf("%s: MIGR_WORST shows a length of %0d cycles, limit %0d", step, v[15:0],
                        MIGR_LIMIT));
      over_length++;
    end
    if (span > MIGR_LIMIT) begin
      if (over_span == 0)
        error($sformatf("%s: ended %0d cycles after the marker's handshake, limit %0d", step,
                        span, MIGR_LIMIT));
      over_span++;
    end
    if (stall > stall_worst) stall_worst = stall;
    if (low > low_worst) low_worst = low;
    if (span > span_worst) span_worst = span;
    if (int'(v[31:16]) > hold_worst) hold_worst = int'(v[31:16]);
    if (int'(v[15:0]) > length_worst) length_worst = int'(v[15:0]);
    if (now > level_worst) level_worst = now;
    if (full_first < 0 && now >= `OB_FIFO - SHARE_FULL_MARGIN) full_first = migrations;
    if (full_first >= 0) begin
      after_full++;
      if (now < level_min_full) level_min_full = now;
    end

    if (migrations >= want && (pct < 100 || after_full >= SHARE_AFTER_FULL)) break;
    if (migrations >= want && migrations >= SHARE_MAX) break;
  end

  // The move committed last, then the end of the traffic
  migr_count_seen = count;
  migr_marker();
  migr_settle(1, 1, $sformatf("%s, last marker", what), moved);
  watch_tready = 0;
  gen_left = 0;
  migr_total += migrations;

  $display("NOTE %s: %0d migrations, worst input stall %0d cycles per migration (s_msg_tready low up to %0d), worst MIGR_WORST stall %0d cycles and length %0d cycles, worst marker to end %0d cycles, FIFO level after an end up to %0d",
           what, migrations, stall_worst, low_worst, hold_worst, length_worst, span_worst,
           level_worst);
  if (full_first >= 0)
    $display("NOTE %s: FIFO full from migration %0d on, %0d migrations after that, level after an end at least %0d",
             what, full_first, after_full, level_min_full);
  $display("NOTE %s: s_msg_tready low in %0d cycles over %0d migrations", what, tready_low,
           migrations);
  if (over_input + over_hold + over_length + over_span > 0)
    error($sformatf(
          "%s: %0d ends over the input limit, %0d migrations over the MIGR_WORST stall limit, %0d over the length limit, %0d over the limit from the handshake",
          what, over_input, over_hold, over_length, over_span));
  if (pct >= 100 && after_full < SHARE_AFTER_FULL)
    error($sformatf("%s: the FIFO filled in none of %0d migrations (level up to %0d)", what,
                    migrations, level_worst));
endtask

// BACKLOG IN THE ISSUE QUEUE AT A MARKER
// Design review R49. Each round starts with the FIFO and the issue queue empty and sends a burst
// of messages of x at one per cycle with the marker right behind it, so that the check stages,
// the issue queue and, for the longer bursts, the FIFO hold a backlog of x at the marker. From
// the marker on the input runs at the rated rate, with x taking every message, 80% of them or
// none, until the migration has ended. Each migration is checked as in migr_share, and the FIFO
// high-water mark read right after the marker's handshake tells the bursts that left the FIFO
// empty, with the backlog only in the check stages and the issue queue, from the longer ones.
task automatic t_migr_queue_backlog();
  int x = 6;
  int bursts[9] = '{4, 8, 12, 16, 18, 20, 24, 32, 64};
  int shares[3] = '{100, 80, 0};
  bit [31:0] count;
  bit [31:0] v;
  longint stall_worst = 0;
  longint span_worst = 0;
  int hold_worst = 0;
  int length_worst = 0;
  int backlog_worst = 0;
  int empty_worst = 0;  // MIGR_WORST stall with the FIFO empty up to the marker
  int over = 0;
  int moved;
  hot_list = '{1, 2};
  bringup(16);
  migr_start();
  mlat_start(1, 1, migr_count_seen);
  count = migr_count_seen;
  rd_on = 1;
  drv_period = 2;
  stim.insts.delete();
  for (int i = 0; i < 16; i++) if (i != x) stim.insts.push_back(i);
  stim.hot_inst = x;
  stim.hot_pct = 0;
  stim.live_target = 40;
  stim.span = 60;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  watch_tready = 1;

  for (int round = 0; round < 27; round++) begin
    int burst = bursts[round%9];
    int share = shares[round/9];
    string step = $sformatf("migr_queue_backlog burst %0d, %0d%% after the marker", burst, share);
    longint gen_saved;
    longint marker_seen;
    longint stall_mark;
    longint low_mark;
    longint low;
    longint hs;
    longint span;
    longint stall;
    int now;
    int high;
    int at_marker;
    int guard = 0;
    bit bad = 0;
    migr_request(x, !migr_hot_request(x));

    // Quiet input, then the burst and the marker right behind it
    pause_feed();
    wait_idle(step);
    csr_write(`OB_A_FIFO_LEVEL, 0);
    gen_saved = gen_left;
    gen_left = 0;
    stim.hot_pct = 100;
    for (int k = 0; k < burst; k++) begin
      beat_t d;
      bit last;
      stim.next(d, last);
      stim.inject(d, last);
    end
    stim.hot_pct = share;
    migr_marker();
    marker_seen = epoch_hs;
    stall_mark = input_stall;
    low_mark = tready_low;
    drv_period = 1;
    drv_pause = 0;
    while (epoch_hs == marker_seen && guard++ < 100000) @(posedge clk);
    drv_period = 2;
    gen_left = gen_saved;
    hs = epoch_hs;

    // The high mark is taken alone, because while the FIFO fills it can trail the present
    // count by a cycle, which fifo_level refuses.
    csr_read(`OB_A_FIFO_LEVEL, v);
    at_marker = int'(v[25:16]);

    // End of the migration and its figures
    migr_wait_end(count, v, step);
    span = cyc - hs;
    stall = input_stall - stall_mark;
    low = tready_low - low_mark;
    if (v != count + 1) error($sformatf("%s: MIGR_COUNT rose by %0d, expected 1", step, v - count));
    count = v;
    fifo_level(now, high);
    csr_read(`OB_A_MIGR_WORST, v);
    csr_write(`OB_A_MIGR_WORST, 0);
    $display("MIGR %s: FIFO high-water %0d up to the marker and %0d up to the end, input stall %0d cycles (s_msg_tready low %0d), MIGR_WORST stall %0d, length %0d, marker to end %0d",
             step, at_marker, high, stall, low, v[31:16], v[15:0], span);
    if (low > MIGR_STALL_LIMIT) begin
      error($sformatf("%s: s_msg_tready low in %0d cycles since the FIFO was empty, limit %0d",
                      step, low, MIGR_STALL_LIMIT));
      bad = 1;
    end
    if (v[31:16] > MIGR_STALL_LIMIT) begin
      error($sformatf("%s: MIGR_WORST stall field read %0d cycles, limit %0d", step,
                      v[31:16], MIGR_STALL_LIMIT));
      bad = 1;
    end
    if (v[15:0] == 0 || v[15:0] > MIGR_LIMIT || span > MIGR_LIMIT) begin
      error($sformatf("%s: length %0d cycles in MIGR_WORST, %0d from the handshake, limit %0d",
                      step, v[15:0], span, MIGR_LIMIT));
      bad = 1;
    end
    over += bad;
    if (stall > stall_worst) stall_worst = stall;
    if (span > span_worst) span_worst = span;
    if (int'(v[31:16]) > hold_worst) hold_worst = int'(v[31:16]);
    if (int'(v[15:0]) > length_worst) length_worst = int'(v[15:0]);
    if (at_marker > backlog_worst) backlog_worst = at_marker;
    if (at_marker == 0 && int'(v[31:16]) > empty_worst) empty_worst = int'(v[31:16]);
    stim.hot_pct = 0;
    wait_taken(100);
  end
  migr_count_seen = count;
  migr_limits = 0;
  migr_settle(0, 0, "migr_queue_backlog, end", moved);
  watch_tready = 0;
  gen_left = 0;
  migr_total += 27;
  $display("NOTE migr_queue_backlog: 27 migrations, FIFO high-water up to %0d up to a marker, worst input stall %0d cycles, worst MIGR_WORST stall %0d cycles (%0d with the FIFO empty up to the marker) and length %0d cycles, worst marker to end %0d cycles, %0d migrations over a limit",
           backlog_worst, stall_worst, hold_worst, empty_worst, length_worst, span_worst, over);
  if (backlog_worst == 0) error("no burst left a backlog in the FIFO");
endtask

// EXECUTE HELD AHEAD OF A CLEAR
// A fresh order ID of inst whose bucket is none of the buckets listed
function automatic bit [63:0] id_outside(bit [127:0] key, int inst, int buckets[$],
                                         ref bit [63:0] probe);
  bit [63:0] id;
  do id = probe++; while (listed(buckets, bucket_of(key, 16'(inst), id)));
  return id;
endfunction

// Fresh order IDs of inst in bucket target, n of them
function automatic void ids_in_bucket(bit [127:0] key, int inst, int target, int n,
                                      ref bit [63:0] probe, ref bit [63:0] ids[$]);
  while (ids.size() < n) begin
    if (bucket_of(key, 16'(inst), probe) == target) ids.push_back(probe);
    probe++;
  end
endfunction

// Design review R44. A migration of x holds an EXECUTE of its order o and then its CLEAR in the
// replay queue, while an ADD of y to the bucket of o, sent right behind them, issues ahead of
// both. The bucket holds o and fifteen orders of k, and in the last two trials the CAM is full
// as well. In the order of the table the ADD finds o live, so it goes to the CAM or is rejected
// with TABLE_FULL, and the EXECUTE finds o. The model takes the messages in stream order with
// the ways of x held for other instruments, which gives the same outcome. The issue watch shows
// whether the ADD issued ahead of the EXECUTE, that is whether the trial reached its case.
task automatic t_migr_exec_clear();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  int x = 5;
  int y = 6;
  int k = 7;
  int filler = 8;
  bit [63:0] probe = {$urandom(), $urandom()};
  int full_buckets[$];
  int moved;
  wait_init();
  book_reset(key);
  hot_list = '{};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;

  for (int trial = 0; trial < 4; trial++) begin
    bit cam_full = trial >= 2;
    string what = $sformatf("migr_exec_clear trial %0d (%s, CAM %s)", trial,
                            migr_hot_request(x) ? "unbind" : "bind", cam_full ? "full" : "free");
    int target;
    bit [63:0] id_o;
    bit [63:0] id_y;
    bit [63:0] ids_k[$];
    bit [31:0] mid = stim.mid_price(x);
    bit [31:0] tick = model.active[x].tick;
    bit [31:0] unknown_before = model.rej_count[`OB_R_UNKNOWN];
    bit [31:0] full_before = model.rej_count[`OB_R_TABLE_FULL];

    // The CAM filled through one more full bucket of k
    if (trial == 2) begin
      bit [63:0] ids_c[$];
      int spill = int'($urandom() % BUCKETS);
      while (listed(full_buckets, spill)) spill = (spill + 1) % BUCKETS;
      full_buckets.push_back(spill);
      ids_in_bucket(key, k, spill, WAYS + CAM - model.cam_used, probe, ids_c);
      foreach (ids_c[n]) send_add(k, n[0], ids_c[n], 32'(600000 + 100 * (n % 40)), 5);
      drain();
      if (model.cam_used != CAM)
        error($sformatf("%s: the model holds %0d CAM entries, expected %0d", what, model.cam_used,
                        CAM));
    end

    // A bucket full with o and fifteen orders of k, and a small book of x elsewhere
    id_o = id_outside(key, x, full_buckets, probe);
    target = bucket_of(key, 16'(x), id_o);
    full_buckets.push_back(target);
    ids_in_bucket(key, k, target, WAYS - 1, probe, ids_k);
    do id_y = probe++; while (bucket_of(key, 16'(y), id_y) != target);
    send_add(x, 0, id_o, mid - tick, 10);
    foreach (ids_k[n]) send_add(k, n[0], ids_k[n], 32'(400000 + 100 * (n % 40)), 5);
    for (int j = 0; j < 6; j++)
      send_add(x, j[0], id_outside(key, x, full_buckets, probe),
               j[0] ? mid + tick * (1 + j) : mid - tick * (2 + j), 32'(3 + j));
    drain();
    if (model.bucket_used[target] != WAYS)
      error($sformatf("%s: the model holds %0d orders in bucket %0d, expected %0d", what,
                      model.bucket_used[target], target, WAYS));

    // Two messages of x on the old path, the marker, then the EXECUTE, the CLEAR and the ADD
    migr_request(x, !migr_hot_request(x));
    issue_watch_inst = '{16'(x), 16'(y)};
    issue_watch_id = '{id_o, id_y};
    issue_watch_at = '{-1, -1};
    issue_watch_on = 1;
    model.dead_hold[x] = 1;
    drv_period = 1;
    for (int j = 0; j < 2; j++)
      send_add(x, 1, id_outside(key, x, full_buckets, probe), mid + tick * (10 + j), 2);
    migr_marker();
    for (int j = 0; j < 4; j++)
      send_add(filler, j[0], id_outside(key, filler, full_buckets, probe),
               32'(300000 + 10 * j), 2);
    send_msg(`OB_T_EXECUTE, x, 0, id_o, 0, 3);
    send_msg(`OB_T_CLEAR, x, 0, 0, 0, 0);
    send_add(y, 0, id_y, 400000, 4);
    migr_settle(1, 1, what, moved);
    drain();
    issue_watch_on = 0;
    drv_period = 2;

    // The case reached, the outcome of the model, and the CAM count of the design
    if (issue_watch_at[0] < 0 || issue_watch_at[1] < 0)
      error($sformatf("%s: the EXECUTE or the ADD never issued", what));
    else if (issue_watch_at[1] >= issue_watch_at[0])
      error($sformatf("%s: the ADD of %0d issued %0d cycles after the held EXECUTE", what, y,
                      issue_watch_at[1] - issue_watch_at[0]));
    else
      $display("NOTE %s: the ADD of %0d issued %0d cycles ahead of the held EXECUTE", what, y,
               issue_watch_at[0] - issue_watch_at[1]);
    if (model.rej_count[`OB_R_UNKNOWN] != unknown_before)
      error($sformatf("%s: the model rejected the EXECUTE as UNKNOWN_ORDER", what));
    if (cam_full && (model.rej_count[`OB_R_TABLE_FULL] != full_before + 1 ||
                     model.is_live(16'(y), id_y)))
      error($sformatf("%s: the model did not reject the ADD with TABLE_FULL", what));
    if (!cam_full && (!model.is_live(16'(y), id_y) ||
                      !model.orders[model.okey(16'(y), id_y)].in_cam))
      error($sformatf("%s: the model did not place the ADD in the CAM", what));
    cam_expect(model.cam_used, model.cam_high, what);
    model.dead_release(x);
  end
  migr_report("migr_exec_clear");
endtask

// REFILL OF A BUSY INSTRUMENT
localparam int BUSY_STREAM = 60000;  // messages of x in one stream, one every two cycles

// A side of x falls below 32 kept levels with beyond orders while x takes every message at the
// rated input, and its stream goes on for about three laps of the scan. A fill never goes ahead
// of a message of its own instrument, so no FILL record of x may come while the stream runs.
// Once it stops the side must be refilled, each FILL record checked against the model, within
// the refill bound counted from the last message, which is one scan (RESCAN_QUIET) because no
// other side waits. The first round runs with x on the cold path and the second with x on an
// engine.
task automatic t_migr_busy_refill();
  int x = 5;
  hot_list = '{};
  bringup(16);
  migr_start();
  rd_on = 1;
  drv_period = 2;
  watch_inst = x;

  for (int round = 0; round < 2; round++) begin
    int side = round;
    string what = $sformatf("migr_busy_refill %s side %0d", round ? "hot" : "cold", side);
    bit [31:0] done;
    bit [31:0] aborted;
    bit [31:0] v;
    bit [31:0] other_price;
    bit [63:0] other_id;
    bit found;
    bit open_seen = 0;
    bit early = 0;
    int f0;
    int sent = 0;
    longint pause_at;
    longint refilled;

    // A deep side, and an order on the other side for the stream
    if (round == 1) migr_toggle(x, what);
    deep_side(x, side, 100);
    if (round == 0) deep_side(x, 1, 4);
    drain();
    other_price = level_price(x, 1 - side, 0);
    other_id = order_priced(x, 1 - side, other_price, found);
    if (!found) begin
      error($sformatf("%s: no order on side %0d for the stream", what, 1 - side));
      return;
    end
    rescan_counts(done, aborted);
    f0 = fills_of(x, side);

    // The deletes that leave the side short, then the stream right behind them
    delete_best(x, side, 40);
    while (sent < BUSY_STREAM) begin
      if (stim.inj_data.size() < 64) begin
        for (int n = 0; n < 256; n++)
          send_msg(`OB_T_MODIFY, x, 0, other_id, other_price, 32'(5 + (sent + n) % 2));
        sent += 256;
        if (sent >= BUSY_STREAM / 2 && !open_seen) begin
          csr_read(`OB_A_RESCAN_STATUS, v);
          open_seen = (v & 32'h0FFF_0001) != 0;
          if (!open_seen)
            error($sformatf("%s: RESCAN_STATUS 0x%08x in the stream shows no refill", what, v));
          open_seen = 1;
        end
      end
      @(posedge clk);
      if (!early && fills_of(x, side) != f0) begin
        error($sformatf("%s: FILL record of inst %0d while its stream runs", what, x));
        early = 1;
      end
    end
    wait_sent();
    pause_at = last_hs;
    if (!model.book[x][side].incomplete())
      error($sformatf("%s: the model needs no refill at the end of the stream", what));
    if (!early && fills_of(x, side) != f0)
      error($sformatf("%s: FILL record of inst %0d while its stream ran", what, x));

    // The refill once the stream has stopped
    while (model.book[x][side].incomplete() && cyc - pause_at <= RESCAN_QUIET) wait_cycles(64);
    refilled = watch_fill_last - pause_at;
    if (model.book[x][side].incomplete())
      error($sformatf("%s: side still short %0d cycles after the stream stopped", what,
                      cyc - pause_at));
    wait_refills();
    expect_refill(x, side, f0, done, what);
    $display("NOTE %s: %0d messages of inst %0d at the rated input with no FILL record, then %0d FILL records, the last %0d cycles after the last message",
             what, sent, x, fills_of(x, side) - f0, refilled);
  end
  watch_inst = -1;
  migr_report("migr_busy_refill");
endtask

// MESSAGES OF NO INSTRUMENT
localparam int NO_INST_ENABLED = 8;  // instruments 0 to 7 are enabled
localparam int NO_INST_LEAD = 60;  // ADDs of the other instrument ahead of the marker
localparam int NO_INST_MIDDLE = 30;  // messages of no instrument right behind it
localparam int NO_INST_TAIL = 40;  // ADDs of both instruments in turn behind them
localparam int NO_INST_COPY_LIMIT = 4 + 24;  // cycles from the marker acting to the copy

// One message of no instrument behind the marker that moves x. The random kind is an EPOCH with
// a random instrument field or an ADD with one at or above INST_COUNT. A third of them name x in
// the low bits of the field, as 2,049 does for instrument 1, and a third an enabled instrument.
function automatic string no_inst_message(string kind, int x, ref bit [63:0] id);
  int chan = int'($urandom() % CHANNELS);
  bit epoch = (kind == "epoch1");
  int field = INSTS + x;
  if (kind == "epoch1") field = x;
  if (kind == "random") begin
    epoch = $urandom() % 2;
    case ($urandom() % 3)
      0: field = x + INSTS * int'($urandom() % (65536 / INSTS));
      1: field = epoch ? int'($urandom() % 65536) : INSTS + int'($urandom() % (65536 - INSTS));
      default: field = int'($urandom() % NO_INST_ENABLED) + (epoch ? 0 : INSTS);
    endcase
    if (!epoch && field < INSTS) field += INSTS;
  end
  if (epoch)
    stim.inject(mk_beat(`OB_T_EPOCH, 4'(chan), stim.take_seq(chan), 16'(field), 0, 0, 0, 0,
                        migr_epoch++), 1);
  else
    stim.inject(mk_beat(`OB_T_ADD, 4'(chan), stim.take_seq(chan), 16'(field), 0, id++, 500, 1, 0),
                1);
  return $sformatf(" %s%0d", epoch ? "E" : "A", field);
endfunction

// Eight cold instruments with the band 0 to 1,000, and a commit that flips the hot request of x.
// From the start of a round m_depth_tready is low, and at the rated input come 60 ADDs of y, the
// marker that moves x, 30 messages of no instrument (EPOCH markers naming x, ADDs naming 2,049 or
// random fields, as +NO_INST chooses) and 40 ADDs of x and y in turn. m_depth_tready rises as the
// last of them is taken, before the marker has acted, so the migration runs at the rated input
// with both outputs ready and the messages of no instrument reach C2 right behind its start.
// They belong to no instrument, so the copy must not wait for them and they are not held back.
// Each round checks the copy against the marker at the register port, that the migration ends,
// its MIGR_WORST figures against the limits and the binding, and the scoreboard checks every
// record. +UNBIND=1 binds x with a marker of its own
// first, so the first round unbinds it, and every later round (+ROUNDS) flips it again.
task automatic t_migr_no_inst();
  int x = 1;
  int y = 2;
  string kind = "epoch1";
  int unbind = 0;
  int rounds = 1;
  int budget_worst = 0;
  int length_worst = 0;
  int moved;
  bit [63:0] id = 64'h7e00_0000;
  void'($value$plusargs("NO_INST=%s", kind));
  void'($value$plusargs("UNBIND=%d", unbind));
  void'($value$plusargs("ROUNDS=%d", rounds));
  if (kind != "epoch1" && kind != "inst2049" && kind != "random") begin
    error($sformatf("migr_no_inst: +NO_INST=%s is none of epoch1, inst2049 and random", kind));
    return;
  end
  hot_list = '{};
  wait_init();
  for (int i = 0; i < NO_INST_ENABLED; i++) dir_commit(i, entry(1, i % CHANNELS, 0, 1000, 1));
  apply_dir();
  open_intake();
  migr_start();
  drv_period = 2;

  // The bind ahead of an unbind, on a quiet input
  if (unbind) begin
    migr_request(x, 1);
    migr_marker();
    migr_settle(1, 1, "migr_no_inst, bind ahead of the unbind", moved);
    drain();
  end

  for (int round = 0; round < rounds; round++) begin
    bit hot = !migr_hot_request(x);
    string move = "unbind";
    string what;
    longint taken;
    longint acted;
    longint last_old;
    bit [15:0] marker_epoch;
    bit [31:0] v;
    string fields = "";
    int e;
    bit was_bound;
    int guard = 0;
    if (hot) move = "bind";
    what = $sformatf("migr_no_inst %s, %s of inst %0d, round %0d", kind, move, x, round);
    migr_request(x, hot);
    e = move_engine(x);
    was_bound = model.engine_of(x) >= 0;
    wait_idle(what);

    // m_depth stopped, then the input at the rated rate
    taken = msgs_taken;
    bp_depth_mode = 3;
    for (int k = 0; k < NO_INST_LEAD; k++)
    send_add(y, k[0], id++, k[0] ? 32'(600 + k % 8) : 32'(400 - k % 8), 32'(1 + k % 5));
    marker_epoch = migr_epoch;
    migr_marker();
    for (int k = 0; k < NO_INST_MIDDLE; k++) fields = {fields, no_inst_message(kind, x, id)};
    for (int k = 0; k < NO_INST_TAIL; k++)
    send_add(k[0] ? y : x, k[1], id++, k[1] ? 32'(550 + k % 4) : 32'(450 - k % 4), 32'(2 + k % 3));

    // m_depth ready again from the last handshake on, and the marker must not have acted
    while (msgs_taken < taken + NO_INST_LEAD + 1 + NO_INST_MIDDLE + NO_INST_TAIL) begin
      @(posedge clk);
      if (++guard > 100000) begin
        error($sformatf("%s: the input was never taken", what));
        break;
      end
    end
    bp_depth_mode = 0;
    csr_read(`OB_A_EPOCH, v);
    $display("NOTE %s: last handshake at cycle %0d, m_depth_tready high from then on, EPOCH %0d",
             what, last_hs, v[15:0]);
    if (kind == "random")
      $display("NOTE %s: messages of no instrument (E for EPOCH, A for ADD, with the field):%s",
               what, fields);
    if (v[15:0] >= marker_epoch)
      error($sformatf("%s: EPOCH read %0d as m_depth_tready rose, the marker %0d had acted", what,
                      v[15:0], marker_epoch));

    // The copy against the marker. The start comes at most four cycles after the marker acts, and
    // BIND changes in the cycle the copy is taken, so a read of the old binding that was asked
    // more than 28 cycles after a read of the new epoch was answered shows a late copy.
    guard = 0;
    while (v[15:0] < marker_epoch) begin
      csr_read(`OB_A_EPOCH, v);
      if (++guard > 20000) begin
        error($sformatf("%s: the marker never acted", what));
        break;
      end
    end
    acted = cyc;
    copy_seen(e, was_bound, last_old, what);
    if (last_old < 0)
      $display("NOTE %s: BIND %0d had changed by its first read, %0d cycles after EPOCH showed the marker",
               what, e, cyc - acted);
    else
      $display("NOTE %s: BIND %0d read unchanged %0d cycles after EPOCH showed the marker", what,
               e, last_old - acted);
    if (last_old - acted > NO_INST_COPY_LIMIT)
      error($sformatf("%s: BIND %0d read unchanged %0d cycles after EPOCH showed the marker, so the copy came more than 24 cycles after the start",
                      what, e, last_old - acted));

    // The end of the migration, its figures and the records
    migr_worst_time  = 0;
    migr_worst_stall = 0;
    migr_settle(1, 1, what, moved);
    drain();
    $display("NOTE %s: MIGR_WORST budget %0d issue cycles, length %0d cycles", what,
             migr_worst_stall, migr_worst_time);
    if (migr_worst_stall > budget_worst) budget_worst = migr_worst_stall;
    if (migr_worst_time > length_worst) length_worst = migr_worst_time;
  end
  migr_worst_stall = budget_worst;
  migr_worst_time  = length_worst;
  migr_report($sformatf("migr_no_inst %s", kind));
endtask
