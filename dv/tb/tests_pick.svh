// ISSUE PICK AND MIGRATION BUDGET
localparam int PICK_ISSUE_LIMIT = 40;  // cycles from the check stage to the output queues
localparam int PICK_DELETES = 40;
localparam int PICK_SHOW = 8;  // records over a limit printed in full
localparam int PICK_MARKS = 64;  // FIFO-empty points kept for the input stall check
localparam int PICK_CLEARS = 7;  // CLEARs and SNAP_BEGINs of one instrument in a rated run
longint pick_id = 64'hA100_0000;

bit [31:0] pick_count = 0;  // latest MIGR_COUNT answer
bit pick_flipped[int];  // instruments flipped since MIGR_STATUS last read idle
bit pick_rated = 0;  // the input stall and MIGR_WORST are held to the Migration bounds
longint pick_low_mark[$];  // s_msg_tready low cycles at each FIFO_LEVEL answer of zero
bit [31:0] pick_count_mark[$];  // MIGR_COUNT answer before each of those
longint pick_stall_worst = -(longint'(1) << 40);  // most low cycles above the allowance
int pick_stall_over = 0;
int pick_lost_worst = 0;
int pick_length_worst = 0;
int pick_lost_over = 0;
int pick_length_over = 0;
int pick_clears[int];
// Quiet points: for each marker's handshake, the first FIFO_LEVEL answer of zero after a
// MIGR_STATUS answer of idle that followed an EPOCH answer showing that marker
longint pick_markers[$];
longint pick_quiet[longint];
longint pick_idle_marker = -2;

// M_DEPTH ORDER
// The monitors of the testbench keep no stream position for m_depth records, so a process of
// the test numbers the handshakes and finds each record's message by channel and sequence.
longint pick_taken = 0;
lat_rec_t pick_open[bit [35:0]];  // messages taken whose m_depth record is still due
lat_rec_t pick_drecs[$];

// ISSUE STAGE TIMES
// The last check stage (C2) and the issue stage are watched at the ports of ob_hzd, by stream
// position from 1, in the clocked block of the testbench so that the cycles are those of the
// m_bbo records. Messages leave C2 in stream order, so C2 is matched against the next position
// due there, and an issue against the channel and sequence that left C2.
localparam int PICK_C2_SEARCH = 16;  // positions looked ahead when C2 shows another message
bit [35:0] pick_key[$];
int pick_inst[$];
longint pick_hs[$];
longint pick_dpresent[$];  // m_depth record taken, -1 while due
longint pick_c2_at[$];  // first cycle in C2
longint pick_c2_left[$];
bit pick_parked[$];  // left C2 into the replay queue
longint pick_issued[$];
int pick_queue_at[$];  // earlier messages in the issue queue when it reached C2
int pick_queue_most[$];  // most of them while it stayed in C2
int pick_replay_at[$];  // earlier messages in the replay queue when it reached C2
longint pick_pos_at[longint];  // stream position by handshake cycle
longint pick_issue_due[bit [35:0]];
longint pick_depth_due[bit [35:0]];
longint pick_c2_pos = 1;
int pick_in_queue = 0;
int pick_in_replay = 0;
int pick_c2_skipped = 0;  // positions never seen in C2
int pick_c2_unknown = 0;  // C2 cycles that matched no position due
int pick_issue_unknown = 0;  // issued messages that matched no message past C2

task automatic pick_depth_watch();
  pick_stage_push(0, -1, -1);
  pick_stage_on = 1;
  fork
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (s_msg_tvalid && s_msg_tready) begin
        pick_taken++;
        pick_open[{s_msg_tdata[`OB_MSG_CHAN], s_msg_tdata[`OB_MSG_SEQ]}] = '{
            hs: cyc, pos: pick_taken, present: -1, inst: int'(s_msg_tdata[`OB_MSG_INST]), hot: 0};
      end
      if (m_depth_tvalid && m_depth_tready && m_depth_tdata[`OB_DREC_KIND] != `OB_KIND_FILL) begin
        bit [35:0] key = {m_depth_tdata[`OB_DREC_CHAN], m_depth_tdata[`OB_DREC_SEQ]};
        if (pick_open.exists(key)) begin
          lat_rec_t x = pick_open[key];
          x.present = cyc;
          pick_drecs.push_back(x);
          pick_open.delete(key);
        end
      end
    end
  join_none
endtask

function automatic void pick_stage_push(bit [35:0] key, int inst, longint hs);
  pick_key.push_back(key);
  pick_inst.push_back(inst);
  pick_hs.push_back(hs);
  pick_dpresent.push_back(-1);
  pick_c2_at.push_back(-1);
  pick_c2_left.push_back(-1);
  pick_parked.push_back(0);
  pick_issued.push_back(-1);
  pick_queue_at.push_back(-1);
  pick_queue_most.push_back(-1);
  pick_replay_at.push_back(-1);
  if (hs >= 0) pick_pos_at[hs] = pick_key.size() - 1;
endfunction

// The queue figures of a message are taken before the departures and issues of the cycle
function automatic void pick_stage_watch();
  if (s_msg_tvalid && s_msg_tready) begin
    bit [35:0] key = {s_msg_tdata[`OB_MSG_CHAN], s_msg_tdata[`OB_MSG_SEQ]};
    pick_depth_due[key] = pick_key.size();
    pick_stage_push(key, int'(s_msg_tdata[`OB_MSG_INST]), cyc);
  end
  if (m_depth_tvalid && m_depth_tready && m_depth_tdata[`OB_DREC_KIND] != `OB_KIND_FILL) begin
    bit [35:0] key = {m_depth_tdata[`OB_DREC_CHAN], m_depth_tdata[`OB_DREC_SEQ]};
    if (pick_depth_due.exists(key)) begin
      pick_dpresent[pick_depth_due[key]] = cyc;
      pick_depth_due.delete(key);
    end
  end
  if (dut.u_hzd.chk_valid) begin
    bit [35:0] key = {dut.u_hzd.chk_op[`OB_OP_CHAN], dut.u_hzd.chk_op[`OB_OP_SEQ]};
    longint p = -1;
    for (longint k = pick_c2_pos; k < pick_key.size() && k < pick_c2_pos + PICK_C2_SEARCH; k++)
    if (pick_key[k] == key && pick_c2_left[k] < 0) begin
      p = k;
      break;
    end
    if (p < 0) pick_c2_unknown++;
    else begin
      if (pick_c2_at[p] < 0) begin
        pick_c2_skipped += int'(p - pick_c2_pos);
        pick_c2_pos = p;
        pick_c2_at[p] = cyc;
        pick_queue_at[p] = pick_in_queue;
        pick_replay_at[p] = pick_in_replay;
      end
      if (pick_in_queue > pick_queue_most[p]) pick_queue_most[p] = pick_in_queue;
      if (dut.u_hzd.chk_ready) begin
        pick_c2_left[p] = cyc;
        pick_parked[p] = dut.u_hzd.chk_park;
        if (dut.u_hzd.chk_park) pick_in_replay++;
        else pick_in_queue++;
        pick_issue_due[key] = p;
        pick_c2_pos = p + 1;
      end
    end
  end
  if (dut.u_hzd.iss_valid && dut.u_hzd.iss_op[`OB_OP_IS_MSG]) begin
    bit [35:0] key = {dut.u_hzd.iss_op[`OB_OP_CHAN], dut.u_hzd.iss_op[`OB_OP_SEQ]};
    if (!pick_issue_due.exists(key)) pick_issue_unknown++;
    else begin
      longint p = pick_issue_due[key];
      pick_issued[p] = cyc;
      if (pick_parked[p]) pick_in_replay--;
      else pick_in_queue--;
      pick_issue_due.delete(key);
    end
  end
endfunction

// Latest earlier message of the record's own instrument taken before cycle quiet whose m_depth
// record was still due at the record's handshake, or -1. The records of one instrument keep
// message order, so the search stops at the first such message whose record was taken by then.
function automatic longint pick_own_due(lat_rec_t x, longint quiet);
  longint p;
  if (!pick_pos_at.exists(x.hs)) return -1;
  for (p = pick_pos_at[x.hs] - 1; p > 0; p--) begin
    if (pick_inst[p] != x.inst || pick_hs[p] >= quiet) continue;
    if (pick_dpresent[p] >= 0 && pick_dpresent[p] <= x.hs) return -1;
    return p;
  end
  return -1;
endfunction

// Cycles the message of a record reached C2 later than with nothing ahead of it, or -1. A message
// held in the input FIFO or the check stages after the quiet point waited there behind earlier
// messages that the issue queue had no room for, so it is behind them (Migration).
localparam int PICK_C2_NOMINAL = 5;  // handshake to C2 with the FIFO and the check stages empty

function automatic longint pick_held_before(lat_rec_t x);
  longint p;
  if (!pick_pos_at.exists(x.hs)) return -1;
  p = pick_pos_at[x.hs];
  if (pick_c2_at[p] < 0) return -1;
  return pick_c2_at[p] - pick_hs[p] - PICK_C2_NOMINAL;
endfunction

// What the message of a record met on its way, for the PICK lines
function automatic string pick_stage_text(lat_rec_t x, longint quiet);
  longint p;
  longint own;
  string text;
  if (!pick_pos_at.exists(x.hs)) return "no watched handshake in that cycle";
  p = pick_pos_at[x.hs];
  own = pick_own_due(x, quiet);
  if (own < 0) text = "no earlier message of its own due";
  else
    text = $sformatf("own message taken at %0d still due (m_depth record at %0d)", pick_hs[own],
                     pick_dpresent[own]);
  return $sformatf("%s, in C2 from %0d to %0d, %0d earlier messages in the issue queue on arrival and %0d at most while there, %0d in the replay queue on arrival, issued %0d",
                   text, pick_c2_at[p], pick_c2_left[p], pick_queue_at[p], pick_queue_most[p],
                   pick_replay_at[p], pick_issued[p]);
endfunction

// The stage figures cannot be told when the watch lost its place
function automatic void pick_stage_sound(string what);
  $display("NOTE %s: stage watch: %0d positions, %0d never seen in C2, %0d C2 cycles and %0d issues matched nothing, %0d m_depth records due",
           what, pick_key.size() - 1, pick_c2_skipped, pick_c2_unknown, pick_issue_unknown,
           pick_depth_due.size());
  if (pick_c2_skipped + pick_c2_unknown + pick_issue_unknown + pick_depth_due.size() > 0)
    error($sformatf("%s: the stage watch lost its place in the stream", what));
  begin
    longint fastest = -1;
    longint nominal = 0;
    for (int k = 1; k < pick_key.size(); k++) begin
      longint c2 = pick_c2_at[k] - pick_hs[k];
      if (pick_c2_at[k] < 0) continue;
      if (fastest < 0 || c2 < fastest) fastest = c2;
      if (c2 == PICK_C2_NOMINAL) nominal++;
    end
    $display("NOTE %s: handshake to C2 at least %0d cycles, %0d messages in exactly %0d", what,
             fastest, nominal, PICK_C2_NOMINAL);
    if (fastest != PICK_C2_NOMINAL)
      error($sformatf("%s: the fastest handshake to C2 took %0d cycles, not %0d", what, fastest,
                      PICK_C2_NOMINAL));
  end
endfunction

// POLLING
// Reads the migration registers up to cycle deadline. MIGR_COUNT and FIFO_LEVEL answers close the
// latency windows (mlat_read). The idle set is cleared only by a MIGR_STATUS answer read after
// EPOCH has shown the latest marker, so that a marker still in the FIFO does not count as done.
task automatic pick_poll(longint deadline);
  bit [31:0] v;
  int k = 0;
  do begin
    case (k % 4)
      0: begin
        longint low = tready_low;
        csr_read(`OB_A_MIGR_COUNT, pick_count);
        if (pick_rated) pick_stall_check(low);
      end
      1: begin
        csr_read(`OB_A_FIFO_LEVEL, v);
        if (v[9:0] == 0) begin
          pick_empty_mark();
          if (pick_idle_marker == epoch_hs && !pick_quiet.exists(epoch_hs))
            pick_quiet[epoch_hs] = cyc;
        end
      end
      2: begin
        csr_read(`OB_A_EPOCH, v);
        if (v[15:0] == 16'(migr_epoch - 1)) begin
          longint marker = epoch_hs;
          csr_read(`OB_A_MIGR_STATUS, v);
          if (!v[0]) begin
            pick_flipped.delete();
            pick_idle_marker = marker;
          end
        end
      end
      default: if (pick_rated) pick_worst_read();
    endcase
    if (k % 2 == 1) @(posedge clk);
    k++;
  end while (cyc < deadline);
endtask

function automatic void pick_empty_mark();
  pick_low_mark.push_back(tready_low);
  pick_count_mark.push_back(pick_count);
  if (pick_low_mark.size() > PICK_MARKS) begin
    pick_low_mark.delete(1);
    pick_count_mark.delete(1);
  end
endfunction

// Migration section: counted from a cycle with the FIFO empty, s_msg_tready is low in at most
// MIGR_STALL_LIMIT cycles for each migration started since. A migration started since a mark
// has ended by the MIGR_COUNT answer or is the one still running, so the allowance takes one
// more than the marked points counted between the two answers.
function automatic void pick_stall_check(longint low);
  foreach (pick_low_mark[k]) begin
    longint started = longint'(pick_count - pick_count_mark[k]) + 1;
    longint excess = (low - pick_low_mark[k]) - longint'(MIGR_STALL_LIMIT) * started;
    if (excess > pick_stall_worst) pick_stall_worst = excess;
    if (excess > 0) begin
      if (pick_stall_over < PICK_SHOW)
        error($sformatf(
              "s_msg_tready low in %0d cycles since a FIFO_LEVEL answer of zero, %0d migrations started since at most, limit %0d each",
              low - pick_low_mark[k], started, MIGR_STALL_LIMIT));
      pick_stall_over++;
      pick_low_mark.delete();
      pick_count_mark.delete();
      return;
    end
  end
endfunction

task automatic pick_worst_read();
  bit [31:0] v;
  csr_read(`OB_A_MIGR_WORST, v);
  csr_write(`OB_A_MIGR_WORST, 0);
  if (int'(v[31:16]) > pick_lost_worst) pick_lost_worst = int'(v[31:16]);
  if (int'(v[15:0]) > pick_length_worst) pick_length_worst = int'(v[15:0]);
  if (v[31:16] > MIGR_STALL_LIMIT) begin
    if (pick_lost_over < PICK_SHOW)
      error($sformatf("MIGR_WORST stall field read %0d cycles, limit %0d", v[31:16],
                      MIGR_STALL_LIMIT));
    pick_lost_over++;
  end
  if (v[15:0] > MIGR_LIMIT) begin
    if (pick_length_over < PICK_SHOW)
      error($sformatf("MIGR_WORST shows a length of %0d cycles, limit %0d", v[15:0], MIGR_LIMIT));
    pick_length_over++;
  end
endtask

// Reads MIGR_COUNT until it shows every marked point the model owes, then FIFO_LEVEL until it
// reads empty, so that every latency window is closed
task automatic pick_close_windows(string what);
  int guard = 0;
  do begin
    csr_read(`OB_A_MIGR_COUNT, pick_count);
    if (++guard > 20000) begin
      error($sformatf("%s: MIGR_COUNT rose by %0d, %0d migrations owed", what,
                      pick_count - mlat_base, mlat_due));
      break;
    end
  end while (longint'(pick_count - mlat_base) < mlat_due);
  mlat_wait_drained();
endtask

// MARKERS
function automatic int pick_requests();
  int n = 0;
  for (int i = 0; i < INSTS; i++) if (migr_hot_request(i)) n++;
  return n;
endfunction

// Flips the hot requests of up to n instruments of the pool, none flipped since the
// migrations last read idle, keeping the requests within the engines, and sends the marker.
// A commit made before the previous marker has left C0 can take effect at that marker
// (Meeting points), and the model takes it at the next one, so the commits wait until the
// previous marker's record has left m_depth.
task automatic pick_flip(int pool[$], int n, output int flipped);
  int free[$];
  int requests;
  if (get_track(KEY_EPOCH).dq.size() > 0) wait_epochs();
  requests = pick_requests();
  flipped = 0;
  foreach (pool[k]) if (!pick_flipped.exists(pool[k])) free.push_back(pool[k]);
  while (flipped < n && free.size() > 0) begin
    int at = int'($urandom() % free.size());
    int inst = free[at];
    bit hot = !migr_hot_request(inst);
    free.delete(at);
    if (hot && requests >= ENGINES) continue;
    migr_request(inst, hot);
    requests += hot ? 1 : -1;
    pick_flipped[inst] = 1;
    flipped++;
  end
  migr_marker();
endtask

// Waits for the handshake of the marker just queued
task automatic pick_marker_taken(longint seen, string what);
  int guard = 0;
  while (epoch_hs == seen) begin
    @(posedge clk);
    if (++guard > 200000) begin
      error($sformatf("%s: marker never taken", what));
      return;
    end
  end
endtask

// Drops every hot request of the pool and waits for the migrations, so that the engines that
// the model and the block chose agree again after markers that came while migrations ran. The
// moves still owed end first, so that none of them goes away before it starts.
task automatic pick_release(int pool[$], string what);
  wait_epochs();
  ctl.wait_migr();
  foreach (pool[k]) if (migr_hot_request(pool[k])) migr_request(pool[k], 0);
  migr_marker();
  wait_epochs();
  ctl.wait_migr();
endtask

// RECORD CHECKS
// Whether the record falls in a migration window of its own instrument, as mlat_finish puts it
// in the held class
function automatic bit pick_held(lat_rec_t x);
  foreach (mlat_windows[k]) begin
    ob_mlat_window w = mlat_windows[k];
    if (w.marker >= x.present) break;
    if (w.moving.exists(x.inst) && (w.ended < 0 || x.hs <= w.ended)) return 1;
  end
  return 0;
endfunction

// Whether the record falls behind a hold, as mlat_finish puts it in the behind class
function automatic bit pick_behind(lat_rec_t x);
  foreach (mlat_windows[k]) begin
    ob_mlat_window w = mlat_windows[k];
    if (w.marker >= x.present) break;
    if (w.first_pos >= 0 && x.pos > w.first_pos && (w.drained < 0 || x.hs <= w.drained))
      return 1;
  end
  return 0;
endfunction

// Whether the handshake falls in a run of handshakes less than two cycles apart, as
// mlat_finish puts it in the above-rate class
function automatic bit pick_fast(lat_rec_t x);
  foreach (mlat_fast_from[k])
  if (x.hs >= mlat_fast_from[k] && (mlat_fast_to[k] < 0 || x.hs <= mlat_fast_to[k])) return 1;
  return 0;
endfunction

// The latency limits of Latency and rate for the records of every instrument outside skip that
// fall in neither migration class nor the above-rate class of mlat_finish. The records of skip
// are only given as figures, with the latest window ahead of the worst one.
function automatic void pick_latency_check(string what, int skip[$]);
  longint limit[2] = '{LAT_LIMIT_COLD, LAT_LIMIT_HOT};
  string names[2] = '{"cold", "hot"};
  longint n[2] = '{0, 0};
  longint worst[2] = '{0, 0};
  longint over[2] = '{0, 0};
  longint skip_n = 0;
  longint skip_over = 0;
  longint skip_worst = 0;
  mlat_mark_behind();
  foreach (mlat_recs[r]) begin
    lat_rec_t x = mlat_recs[r];
    longint lat = x.present - x.hs;
    int path = int'(x.hot);
    if (pick_held(x) || pick_behind(x) || pick_fast(x) || mlat_msg_behind.exists(x.pos)) continue;
    if (listed(skip, x.inst)) begin
      skip_n++;
      if (lat > skip_worst) skip_worst = lat;
      if (lat > limit[path]) begin
        if (skip_over < PICK_SHOW) pick_show_window(what, x);
        skip_over++;
      end
      continue;
    end
    n[path]++;
    if (lat > worst[path]) worst[path] = lat;
    if (lat > limit[path]) begin
      if (over[0] + over[1] < PICK_SHOW) pick_show_window(what, x);
      over[path]++;
    end
  end
  for (int path = 0; path < 2; path++)
    $display("NOTE %s: %0d %s-path m_bbo records outside the migration classes, worst %0d, %0d over %0d",
             what, n[path], names[path], worst[path], over[path], limit[path]);
  if (skip_n > 0)
    $display("NOTE %s: %0d m_bbo records of the moving instruments outside the migration classes, worst %0d, %0d over their limits (not checked)",
             what, skip_n, skip_worst, skip_over);
  if (n[0] + n[1] == 0) error($sformatf("%s: no m_bbo record outside the migration classes", what));
  for (int path = 0; path < 2; path++)
    if (over[path] > 0)
      error($sformatf("%s: %0d %s-path m_bbo records outside the migration classes over %0d cycles, worst %0d",
                      what, over[path], names[path], limit[path], worst[path]));
endfunction

function automatic void pick_show_window(string what, lat_rec_t x);
  string near = "no window before it";
  longint drained = -1;
  foreach (mlat_windows[k]) begin
    if (mlat_windows[k].marker >= x.present) break;
    near = $sformatf("latest window: marker %0d, ended %0d, drained %0d",
                     mlat_windows[k].marker, mlat_windows[k].ended, mlat_windows[k].drained);
    drained = mlat_windows[k].drained;
  end
  $display("PICK %s: %s record of inst %0d over its limit: handshake %0d, presented %0d, %0d cycles, %s, %s",
           what, x.hot ? "hot" : "cold", x.inst, x.hs, x.present, x.present - x.hs, near,
           pick_stage_text(x, drained));
endfunction

// Migration section: a message reaches the output queues within PICK_ISSUE_LIMIT cycles of
// leaving the check stage. Messages leave the check stage in stream order, at most one a cycle,
// and with the outputs ready every record is presented the same number of cycles after it
// enters its queue, so the m_depth records of a message m and of any later message q obey
// taken(m) - taken(q) - (pos(q) - pos(m)) <= PICK_ISSUE_LIMIT. Every m_depth record is held
// against every later one, leaving out as m the records of an instrument in one of its own
// migration windows, which can wait in the replay queue.
function automatic void pick_issue_check(string what);
  longint present[longint];
  bit held[longint];
  int inst[longint];
  longint later = 0;
  longint worst = -1000000;
  longint worst_pos = -1;
  longint over = 0;
  longint checked = 0;
  longint pos;
  bit have_later = 0;
  foreach (pick_drecs[r]) begin
    present[pick_drecs[r].pos] = pick_drecs[r].present;
    held[pick_drecs[r].pos] = pick_held(pick_drecs[r]);
    inst[pick_drecs[r].pos] = pick_drecs[r].inst;
  end
  if (present.last(pos)) begin
    do begin
      if (have_later && !held[pos]) begin
        longint span = present[pos] + pos - later;
        checked++;
        if (span > worst) begin
          worst = span;
          worst_pos = pos;
        end
        if (span > PICK_ISSUE_LIMIT) begin
          if (over < PICK_SHOW)
            $display("PICK %s: m_depth record of inst %0d (stream position %0d, taken %0d) came %0d cycles after a later message's record, with the stream gap taken off",
                     what, inst[pos], pos, present[pos], span);
          over++;
        end
      end
      if (!have_later || present[pos] + pos < later) later = present[pos] + pos;
      have_later = 1;
    end while (present.prev(pos));
  end
  $display("NOTE %s: %0d m_depth records held against the later ones (%0d messages taken, %0d records not matched), worst %0d cycles (stream position %0d), limit %0d",
           what, checked, pick_taken, pick_open.size(), worst, worst_pos, PICK_ISSUE_LIMIT);
  if (checked == 0) error($sformatf("%s: no m_depth record was held against a later one", what));
  if (pick_open.size() > 0)
    error($sformatf("%s: %0d messages taken with no m_depth record of their channel and sequence",
                    what, pick_open.size()));
  if (over > 0)
    error($sformatf("%s: %0d m_depth records taken over %0d cycles after a later one, worst %0d",
                    what, over, PICK_ISSUE_LIMIT, worst));
endfunction

// ITEM TESTS
// Instrument 0 takes 80% of the messages of eight at the rated input and moves at every marker,
// each committed right before its marker, markers 0 to 300 cycles apart. The records of the
// seven instruments that never move are held to the latency limit of their path outside the
// migration classes, every record to the issue bound above, and the input stall to the
// Migration bound. Records of instrument 0 taken after the FIFO has read empty can still wait
// behind its own held-back messages in the check stages and the issue queue, because it issues
// at most one message every two cycles, and the specification does not say whether those are
// held behind the migration, so they are given as figures only.
// The hot run binds instrument 1 to an engine first and keeps its request. It holds to target
// (b) every record of instruments 1 to 7 whose message was taken after the quiet point of the
// latest marker (pick_quiet_check), and checks nothing else of its own.
task automatic t_pick_share_80(bit hot);
  string what = "pick_share_80";
  int x = 0;
  longint length = 60000;
  longint deadline;
  int markers = 0;
  int flipped;
  void'($value$plusargs("PICK_CYCLES=%d", length));
  hot_list = '{};
  if (hot) begin
    hot_list = '{1};
    what = "pick_share_80_hot";
  end
  bringup(8);
  migr_start();
  mlat_start(1, 0, migr_count_seen, 0);
  pick_depth_watch();
  rd_on = 1;
  drv_period = 2;
  stim.live_target = 40;
  stim.span = 60;
  stim.insts = '{1, 2, 3, 4, 5, 6, 7};
  stim.hot_inst = x;
  stim.hot_pct = 80;
  watch_tready = 1;
  tready_low = 0;
  start_gen(64'd1 << 40);
  wait_taken(2000);
  deadline = cyc + length;
  while (cyc < deadline) begin
    longint seen = epoch_hs;
    pick_flipped.delete();
    pick_flip('{x}, 1, flipped);
    pick_marker_taken(seen, what);
    pick_markers.push_back(epoch_hs);
    markers++;
    pick_poll(cyc + $urandom() % 301);
  end
  gen_left = 0;
  watch_tready = 0;
  pick_release('{x}, what);
  drain();
  pick_close_windows(what);
  csr_read(`OB_A_MIGR_COUNT, migr_count_seen);
  $display("NOTE %s: %0d markers, %0d migrations, s_msg_tready low in %0d cycles", what,
           markers, migr_count_seen - mlat_base, tready_low);
  if (hot) begin
    if (model.engine_of(1) < 0) error("inst 1 left its engine");
    pick_quiet_check(what, 1, 7);
    return;
  end
  if (tready_low > longint'(MIGR_STALL_LIMIT) * longint'(migr_count_seen - mlat_base))
    error($sformatf("s_msg_tready low in %0d cycles over %0d migrations, limit %0d each",
                    tready_low, migr_count_seen - mlat_base, MIGR_STALL_LIMIT));
  pick_latency_check(what, '{x});
  pick_issue_check(what);
  pick_stage_sound(what);
endtask

// Handshake of the latest marker taken before cycle hs, or -1
function automatic longint pick_marker_before(longint hs);
  int low = 0;
  int high = pick_markers.size() - 1;
  longint found = -1;
  while (low <= high) begin
    int mid = (low + high) / 2;
    if (pick_markers[mid] < hs) begin
      found = pick_markers[mid];
      low = mid + 1;
    end else high = mid - 1;
  end
  return found;
endfunction

// Target (b) for the m_bbo records of instruments first to last whose message was taken after
// the latest marker had acted (EPOCH read back), MIGR_STATUS had then read idle and FIFO_LEVEL
// had then read 0, engine and cold records apart. A message taken before the quiet point can
// still be held behind the migration, so a record is left out too while an earlier message of
// its own instrument taken before that point has no m_depth record yet at its handshake
// (Migration). Every other record is only counted.
function automatic void pick_quiet_check(string what, int first, int last);
  longint limit[2] = '{LAT_LIMIT_COLD, LAT_LIMIT_HOT};
  string names[2] = '{"cold", "engine"};
  longint n[2] = '{0, 0};
  longint worst[2] = '{0, 0};
  longint over[2] = '{0, 0};
  longint left_out = 0;
  longint behind = 0;
  longint behind_worst = 0;
  longint behind_over = 0;
  foreach (mlat_recs[r]) begin
    lat_rec_t x = mlat_recs[r];
    longint lat = x.present - x.hs;
    longint marker;
    int path = int'(x.hot);
    if (x.inst < first || x.inst > last) continue;
    marker = pick_marker_before(x.hs);
    if (marker < 0 || !pick_quiet.exists(marker) || pick_quiet[marker] >= x.hs) begin
      left_out++;
      continue;
    end
    if (pick_own_due(x, pick_quiet[marker]) >= 0 || pick_held_before(x) > 0) begin
      behind++;
      if (lat > behind_worst) behind_worst = lat;
      if (lat > limit[path]) begin
        if (behind_over < PICK_SHOW)
          $display("PICK %s: %s record of inst %0d behind its own message or held before C2 over %0d cycles (not checked): handshake %0d, presented %0d, %0d cycles, marker taken at %0d, quiet from %0d, %s",
                   what, names[path], x.inst, limit[path], x.hs, x.present, lat, marker,
                   pick_quiet[marker], pick_stage_text(x, pick_quiet[marker]));
        behind_over++;
      end
      continue;
    end
    n[path]++;
    if (lat > worst[path]) worst[path] = lat;
    if (lat > limit[path]) begin
      if (over[0] + over[1] < PICK_SHOW)
        $display("PICK %s: %s record of inst %0d over %0d cycles: handshake %0d, presented %0d, %0d cycles, marker taken at %0d, quiet from %0d, %s",
                 what, names[path], x.inst, limit[path], x.hs, x.present, lat, marker,
                 pick_quiet[marker], pick_stage_text(x, pick_quiet[marker]));
      over[path]++;
    end
  end
  pick_stage_sound(what);
  for (int path = 1; path >= 0; path--)
    $display("NOTE %s: %0d %s m_bbo records of inst %0d to %0d taken after a quiet point, worst %0d, %0d over %0d",
             what, n[path], names[path], first, last, worst[path], over[path], limit[path]);
  $display("NOTE %s: %0d records of inst %0d to %0d taken before the quiet point of their marker, %0d of %0d markers reached one",
           what, left_out, first, last, pick_quiet.size(), pick_markers.size());
  $display("NOTE %s: %0d records of inst %0d to %0d taken after a quiet point behind a message of their own taken before it or held before C2, worst %0d, %0d over their limits (not checked)",
           what, behind, first, last, behind_worst, behind_over);
  for (int path = 1; path >= 0; path--) begin
    if (n[path] == 0)
      error($sformatf("%s: no %s m_bbo record taken after a quiet point", what, names[path]));
    if (over[path] > 0)
      error($sformatf("%s: %0d %s m_bbo records taken after a quiet point over %0d cycles, worst %0d",
                      what, over[path], names[path], limit[path], worst[path]));
  end
endfunction

// Orders at 64 + beyond bid prices of x, one each, so that 64 are kept and the rest lie beyond
function automatic void pick_deep_bid(int x, int beyond, output bit [63:0] ids[$]);
  ids.delete();
  for (int k = 0; k < LEVELS + beyond; k++) begin
    bit [63:0] id = 64'(pick_id++);
    ids.push_back(id);
    send_add(x, 0, id, rescan_price(x, 0, k), 32'(1 + $urandom() % 50));
  end
endfunction

// One burst at one beat per cycle: 40 DELETEs of kept bid levels of x, which leave it 24 kept
// levels with beyond orders and so ask for a refill, then an ADD and a CLEAR of each other
// instrument, in pairs or all ADDs first. The other instruments hold books of their own before
// it, so that the walk has orders of theirs to take up.
task automatic pick_burst(int x, int others[$], string what);
  bit [63:0] ids[$];
  bit worst_first = $urandom() % 2;
  bit pairs = $urandom() % 4 != 0;
  int beyond = 1 + int'($urandom() % 100);
  int depth = int'($urandom() % 40);
  int fills;
  pick_deep_bid(x, beyond, ids);
  foreach (others[k])
  for (int n = 0; n < depth; n++) begin
    bit side = $urandom() % 2;
    send_add(others[k], side, 64'(pick_id++), stim.price_for(others[k], side),
             32'(1 + $urandom() % 50));
  end
  wait_injected();
  drain();
  if (model.book[x][0].lv.size() != LEVELS || model.book[x][0].bcnt == 0)
    error($sformatf("%s: bid of inst %0d keeps %0d levels with %0d beyond orders", what, x,
                    model.book[x][0].lv.size(), model.book[x][0].bcnt));
  fills = fills_of(x, 0);
  drv_period = 1;
  for (int k = 0; k < PICK_DELETES; k++)
    send_msg(`OB_T_DELETE, x, 0, ids[worst_first ? LEVELS - 1 - k : k], 0, 0);
  foreach (others[k]) begin
    send_add(others[k], 0, 64'(pick_id++), stim.mid_price(others[k]), 32'(1 + $urandom() % 50));
    if (pairs) send_msg(`OB_T_CLEAR, others[k], 0, 0, 0, 0);
  end
  if (!pairs) foreach (others[k]) send_msg(`OB_T_CLEAR, others[k], 0, 0, 0, 0);
  wait_injected();
  drv_period = 2;
  drain();
  $display("NOTE %s: inst %0d, %0d beyond orders, deletes %s first, %0d orders of each other instrument, %s",
           what, x, beyond, worst_first ? "worst kept" : "best", depth,
           pairs ? "ADD and CLEAR in pairs" : "ADDs, then CLEARs");
  if (!model.book[x][0].incomplete() && fills_of(x, 0) == fills)
    error($sformatf("%s: the deletes left inst %0d no refill to do", what, x));
  wait_cycles(int'($urandom() % 2000));
endtask

// Input B of the issue pick: each burst runs above the rated input with the outputs ready, and
// every record is held to the issue bound. The refills of earlier rounds may still be scanning.
// The hot run binds each refill instrument to an engine.
task automatic t_pick_burst_clear(bit hot);
  int rounds = 6;
  string what = hot ? "pick_burst_clear_hot" : "pick_burst_clear";
  int xs[$];
  void'($value$plusargs("ROUNDS=%d", rounds));
  for (int round = 0; round < rounds; round++) xs.push_back(3 + 17 * round);
  hot_list = '{};
  if (hot) for (int round = 0; round < rounds && round < ENGINES; round++) hot_list.push_back(xs[round]);
  bringup(256);
  mlat_start(0, 0, 0, 0);
  pick_depth_watch();
  rd_on = 1;
  drv_period = 2;
  for (int round = 0; round < rounds; round++) begin
    int others[$];
    while (others.size() < 10) begin
      int o = int'($urandom() % 256);
      if (!listed(xs, o) && !listed(others, o)) others.push_back(o);
    end
    pick_burst(xs[round], others, $sformatf("%s round %0d", what, round));
  end
  drain();
  pick_issue_check(what);
endtask

// Instrument 12 stays on its engine with 60% of the messages of 40 at the rated input, while
// twelve others, 30% of the messages, flip their hot requests, up to five at a marker and
// markers 0 to 600 cycles apart. Every record of instrument 12 is held to the engine limit of
// target (b), the records outside the migration windows to the limits of their paths, and every
// record to the issue bound.
task automatic t_migr_hot_stationary();
  int stay = 12;
  int movers[$] = '{2, 5, 7, 9, 14, 17, 21, 24, 28, 31, 35, 38};
  longint length = 200000;
  longint deadline;
  int markers = 0;
  int flipped;
  longint n = 0;
  longint over = 0;
  longint over_behind = 0;
  longint worst = 0;
  void'($value$plusargs("PICK_CYCLES=%d", length));
  hot_list = '{stay};
  bringup(40);
  migr_start();
  mlat_start(1, 1, migr_count_seen);
  pick_depth_watch();
  rd_on = 1;
  drv_period = 2;
  stim.hot_inst = stay;
  stim.hot_pct = 60;
  stim.clear_hot_ok = 0;
  stim.insts.delete();
  for (int i = 0; i < 40; i++) begin
    if (i == stay) continue;
    stim.insts.push_back(i);
    if (listed(movers, i)) repeat (6) stim.insts.push_back(i);
  end
  start_gen(64'd1 << 40);
  wait_taken(2000);
  deadline = cyc + length;
  while (cyc < deadline) begin
    longint seen = epoch_hs;
    pick_flip(movers, 1 + int'($urandom() % 5), flipped);
    pick_marker_taken(seen, "migr_hot_stationary");
    markers++;
    pick_poll(cyc + $urandom() % 601);
  end
  gen_left = 0;
  pick_release(movers, "migr_hot_stationary");
  drain();
  pick_close_windows("migr_hot_stationary");
  if (model.engine_of(stay) < 0) error($sformatf("inst %0d left its engine", stay));

  foreach (mlat_recs[r]) begin
    lat_rec_t x = mlat_recs[r];
    longint lat = x.present - x.hs;
    if (x.inst != stay) continue;
    n++;
    if (lat > worst) worst = lat;
    if (lat > LAT_LIMIT_HOT) begin
      bit behind = pick_behind(x);
      if (over < PICK_SHOW)
        $display("PICK migr_hot_stationary: record of inst %0d over %0d cycles: handshake %0d, presented %0d, %0d cycles%s",
                 stay, LAT_LIMIT_HOT, x.hs, x.present, lat, behind ? ", behind a hold" : "");
      over++;
      if (behind) over_behind++;
    end
  end
  $display("NOTE migr_hot_stationary: %0d markers, %0d records of inst %0d, worst %0d cycles, %0d over %0d (%0d of them behind a hold)",
           markers, n, stay, worst, over, LAT_LIMIT_HOT, over_behind);
  if (n == 0) error($sformatf("no m_bbo record of inst %0d", stay));
  // A record behind the drain hold of another instrument's migration is held
  // by that migration (Migration, step 4), so only the others are bound.
  if (over > over_behind)
    error($sformatf("%0d m_bbo records of inst %0d over %0d cycles outside the holds, worst %0d",
                    over - over_behind, stay, LAT_LIMIT_HOT, worst));
  pick_issue_check("migr_hot_stationary");
endtask

// A CLEAR or a snapshot of one of the instruments, within PICK_CLEARS for each in a rated run,
// so that no CLEAR or SNAP_BEGIN waits for an incarnation (Latency and rate)
function automatic void pick_clear_or_snap(int insts[$]);
  int inst = insts[$urandom()%insts.size()];
  if (!pick_clears.exists(inst)) pick_clears[inst] = 0;
  if (pick_clears[inst] >= PICK_CLEARS || stim.snap_left.exists(inst)) return;
  pick_clears[inst]++;
  if ($urandom() % 2) send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
  else begin
    send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
    stim.snap_left[inst] = int'($urandom() % (stim.snap_max + 1));
  end
endfunction

// Random traffic of 16 instruments with CLEARs and snapshots while one to three hot requests
// flip at markers 20 to 500 cycles apart. Above the rated input (one beat a cycle, random
// output stalls) the model checks every record. At the rated input with the outputs ready the
// CLEARs and snapshots are sent by the test, within PICK_CLEARS for each instrument, no
// instrument flips again until the migrations have read idle, and the input stall and
// MIGR_WORST are held to the Migration bounds, with every record held to the issue bound and
// every m_bbo record outside the migration classes to the latency limit of its path.
task automatic t_migr_mix_flips(bit rated);
  string what = rated ? "migr_rated_mix" : "migr_burst_mix";
  int insts[$];
  longint length = 200000;
  longint deadline;
  int markers = 0;
  int flipped;
  void'($value$plusargs("PICK_CYCLES=%d", length));
  for (int i = 0; i < 16; i++) insts.push_back(i);
  hot_list = '{1, 2, 3};
  bringup(16);
  migr_start();
  if (rated) begin
    mlat_start(1, 1, migr_count_seen);
    pick_depth_watch();
  end
  pick_rated = rated;
  rd_on = 1;
  stim.live_target = 60;
  stim.span = 90;
  if (rated) begin
    drv_period = 2;
    watch_tready = 1;
    tready_low = 0;
    pick_count = migr_count_seen;
    pick_empty_mark();
  end else begin
    stim.w_clear = 1;
    stim.w_snap = 1;
    drv_period = 1;
    bp_depth_mode = 2;
    bp_bbo_mode = 2;
  end
  start_gen(64'd1 << 40);
  deadline = cyc + length;
  while (cyc < deadline) begin
    longint seen = epoch_hs;
    if (!rated) pick_flipped.delete();
    pick_flip(insts, 1 + int'($urandom() % 3), flipped);
    if (rated && $urandom() % 4 == 0) pick_clear_or_snap(insts);
    pick_marker_taken(seen, what);
    markers++;
    pick_poll(cyc + 20 + $urandom() % 481);
  end
  gen_left = 0;
  bp_depth_mode = 0;
  bp_bbo_mode = 0;
  pick_release(insts, what);
  drain();
  if (rated) begin
    bit [31:0] count;
    pick_close_windows(what);
    pick_poll(cyc + 1);
    watch_tready = 0;
    csr_read(`OB_A_MIGR_COUNT, count);
    $display("NOTE %s: %0d markers, %0d migrations, s_msg_tready low in %0d cycles, worst %0d cycles against the allowance, MIGR_WORST stall up to %0d and length up to %0d",
             what, markers, count - mlat_base, tready_low, pick_stall_worst, pick_lost_worst,
             pick_length_worst);
    if (pick_stall_over + pick_lost_over + pick_length_over > 0)
      error($sformatf("%s: input stall over its limit %0d times, MIGR_WORST stall %0d times, length %0d times",
                      what, pick_stall_over, pick_lost_over, pick_length_over));
    pick_issue_check(what);
  end else $display("NOTE %s: %0d markers", what, markers);
endtask

// BANK RUNS
localparam int BANK_RUN_MODIFIES = 24000;
localparam int BANK_RUN_POLL = 64;  // cycles between status reads during the run

// Instruments 0 to 3 enabled with the full price band and tick 1, those of hot_list bound
task automatic bank_bringup();
  wait_init();
  for (int i = 0; i < 4; i++) begin
    dir_t e = entry(1, i % CHANNELS, 0, 32'hFFFF_FFFF, 1);
    e.hot = listed(hot_list, i);
    dir_commit(i, e);
  end
  apply_dir();
  foreach (hot_list[k])
    if (model.engine_of(hot_list[k]) < 0)
      error($sformatf("model left hot instrument %0d unbound", hot_list[k]));
  stim.insts = '{0, 1, 2, 3};
  open_intake();
endtask

// A run of MODIFYs of one order at one price, so that every message reads one order-table bank,
// at the rated input with the outputs ready, while a CLEAR of another instrument gives the table
// walk work on every bucket or, with rescan set, a refill of another instrument's bid scans the
// table. The requirements ask for one message every two cycles, target (b) on every record and
// the rebuild in spare cycles, so s_msg_tready must stay high and every record must meet the
// limit of its path (the records of instrument 1 in the rescan run). The hot run binds
// instrument 1 to an engine first.
task automatic t_bank_run(bit hot, bit rescan);
  string what = "bank_run_clear";
  bit [31:0] mid;
  bit [31:0] v;
  int polls = 0;
  int busy_seen = 0;
  int busy_first = -1;
  string busy_name = "walk working on a cleared instrument";
  hot_list = '{};
  if (hot) begin
    hot_list = '{1};
    what = "bank_run_clear_hot";
  end
  if (rescan) what = "bank_run_rescan";
  bank_bringup();
  drv_period = 2;

  // Books of instruments 2 and 1
  mid = stim.mid_price(2);
  if (rescan) deep_side(2, 0, 80);
  else
    for (int k = 0; k < 40; k++)
      send_add(2, k[0], 64'(rescan_id++), k[0] ? mid + 32'(1 + k) : mid - 32'(k),
               32'(1 + $urandom() % 50));
  send_add(1, 0, 77, 500, 10);
  send_add(1, 1, 78, 520, 10);
  drain();
  if (rescan && (model.book[2][0].lv.size() != LEVELS || model.book[2][0].bcnt == 0))
    error($sformatf("%s: bid of inst 2 keeps %0d levels with %0d beyond orders", what,
                    model.book[2][0].lv.size(), model.book[2][0].bcnt));

  // The run
  measure_start();
  if (rescan) lat_inst = 1;
  watch_tready = 1;
  tready_low = 0;
  if (rescan) delete_best(2, 0, 50);
  else send_msg(`OB_T_CLEAR, 2, 0, 0, 0, 0);
  for (int k = 0; k < BANK_RUN_MODIFIES; k++)
    send_msg(`OB_T_MODIFY, 1, 0, 77, 500, 32'(11 + k % 1000));
  while (stim.inj_data.size() > 0 || s_msg_tvalid) begin
    wait_cycles(BANK_RUN_POLL);
    if (rescan) begin
      csr_read(`OB_A_RESCAN_STATUS, v);
      if (v[0]) busy_seen++;
    end else begin
      csr_read(`OB_A_OCCUPANCY, v);
      if (v[22:16] != 0) busy_seen++;
    end
    if (busy_seen == 1 && busy_first < 0) busy_first = polls;
    polls++;
  end
  watch_tready = 0;
  drain();

  $display("NOTE %s: %0d MODIFYs of order 77 of inst 1, s_msg_tready low in %0d cycles, worst m_bbo latency %0d cold, %0d engine",
           what, BANK_RUN_MODIFIES, tready_low, lat_max[0], lat_max[1]);
  if (rescan) busy_name = "RESCAN_STATUS.BUSY";
  $display("NOTE %s: %s in %0d of %0d status reads during the run, first at read %0d", what,
           busy_name, busy_seen, polls, busy_first);
  if (rescan && busy_seen == 0)
    error($sformatf("%s: RESCAN_STATUS.BUSY never read high during the run", what));
  if (tready_low != 0)
    error($sformatf("%s: s_msg_tready low in %0d cycles at the rated input", what, tready_low));
  check_latency(1, hot);
endtask
