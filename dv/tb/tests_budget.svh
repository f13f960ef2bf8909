// MIGRATIONS BEHIND A CLEAR THAT WAITS FOR ITS INCARNATIONS
localparam int BUDGET_INSTS = 16;
localparam int BUDGET_ROUNDS = 10;  // rounds of CLEARs that end in a wait (+ROUNDS)
localparam int BUDGET_CLEARS = 24;  // CLEARs and SNAP_BEGINs of x in one round, at most
localparam int BUDGET_WAIT_SEEN = 48;  // FIFO entries that show a CLEAR waiting at the rated input
localparam int BUDGET_AHEAD_MIN = 192;  // FIFO entries ahead of a marker sent behind a wait
localparam int BUDGET_AHEAD_MAX = 500;
localparam int BUDGET_SHOW = 8;  // failures printed in full
// The waiting CLEAR leaves the stage before C2 at most 80 cycles before its record is taken,
// because its record reaches the output queues within 40 cycles of the check stage and the
// queues ahead of it are empty after the wait. The marker sits at least BUDGET_AHEAD_MIN
// messages behind it, which leave the check stages at most one a cycle, so no migration of the
// marker starts within BUDGET_TAIL cycles of that record, and the low s_msg_tready cycles up to
// then belong to the wait, the FIFO-full cycles right after the release included.
localparam int BUDGET_RELEASE = 80;
localparam int BUDGET_TAIL = 64;
localparam int BUDGET_MARKED = 102;  // cycles from the start of a migration to its marked point

bit budget_on = 0;
longint budget_cyc = 0;
longint budget_low_from[$];  // runs of low s_msg_tready, first and last cycle
longint budget_low_to[$];
longint budget_wait_from[$];  // waits of CLEARs and SNAP_BEGINs, exempt from the input bound
longint budget_wait_to[$];
longint budget_mark_cyc[$];  // FIFO_LEVEL answers of zero with no migration running
bit [31:0] budget_mark_count[$];  // MIGR_COUNT at each of them
longint budget_epoch_hs = -1;
longint budget_key_hs[bit [35:0]];  // watched messages by channel and sequence
longint budget_key_out[bit [35:0]];  // cycle their m_depth record was taken
longint budget_hs_cyc[$];  // handshakes of the round, with the instrument (-1 for EPOCH)
int budget_hs_inst[$];
bit budget_flipped[int];
bit [31:0] budget_count = 0;

// Figures of the run
int budget_rounds_waited = 0;
int budget_rounds_short = 0;
int budget_rounds_dry = 0;
int budget_markers_behind = 0;
int budget_migr_behind = 0;
int budget_migr_owed_behind = 0;
int budget_migr_total = 0;
int budget_second_markers = 0;
longint budget_behind_min = -1;
longint budget_behind_max = 0;
longint budget_moving_behind = 0;
longint budget_wait_lows = 0;
int budget_lost_worst = 0;
int budget_length_worst = 0;
longint budget_excess_worst = -(longint'(1) << 40);
int budget_lost_over = 0;
int budget_length_over = 0;
int budget_stall_over = 0;

// WATCH
// Cycles are counted as the testbench counts them, from the cycle the watch starts
task automatic budget_watch();
  budget_cyc = cyc;
  fork
    forever begin
      @(posedge clk);
      budget_cyc++;
      if (!rst_n || !budget_on) continue;
      if (!s_msg_tready) begin
        int last = budget_low_to.size() - 1;
        if (last >= 0 && budget_low_to[last] == budget_cyc - 1) budget_low_to[last] = budget_cyc;
        else begin
          budget_low_from.push_back(budget_cyc);
          budget_low_to.push_back(budget_cyc);
        end
      end
      if (s_msg_tvalid && s_msg_tready) begin
        bit [35:0] key = {s_msg_tdata[`OB_MSG_CHAN], s_msg_tdata[`OB_MSG_SEQ]};
        bit epoch = s_msg_tdata[`OB_MSG_TYPE] == `OB_T_EPOCH;
        if (budget_key_hs.exists(key) && budget_key_hs[key] < 0) budget_key_hs[key] = budget_cyc;
        if (epoch) budget_epoch_hs = budget_cyc;
        budget_hs_cyc.push_back(budget_cyc);
        budget_hs_inst.push_back(epoch ? -1 : int'(s_msg_tdata[`OB_MSG_INST]));
      end
      if (m_depth_tvalid && m_depth_tready) begin
        bit [35:0] key = {m_depth_tdata[`OB_DREC_CHAN], m_depth_tdata[`OB_DREC_SEQ]};
        if (budget_key_out.exists(key) && budget_key_out[key] < 0)
          budget_key_out[key] = budget_cyc;
      end
    end
  join_none
endtask

// Low s_msg_tready cycles from a to b, both counted
function automatic longint budget_lows(longint a, longint b);
  longint n = 0;
  foreach (budget_low_from[k]) begin
    longint lo = (budget_low_from[k] > a) ? budget_low_from[k] : a;
    longint hi = (budget_low_to[k] < b) ? budget_low_to[k] : b;
    if (hi >= lo) n += hi - lo + 1;
  end
  return n;
endfunction

// The part of them that falls in a wait of a CLEAR or SNAP_BEGIN
function automatic longint budget_exempt(longint a, longint b);
  longint n = 0;
  foreach (budget_wait_from[k]) begin
    longint lo = (budget_wait_from[k] > a) ? budget_wait_from[k] : a;
    longint hi = (budget_wait_to[k] < b) ? budget_wait_to[k] : b;
    if (hi >= lo) n += budget_lows(lo, hi);
  end
  return n;
endfunction

// POLLING
task automatic budget_fifo(output int level);
  bit [31:0] v;
  csr_read(`OB_A_FIFO_LEVEL, v);
  level = int'(v[9:0]);
endtask

// Waits until the markers have acted and their migrations have ended, checks MIGR_COUNT against
// the moves owed, then reads FIFO_LEVEL until it shows the FIFO empty, which marks a cycle from
// which the input bound counts
task automatic budget_settle(int owed, string what);
  bit [31:0] v;
  int level;
  int guard = 0;
  wait_epochs();
  ctl.wait_migr();
  csr_read(`OB_A_MIGR_COUNT, v);
  if (v - budget_count != owed)
    error($sformatf("%s: MIGR_COUNT rose by %0d, %0d moves owed", what, v - budget_count, owed));
  budget_count = v;
  do begin
    if (guard % 2 == 1) @(posedge clk);
    budget_fifo(level);
    if (++guard > 20000) begin
      error($sformatf("%s: FIFO_LEVEL never read empty", what));
      break;
    end
  end while (level != 0);
  budget_mark_cyc.push_back(budget_cyc);
  budget_mark_count.push_back(budget_count);
endtask

// Migration section: MIGR_WORST bits 31:16 at most MIGR_STALL_LIMIT and bits 15:0 at most
// MIGR_LIMIT. Read with no migration running and then cleared, so no figure is lost.
task automatic budget_worst(int moved, string what);
  bit [31:0] v;
  csr_read(`OB_A_MIGR_WORST, v);
  csr_write(`OB_A_MIGR_WORST, 0);
  $display("NOTE %s: MIGR_WORST stall %0d, length %0d over %0d migrations", what, v[31:16],
           v[15:0], moved);
  if (int'(v[31:16]) > budget_lost_worst) budget_lost_worst = int'(v[31:16]);
  if (int'(v[15:0]) > budget_length_worst) budget_length_worst = int'(v[15:0]);
  if (v[31:16] > MIGR_STALL_LIMIT) begin
    if (budget_lost_over < BUDGET_SHOW)
      error($sformatf("%s: a migration cost its instrument %0d issue cycles (MIGR_WORST bits 31:16), limit %0d",
                      what, v[31:16], MIGR_STALL_LIMIT));
    budget_lost_over++;
  end
  if (v[15:0] > MIGR_LIMIT || (moved > 0 && v[15:0] == 0)) begin
    if (budget_length_over < BUDGET_SHOW)
      error($sformatf("%s: MIGR_WORST shows a length of %0d cycles after %0d migrations, limit %0d",
                      what, v[15:0], moved, MIGR_LIMIT));
    budget_length_over++;
  end
  if (moved == 0 && v != 0)
    error($sformatf("%s: MIGR_WORST read 0x%08x with no migration since it was cleared", what, v));
endtask

// Migration section: counted from any cycle with the input FIFO empty, s_msg_tready is low in
// at most MIGR_STALL_LIMIT cycles for each migration started since, apart from the waits of
// CLEAR and SNAP_BEGIN. Every mark and the present were taken with no migration running, so the
// migrations started between them are those that MIGR_COUNT counted.
function automatic void budget_stall_check(string what);
  longint now = budget_mark_cyc[budget_mark_cyc.size()-1];
  for (int k = 0; k < budget_mark_cyc.size() - 1; k++) begin
    longint lows = budget_lows(budget_mark_cyc[k], now);
    longint waits = budget_exempt(budget_mark_cyc[k], now);
    longint moved = longint'(budget_count - budget_mark_count[k]);
    longint excess = lows - waits - longint'(MIGR_STALL_LIMIT) * moved;
    if (excess > budget_excess_worst) budget_excess_worst = excess;
    if (excess > 0) begin
      if (budget_stall_over < BUDGET_SHOW)
        error($sformatf("%s: s_msg_tready low in %0d cycles since the FIFO read empty at cycle %0d, %0d of them in CLEAR waits, %0d migrations started since, limit %0d each",
                        what, lows, budget_mark_cyc[k], waits, moved, MIGR_STALL_LIMIT));
      budget_stall_over++;
      return;
    end
  end
endfunction

// MARKERS
// Commits the flips of up to n instruments of the pool that have not moved since the last
// settle, keeping the requests within the engines. No marker is between its handshake and its
// action while a commit runs, so the model and the block apply every commit at the next marker.
task automatic budget_flip(int pool[$], int n, ref int flipped[$]);
  int free[$];
  int requests = pick_requests();
  foreach (pool[k]) if (!budget_flipped.exists(pool[k])) free.push_back(pool[k]);
  while (flipped.size() < n && free.size() > 0) begin
    int at = int'($urandom() % free.size());
    int inst = free[at];
    bit hot = !migr_hot_request(inst);
    free.delete(at);
    if (hot && requests >= ENGINES) continue;
    migr_request(inst, hot);
    requests += hot ? 1 : -1;
    budget_flipped[inst] = 1;
    flipped.push_back(inst);
  end
endtask

function automatic string budget_list(int flips[$]);
  string text = "none";
  foreach (flips[k]) begin
    string item = $sformatf("%0d to the cold path", flips[k]);
    if (migr_hot_request(flips[k])) item = $sformatf("%0d to an engine", flips[k]);
    if (k == 0) text = item;
    else text = {text, ", ", item};
  end
  return text;
endfunction

task automatic budget_marker(string what, output longint hs);
  longint seen = budget_epoch_hs;
  int guard = 0;
  migr_marker();
  while (budget_epoch_hs == seen) begin
    @(posedge clk);
    if (++guard > 200000) begin
      error($sformatf("%s: marker never taken", what));
      break;
    end
  end
  hs = budget_epoch_hs;
endtask

// A CLEAR or SNAP_BEGIN of x, watched by its channel and sequence
function automatic bit [35:0] budget_clear(int x);
  int c = chan_of(x);
  bit [31:0] seq = next_seq(c);
  bit snap = $urandom() % 2;
  bit [35:0] key = {4'(c), seq};
  budget_key_hs[key]  = -1;
  budget_key_out[key] = -1;
  send(mk_beat(snap ? `OB_T_SNAP_BEGIN : `OB_T_CLEAR, 4'(c), seq, 16'(x), 0, 0, 0, 0, 0));
  if (snap) stim.snap_left[x] = int'($urandom() % (stim.snap_max + 1));
  return key;
endfunction

// ROUND
// The flips of the first marker are committed, then CLEARs and SNAP_BEGINs of x go in one at a
// time, each after the record of the one before, until one waits for its incarnations and the
// FIFO fills behind it. Once FIFO_LEVEL shows a backlog of BUDGET_AHEAD_MIN to BUDGET_AHEAD_MAX
// entries the marker goes in. In some rounds a second marker, committed once the first has
// acted, follows while the backlog drains. Returns 0 when no CLEAR of the round waited.
task automatic budget_round(int x, int pool[$], string what, output bit waited);
  int others[$];
  int flips1[$];
  int flips2[$];
  int level = 0;
  int at_marker = 0;
  int target = BUDGET_AHEAD_MIN + int'($urandom() % (BUDGET_AHEAD_MAX - BUDGET_AHEAD_MIN + 1));
  int clears = 0;
  int guard;
  int owed;
  int moving = 0;
  bit [35:0] key;
  bit deep = 0;
  string how;
  longint hs1 = -1;
  longint hs2 = -1;
  longint wait_from;
  longint wait_to;
  longint behind = 0;
  longint round_from = budget_mark_cyc[budget_mark_cyc.size()-1];
  foreach (pool[k]) if (pool[k] != x) others.push_back(pool[k]);
  budget_flipped.delete();
  budget_hs_cyc.delete();
  budget_hs_inst.delete();
  waited = 0;

  // Flips of the first marker, and traffic leaning on one of them in some rounds
  budget_flip(pool, 1 + int'($urandom() % 3), flips1);
  stim.hot_inst = (flips1.size() > 0) ? flips1[0] : -1;
  stim.hot_pct  = 20 * int'($urandom() % 3);
  if ($urandom() % 2) pick_clear_or_snap(others);

  // CLEARs of x until one waits
  while (!waited && clears < BUDGET_CLEARS) begin
    key = budget_clear(x);
    clears++;
    guard = 0;
    do begin
      budget_fifo(level);
      if (level >= BUDGET_WAIT_SEEN) waited = 1;
      if (++guard > 20000) begin
        error($sformatf("%s: CLEAR of inst %0d neither left nor waited", what, x));
        break;
      end
    end while (!waited && budget_key_out[key] < 0);
    if (!waited) wait_taken(1 + $urandom() % 24);
  end

  // The marker behind the backlog, once the FIFO holds the entries drawn for this round
  if (waited) begin
    guard = 0;
    while (level < target && budget_key_out[key] < 0 && guard++ < 100000) budget_fifo(level);
    deep = budget_key_out[key] < 0 && level >= BUDGET_AHEAD_MIN;
    if (!deep) budget_rounds_short++;
  end else budget_rounds_dry++;
  at_marker = level;
  budget_marker(what, hs1);
  if ($urandom() % 2) pick_clear_or_snap(others);

  // The record of the waiting CLEAR closes its wait
  guard = 0;
  while (budget_key_out[key] < 0) begin
    @(posedge clk);
    if (++guard > 500000) begin
      error($sformatf("%s: no record of the last CLEAR of inst %0d", what, x));
      break;
    end
  end
  if (waited) begin
    wait_from = budget_key_hs[key];
    wait_to = budget_key_out[key] + (deep ? BUDGET_TAIL : 0);
    budget_wait_from.push_back(wait_from);
    budget_wait_to.push_back(wait_to);
    budget_wait_lows += budget_lows(wait_from, wait_to);
    budget_rounds_waited++;
  end

  // A second marker while the backlog drains
  if (deep && $urandom() % 2) begin
    migr_wait_acted(what);
    budget_fifo(level);
    if (level > 0) begin
      budget_flip(pool, 1 + int'($urandom() % 3), flips2);
      if (flips2.size() > 0) begin
        budget_marker(what, hs2);
        budget_second_markers++;
      end
    end
  end

  // Messages taken behind the first marker while the CLEAR still waited, which are in the FIFO
  // or the check stages when the marker acts. Its moves run one after the other, each within
  // BUDGET_MARKED cycles and the first within four cycles of the marker, and at most one
  // message leaves the FIFO a cycle, so the k-th of them still starts with a backlog while more
  // than k times BUDGET_MARKED and four messages were behind.
  if (deep) begin
    longint release_from = budget_key_out[key] - BUDGET_RELEASE;
    foreach (budget_hs_cyc[k]) begin
      if (budget_hs_cyc[k] <= hs1 || budget_hs_cyc[k] >= release_from) continue;
      behind++;
      if (listed(flips1, budget_hs_inst[k])) moving++;
    end
    if (behind > 0) begin
      budget_markers_behind++;
      budget_migr_owed_behind += flips1.size();
      foreach (flips1[k]) if (behind > longint'(k) * BUDGET_MARKED + 4) budget_migr_behind++;
      budget_moving_behind += moving;
      if (budget_behind_min < 0 || behind < budget_behind_min) budget_behind_min = behind;
      if (behind > budget_behind_max) budget_behind_max = behind;
    end
  end

  owed = flips1.size() + flips2.size();
  budget_migr_total += owed;
  stim.hot_pct = 0;
  budget_settle(owed, what);
  if (!waited) how = "none waited";
  else if (deep)
    how = $sformatf("the last waited from its handshake at %0d to its record at %0d", wait_from,
                    budget_key_out[key]);
  else how = "the last waited briefly";
  $display("NOTE %s: %0d CLEARs and SNAP_BEGINs of inst %0d, %s", what, clears, x, how);
  $display("NOTE %s: marker at %0d with FIFO level %0d moves %s, %0d messages behind it before the release (%0d of the moving instruments)",
           what, hs1, at_marker, budget_list(flips1), behind, moving);
  if (hs2 >= 0) $display("NOTE %s: second marker at %0d moves %s", what, hs2, budget_list(flips2));
  $display("NOTE %s: s_msg_tready low in %0d cycles, %0d of them in the wait", what,
           budget_lows(round_from, budget_cyc), waited ? budget_lows(wait_from, wait_to) : 0);
  budget_worst(owed, what);
  budget_stall_check(what);
endtask

// TEST
// Sixteen instruments at the rated input with both outputs ready, random order traffic with
// CLEARs and snapshots. Each round makes a CLEAR or SNAP_BEGIN of x wait for its incarnations
// and sends markers that flip one to three other instruments behind the backlog it leaves, so
// their migrations start with the FIFO, the check stages and the issue queue full of messages of
// every instrument. Every record is checked against the model, and the migrations against the
// budget (MIGR_WORST) and the input bound with the waits left out. The hot run keeps x on an
// engine.
task automatic t_migr_snap_backlog(bit hot);
  string name = hot ? "migr_snap_backlog_hot" : "migr_snap_backlog";
  int x = 5;
  int pool[$];
  int rounds = BUDGET_ROUNDS;
  int round = 0;
  int tries = 0;
  bit waited;
  void'($value$plusargs("ROUNDS=%d", rounds));
  for (int i = 0; i < BUDGET_INSTS; i++) if (i != x) pool.push_back(i);
  if (hot) hot_list = '{x, 1, 2};
  else hot_list = '{1, 2, 3};
  bringup(BUDGET_INSTS);
  migr_start();
  csr_read(`OB_A_MIGR_COUNT, budget_count);
  budget_watch();
  budget_on = 1;
  rd_on = 1;
  drv_period = 2;
  stim.live_target = 60;
  stim.span = 90;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  budget_settle(0, name);

  while (round < rounds && tries < 2 * rounds) begin
    string what = $sformatf("%s round %0d", name, tries);
    budget_round(x, pool, what, waited);
    tries++;
    if (waited) round++;
  end

  // Every move undone at one last marker, checked as a round without a backlog
  begin
    int owed = 0;
    foreach (pool[k]) if (migr_hot_request(pool[k])) owed++;
    pick_release(pool, name);
    budget_migr_total += owed;
    budget_settle(owed, name);
    budget_worst(owed, $sformatf("%s, release", name));
    budget_stall_check(name);
  end
  gen_left = 0;
  budget_on = 0;

  $display("NOTE %s: %0d rounds, %0d with a CLEAR or SNAP_BEGIN that waited (%0d briefly), %0d with none, %0d second markers",
           name, tries, budget_rounds_waited, budget_rounds_short, budget_rounds_dry,
           budget_second_markers);
  $display("NOTE %s: %0d migrations started with a backlog, of %0d owed by %0d markers taken behind a waiting CLEAR with %0d to %0d messages behind them (%0d of the moving instruments in all), %0d migrations in all",
           name, budget_migr_behind, budget_migr_owed_behind, budget_markers_behind,
           budget_behind_min, budget_behind_max, budget_moving_behind, budget_migr_total);
  $display("NOTE %s: MIGR_WORST stall up to %0d and length up to %0d, s_msg_tready low in %0d cycles, %0d of them in CLEAR waits, worst %0d cycles against the input allowance",
           name, budget_lost_worst, budget_length_worst,
           budget_lows(budget_mark_cyc[0], budget_mark_cyc[budget_mark_cyc.size()-1]),
           budget_wait_lows, budget_excess_worst);
  if (budget_markers_behind == 0) error($sformatf("%s: no marker was taken behind a waiting CLEAR", name));
  if (budget_lost_over + budget_length_over + budget_stall_over > 0)
    error($sformatf("%s: MIGR_WORST stall over %0d in %0d reads, length over %0d in %0d reads, input bound missed at %0d checks",
                    name, MIGR_STALL_LIMIT, budget_lost_over, MIGR_LIMIT, budget_length_over,
                    budget_stall_over));
endtask

// MIGRATIONS BEHIND THE DRAIN HOLD OF A BUSY ENGINE INSTRUMENT
localparam int DRAIN_INSTS = 40;
localparam int DRAIN_MIGRATIONS = 200;  // marked points at least (+MIGRATIONS)
localparam int DRAIN_BUSY_PCT = 60;
localparam int DRAIN_GAP_MIN = 300;  // quiet cycles after FIFO_LEVEL reads 0
localparam int DRAIN_GAP_MAX = 1100;
localparam int DRAIN_RD_PCT = 33;  // cycles with a read-port request

bit drain_on = 0;
longint drain_b2b = 0;  // handshakes in consecutive cycles
longint drain_unready = 0;  // cycles with m_depth or m_bbo not ready

// The window of a_stall_bound in ob_top_chk closes on either, so the test fails on them
task automatic drain_watch();
  fork
    begin
      bit taken_last = 0;
      forever begin
        @(posedge clk);
        if (!rst_n || !drain_on) begin
          taken_last = 0;
          continue;
        end
        if (s_msg_tvalid && s_msg_tready) begin
          if (taken_last) drain_b2b++;
          taken_last = 1;
        end else taken_last = 0;
        if (!m_depth_tready || !m_bbo_tready) drain_unready++;
      end
    end
  join_none
endtask

// Instruments 0 to 39 with random bands and tick sizes, instrument 0 bound to an engine
task automatic drain_bringup();
  wait_init();
  for (int c = 0; c < CHANNELS; c++) begin
    for (int i = c; i < DRAIN_INSTS; i += CHANNELS) begin
      bit [31:0] lo = 32'(1000 + $urandom() % 400000);
      bit [31:0] hi = 32'(600000 + $urandom() % 400000);
      dir_t e = entry(1, i % CHANNELS, lo, hi, default_tick(int'($urandom())));
      e.hot = (i == 0);
      dir_commit(i, e);
    end
  end
  apply_dir();
  if (model.engine_of(0) < 0) error("model left inst 0 unbound after bring-up");
  stim.insts.delete();
  stim.disabled_insts.delete();
  for (int i = 1; i < DRAIN_INSTS; i++) stim.insts.push_back(i);
  for (int i = DRAIN_INSTS; i < DRAIN_INSTS + 8; i++) stim.disabled_insts.push_back(i);
  open_intake();
endtask

// Commits of one marker: inst 0 leaves its engine at every eighth marker and comes back at the
// next, and up to three other engines are released and up to three other instruments bound
task automatic drain_flips(int round, ref int leave[$], ref int enter[$]);
  int bound[$];
  int pool_out[$];
  int room;
  int n_out = int'($urandom() % 4);
  int n_in = int'($urandom() % 4);
  bit busy_leaves = (round % 8 == 7);
  int guard = 0;
  leave.delete();
  enter.delete();
  migr_bound(bound);
  foreach (bound[k]) if (bound[k] != 0) pool_out.push_back(bound[k]);
  if (busy_leaves && listed(bound, 0)) leave.push_back(0);
  while (leave.size() < n_out + (busy_leaves ? 1 : 0) && pool_out.size() > 0) begin
    int at = int'($urandom() % pool_out.size());
    leave.push_back(pool_out[at]);
    pool_out.delete(at);
  end
  if (!busy_leaves && !listed(bound, 0)) enter.push_back(0);
  room = ENGINES - (bound.size() - leave.size());
  while (enter.size() > room && pool_out.size() > 0) begin
    int at = int'($urandom() % pool_out.size());
    leave.push_back(pool_out[at]);
    pool_out.delete(at);
    room++;
  end
  while (enter.size() < n_in + (listed(enter, 0) ? 1 : 0) && enter.size() < room &&
         guard++ < 1000) begin
    int c = stim.insts[$urandom()%stim.insts.size()];
    if (listed(bound, c) || listed(enter, c)) continue;
    enter.push_back(c);
  end
  if (leave.size() + enter.size() == 0) begin
    if (pool_out.size() > 0) leave.push_back(pool_out[0]);
    else if (room > 0) enter.push_back(stim.insts[0]);
  end
  foreach (leave[k]) migr_request(leave[k], 0);
  foreach (enter[k]) migr_request(enter[k], 1);
endtask

// Instrument 0 stays on an engine with 60% of the messages of 40 at the rated input, with both
// outputs ready and read-port requests in a third of the cycles, and moves to the cold path at
// every eighth marker and back at the next. Each marker also releases and binds up to three
// engines of the other instruments, so a migration can start at the marked point of the move of
// instrument 0, behind the messages of instrument 0 that its drain hold kept in the FIFO. Every
// marker is sent once the one before has acted, MIGR_STATUS has read idle and FIFO_LEVEL has
// read 0, and 300 to 1,100 cycles after that. MIGR_WORST is never cleared during the run.
task automatic t_migr_drain_budget();
  string name = "migr_drain_budget";
  int want = DRAIN_MIGRATIONS;
  int round = 0;
  int busy_rounds = 0;
  int lost_worst = 0;
  int length_worst = 0;
  int lost_first = -1;  // round whose reading first passed the limit, MIGR_WORST never cleared
  int length_first = -1;
  int span_over = 0;
  int count_over = 0;
  longint span_worst = 0;
  longint low_seen = 0;
  bit [31:0] base;
  bit [31:0] count;
  bit [31:0] v;
  void'($value$plusargs("MIGRATIONS=%d", want));
  drain_bringup();
  migr_start();
  base = migr_count_seen;
  count = base;
  drain_watch();
  rd_on = 1;
  rd_pct = DRAIN_RD_PCT;
  drv_period = 2;
  stim.w_add = 400;
  stim.w_modify = 120;
  stim.w_execute = 120;
  stim.w_cancel = 80;
  stim.w_delete = 140;
  stim.w_clear = 0;
  stim.w_snap = 0;
  stim.live_target = 40;
  stim.span = 60;
  stim.hot_inst = 0;
  stim.hot_pct = DRAIN_BUSY_PCT;
  stim.clear_hot_ok = 0;
  watch_tready = 1;
  tready_low = 0;
  drain_on = 1;
  start_gen(64'd1 << 40);
  wait_taken(2000);

  while (count - base < want) begin
    string step = $sformatf("%s round %0d", name, round);
    int leave[$];
    int enter[$];
    int moves[$];
    int owed;
    int level;
    int guard = 0;
    bit late = 0;
    longint seen;
    longint hs;
    longint asked;

    // Commits and the marker
    wait_epochs();
    drain_flips(round, leave, enter);
    owed = migr_moves();
    if (owed != leave.size() + enter.size())
      error($sformatf("%s: %0d migrations predicted for %0d requests", step, owed,
                      leave.size() + enter.size()));
    if (listed(leave, 0)) busy_rounds++;
    moves = leave;
    foreach (enter[k]) moves.push_back(enter[k]);
    seen = epoch_hs;
    migr_marker();
    while (epoch_hs == seen && guard++ < 200000) @(posedge clk);
    hs = epoch_hs;
    migr_wait_acted(step);

    // Every migration of the marker ends within MIGR_LIMIT cycles of it
    guard = 0;
    do begin
      asked = cyc;
      csr_read(`OB_A_MIGR_STATUS, v);
      if (v[0] && !late && asked > hs + MIGR_LIMIT + MIGR_SLACK) begin
        if (span_over == 0)
          error($sformatf("%s: MIGR_STATUS.BUSY still high %0d cycles after the marker", step,
                          asked - hs));
        span_over++;
        late = 1;
      end
      if (++guard > 20000) begin
        error($sformatf("%s: MIGR_STATUS.BUSY never fell", step));
        break;
      end
    end while (v[0]);
    if (asked - hs > span_worst) span_worst = asked - hs;
    csr_read(`OB_A_MIGR_COUNT, v);
    if (v - count != owed) begin
      if (count_over == 0)
        error($sformatf("%s: MIGR_COUNT rose by %0d, %0d moves owed", step, v - count, owed));
      count_over++;
    end
    count = v;

    // Quiet point
    guard = 0;
    do begin
      if (guard % 2 == 1) @(posedge clk);
      budget_fifo(level);
      if (++guard > 20000) begin
        error($sformatf("%s: FIFO_LEVEL never read empty", step));
        break;
      end
    end while (level != 0);

    // Running figures of MIGR_WORST
    csr_read(`OB_A_MIGR_WORST, v);
    if (int'(v[31:16]) > lost_worst)
      $display("MIGR %s: marker at %0d moves %s, MIGR_WORST stall up to %0d, length %0d", step,
               hs, budget_list(moves), v[31:16], v[15:0]);
    if (v[31:16] > MIGR_STALL_LIMIT && lost_first < 0) begin
      error($sformatf("%s: a migration cost its instrument %0d issue cycles (MIGR_WORST bits 31:16), limit %0d, %0d migrations done",
                      step, v[31:16], MIGR_STALL_LIMIT, count - base));
      lost_first = round;
    end
    if ((v[15:0] > MIGR_LIMIT || v[15:0] == 0) && length_first < 0) begin
      error($sformatf("%s: MIGR_WORST shows a length of %0d cycles, limit %0d", step, v[15:0],
                      MIGR_LIMIT));
      length_first = round;
    end
    if (int'(v[31:16]) > lost_worst) lost_worst = int'(v[31:16]);
    if (int'(v[15:0]) > length_worst) length_worst = int'(v[15:0]);
    if (tready_low > low_seen) begin
      if (low_seen == 0)
        error($sformatf("%s: s_msg_tready low in %0d cycles at the rated input", step, tready_low));
      low_seen = tready_low;
    end
    ctl.check_bind();
    round++;
    wait_cycles(DRAIN_GAP_MIN + int'($urandom() % (DRAIN_GAP_MAX - DRAIN_GAP_MIN + 1)));
  end
  gen_left = 0;
  watch_tready = 0;
  drain_on = 0;

  csr_read(`OB_A_MIGR_WORST, v);
  $display("NOTE %s: %0d migrations at %0d markers, %0d of them moving inst 0 off its engine, worst budget %0d cycles (MIGR_WORST bits 31:16, limit %0d), worst length %0d cycles (limit %0d), marker to idle up to %0d cycles",
           name, count - base, round, busy_rounds, v[31:16], MIGR_STALL_LIMIT, v[15:0],
           MIGR_LIMIT, span_worst);
  $display("NOTE %s: s_msg_tready low in %0d cycles, %0d handshakes in consecutive cycles, %0d cycles with an output not ready",
           name, tready_low, drain_b2b, drain_unready);
  if (v[31:16] > MIGR_STALL_LIMIT || int'(v[31:16]) < lost_worst)
    error($sformatf("%s: MIGR_WORST bits 31:16 read %0d at the end, %0d seen during the run, limit %0d, first passed at round %0d",
                    name, v[31:16], lost_worst, MIGR_STALL_LIMIT, lost_first));
  if (v[15:0] > MIGR_LIMIT || int'(v[15:0]) < length_worst)
    error($sformatf("%s: MIGR_WORST bits 15:0 read %0d at the end, %0d seen during the run, limit %0d, first passed at round %0d",
                    name, v[15:0], length_worst, MIGR_LIMIT, length_first));
  if (busy_rounds == 0) error($sformatf("%s: inst 0 never left its engine", name));
  if (drain_b2b + drain_unready > 0)
    error($sformatf("%s: the run left the rated input of a_stall_bound (%0d handshakes in consecutive cycles, %0d cycles with an output not ready)",
                    name, drain_b2b, drain_unready));
  if (span_over + count_over > 0 || tready_low != 0)
    error($sformatf("%s: %0d markers with a migration past %0d cycles, MIGR_COUNT off at %0d markers, s_msg_tready low in %0d cycles",
                    name, span_over, MIGR_LIMIT, count_over, tready_low));
endtask

task automatic run_budget_test(string name, output bit found);
  found = 1;
  case (name)
    "migr_snap_backlog": t_migr_snap_backlog(0);
    "migr_snap_backlog_hot": t_migr_snap_backlog(1);
    "migr_drain_budget": t_migr_drain_budget();
    default: found = 0;
  endcase
endtask
