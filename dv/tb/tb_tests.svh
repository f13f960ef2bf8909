// TEST HELPERS
function automatic bit [31:0] peek_seq(int chan);
  return stim.next_seq[chan];
endfunction

function automatic void skip_seq(int chan, int n);
  stim.next_seq[chan] += n;
endfunction

// Live order of a side at kept index k, or at no kept level when k is negative
function automatic bit [63:0] order_at(int inst, int side, int k, output bit found);
  ob_book_side s = model.book[inst][side];
  found = 0;
  foreach (model.pool[inst][n]) begin
    bit [63:0] id = model.pool[inst][n];
    order_t o = model.orders[model.okey(16'(inst), id)];
    if (o.side != side) continue;
    if (k >= 0 && k < s.lv.size() && o.price == s.lv[k].price) begin
      found = 1;
      return id;
    end
    if (k < 0 && s.find(o.price) < 0) begin
      found = 1;
      return id;
    end
  end
  return 0;
endfunction

function automatic bit [31:0] level_price(int inst, int side, int k);
  return model.book[inst][side].lv[k].price;
endfunction

function automatic void start_gen(longint n);
  gen_left += n;
endfunction

task automatic wait_taken(longint n);
  longint target = msgs_taken + n;
  while (msgs_taken < target) @(posedge clk);
endtask

task automatic pause_feed();
  drv_pause = 1;
  while (s_msg_tvalid) @(posedge clk);
endtask

task automatic measure_start();
  lat_on = 1;
  for (int path = 0; path < 2; path++) begin
    for (int k = 0; k < LAT_BINS; k++) lat_hist[path][k] = 0;
    lat_n[path]   = 0;
    lat_sum[path] = 0;
    lat_max[path] = 0;
  end
endtask

// Random directory edit of one entry, as software would do between markers
task automatic random_edit(int limit);
  int   inst = int'($urandom() % limit);
  dir_t e = model.pend[inst] ? model.shadow[inst] : model.active[inst];
  case ($urandom() % 5)
    0: e.en = !e.en;
    1: e.chan = 4'($urandom());
    2: e.tick = default_tick(int'($urandom()));
    3: begin
      e.lo = 1000 + $urandom() % 400000;
      e.hi = 600000 + $urandom() % 400000;
    end
    default: begin
      e.lo = 1000;
      e.hi = 1000000;
      e.en = 1;
    end
  endcase
  dir_commit(inst, e);
endtask

task automatic epoch_round(int edits, int limit);
  int saved = stim.w_epoch;
  stim.w_epoch = 0;
  wait_epochs();
  for (int k = 0; k < edits; k++) random_edit(limit);
  csr_check(`OB_A_DIR_PENDING);
  send_epoch(int'($urandom() % CHANNELS), 16'($urandom()));
  wait_epochs();
  csr_check(`OB_A_EPOCH);
  stim.w_epoch = saved;
endtask

function automatic bit listed_name(string list[$], string value);
  foreach (list[k]) if (list[k] == value) return 1;
  return 0;
endfunction


// READ-PORT AND RECORD PROBES
// Reads one instrument through the port and returns the checked answer
task automatic probe_read(int inst, output brec_t ans);
  rd_seen.delete(inst);
  rd_sweep.push_back(inst);
  while (rd_sweep.size() > 0) @(posedge clk);
  wait_cycles(4);
  ans = '0;
  if (!rd_seen.exists(inst)) error($sformatf("no read-port answer for inst %0d", inst));
  else ans = rd_seen[inst];
endtask

function automatic bit last_bbo(int inst, output brec_t b);
  b = '0;
  if (!track.exists(inst) || track[inst].hist.size() == 0) return 0;
  b = track[inst].hist[track[inst].hist.size()-1].brec;
  return 1;
endfunction

// The stale rule of the specification, checked on the model, the read port and, when a
// record is due, the last m_bbo record
task automatic expect_stale(int inst, bit want, bit on_record, string what);
  brec_t st = model.bbo_state(inst);
  brec_t ans;
  brec_t b;
  if (st[`OB_BREC_STALE] != want)
    error($sformatf(
          "model: %s: inst %0d stale %0d, expected %0d", what, inst, st[`OB_BREC_STALE], want));
  if (on_record) begin
    if (!last_bbo(inst, b)) error($sformatf("%s: inst %0d has no m_bbo record", what, inst));
    else if (b[`OB_BREC_STALE] != want)
      error($sformatf(
            "%s: last m_bbo record of inst %0d has stale %0d, expected %0d",
            what,
            inst,
            b[`OB_BREC_STALE],
            want
            ));
  end
  probe_read(inst, ans);
  if (ans[`OB_BREC_STALE] != want)
    error($sformatf(
          "%s: read port of inst %0d has stale %0d, expected %0d",
          what,
          inst,
          ans[`OB_BREC_STALE],
          want
          ));
endtask

// PRE-GENERATED ORDER STREAMS
longint pregen_id = 64'h5000_0000;

// Queues n valid order messages for the instruments in turn. With alternate set, the buckets
// of consecutive messages alternate between the two order-table banks (bucket bit 0) under
// the configured hash key.
function automatic void pregen(int insts[$], int n, bit alternate);
  bit [63:0] ids[int][$];
  bit [31:0] oqty[bit [79:0]];
  bit [31:0] oprice[bit [79:0]];
  bit oside[bit [79:0]];
  for (int k = 0; k < n; k++) begin
    int inst = insts[k%insts.size()];
    int bank = alternate ? (k % 2) : int'($urandom() % 2);
    int slot = 2 * inst + bank;
    int live = ids.exists(slot) ? ids[slot].size() : 0;
    int r = int'($urandom() % 100);
    longint tick = longint'(model.active[inst].tick);
    if (live == 0 || (live < 12 && r < 45) || (live < 40 && r < 30)) begin
      bit [63:0] id;
      bit side = 1'($urandom());
      bit [31:0] price = side ? 32'(500000 + tick * ($urandom() % 40)) :
          32'(500000 - tick * (1 + $urandom() % 40));
      bit [31:0] qty = 32'(1 + $urandom() % 100);
      do begin
        id = 64'(pregen_id);
        pregen_id++;
      end while ((bucket_of(
          model.hash_key, 16'(inst), id
      ) % 2) != bank);
      ids[slot].push_back(id);
      oqty[{16'(inst), id}]   = qty;
      oprice[{16'(inst), id}] = price;
      oside[{16'(inst), id}]  = side;
      send_add(inst, side, id, price, qty);
    end else begin
      int at = int'($urandom() % live);
      bit [63:0] id = ids[slot][at];
      bit [79:0] key = {16'(inst), id};
      bit [31:0] q = 32'(1 + $urandom() % oqty[key]);
      bit gone = 0;
      case ($urandom() % 4)
        0: begin
          bit [31:0] price = oprice[key];
          if ($urandom() % 2)
            price = oside[key] ? 32'(500000 + tick * ($urandom() % 40)) :
                32'(500000 - tick * (1 + $urandom() % 40));
          q = 32'(1 + $urandom() % 100);
          send_msg(`OB_T_MODIFY, inst, 0, id, price, q);
          oprice[key] = price;
          oqty[key]   = q;
        end
        1, 2: begin
          if ($urandom() % 3 == 0) q = oqty[key];
          send_msg(($urandom() % 2) ? `OB_T_EXECUTE : `OB_T_CANCEL, inst, 0, id, 0, q);
          oqty[key] -= q;
          gone = (oqty[key] == 0);
        end
        default: begin
          send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
          gone = 1;
        end
      endcase
      if (gone) begin
        ids[slot][at] = ids[slot][live-1];
        void'(ids[slot].pop_back());
        oqty.delete(key);
        oprice.delete(key);
        oside.delete(key);
      end
    end
  end
endfunction

// BOOK SHAPES FOR THE REBIND TEST
longint deep_id = 64'hD000_0000;

// Seventy levels a side around the middle of the band, so orders lie beyond the kept levels
function automatic void deep_book(int inst);
  bit [31:0] mid = stim.mid_price(inst);
  longint tick = longint'(model.active[inst].tick);
  for (int k = 0; k < 70; k++) begin
    for (int side = 0; side < 2; side++) begin
      bit [31:0] p = side ? 32'(longint'(mid) + tick * (k + 1)) : 32'(longint'(mid) - tick * k);
      send_add(inst, side[0], 64'(deep_id++), p, 32'(1 + $urandom() % 50));
      if (k % 5 == 0) send_add(inst, side[0], 64'(deep_id++), p, 32'(1 + $urandom() % 50));
    end
  end
endfunction

// Deletes every live order of an instrument, best price first on each side, so that every
// kept level passes through the published window and the beyond counters run down to zero
function automatic void empty_book(int inst);
  for (int side = 0; side < 2; side++) begin
    bit [63:0] ids[$];
    bit [31:0] prices[$];
    foreach (model.pool[inst][n]) begin
      bit [63:0] id = model.pool[inst][n];
      order_t o = model.orders[model.okey(16'(inst), id)];
      int at = 0;
      if (o.side != side) continue;
      while (at < ids.size() && (side ? prices[at] <= o.price : prices[at] >= o.price)) at++;
      ids.insert(at, id);
      prices.insert(at, o.price);
    end
    foreach (ids[k]) send_msg(`OB_T_DELETE, inst, 0, ids[k], 0, 0);
  end
endfunction

// TESTS
task automatic t_smoke();
  bringup(16);
  rd_on = 1;
  send_add(1, 0, 100, 5000, 10);
  send_add(1, 1, 101, 5010, 20);
  send_msg(`OB_T_EXECUTE, 1, 0, 100, 0, 4);
  send_msg(`OB_T_DELETE, 1, 1, 101, 0, 0);
  start_gen(2000);
endtask

task automatic t_msg_types();
  use_hot('{1, 3});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  send_add(1, 0, 1, 5000, 10);
  send_add(1, 0, 2, 5000, 5);
  send_add(1, 0, 3, 4999, 7);
  send_add(1, 1, 4, 5001, 8);
  send_add(1, 1, 5, 5003, 9);
  send_msg(`OB_T_MODIFY, 1, 0, 1, 5000, 20);
  send_msg(`OB_T_MODIFY, 1, 1, 2, 4998, 5);
  send_msg(`OB_T_MODIFY, 1, 0, 3, 5002, 1);
  send_msg(`OB_T_EXECUTE, 1, 1, 1, 0, 5);
  send_msg(`OB_T_EXECUTE, 1, 0, 1, 0, 15);
  send_msg(`OB_T_CANCEL, 1, 0, 4, 0, 3);
  send_msg(`OB_T_CANCEL, 1, 1, 4, 0, 5);
  send_msg(`OB_T_DELETE, 1, 1, 5, 0, 77);
  send_msg(`OB_T_MODIFY, 1, 0, 2, 4998, 5);
  send_msg(`OB_T_CLEAR, 1, 0, 0, 0, 0);
  send_add(1, 0, 1, 5000, 10);
  send_msg(`OB_T_SNAP_BEGIN, 1, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, 1, 0, 10, 5000, 3);
  send_msg(`OB_T_SNAP_LEVEL, 1, 0, 11, 5000, 4);
  send_msg(`OB_T_SNAP_LEVEL, 1, 1, 12, 5005, 6);
  send_add(1, 1, 13, 5004, 2);
  send_msg(`OB_T_SNAP_BEGIN, 1, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, 1, 1, 12, 5005, 6);
  send_msg(`OB_T_SNAP_END, 1, 0, 0, 0, 0);
  send_add(1, 0, 14, 4990, 1);
  send_epoch(2, 16'h0042);
  send_add(3, 0, 20, 100000, 5);
  send_add(3, 1, 21, 100005, 5);
  send_msg(`OB_T_MODIFY, 3, 0, 20, 100005, 5);
  send_msg(`OB_T_MODIFY, 3, 0, 20, 100005, 9);
  send_msg(`OB_T_EXECUTE, 3, 0, 21, 0, 5);
  send_msg(`OB_T_SNAP_END, 1, 0, 0, 0, 0);
  wait_sent();
  drv_period = 2;
  start_gen(1500);
endtask

task automatic t_rejects();
  int c1;
  int c4;
  int c5;
  use_hot('{1, 2, 4, 5});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  c1 = chan_of(1);
  c4 = chan_of(4);
  c5 = chan_of(5);
  send_add(1, 0, 1, 5000, 10);
  send_add(5, 0, 1, 5000, 10);
  send_add(5, 1, 2, 5100, 10);

  // Type and framing
  send(mk_beat(4'd0, 4'(c1), peek_seq(c1), 1, 0, 9, 5000, 1, 0));
  send(mk_beat(4'd11, 4'(c1), peek_seq(c1), 1, 0, 9, 5000, 1, 0));
  send(mk_beat(4'd15, 4'(c1), peek_seq(c1), 1, 0, 9, 5000, 1, 0));
  send(mk_beat(`OB_T_ADD, 4'(c1), peek_seq(c1), 1, 0, 9, 5000, 1, 0), 0);
  send(mk_beat(`OB_T_EPOCH, 4'(c1), peek_seq(c1), 1, 0, 9, 5000, 1, 7), 0);
  send(mk_beat(4'd13, 4'(c1), peek_seq(c1) - 1, 1, 0, 9, 5000, 1, 0));

  // Sequence
  send(mk_beat(`OB_T_ADD, 4'(c1), peek_seq(c1) - 1, 1, 0, 9, 5000, 1, 0));
  send(mk_beat(`OB_T_ADD, 4'(c1), peek_seq(c1) - 2, 1, 0, 9, 5000, 1, 0));
  send(mk_beat(`OB_T_ADD, 4'(c1), peek_seq(c1) - 1, 3000, 0, 9, 5000, 1, 0));
  send(mk_beat(`OB_T_EPOCH, 4'(c1), peek_seq(c1) - 1, 0, 0, 0, 0, 0, 9));

  // Instrument
  send_msg(`OB_T_ADD, 2048, 0, 9, 5000, 1);
  send(mk_beat(`OB_T_ADD, 4'(c1), next_seq(c1), 16'hFFFF, 0, 9, 5000, 1, 0));
  send(mk_beat(`OB_T_CLEAR, 4'(c1), next_seq(c1), 5000, 0, 0, 0, 0, 0));
  send(mk_beat(`OB_T_EPOCH, 4'(c1), next_seq(c1), 16'd9999, 0, 0, 0, 0, 16'd3));
  send_msg(`OB_T_ADD, 20, 0, 9, 5000, 1);
  send_msg(`OB_T_SNAP_END, 20, 0, 0, 0, 0);
  send_msg(`OB_T_CLEAR, 20, 0, 0, 0, 0);

  // Snapshot state, band and tick
  send_msg(`OB_T_SNAP_LEVEL, 1, 0, 9, 5, 1);
  send_msg(`OB_T_SNAP_END, 1, 0, 0, 0, 0);
  send_msg(`OB_T_ADD, 4, 0, 9, 995, 1);
  send_msg(`OB_T_ADD, 4, 1, 9, 1000010, 1);
  send_msg(`OB_T_ADD, 4, 0, 9, 999, 0);
  send_msg(`OB_T_ADD, 4, 0, 30, 1000, 1);
  send_msg(`OB_T_ADD, 4, 1, 31, 1000000, 1);
  send_msg(`OB_T_ADD, 4, 0, 32, 1005, 0);
  send_msg(`OB_T_ADD, 4, 0, 30, 1010, 1);
  send_msg(`OB_T_MODIFY, 4, 0, 30, 1015, 1);
  send_msg(`OB_T_MODIFY, 4, 0, 30, 990, 1);
  send_msg(`OB_T_MODIFY, 4, 0, 99, 990, 1);

  // Quantity, duplicates and unknown orders
  send_msg(`OB_T_ADD, 1, 0, 1, 5000, 0);
  send_msg(`OB_T_MODIFY, 1, 0, 77, 5000, 0);
  send_msg(`OB_T_EXECUTE, 1, 0, 77, 0, 0);
  send_msg(`OB_T_CANCEL, 1, 0, 1, 0, 0);
  send_msg(`OB_T_ADD, 1, 1, 1, 5005, 3);
  send_msg(`OB_T_ADD, 2, 1, 1, 5005, 3);
  send_msg(`OB_T_MODIFY, 1, 0, 77, 5000, 5);
  send_msg(`OB_T_EXECUTE, 1, 0, 77, 0, 5);
  send_msg(`OB_T_CANCEL, 1, 0, 77, 0, 5);
  send_msg(`OB_T_DELETE, 1, 0, 77, 0, 0);
  send_msg(`OB_T_EXECUTE, 1, 0, 1, 0, 11);
  send_msg(`OB_T_CANCEL, 1, 0, 1, 0, 11);
  send_msg(`OB_T_EXECUTE, 1, 0, 1, 0, 10);
  send_msg(`OB_T_EXECUTE, 1, 0, 1, 0, 1);
  send_msg(`OB_T_SNAP_BEGIN, 2, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, 2, 0, 40, 5000, 3);
  send_msg(`OB_T_SNAP_LEVEL, 2, 1, 40, 5002, 3);
  send_msg(`OB_T_SNAP_LEVEL, 2, 1, 41, 5002, 0);
  send_msg(`OB_T_SNAP_END, 2, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_END, 2, 0, 0, 0, 0);

  // A gap carried by a rejected message still marks its channel
  send(mk_beat(`OB_T_ADD, 4'(c5), peek_seq(c5) + 3, 3000, 0, 9, 5000, 1, 0));
  skip_seq(c5, 4);
  send_add(5, 0, 3, 5025, 1);
  send(mk_beat(`OB_T_ADD, 4'(c5), peek_seq(c5) + 2, 20, 0, 9, 5000, 1, 0));
  skip_seq(c5, 3);
  send_msg(`OB_T_SNAP_BEGIN, 5, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_END, 5, 0, 0, 0, 0);
  send(mk_beat(`OB_T_SNAP_END, 4'(c5), peek_seq(c5) + 1, 5, 0, 0, 0, 0, 0));
  skip_seq(c5, 2);
  wait_sent();
  drain();
  check_status();

  // INST_COUNT limits the instrument index
  csr_write(`OB_A_INST_COUNT, 10);
  csr_check(`OB_A_INST_COUNT);
  send_msg(`OB_T_ADD, 12, 0, 9, 5000, 1);
  send_msg(`OB_T_ADD, 9, 0, 9, 5000, 1);
  send_msg(`OB_T_CLEAR, 10, 0, 0, 0, 0);
  drain();
  csr_write(`OB_A_INST_COUNT, 5000);
  csr_check(`OB_A_INST_COUNT);
  send_msg(`OB_T_ADD, 12, 0, 9, 5000, 1);
  drv_period   = 2;
  stim.p_error = 200;
  start_gen(3000);
endtask

task automatic t_exec_after_insert();
  use_hot('{1, 3});
  bringup(16);
  rd_on = 1;
  for (int spacing = 1; spacing <= 3; spacing++) begin
    drv_period = spacing;
    send_add(1, 0, 10 + spacing, 5000, 10);
    send_add(1, 1, 20 + spacing, 5010, 10);
    for (int k = 0; k < 4; k++) begin
      bit [63:0] id = 64'(1000 * spacing + 10 * k);
      send_add(1, 0, id, 5001 + k, 7);
      send_msg(`OB_T_EXECUTE, 1, 0, id, 0, 7);
      send_add(1, 1, id + 1, 5009 - k, 7);
      send_msg(`OB_T_EXECUTE, 1, 1, id + 1, 0, 7);
      send_add(1, 0, id + 2, 5002, 3);
      send_msg(`OB_T_CANCEL, 1, 0, id + 2, 0, 3);
      send_add(1, 0, id + 3, 5003, 3);
      send_msg(`OB_T_DELETE, 1, 0, id + 3, 0, 0);
      send_add(1, 0, id + 4, 5004, 3);
      send_msg(`OB_T_MODIFY, 1, 0, id + 4, 4990, 3);
      send_msg(`OB_T_EXECUTE, 1, 0, id + 4, 0, 1);
      send_msg(`OB_T_EXECUTE, 1, 0, id + 4, 0, 2);
      send_add(3, 0, id, 100000, 5);
      send_msg(`OB_T_EXECUTE, 3, 0, id, 0, 5);
    end
    wait_sent();
  end
  drain();
  drv_period = 1;
  stim.insts = '{1};
  stim.live_target = 6;
  stim.span = 3;
  start_gen(3000);
endtask

task automatic t_delete_unknown();
  use_hot('{1, 2});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  send_add(1, 0, 5, 5000, 10);
  send_msg(`OB_T_DELETE, 1, 0, 6, 0, 0);
  send_msg(`OB_T_DELETE, 2, 0, 5, 0, 0);
  send_msg(`OB_T_DELETE, 1, 0, 5, 0, 0);
  send_msg(`OB_T_DELETE, 1, 0, 5, 0, 0);
  send_add(1, 0, 7, 5000, 10);
  send_msg(`OB_T_CLEAR, 1, 0, 0, 0, 0);
  send_msg(`OB_T_DELETE, 1, 0, 7, 0, 0);
  send_msg(`OB_T_DELETE, 1, 0, 64'hFFFF_FFFF_FFFF_FFFF, 0, 0);
  send_msg(`OB_T_DELETE, 1, 0, 0, 0, 0);
  wait_sent();
  stim.p_error = 100;
  start_gen(2000);
endtask

// Moves orders across published index 31 and kept index 63 on both sides
task automatic t_modify_cross();
  int moves[][3] = '{
      '{5, 40, 1},
      '{40, 5, 1},
      '{10, 70, 1},
      '{-1, 10, 1},
      '{31, 33, 1},
      '{33, 31, 1},
      '{32, 0, 1},
      '{0, 32, 1},
      '{62, 64, 1},
      '{-1, 63, 1},
      '{20, 40, 0},
      '{40, 20, 0},
      '{31, 31, 0},
      '{30, 50, 0},
      '{63, 3, 1},
      '{3, 63, 1},
      '{1, -1, 1},
      '{-1, 1, 0}
  };
  use_hot('{1});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  for (int side = 0; side < 2; side++) begin
    for (int k = 0; k < 72; k++) begin
      bit [31:0] p = (side == 0) ? 32'(100000 - 3 * k) : 32'(100300 + 3 * k);
      send_add(1, side[0], 64'(1000 * (side + 1) + k), p, 32'(10 + k));
      if (k % 4 == 0) send_add(1, side[0], 64'(5000 * (side + 1) + k), p, 5);
    end
  end
  wait_sent();
  for (int round = 0; round < 3; round++) begin
    for (int side = 0; side < 2; side++) begin
      foreach (moves[m]) begin
        bit found;
        bit [63:0] id = order_at(1, side, moves[m][0], found);
        ob_book_side s = model.book[1][side];
        int dst = moves[m][1];
        bit [31:0] p;
        if (!found) continue;
        if (dst < 0 || dst >= s.lv.size())
          p = s.is_ask ? s.lv[s.lv.size()-1].price + 2 : s.lv[s.lv.size()-1].price - 2;
        else if (moves[m][2] != 0) p = s.is_ask ? s.lv[dst].price - 1 : s.lv[dst].price + 1;
        else p = s.lv[dst].price;
        send_msg(`OB_T_MODIFY, 1, 0, id, p, 32'(1 + $urandom() % 50));
        wait_sent();
      end
      // Deletes at the boundaries close the published window
      foreach (moves[m]) begin
        bit found;
        bit [63:0] id = order_at(1, side, moves[m][0], found);
        if (!found) continue;
        send_msg(`OB_T_DELETE, 1, 0, id, 0, 0);
        wait_sent();
        send_add(1, side[0], id,
                 model.book[1][side].is_ask ? 100300 + 3 * (m + 10) + 1 : 100000 - 3 * (m + 10) - 1,
                 4);
        wait_sent();
      end
    end
  end
  drain();
  stim.insts = '{1};
  stim.live_target = 150;
  stim.span = 90;
  start_gen(4000);
endtask

task automatic t_crossed_locked();
  use_hot('{1, 2, 3});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  send_add(1, 0, 1, 5000, 10);
  send_add(1, 1, 2, 5002, 10);
  send_add(1, 0, 3, 5002, 4);
  send_add(1, 0, 4, 5003, 4);
  send_msg(`OB_T_DELETE, 1, 0, 4, 0, 0);
  send_msg(`OB_T_DELETE, 1, 0, 3, 0, 0);
  send_add(1, 1, 5, 4990, 1);
  send_msg(`OB_T_MODIFY, 1, 0, 5, 5000, 1);
  send_msg(`OB_T_MODIFY, 1, 0, 5, 5001, 1);
  send_msg(`OB_T_EXECUTE, 1, 0, 1, 0, 10);
  send_add(1, 0, 6, 5001, 2);
  send_msg(`OB_T_CLEAR, 1, 0, 0, 0, 0);
  send_add(1, 1, 7, 5000, 2);
  send_add(1, 0, 8, 5000, 2);
  send_add(1, 0, 9, 5001, 2);
  wait_sent();
  stim.insts = '{1, 2, 3};
  stim.p_cross = 40;
  stim.span = 4;
  start_gen(3000);
endtask

// Fills one bucket and the CAM with keys found under the model's hash
task automatic t_table_full();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  bit [63:0] ids[$];
  bit [63:0] probe;
  int target;
  int inst = 6;
  wait_init();
  book_reset(key);
  use_hot('{2, 6});
  bringup(16);
  rd_on = 1;
  csr_write(`OB_A_HASH_KEY0, ~key[31:0]);
  csr_check(`OB_A_HASH_KEY0);
  probe  = {$urandom(), $urandom()};
  target = bucket_of(key, 16'(inst), probe);
  while (ids.size() < WAYS + CAM + 8) begin
    if (bucket_of(key, 16'(inst), probe) == target) ids.push_back(probe);
    probe++;
  end
  $display("NOTE bucket %0d, %0d colliding keys found", target, ids.size());
  drv_period = 1;
  for (int n = 0; n <= WAYS + CAM; n++)
    send_add(inst, n[0], ids[n], 32'(400000 + 100 * (n % 40)), 32'(1 + n));
  send_add(inst, 0, ids[0], 400000, 5);
  send_add(inst, 0, ids[WAYS+CAM+1], 400000, 0);
  send_add(inst, 0, ids[WAYS+CAM+1], 400000, 5);
  send_add(inst, 0, probe + 12345, 400100, 5);
  send_add(2, 0, ids[WAYS+CAM+1], 500000, 5);
  send_msg(`OB_T_DELETE, inst, 0, ids[WAYS+20], 0, 0);
  send_add(inst, 1, ids[WAYS+CAM], 400500, 6);
  send_add(inst, 1, ids[WAYS+CAM+1], 400500, 6);
  send_msg(`OB_T_DELETE, inst, 0, ids[3], 0, 0);
  send_add(inst, 1, ids[WAYS+CAM+1], 400500, 6);
  send_add(inst, 1, ids[WAYS+CAM+2], 400500, 6);
  send_msg(`OB_T_EXECUTE, inst, 0, ids[WAYS+100], 0, 32'(WAYS + 101));
  send_msg(`OB_T_MODIFY, inst, 0, ids[WAYS+101], 401000, 9);
  send_add(inst, 1, ids[WAYS+CAM+2], 400500, 6);
  send_add(inst, 1, ids[WAYS+CAM+3], 400500, 6);
  send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
  for (int n = 0; n < WAYS + 4; n++) send_add(inst, 0, ids[WAYS+CAM+7-n], 400000, 1);
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  for (int n = 0; n <= WAYS + CAM; n++)
    send_msg(`OB_T_SNAP_LEVEL, inst, n[0], ids[n], 32'(400000 + 100 * (n % 40)), 1);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  wait_sent();
  drain();
  if (model.rej_count[`OB_R_TABLE_FULL] < 4)
    error($sformatf("only %0d TABLE_FULL predicted", model.rej_count[`OB_R_TABLE_FULL]));
  drv_period = 2;
  start_gen(1000);
endtask

// Snapshots of one instrument with its own and other messages in flight
task automatic t_snap_inflight();
  use_hot('{0, 1, 2, 3, 4, 5, 6, 7});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  stim.insts = '{0, 1, 2, 4, 5, 6, 7};
  start_gen(1000);
  wait_sent();
  start_gen(100000);
  for (int round = 0; round < 6; round++) begin
    bit [63:0] base = 64'(round * 100);
    for (int k = 0; k < 6; k++) send_add(3, k[0], base + k, 32'(500000 + 10 * k), 5);
    send_msg(`OB_T_EXECUTE, 3, 0, base + 1, 0, 2);
    send_msg(`OB_T_SNAP_BEGIN, 3, 0, 0, 0, 0);
    send_msg(`OB_T_EXECUTE, 3, 0, base + 2, 0, 2);
    send_add(2, 0, base + 50, 500000, 5);
    for (int k = 0; k < 8; k++) begin
      send_msg(`OB_T_SNAP_LEVEL, 3, k[0], base + 10 + k, 32'(500000 + 10 * k), 3);
      if (k == 3) send_add(3, 0, base + 30, 499900, 2);
      if (k == 4) send_msg(`OB_T_DELETE, 3, 0, base + 12, 0, 0);
      if (k == 5) send_add(1, 1, base + 51, 500020, 5);
    end
    if (round % 2 == 0) send_msg(`OB_T_SNAP_BEGIN, 3, 0, 0, 0, 0);
    send_msg(`OB_T_SNAP_LEVEL, 3, 0, base + 40, 500000, 1);
    send_msg(`OB_T_SNAP_END, 3, 0, 0, 0, 0);
    send_msg(`OB_T_EXECUTE, 3, 0, base + 40, 0, 1);
    wait_taken(300);
  end
  gen_left = 0;
endtask

// Directory edits taking effect at a marker with traffic on both sides
task automatic t_epoch_inflight();
  dir_t e;
  use_hot('{1, 2, 3, 5, 6, 7, 8, 9});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  stim.insts = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  start_gen(2000);
  wait_sent();
  start_gen(1000000);
  for (int round = 0; round < 3; round++) begin
    e = default_entry(1);
    e.lo = 500400;
    e.hi = 500600;
    dir_commit(1, e);
    e = default_entry(2);
    e.tick = (round == 1) ? 2 : 7;
    dir_commit(2, e);
    e = default_entry(3);
    e.en = (round == 1);
    dir_commit(3, e);
    e = default_entry(20);
    e.chan = 2;
    e.en = (round != 1);
    dir_commit(20, e);
    e = default_entry(5);
    e.chan = (round == 1) ? 5 : 9;
    dir_commit(5, e);
    e = default_entry(6);
    e.hot = 1;
    dir_commit(6, e);
    e.lo = 2000;
    dir_commit(6, e);
    csr_check(`OB_A_DIR_PENDING);
    csr_write(`OB_A_DIR_INDEX, 6);
    csr_check(`OB_A_DIR_STATUS);

    // Messages on both sides of the marker
    send_add(1, 0, 64'(9000 + round), 500300, 1);
    send_add(2, 0, 64'(9100 + round), 500002, 1);
    send_add(2, 0, 64'(9200 + round), 500010, 1);
    send_add(3, 0, 64'(9300 + round), 500000, 1);
    send_add(20, 0, 64'(9400 + round), 500000, 1);
    send_add(6, 0, 64'(9500 + round), 1500, 1);
    if (round == 0) send_epoch(7, 16'(100 + round));
    else begin
      // Markers with a gap on the channel that instrument 5 joins or leaves
      send(mk_beat(`OB_T_EPOCH, 4'd9, peek_seq(9) + 2, 0, 0, 0, 0, 0, 16'(100 + round)));
      skip_seq(9, 3);
    end
    send_add(1, 0, 64'(9010 + round), 500300, 1);
    send_add(1, 0, 64'(9020 + round), 500500, 1);
    send_add(2, 0, 64'(9110 + round), 500002, 1);
    send_add(2, 0, 64'(9210 + round), 500010, 1);
    send_add(3, 0, 64'(9310 + round), 500000, 1);
    send_add(20, 0, 64'(9410 + round), 500000, 1);
    send_add(6, 0, 64'(9510 + round), 1500, 1);
    send(mk_beat(`OB_T_ADD, 4'd9, peek_seq(9) + 2, 5, 0, 64'(9600 + round), 500000, 1, 0));
    skip_seq(9, 3);
    send(mk_beat(`OB_T_ADD, 4'd5, peek_seq(5) + 2, 5, 0, 64'(9700 + round), 500000, 1, 0));
    skip_seq(5, 3);
    send_msg(`OB_T_SNAP_BEGIN, 5, 0, 0, 0, 0);
    send_msg(`OB_T_SNAP_END, 5, 0, 0, 0, 0);
    wait_epochs();
    csr_check(`OB_A_EPOCH);
    csr_check(`OB_A_DIR_PENDING);
    csr_write(`OB_A_DIR_INDEX, 1);
    csr_write(`OB_A_DIR_CMD, 4);
    wait_dir();
    csr_check(`OB_A_RB_CTRL);
    csr_check(`OB_A_RB_BAND_LO);
    csr_check(`OB_A_RB_BAND_HI);
    csr_check(`OB_A_RB_TICK);
    wait_taken(500);
    for (int k = 0; k < 20; k++) stim.insts.push_back(20);
  end

  // A rejected marker applies nothing
  e = default_entry(3);
  dir_commit(3, e);
  send(mk_beat(`OB_T_EPOCH, 4'd7, peek_seq(7) - 1, 0, 0, 0, 0, 0, 16'h0BAD));
  send_add(3, 0, 9800, 500000, 1);
  wait_epochs();
  csr_check(`OB_A_DIR_PENDING);
  csr_check(`OB_A_EPOCH);
  send_epoch(7, 16'h00AA);
  send_add(3, 0, 9801, 500000, 1);
  wait_epochs();
  csr_check(`OB_A_DIR_PENDING);
  gen_left = 0;
endtask

task automatic t_clear_inflight();
  use_hot('{1, 2});
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  for (int round = 0; round < 8; round++) begin
    drv_period = 1 + round % 3;
    for (int k = 0; k < 10; k++) send_add(1, k[0], 64'(k), 32'(5000 + k), 5);
    send_add(2, 0, 64'(round), 5000, 5);
    send_msg(`OB_T_EXECUTE, 1, 0, 3, 0, 2);
    send_msg((round % 2) ? `OB_T_SNAP_BEGIN : `OB_T_CLEAR, 1, 0, 0, 0, 0);
    send_add(1, 0, 3, 5003, 7);
    send_msg(`OB_T_EXECUTE, 1, 0, 4, 0, 1);
    send_msg(`OB_T_EXECUTE, 1, 0, 3, 0, 1);
    send_add(2, 1, 64'(100 + round), 5100, 5);
    send_msg(`OB_T_CLEAR, 2, 0, 0, 0, 0);
    send_msg(`OB_T_DELETE, 2, 0, 64'(round), 0, 0);
    send_msg(`OB_T_DELETE, 1, 0, 3, 0, 0);
    if (round % 2) send_msg(`OB_T_SNAP_END, 1, 0, 0, 0, 0);
    send_msg(`OB_T_CLEAR, 1, 0, 0, 0, 0);
    wait_sent();
  end
  drv_period   = 2;
  stim.w_clear = 3;
  start_gen(2000);
endtask

// More CLEARs of one instrument than incarnations within one table walk
task automatic t_clear_reuse();
  longint stall_before;
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  for (int round = 0; round < 12; round++) begin
    for (int k = 0; k < 16; k++) send_add(1, k[0], 64'(k), 32'(5000 + (k % 5)), 32'(1 + k));
    send_add(1, 0, 64'(100 + round), 4990, 9);
    if (round > 0) send_msg(`OB_T_EXECUTE, 1, 0, 64'(100 + round - 1), 0, 1);
    send_msg(`OB_T_EXECUTE, 1, 0, 64'(100 + round), 0, 1);
    send_add(2, 0, 64'(round), 5000, 1);
    send_msg(`OB_T_CLEAR, 1, 0, 0, 0, 0);
  end
  for (int k = 0; k < 16; k++) send_msg(`OB_T_EXECUTE, 1, 0, 64'(k), 0, 1);
  for (int k = 0; k < 16; k++) send_add(1, k[0], 64'(k), 32'(5000 + (k % 5)), 3);
  stall_before = input_stall;
  wait_sent();
  $display("NOTE clear_reuse input stall %0d cycles", input_stall - stall_before);
  start_gen(1000);
endtask

// A gap on a channel of 128 instruments, recovered by a snapshot of each
task automatic t_gap_recovery();
  longint stall_before;
  longint cycle_before;
  wait_init();
  for (int c = 0; c < CHANNELS; c++) begin
    for (int i = c; i < 256; i += CHANNELS) begin
      dir_t e = default_entry(i);
      if (i < 128) continue;
      if (e.chan == 3) e.chan = 4;
      dir_commit(i, e);
    end
  end
  for (int i = 0; i < 128; i++) begin
    dir_t e = default_entry(i);
    e.chan = 3;
    e.tick = 1;
    dir_commit(i, e);
  end
  csr_write(`OB_A_DIR_CMD, 2);
  wait_dir();
  for (int i = 0; i < 256; i++) stim.insts.push_back(i);
  open_intake();
  rd_on = 1;
  drv_period = 2;
  start_gen(4000);
  wait_sent();
  send(mk_beat(`OB_T_ADD, 4'd3, peek_seq(3) + 5, 0, 0, 64'hABC, 500000, 1, 0));
  skip_seq(3, 6);
  for (int i = 0; i < 128; i++) begin
    bit [3:0] t = (i % 3 == 0) ? `OB_T_ADD : `OB_T_DELETE;
    send_msg(t, i, 0, 64'hABD, 500000, 1);
  end
  stall_before = input_stall;
  cycle_before = cyc;
  for (int i = 0; i < 128; i++) begin
    send_msg(`OB_T_SNAP_BEGIN, i, 0, 0, 0, 0);
    for (int k = 0; k < 3; k++) send_msg(`OB_T_SNAP_LEVEL, i, k[0], 64'(k), 32'(500000 + k), 2);
    send_msg(`OB_T_SNAP_END, i, 0, 0, 0, 0);
  end
  wait_sent();
  $display("NOTE gap_recovery: 640 messages in %0d cycles, input stall %0d cycles",
           cyc - cycle_before, input_stall - stall_before);
  start_gen(2000);
endtask

task automatic t_overflow_qty();
  use_hot('{7, 8, 9});
  bringup(16);
  rd_on = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  drv_period = 2;
  send_add(7, 0, 1, 5000, 32'hFFFF_FFFF);
  send_add(7, 0, 2, 5000, 5);
  send_add(7, 1, 9, 5100, 5);
  drain();
  check_status();
  if (!model.fault_valid || irq !== 1) error("overflow raised no fault or interrupt");
  send_add(7, 0, 3, 5000, 7);
  send_msg(`OB_T_DELETE, 7, 0, 1, 0, 0);
  send_msg(`OB_T_DELETE, 7, 0, 2, 0, 0);
  send_msg(`OB_T_DELETE, 7, 0, 3, 0, 0);
  send_add(7, 0, 4, 4999, 5);
  send_add(8, 1, 1, 6000, 32'hFFFF_FFF0);
  send_add(8, 1, 2, 6000, 32'h20);
  drain();
  check_status();
  csr_write(`OB_A_IRQ_STATUS, 1);
  csr_check(`OB_A_FAULT);
  csr_check(`OB_A_IRQ_STATUS);
  wait_cycles(4);
  if (irq !== 0) error("irq still high after IRQ_STATUS was cleared");
  send_add(9, 0, 1, 5000, 32'hFFFF_FFF0);
  send_add(9, 0, 2, 5000, 10);
  send_add(9, 0, 3, 4000, 10);
  drain();
  check_status();
  send_msg(`OB_T_CLEAR, 7, 0, 0, 0, 0);
  send_msg(`OB_T_CLEAR, 9, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_BEGIN, 8, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_END, 8, 0, 0, 0, 0);
  send_add(7, 0, 1, 5000, 1);
  send_add(8, 0, 1, 5000, 1);
  csr_write(`OB_A_IRQ_ENABLE, 0);
  start_gen(1000);
endtask

// A quantity change of a level already pinned at its limit
task automatic t_overflow_modify();
  use_hot('{9});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  send_add(9, 0, 1, 5000, 32'hFFFF_FFF0);
  send_add(9, 0, 2, 5000, 10);
  send_msg(`OB_T_MODIFY, 9, 0, 2, 5000, 100);
  send_msg(`OB_T_DELETE, 9, 0, 2, 0, 0);
  send_msg(`OB_T_MODIFY, 9, 0, 1, 5000, 31);
  send_msg(`OB_T_MODIFY, 9, 0, 1, 5000, 32'hFFFF_FF00);
  send_add(9, 1, 3, 6000, 32'hFFFF_FFFF);
  send_add(9, 1, 4, 6000, 32'hFFFF_FFFF);
  send_msg(`OB_T_MODIFY, 9, 0, 4, 6000, 5);
  drain();
  check_status();
endtask

task automatic t_overflow_count();
  int n = 65536 + 4;
  use_hot('{11});
  bringup(16);
  rd_on = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  drv_period = 2;
  for (int k = 0; k < n; k++) send_add(11, 0, 64'(k) * 64'h9E37_79B9 + 1, 5000, 1);
  send_add(11, 0, 64'hF00D, 5001, 3);
  for (int k = 0; k < 10; k++) send_msg(`OB_T_DELETE, 11, 0, 64'(k) * 64'h9E37_79B9 + 1, 0, 0);
  send_add(11, 0, 64'hF00E, 5000, 3);
  drain();
  check_status();
  if (model.fault_inst != 11 || irq !== 1) error("count overflow raised no fault");
  send_msg(`OB_T_CLEAR, 11, 0, 0, 0, 0);
  send_add(11, 0, 1, 5000, 1);
  start_gen(500);
endtask

task automatic t_book_reset();
  bringup(32);
  rd_on = 1;
  stim.p_error = 20;
  drv_period = 1;
  drv_idle_pct = 30;
  bp_depth_mode = 2;
  bp_bbo_mode = 2;
  start_gen(100000);
  wait_taken(3000);
  pause_feed();
  book_reset({$urandom(), $urandom(), $urandom(), $urandom()});
  csr_check(`OB_A_EPOCH);
  csr_check(`OB_A_FAULT);
  csr_check(`OB_A_SEQ_SYNC);
  csr_check(12'(`OB_A_REJ_BASE));
  gen_left = 0;
  bringup(48);
  drv_pause = 0;
  start_gen(4000);
endtask

task automatic t_rand_reset();
  for (int round = 0; round < 3; round++) begin
    bringup(32 + 8 * round);
    rd_on = 1;
    stim.p_error = 20;
    stim.p_gap = 5;
    drv_period = 1;
    drv_idle_pct = 40;
    bp_depth_mode = 2;
    bp_bbo_mode = 1;
    drv_pause = 0;
    start_gen(100000);
    wait_taken(1500 + $urandom() % 2000);
    if (round == 2) break;
    drv_pause = 1;
    gen_left  = 0;
    hard_reset(3 + $urandom() % 10);
  end
  gen_left = 1000;
endtask

task automatic t_rand_mix();
  use_hot('{0, 1, 2, 3, 4, 5, 6, 7});
  bringup(64);
  rd_on = 1;
  if (hot_mode) begin
    stim.hot_inst = 2;
    stim.hot_pct  = 25;
  end
  stim.live_target = 60;
  stim.span = 90;
  stim.w_clear = 1;
  stim.w_snap = 1;
  stim.w_epoch = 1;
  stim.p_error = 30;
  stim.p_gap = 3;
  stim.p_stale = 3;
  drv_period = 1;
  drv_idle_pct = 30;
  burst_len = 20;
  burst_gap = 30;
  bp_depth_mode = 2;
  bp_bbo_mode = 2;
  for (int round = 0; round < 6; round++) begin
    start_gen(3000);
    wait_taken(2500);
    epoch_round(1 + round % 3, 72);
    bp_depth_mode = (round % 3 == 2) ? 1 : 2;
    bp_bbo_mode   = (round % 2 == 1) ? 1 : 2;
  end
endtask

task automatic t_csr_regs();
  bit [31:0] v;
  dir_t e;
  wait_init();
  csr_check(`OB_A_ID);
  csr_check(`OB_A_CONTROL);
  csr_check(`OB_A_INST_COUNT);
  csr_check(`OB_A_DIR_TICK);
  csr_check(`OB_A_DIR_STATUS);
  csr_check(`OB_A_EPOCH);
  csr_check(`OB_A_SEQ_SYNC);
  csr_write(`OB_A_INST_COUNT, 5000);
  csr_check(`OB_A_INST_COUNT);
  csr_write(`OB_A_INST_COUNT, 100);
  csr_check(`OB_A_INST_COUNT);
  csr_write(`OB_A_INST_COUNT, 2048);
  csr_write(`OB_A_HASH_KEY1, 32'h1234_5678);
  csr_check(`OB_A_HASH_KEY1);
  csr_write(`OB_A_IRQ_ENABLE, 1, 4'b0011);
  csr_check(`OB_A_IRQ_ENABLE);
  csr_write(`OB_A_IRQ_ENABLE, 1);
  csr_check(`OB_A_IRQ_ENABLE);
  csr_write(`OB_A_DIR_BAND_LO, 32'hDEAD_BEEF);
  csr_check(`OB_A_DIR_BAND_LO);
  csr_write(`OB_A_DIR_BAND_HI, 32'hCAFE_F00D);
  csr_check(`OB_A_DIR_BAND_HI);
  csr_write(`OB_A_DIR_CTRL, 32'h0000_0053);
  csr_check(`OB_A_DIR_CTRL);
  for (int k = 0; k < 8; k++) begin
    bit [11:0] unlisted[8] = '{
        12'h054,
        12'h0B0,
        12'h0EC,
        12'h168,
        12'h0FC,
        12'h1C0,
        12'h200,
        12'hFFC
    };
    csr_write(unlisted[k], 32'hFFFF_FFFF);
    csr_check(unlisted[k]);
  end

  // Directory command errors
  csr_write(`OB_A_DIR_TICK, 0);
  csr_write(`OB_A_DIR_INDEX, 3);
  csr_write(`OB_A_DIR_CMD, 1);
  wait_dir();
  csr_write(`OB_A_DIR_TICK, 10);
  csr_write(`OB_A_DIR_INDEX, 2048);
  csr_write(`OB_A_DIR_CMD, 1);
  wait_dir();
  csr_check(`OB_A_DIR_PENDING);
  for (int i = 0; i < 10; i++) begin
    e = default_entry(i);
    e.hot = (i < 9);
    dir_commit(i, e);
  end
  csr_check(`OB_A_DIR_PENDING);
  csr_write(`OB_A_DIR_INDEX, 8);
  csr_check(`OB_A_DIR_STATUS);
  csr_write(`OB_A_DIR_INDEX, 4);
  csr_check(`OB_A_DIR_STATUS);
  e = default_entry(4);
  e.hot = 0;
  dir_commit(4, e);
  e = default_entry(8);
  e.hot = 1;
  dir_commit(8, e);
  csr_write(`OB_A_DIR_INDEX, 8);
  csr_check(`OB_A_DIR_STATUS);

  // Binding is covered by the rebind test, so no hot request is left for APPLY
  for (int i = 0; i < 10; i++) dir_commit(i, default_entry(i));
  csr_write(`OB_A_DIR_INDEX, 1);
  csr_write(`OB_A_DIR_CMD, 4);
  wait_dir();
  csr_check(`OB_A_RB_CTRL);
  csr_check(`OB_A_RB_TICK);
  csr_write(`OB_A_CONTROL, 1);
  intake_ok = 1;
  csr_write(`OB_A_DIR_CMD, 2);
  wait_dir();
  csr_check(`OB_A_DIR_PENDING);
  csr_write(`OB_A_CONTROL, 0);
  intake_ok = 0;
  apply_dir();
  csr_check(`OB_A_DIR_PENDING);
  csr_write(`OB_A_DIR_INDEX, 1);
  csr_write(`OB_A_DIR_CMD, 4);
  wait_dir();
  csr_check(`OB_A_RB_CTRL);
  csr_check(`OB_A_RB_BAND_LO);
  csr_check(`OB_A_RB_BAND_HI);
  csr_check(`OB_A_RB_TICK);
  for (int i = 0; i < 10; i++) stim.insts.push_back(i);
  open_intake();
  rd_on = 1;
  start_gen(500);
  drain();
  check_status();
  csr_check(`OB_A_CONTROL);
  csr_check(`OB_A_DIR_CTRL);
  csr_read(`OB_A_STATUS, v);
  if (!v[0]) error("STATUS.INIT_DONE low after init");
endtask

// Target (a) at one message every two cycles with the outputs always ready. The FIFO
// high-water mark of the second half must not be above that of the first.
task automatic t_rate(int hot_pct, bit latency_limit);
  int now;
  int high_first;
  int high_second;
  if (hot_pct > 0) hot_list = '{0};
  bringup(INSTS);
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
  if (hot_pct > 0) begin
    stim.hot_inst = 0;
    stim.hot_pct = hot_pct;
    stim.clear_hot_ok = 0;
  end
  watch_tready = 1;
  tready_low   = 0;
  measure_start();
  csr_write(`OB_A_FIFO_LEVEL, 0);
  start_gen(200000);
  wait_taken(100000);
  fifo_level(now, high_first);
  csr_write(`OB_A_FIFO_LEVEL, 0);
  wait_sent();
  fifo_level(now, high_second);
  watch_tready = 0;
  $display("NOTE rate: s_msg_tready low in %0d cycles after init", tready_low);
  $display("NOTE rate: FIFO high-water mark %0d in the first half, %0d in the second", high_first,
           high_second);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
  if (high_second > high_first)
    error($sformatf(
          "FIFO high-water mark rose from %0d to %0d between the halves", high_first, high_second));
  drain();
  if (latency_limit) check_latency(1, hot_pct > 0);
endtask

// Uniform traffic over 64 instruments, the first 8 bound to engines in the hot run
task automatic t_latency();
  use_hot('{0, 1, 2, 3, 4, 5, 6, 7});
  bringup(64);
  rd_on = 1;
  drv_period = 2;
  measure_start();
  start_gen(20000);
  drain();
  check_latency(1, hot_mode);
endtask

// The input FIFO fills behind stalled outputs
task automatic t_fifo_fill();
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  start_gen(100000);
  bp_depth_mode = 3;
  wait_cycles(3000);
  if (input_stall == 0) error("s_msg never stalled behind a stopped m_depth");
  bp_depth_mode = 0;
  wait_cycles(2000);
  bp_bbo_mode = 3;
  wait_cycles(3000);
  bp_bbo_mode = 0;
  wait_cycles(1000);
  bp_depth_mode = 1;
  bp_bbo_mode = 1;
  bp_pct = 30;
  wait_cycles(4000);
  gen_left = 0;
endtask

task automatic t_b2b_one_inst();
  use_hot('{1, 2, 3});
  bringup(4);
  rd_on = 1;
  drv_period = 1;
  stim.insts = '{1};
  stim.live_target = 30;
  stim.span = 20;
  stim.p_error = 20;
  start_gen(6000);
  wait_sent();
  stim.insts = '{2, 3};
  start_gen(3000);
endtask


// A snapshot that loses a message stays stale until a clean snapshot, on m_bbo and the port
task automatic t_snap_gap();
  int inst = 3;
  int chan;
  int other = 3 + CHANNELS;
  use_hot('{3});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  chan = chan_of(inst);
  stim.next_seq[chan] = 100;

  // SNAP_LEVEL 102 lost between 101 and 103
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 1, 5000, 10);
  skip_seq(chan, 1);
  send_msg(`OB_T_SNAP_LEVEL, inst, 1, 2, 5010, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 1, 1, "SNAP_END after a lost SNAP_LEVEL");
  send_add(inst, 0, 3, 4990, 5);
  drain();
  expect_stale(inst, 1, 1, "ADD after a snapshot with a lost SNAP_LEVEL");

  // Clean snapshot
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 4, 5000, 10);
  send_msg(`OB_T_SNAP_LEVEL, inst, 1, 5, 5010, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "clean snapshot");

  // The gap carried by the SNAP_END itself
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 6, 5000, 10);
  skip_seq(chan, 1);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 1, 1, "SNAP_END carrying a gap");
  send_add(inst, 1, 7, 5020, 5);
  drain();
  expect_stale(inst, 1, 1, "ADD after a SNAP_END carrying a gap");
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 1, 8, 5010, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "clean snapshot after a SNAP_END carrying a gap");

  // A gap carried by the SNAP_BEGIN comes before the book is cleared, so the snapshot is clean
  skip_seq(chan, 2);
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 9, 5000, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "snapshot whose SNAP_BEGIN carried a gap");

  // A gap carried by a rejected message of another instrument of the channel
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 10, 5000, 10);
  send(mk_beat(`OB_T_ADD, 4'(chan), peek_seq(chan) + 1, 16'(other), 0, 11, 5000, 1, 0));
  skip_seq(chan, 2);
  send_msg(`OB_T_SNAP_LEVEL, inst, 1, 12, 5010, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 1, 1, "snapshot with a gap on a rejected message of its channel");

  // A gap outside any snapshot, then a clean snapshot
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "empty clean snapshot");
  skip_seq(chan, 1);
  send_add(inst, 0, 13, 4995, 2);
  drain();
  expect_stale(inst, 1, 1, "ADD carrying a gap");
  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 14, 5000, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "clean snapshot after a gap");

  // Snapshots and gaps at random on a few instruments
  stim.insts = '{0, 1, 2, 3, 4, 5, 6, 7};
  stim.w_snap = 4;
  stim.p_gap = 15;
  stim.snap_max = 6;
  start_gen(4000);
endtask

// An instrument disabled by a marker misses a DELETE and stays stale until a clean snapshot
task automatic t_disabled_stale();
  int inst = 4;
  dir_t e;
  brec_t b;
  use_hot('{4});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  send_add(inst, 0, 1, 5000, 10);
  drain();
  expect_stale(inst, 0, 1, "one bid");

  e = default_entry(inst);
  e.hot = listed(hot_list, inst);
  e.en = 0;
  dir_commit(inst, e);
  send_epoch(15, 16'd1);
  wait_epochs();
  send_msg(`OB_T_DELETE, inst, 0, 1, 0, 0);
  drain();
  if (model.rej_count[`OB_R_DISABLED] != 1) error("model: the DELETE was not rejected DISABLED");
  expect_stale(inst, 1, 0, "DELETE rejected DISABLED");

  e.en = 1;
  dir_commit(inst, e);
  send_epoch(15, 16'd2);
  wait_epochs();
  send_add(inst, 0, 2, 4990, 5);
  drain();
  expect_stale(inst, 1, 1, "ADD after re-enable");
  if (last_bbo(inst, b) && (b[`OB_BREC_BID_PRICE] != 5000 || b[`OB_BREC_BID_QTY] != 10))
    error($sformatf("the rejected DELETE changed the book: %s", brec_str(b)));
  send_msg(`OB_T_DELETE, inst, 0, 1, 0, 0);
  drain();
  expect_stale(inst, 1, 1, "DELETE after re-enable");

  send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, inst, 0, 3, 5000, 10);
  send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  drain();
  expect_stale(inst, 0, 1, "clean snapshot after re-enable");

  // Enable toggled by markers under random traffic
  stim.insts   = '{0, 1, 2, 3, 4, 5, 6, 7};
  stim.w_snap  = 2;
  stim.p_error = 30;
  drv_period   = 1;
  for (int round = 0; round < 3; round++) begin
    start_gen(1500);
    wait_taken(1200);
    epoch_round(2, 8);
  end
  gen_left = 0;
endtask

// One instrument takes every message at one every two cycles, with consecutive messages in
// opposite order-table banks: no backpressure and the latency limit of its path
task automatic t_one_inst_rate();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  int inst = 5;
  int now;
  int high;
  wait_init();
  book_reset(key);
  use_hot('{5});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  csr_write(`OB_A_FIFO_LEVEL, 0);
  watch_tready = 1;
  tready_low   = 0;
  measure_start();
  pregen('{inst}, 20000, 1);
  wait_sent();
  watch_tready = 0;
  fifo_level(now, high);
  $display("NOTE one_inst_rate: s_msg_tready low in %0d cycles, FIFO high-water mark %0d",
           tready_low, high);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
  drain();
  check_latency(!hot_mode, hot_mode);
endtask

// Two cold instruments of one row bank, alternating at the rated rate, then one per cycle
task automatic t_same_row_bank();
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  watch_tready = 1;
  tready_low = 0;
  measure_start();
  pregen('{2, 4}, 20000, 0);
  wait_sent();
  watch_tready = 0;
  $display("NOTE same_row_bank: s_msg_tready low in %0d cycles", tready_low);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
  drain();
  check_latency(1, 0);
  lat_on = 0;
  drv_period = 1;
  pregen('{2, 4}, 4000, 0);
endtask

// The read port polled every cycle through a book reset and a reset under traffic
task automatic t_rd_reset_poll();
  bringup(16);
  rd_on = 1;
  rd_pct = 100;
  rd_in_reset = 1;
  drv_period = 2;
  start_gen(100000);
  wait_taken(2000);
  pause_feed();
  book_reset({$urandom(), $urandom(), $urandom(), $urandom()});
  gen_left = 0;
  bringup(16);
  drv_pause = 0;
  start_gen(3000);
  wait_taken(1500);
  drv_pause = 1;
  gen_left  = 0;
  hard_reset(20);
  bringup(16);
  drv_pause = 0;
  start_gen(2000);
  wait_sent();
  $display(
      "NOTE rd_reset_poll: %0d requests unanswered in book reset, %0d in reset, %0d answered during init",
      rd_none_book, rd_none_rst, rd_any_seen);
  if (rd_none_book == 0) error("no read request was checked while BOOK_RESET was held");
  if (rd_none_rst == 0) error("no read request was checked while rst_n was low");
  if (rd_any_seen == 0) error("no read request was checked during the init walk");
endtask

// FIFO_LEVEL follows the input FIFO and its high-water mark restarts on a write
task automatic t_fifo_level();
  int now;
  int high;
  int now_after;
  int high_after;
  bringup(16);
  rd_on = 1;
  fifo_level(now, high);
  if (now != 0 || high != 0) error($sformatf("idle FIFO_LEVEL now %0d high %0d", now, high));
  drv_period = 1;
  start_gen(100000);
  bp_depth_mode = 3;
  wait_cycles(3000);
  fifo_level(now, high);
  $display("NOTE fifo_level: %0d entries behind a stopped m_depth, high-water mark %0d", now, high);
  if (input_stall == 0) error("s_msg never stalled behind a stopped m_depth");
  if (now < `OB_FIFO - 16) error($sformatf("FIFO holds %0d entries with the input stalled", now));
  gen_left = 0;
  bp_depth_mode = 0;
  drain();
  fifo_level(now_after, high_after);
  if (now_after != 0) error($sformatf("drained FIFO holds %0d entries", now_after));
  if (high_after < now) error($sformatf("high-water mark %0d below %0d", high_after, now));
  csr_write(`OB_A_FIFO_LEVEL, 0);
  fifo_level(now_after, high_after);
  if (now_after != 0 || high_after != 0)
    error($sformatf("FIFO_LEVEL after a write: now %0d high %0d", now_after, high_after));
  drv_period = 2;
  start_gen(2000);
endtask

// Unbinds and rebinds between traffic bursts, then empties the books that moved level by level
task automatic t_rebind();
  int n = 32;
  int hot_set[$];
  hot_list = '{0, 1, 2, 3, 4, 5, 6, 7};
  bringup(n);
  hot_set = hot_list;
  rd_on = 1;
  stim.live_target = 30;
  stim.span = 60;
  stim.w_clear = 1;
  stim.w_snap = 1;
  for (int round = 0; round < 8; round++) begin
    int next_set[$];
    int moved[$];
    bit early = (round == 3);
    longint start;

    // Next hot set: two leave and others join, the same set, or none
    if (round == 5) next_set = hot_set;
    else if (round == 6) next_set = {};
    else begin
      next_set = hot_set;
      repeat (2) if (next_set.size() > 0) next_set.delete(int'($urandom() % next_set.size()));
      while (next_set.size() < 8) begin
        int c = int'($urandom() % n);
        if (!listed(next_set, c) && !listed(hot_set, c)) next_set.push_back(c);
      end
    end
    foreach (hot_set[k]) if (!listed(next_set, hot_set[k])) moved.push_back(hot_set[k]);
    foreach (next_set[k]) if (!listed(hot_set, next_set[k])) moved.push_back(next_set[k]);
    $display("NOTE rebind round %0d: %0d instruments move", round, moved.size());

    // Deep books on the instruments that move, one with a faulted side
    foreach (moved[k]) deep_book(moved[k]);
    if (round == 2 && moved.size() > 0) begin
      bit [31:0] p = stim.mid_price(moved[0]);
      send_add(moved[0], 0, 64'(deep_id++), p, 32'hFFFF_FFFF);
      send_add(moved[0], 0, 64'(deep_id++), p, 32'hFFFF_FFFF);
    end

    // A marker can make the new hot requests active ahead of the APPLY, and the binding follows
    if (early) begin
      commit_hot(hot_set, next_set);
      send_epoch(0, 16'(200 + round));
      wait_epochs();
      ctl.check_bind();
    end

    // Burst on every instrument, back to back and with backpressure
    stim.insts.delete();
    for (int i = 0; i < n; i++) stim.insts.push_back(i);
    stim.hot_inst = (hot_set.size() > 0) ? hot_set[0] : -1;
    stim.hot_pct = 30;
    drv_period = 1;
    drv_idle_pct = 20;
    bp_depth_mode = 2;
    bp_bbo_mode = 2;
    start_gen(2000);
    drain();
    bp_depth_mode = 0;
    bp_bbo_mode   = 0;

    // Rebind with intake disabled. In odd rounds intake opens again before BUSY falls, with the
    // messages that empty the moved books already waiting.
    csr_write(`OB_A_CONTROL, 0);
    intake_ok = 0;
    if (!early) commit_hot(hot_set, next_set);
    if (round % 2 == 1) begin
      foreach (moved[k]) empty_book(moved[k]);
      csr_write(`OB_A_DIR_CMD, 2);
      start = cyc;
      open_intake();
      ctl.wait_dir(start, APPLY_LIMIT + 10);
      ctl.check_bind();
    end else begin
      apply_dir();
      open_intake();
      foreach (moved[k]) empty_book(moved[k]);
    end
    hot_set = next_set;
    drain();
  end
  stim.hot_inst = (hot_set.size() > 0) ? hot_set[0] : -1;
  start_gen(2000);
endtask

// Commits the hot requests of a new set, those that leave first so the count stays in range
task automatic commit_hot(int old_set[$], int new_set[$]);
  foreach (old_set[k]) begin
    if (!listed(new_set, old_set[k])) begin
      dir_t e = model.pend[old_set[k]] ? model.shadow[old_set[k]] : model.active[old_set[k]];
      e.hot = 0;
      dir_commit(old_set[k], e);
      if (model.dir_error != 0)
        error($sformatf("hot request commit refused, error %0d", model.dir_error));
    end
  end
  foreach (new_set[k]) begin
    if (!listed(old_set, new_set[k])) begin
      dir_t e = model.pend[new_set[k]] ? model.shadow[new_set[k]] : model.active[new_set[k]];
      e.hot = 1;
      dir_commit(new_set[k], e);
      if (model.dir_error != 0)
        error($sformatf("hot request commit refused, error %0d", model.dir_error));
    end
  end
endtask

// ORDER-TABLE PURGE TESTS
// Messages of one instrument that reach the order table ahead of its CLEAR: a second ADD of
// the key, an EXECUTE, a MODIFY or a DELETE, sent right behind the ADD and right ahead of the
// CLEAR or SNAP_BEGIN. Returns the number of DUP_ORDER rejects the sequence must produce.
function automatic int older_ops(int inst, int variant, bit snapshot, bit [63:0] id,
                                 bit [63:0] id2);
  bit [31:0] mid = stim.mid_price(inst);
  bit [31:0] tick = model.active[inst].tick;
  int dups = 0;
  send_add(inst, 0, id, mid - tick, 10);
  case (variant)
    0: begin
      send_add(inst, 1, id, mid + tick, 7);
      dups++;
    end
    1: send_msg(`OB_T_EXECUTE, inst, 0, id, 0, 4);
    2: send_msg(`OB_T_EXECUTE, inst, 0, id, 0, 10);
    3: send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
    4: begin
      send_add(inst, 1, id, mid + tick, 7);
      send_msg(`OB_T_EXECUTE, inst, 0, id, 0, 3);
      dups++;
    end
    5: send_msg(`OB_T_MODIFY, inst, 0, id, mid - 2 * tick, 6);
    default: begin
      send_add(inst, 1, id2, mid + tick, 5);
      send_add(inst, 0, id, mid, 3);
      send_msg(`OB_T_DELETE, inst, 0, id2, 0, 0);
      dups++;
    end
  endcase
  send_msg(snapshot ? `OB_T_SNAP_BEGIN : `OB_T_CLEAR, inst, 0, 0, 0, 0);

  // The same key after the CLEAR behaves as a new order
  case ($urandom() % 4)
    0: send_msg(`OB_T_EXECUTE, inst, 0, id, 0, 1);
    1: send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
    2: send_msg(snapshot ? `OB_T_SNAP_LEVEL : `OB_T_ADD, inst, 1, id, mid + 2 * tick, 2);
    default: ;
  endcase
  if (snapshot) send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  return dups;
endfunction

// Older messages of the same key ahead of a CLEAR, over many instruments and keys, with the
// table walk running
task automatic t_clear_older_ops();
  int clear_insts[$];
  int filler[$];
  int dups = 0;
  int sequences = 0;
  longint stall_before = input_stall;
  bit [63:0] id;
  use_hot('{0, 1, 2, 3, 4, 5, 6, 7});
  bringup(96);
  rd_on = 1;
  for (int i = 0; i < 48; i++) clear_insts.push_back(i);
  for (int i = 48; i < 96; i++) filler.push_back(i);
  stim.insts = filler;
  stim.live_target = 20;
  watch_tready = 1;
  tready_low = 0;
  start_gen(3000);
  wait_sent();

  // Each instrument is cleared at most six times in a round, and the rounds are a few table
  // walks apart, so the purge limits are not what this test measures
  for (int round = 0; round < 3; round++) begin
    bp_depth_mode = (round == 1) ? 2 : 0;
    bp_bbo_mode   = (round == 2) ? 2 : 0;
    for (int pass = 0; pass < 6; pass++) begin
      foreach (clear_insts[k]) begin
        int inst = clear_insts[k];
        int variant = (pass + k + round) % 7;
        bit snapshot = ((k + pass) % 4 == 3);
        drv_period = ((k + pass) % 3 == 0) ? 1 : 2;
        id = 64'(16 * inst + (pass + round) % 4);
        dups += older_ops(inst, variant, snapshot, id, id + 64'h1_0000);
        sequences++;
        start_gen(2 + $urandom() % 4);
        wait_sent();
      end
    end
    drv_period = 2;
    bp_depth_mode = 0;
    bp_bbo_mode = 0;
    start_gen(8000);
    wait_cycles(40000);
    wait_sent();
  end
  watch_tready = 0;
  drain();
  $display("NOTE clear_older_ops: %0d sequences, %0d DUP_ORDER expected, %0d predicted",
           sequences, dups, model.rej_count[`OB_R_DUP_ORDER]);
  $display("NOTE clear_older_ops: s_msg_tready low %0d cycles (longest %0d), input stall %0d",
           tready_low, tready_run_max, input_stall - stall_before);
  if (model.rej_count[`OB_R_DUP_ORDER] < dups)
    error($sformatf(
          "model predicted %0d DUP_ORDER for %0d second ADDs", model.rej_count[`OB_R_DUP_ORDER],
          dups));
  start_gen(1000);
endtask

// Keys of an instrument that fall in each of the given buckets, n per bucket
function automatic void keys_in_buckets(int inst, int buckets[$], int n, bit [63:0] start,
                                        ref bit [63:0] found[int][$]);
  int want[int];
  int left = 0;
  bit [63:0] probe = start;
  foreach (buckets[k]) begin
    want[buckets[k]] = n;
    left += n;
  end
  while (left > 0) begin
    int b = bucket_of(model.hash_key, 16'(inst), probe);
    if (want.exists(b) && want[b] > 0) begin
      found[b].push_back(probe);
      want[b]--;
      left--;
    end
    probe++;
  end
endfunction

// Twelve CLEARs and SNAP_BEGINs of one instrument within one table walk, reusing its order IDs,
// with live orders of two other instruments in the same buckets. The eighth cleared incarnation
// within one walk must make a CLEAR wait, so the input must stall at least once.
task automatic t_clear_wrap();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  int inst = 3;
  int others[2] = '{4, 12};
  bit [63:0] ids[$];
  int buckets[$];
  bit [63:0] other_ids[2][int][$];
  bit open_snap = 0;
  int rounds = 12;
  longint stall_cycles;
  longint first_stall = -1;
  wait_init();
  book_reset(key);
  use_hot('{3, 4});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  for (int k = 0; k < 16; k++) begin
    ids.push_back(64'h7700 + 64'(k));
    buckets.push_back(bucket_of(key, 16'(inst), ids[k]));
  end
  for (int o = 0; o < 2; o++) keys_in_buckets(others[o], buckets, 3, 64'(o) << 40, other_ids[o]);

  // Live orders of the other instruments in every bucket of the reused keys
  foreach (buckets[k]) begin
    for (int o = 0; o < 2; o++) begin
      foreach (other_ids[o][buckets[k]][n])
        send_add(others[o], 0, other_ids[o][buckets[k]][n], 32'(400000 + 10 * n), 1000);
    end
  end
  drain();

  watch_tready = 1;
  tready_low = 0;
  tready_run_max = 0;
  for (int round = 0; round < rounds + 4; round++) begin
    bit snapshot = (round % 4 == 3);
    int o = round % 2;

    // Key k is added in every round divisible by 1 + k % 8, so some incarnations keep their
    // dead slots for several CLEARs
    for (int k = 0; k < 16; k++) begin
      if (round % (1 + k % 8) != 0) continue;
      send_msg(open_snap ? `OB_T_SNAP_LEVEL : `OB_T_ADD, inst, k[0], ids[k],
               k[0] ? 32'(600000 + 5 * k) : 32'(500000 - 5 * k), 32'(10 + round));
    end
    send_msg(`OB_T_EXECUTE, inst, 0, ids[0], 0, 1);
    send_msg(`OB_T_MODIFY, inst, 0, ids[0], 500100, 4);
    send_msg(`OB_T_EXECUTE, others[o], 0, other_ids[o][buckets[round%16]][0], 0, 1);
    if (open_snap) send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
    open_snap = snapshot;
    send_msg(snapshot ? `OB_T_SNAP_BEGIN : `OB_T_CLEAR, inst, 0, 0, 0, 0);

    // Every reused key is unknown after the CLEAR
    for (int k = 0; k < 16; k++) begin
      case ((k + round) % 4)
        0: send_msg(`OB_T_MODIFY, inst, 0, ids[k], 500200, 3);
        1: send_msg(`OB_T_EXECUTE, inst, 0, ids[k], 0, 1);
        2: send_msg(`OB_T_CANCEL, inst, 0, ids[k], 0, 1);
        default: send_msg(`OB_T_DELETE, inst, 0, ids[k], 0, 0);
      endcase
    end
    if (round == rounds - 1) begin
      // Traffic of other instruments behind the CLEARs, enough to fill the FIFO
      wait_sent();
      stim.insts = '{0, 1, 2, 5, 6, 7, 8, 9, 10, 11, 13, 14, 15};
      start_gen(1500);
      wait_sent();
      stall_cycles = tready_low;
      $display("NOTE clear_wrap: %0d CLEARs and SNAP_BEGINs of inst %0d, s_msg_tready low %0d cycles, longest %0d",
               rounds, inst, stall_cycles, tready_run_max);
      if (stall_cycles == 0)
        error($sformatf("no input stall after %0d CLEARs of one instrument in one walk", rounds));
    end
  end
  if (open_snap) send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
  wait_sent();
  watch_tready = 0;
  $display("NOTE clear_wrap: s_msg_tready low %0d cycles over the whole run, longest %0d",
           tready_low, tready_run_max);

  // The other instruments' orders are all still live
  for (int o = 0; o < 2; o++) begin
    foreach (other_ids[o][b]) begin
      foreach (other_ids[o][b][n]) send_msg(`OB_T_DELETE, others[o], 0, other_ids[o][b][n], 0, 0);
    end
  end
  drain();
  if (model.rej_count[`OB_R_UNKNOWN] < 16 * (rounds + 4))
    error($sformatf("model predicted only %0d UNKNOWN_ORDER", model.rej_count[`OB_R_UNKNOWN]));
  for (int o = 0; o < 2; o++)
    if (model.pool[others[o]].size() != 0) error("model: orders of another instrument left over");
  start_gen(1000);
endtask

// A gap on one channel, then a snapshot of every one of its 128 instruments at the rated rate
// with the outputs ready: no input stall and the latency limit
task automatic t_purge_burst();
  int chan = 3;
  int count = 128;
  longint cycle_before;
  longint msgs_before;
  wait_init();
  for (int c = 0; c < CHANNELS; c++) begin
    for (int i = c; i < 256; i += CHANNELS) begin
      dir_t e = default_entry(i);
      if (i < count) begin
        e.chan = 4'(chan);
        e.tick = 1;
      end else if (e.chan == chan) e.chan = 4;
      dir_commit(i, e);
    end
  end
  apply_dir();
  for (int i = 0; i < 256; i++) stim.insts.push_back(i);
  open_intake();
  rd_on = 1;
  drv_period = 2;
  start_gen(4000);
  wait_sent();
  drain();

  measure_start();
  watch_tready = 1;
  tready_low = 0;
  tready_run_max = 0;
  cycle_before = cyc;
  msgs_before = msgs_taken;
  send(mk_beat(`OB_T_ADD, 4'(chan), peek_seq(chan) + 3, 0, 0, 64'hABC, 500000, 1, 0));
  skip_seq(chan, 4);
  for (int i = 0; i < count; i++) begin
    send_msg(`OB_T_SNAP_BEGIN, i, 0, 0, 0, 0);
    for (int k = 0; k < 32; k++) begin
      bit side = k[0];
      bit [31:0] p = side ? 32'(500001 + k) : 32'(500000 - k);
      send_msg(`OB_T_SNAP_LEVEL, i, side, 64'(1000 + k), p, 32'(1 + k));
    end
    send_msg(`OB_T_SNAP_END, i, 0, 0, 0, 0);
  end
  wait_sent();
  watch_tready = 0;
  drain();
  $display(
      "NOTE purge_burst: %0d messages in %0d cycles, s_msg_tready low %0d cycles (longest %0d), worst latency %0d cold, %0d on m_depth",
      msgs_taken - msgs_before, cyc - cycle_before, tready_low, tready_run_max, lat_max[0],
      dlat_max);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
  check_latency(1, 0);
  lat_on = 0;
  expect_stale(0, 0, 1, "snapshot after the gap");
  expect_stale(count - 1, 0, 1, "snapshot after the gap");
  start_gen(2000);
endtask

// CAM_HWM follows the peak of the CAM occupancy and restarts on a write
task automatic cam_expect(int now, int high, string what);
  bit [31:0] occ;
  bit [31:0] hwm;
  csr_read(`OB_A_OCCUPANCY, occ);
  csr_read(`OB_A_CAM_HWM, hwm);
  if (int'(occ[8:0]) != now || hwm != 32'(high))
    error($sformatf("%s: OCCUPANCY CAM %0d, CAM_HWM 0x%08x, expected %0d and %0d", what, occ[8:0],
                    hwm, now, high));
endtask

task automatic t_cam_hwm();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  bit [63:0] ids[$];
  bit [63:0] probe = {$urandom(), 32'h0};
  int inst = 5;
  int target;
  int peak;
  wait_init();
  book_reset(key);
  bringup(16);
  target = bucket_of(key, 16'(inst), probe);
  while (ids.size() < WAYS + 12) begin
    if (bucket_of(key, 16'(inst), probe) == target) ids.push_back(probe);
    probe++;
  end
  cam_expect(0, 0, "before any order");

  drv_period = 2;
  for (int n = 0; n < WAYS + 9; n++) send_add(inst, n[0], ids[n], 32'(400000 + 100 * n), 2);
  drain();
  peak = model.cam_used;
  if (peak != 9) error($sformatf("model holds %0d CAM entries, expected 9", peak));
  cam_expect(model.cam_used, peak, "after the CAM fill");

  for (int n = 0; n < 6; n++) send_msg(`OB_T_DELETE, inst, 0, ids[WAYS+n], 0, 0);
  drain();
  cam_expect(model.cam_used, peak, "after deletes");
  csr_write(`OB_A_CAM_HWM, 32'hFFFF_FFFF);
  cam_expect(model.cam_used, model.cam_used, "after a write");

  for (int n = WAYS + 9; n < WAYS + 12; n++) send_add(inst, 1, ids[n], 32'(401000 + 100 * n), 1);
  drain();
  peak = model.cam_used;
  cam_expect(model.cam_used, peak, "after a second fill");

  // A CLEAR invalidates the CAM entries of its instrument at once
  send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
  drain();
  cam_expect(0, peak, "after CLEAR");
  csr_write(`OB_A_CAM_HWM, 0);
  cam_expect(0, 0, "after CLEAR and a write");
  start_gen(1000);
endtask

// Ways of a cleared instrument that the walk has not taken up are held against other
// instruments. The walk is first given as many cleared instruments as it takes at a time, so the
// cleared instrument waits for a pass while its ways sit in a bucket full of live orders with
// the CAM one entry short of full.
task automatic t_clear_dead_ways();
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  int cleared = 3;  // its orders fill most of the bucket
  int other = 5;  // its orders fill the rest of the bucket and the CAM
  int third = 7;
  int first_busy = 8;  // the instruments that keep the walk busy
  int cleared_ways = WAYS - 6;
  int other_ways = WAYS - cleared_ways;
  bit [63:0] cleared_ids[$];
  bit [63:0] other_ids[$];
  bit [63:0] third_ids[$];
  bit [63:0] probe;
  int target;
  int next;
  int full_before;
  int taken_up;
  longint start;
  longint window = BUCKETS / 2;
  bit [31:0] v;
  wait_init();
  book_reset(key);
  bringup(first_busy + `OB_PURGE);
  rd_on = 1;
  csr_write(`OB_A_CAM_HWM, 0);

  // Keys of three instruments in one bucket
  probe  = {$urandom(), $urandom()};
  target = bucket_of(key, 16'(cleared), probe);
  while (cleared_ids.size() < cleared_ways + 2) begin
    if (bucket_of(key, 16'(cleared), probe) == target) cleared_ids.push_back(probe);
    probe++;
  end
  while (other_ids.size() < other_ways + CAM + 8) begin
    if (bucket_of(key, 16'(other), probe) == target) other_ids.push_back(probe);
    probe++;
  end
  while (third_ids.size() < 2) begin
    if (bucket_of(key, 16'(third), probe) == target) third_ids.push_back(probe);
    probe++;
  end
  $display("NOTE bucket %0d, %0d + %0d + %0d colliding keys found", target, cleared_ids.size(),
           other_ids.size(), third_ids.size());

  // Live orders fill the bucket and all but one CAM entry
  drv_period = 2;
  for (int n = 0; n < cleared_ways; n++)
    send_add(cleared, n[0], cleared_ids[n], 32'(400000 + 100 * (n % 40)), 32'(1 + n));
  for (next = 0; next < other_ways + CAM - 1; next++)
    send_add(other, next[0], other_ids[next], 32'(500000 + 100 * (next % 40)), 32'(1 + next));
  drain();
  if (model.cam_used != CAM - 1)
    error($sformatf("model holds %0d CAM entries, expected %0d", model.cam_used, CAM - 1));
  cam_expect(model.cam_used, model.cam_high, "after the fill");
  csr_read(`OB_A_OCCUPANCY, v);
  if (v[22:16] != 0) error($sformatf("walk works on %0d instruments before any CLEAR", v[22:16]));

  // Keep every place of the walk busy for at least one pass
  start = cyc;
  for (int i = first_busy; i < first_busy + `OB_PURGE; i++) send_msg(`OB_T_CLEAR, i, 0, 0, 0, 0);
  wait_sent();
  taken_up = 0;
  for (int k = 0; k < 64 && taken_up < `OB_PURGE; k++) begin
    wait_cycles(32);
    csr_read(`OB_A_OCCUPANCY, v);
    taken_up = int'(v[22:16]);
  end
  if (taken_up != `OB_PURGE)
    error($sformatf("walk works on %0d instruments after %0d CLEARs, expected %0d", taken_up,
                    `OB_PURGE, `OB_PURGE));
  $display("NOTE walk took up %0d instruments %0d cycles after their first CLEAR was queued",
           taken_up, cyc - start);

  // The cleared instrument now waits, and its ways are held against the other two
  model.dead_hold[cleared] = 1;
  full_before = int'(model.rej_count[`OB_R_TABLE_FULL]);
  send_msg(`OB_T_CLEAR, cleared, 0, 0, 0, 0);
  send_add(other, 1, other_ids[next++], 510000, 3);  // the last CAM entry
  send_add(other, 0, other_ids[next++], 510100, 3);  // rejected
  send_add(third, 0, third_ids[0], 520000, 4);  // rejected
  send_msg(`OB_T_DELETE, other, 0, other_ids[0], 0, 0);
  send_add(other, 0, other_ids[next++], 510200, 3);  // the way just freed
  send_add(other, 1, other_ids[next++], 510300, 3);  // rejected
  send_msg(`OB_T_SNAP_BEGIN, third, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, third, 1, third_ids[1], 520100, 2);  // rejected
  send_msg(`OB_T_SNAP_END, third, 0, 0, 0, 0);
  drain();
  cam_expect(model.cam_used, model.cam_high, "with the ways held");

  // An order of the cleared instrument takes one of its own ways and frees the rest
  send_add(cleared, 1, cleared_ids[cleared_ways], 400000, 5);
  send_add(other, 1, other_ids[next++], 510400, 3);
  send_add(third, 0, third_ids[1], 520200, 4);
  drain();
  cam_expect(model.cam_used, model.cam_high, "after the own order");
  $display("NOTE held ways: %0d TABLE_FULL, CAM %0d, high %0d, %0d cycles from the first CLEAR",
           int'(model.rej_count[`OB_R_TABLE_FULL]) - full_before, model.cam_used, model.cam_high,
           cyc - start);
  if (int'(model.rej_count[`OB_R_TABLE_FULL]) - full_before != 4)
    error($sformatf("model gave %0d TABLE_FULL with the ways held, expected 4",
                    int'(model.rej_count[`OB_R_TABLE_FULL]) - full_before));
  if (model.cam_used != CAM) error($sformatf("model holds %0d CAM entries, expected %0d", model.cam_used, CAM));
  if (model.dead_undecided != 0)
    error($sformatf("%0d placements left to the walk's progress", model.dead_undecided));
  if (cyc - start >= window)
    error($sformatf("the held phase took %0d cycles, so a pass may have ended (%0d)", cyc - start,
                    window));

  // The walk may take the instrument up from here. CAM entries are freed at once by a CLEAR.
  model.dead_release(cleared);
  send_msg(`OB_T_DELETE, other, 0, other_ids[other_ways], 0, 0);
  send_msg(`OB_T_CLEAR, other, 0, 0, 0, 0);
  drain();
  cam_expect(0, model.cam_high, "after the CLEAR of the CAM's instrument");
  stim.insts = '{cleared, other, third};
  start_gen(1000);
endtask

// DIRECTORY COMMANDS
// Writes the staging registers that differ, without a command
task automatic dir_stage(int index, dir_t e);
  bit [31:0] ctrl = {24'h0, e.chan, 2'b00, e.hot, e.en};
  if (model.stg_ctrl != ctrl) csr_write(`OB_A_DIR_CTRL, ctrl);
  if (model.stg_lo != e.lo) csr_write(`OB_A_DIR_BAND_LO, e.lo);
  if (model.stg_hi != e.hi) csr_write(`OB_A_DIR_BAND_HI, e.hi);
  if (model.stg_tick != e.tick) csr_write(`OB_A_DIR_TICK, e.tick);
  if (model.dir_index != index) csr_write(`OB_A_DIR_INDEX, index);
endtask

// Reads DIR_STATUS until BUSY is low, giving the cycle at which the last read that still saw
// BUSY was started (-1 when none did)
task automatic dir_poll(output bit [31:0] status, output longint last_busy);
  int guard = 0;
  longint asked;
  last_busy = -1;
  do begin
    asked = cyc;
    csr_read(`OB_A_DIR_STATUS, status);
    if (status[0]) last_busy = asked;
    if (++guard > 400) begin
      error("DIR_STATUS.BUSY never fell");
      return;
    end
  end while (status[0]);
endtask

// Entries of the commit test: the default, a narrow band with tick 7, and disabled
function automatic dir_t epoch_variant(int inst, int variant);
  dir_t e = default_entry(inst);
  if (variant == 1) begin
    e.hi   = 500000;
    e.tick = 7;
  end else if (variant == 2) e.en = 0;
  return e;
endfunction

// Messages whose outcome tells the three entries apart
function automatic void epoch_probe(int inst, bit [63:0] base);
  send_add(inst, 0, base, 600000, 5);
  send_add(inst, 1, base + 1, 400002, 6);
  send_add(inst, 1, base + 2, 400001, 7);
  send_msg(`OB_T_EXECUTE, inst, 0, base + 2, 0, 1);
  send_msg(`OB_T_DELETE, inst, 0, base, 0, 0);
  send_msg(`OB_T_MODIFY, inst, 0, base + 1, 400008, 2);
endfunction

// Commits meeting EPOCH markers at the directory, swept over the offset between the command
// and the marker, with other instruments' traffic throughout. PENDING and EPOCH tell which
// marker made the entry active, and the model follows that outcome. No CLEAR or SNAP_BEGIN is
// sent, so that no purge-table wait moves a marker against its command.
task automatic t_dir_commit_epoch();
  int targets[2] = '{1, 9};
  int filler[$];
  int at_marker = 0;
  int at_next = 0;
  int trials = 0;
  bit [15:0] number = 16'd1000;
  longint stall_before;
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  for (int i = 0; i < 16; i++) if (i != targets[0] && i != targets[1]) filler.push_back(i);
  stim.insts = filler;
  start_gen(1000);
  wait_sent();
  start_gen(10000000);
  stall_before = input_stall;
  for (int sweep = 0; sweep < 2; sweep++) begin
    for (int offset = -24; offset <= 110; offset += 2) begin
      int inst = targets[trials%2];
      int variant = (trials / 2) % 3;
      bit train = (trials % 5 == 4);
      dir_t old_e = model.active[inst];
      dir_t new_e = epoch_variant(inst, (variant + 1) % 3);
      longint cmd_at;
      longint busy_low_at;
      longint last_busy;
      bit [31:0] status;
      bit pending;
      trials++;
      if (new_e == old_e) new_e = epoch_variant(inst, (variant + 2) % 3);
      wait_epochs();
      dir_stage(inst, new_e);

      // The command and the marker, or a train of markers around the command
      fork
        begin
          if (offset < 0) wait_cycles(-offset);
          cmd_at = cyc;
          csr_write(`OB_A_DIR_CMD, 1);
          dir_poll(status, last_busy);
          busy_low_at = cyc;
        end
        begin
          if (offset > 0) wait_cycles(offset);
          if (train) begin
            for (int k = 0; k < 8; k++) begin
              send_epoch(int'($urandom() % CHANNELS), number++);
              wait_cycles(12);
            end
          end else send_epoch(int'($urandom() % CHANNELS), number++);
        end
      join
      wait_epochs();

      // Which marker made the entry active
      csr_read(`OB_A_DIR_STATUS, status);
      pending = status[8];
      if (status[7:4] != 0) error($sformatf("commit of inst %0d ended with ERROR %0d", inst,
                                            status[7:4]));
      if (pending && epoch_hs > busy_low_at)
        error($sformatf(
              "inst %0d still pending after a marker taken %0d cycles after BUSY fell", inst,
              epoch_hs - busy_low_at));
      if (!pending && epoch_out < cmd_at)
        error($sformatf(
              "inst %0d made active by a marker that left m_depth before the command", inst));
      if (pending) begin
        at_next++;
        if (!model.pend[inst]) begin
          model.active[inst] = old_e;
          model.pend[inst]   = 1;
        end
      end else begin
        at_marker++;
        if (model.pend[inst]) begin
          model.active[inst] = model.shadow[inst];
          model.pend[inst]   = 0;
        end
      end
      csr_check(`OB_A_EPOCH);
      csr_check(`OB_A_DIR_PENDING);

      // Records between this marker and the next follow the entry in force, then the next
      // marker makes the new entry active in every case
      epoch_probe(inst, 64'(trials) << 8);
      send_epoch(int'($urandom() % CHANNELS), number++);
      epoch_probe(inst, (64'(trials) << 8) + 16);
      for (int k = 0; k < 3; k++) begin
        send_msg(`OB_T_DELETE, inst, 0, (64'(trials) << 8) + 64'(k), 0, 0);
        send_msg(`OB_T_DELETE, inst, 0, (64'(trials) << 8) + 64'(16 + k), 0, 0);
      end
      wait_epochs();
      if (model.active[inst] != new_e) error("model: new entry not active after the next marker");
      csr_check(`OB_A_DIR_PENDING);
      csr_write(`OB_A_DIR_CMD, 4);
      wait_dir();
      csr_check(`OB_A_RB_CTRL);
      csr_check(`OB_A_RB_BAND_HI);
      csr_check(`OB_A_RB_TICK);
    end
  end

  // Two commits to one entry before a marker leave the second
  wait_epochs();
  dir_commit(targets[0], epoch_variant(targets[0], 1));
  dir_commit(targets[0], epoch_variant(targets[0], 0));
  send_epoch(0, number++);
  epoch_probe(targets[0], 64'hF000);
  wait_epochs();
  csr_check(`OB_A_DIR_PENDING);
  gen_left = 0;
  $display(
      "NOTE dir_commit_epoch: %0d commits, %0d active at the meeting marker, %0d at the next, input stall %0d cycles",
      trials, at_marker, at_next, input_stall - stall_before);
  if (at_marker == 0 || at_next == 0)
    error("the sweep never reached both outcomes, so no commit met a marker");
  if (model.rej_count[`OB_R_PRICE_BAND] == 0 || model.rej_count[`OB_R_TICK] == 0 ||
      model.rej_count[`OB_R_DISABLED] == 0)
    error("probe messages did not tell the entries apart");
endtask

// A command written right behind another while BUSY is high, expected to be refused with ERROR 5.
// The busy time of the first command is measured on an identical command beforehand and is
// taken as repeatable; a second command that cannot be placed inside it fails the test.
task automatic busy_pair(bit [31:0] first, bit [31:0] second, longint busy_len, string what);
  longint done_first;
  longint last_busy;
  bit [31:0] status;
  csr_write(`OB_A_DIR_CMD, first);
  done_first = cyc;
  model.busy = 1;
  csr_write(`OB_A_DIR_CMD, second);
  model.busy = 0;
  if (cyc - done_first >= busy_len)
    error($sformatf("%s: second command %0d cycles after the first, BUSY lasts %0d", what,
                    cyc - done_first, busy_len));
  done_first = cyc;
  dir_poll(status, last_busy);
  $display("NOTE dir_busy_error: %s, DIR_STATUS 0x%03x, BUSY seen %0d cycles after the second",
           what, status, (last_busy < 0) ? 0 : last_busy - done_first);
  if (status[7:4] != 5) error($sformatf("%s: ERROR %0d, expected 5", what, status[7:4]));
  csr_check(`OB_A_DIR_STATUS);
  csr_check(`OB_A_DIR_PENDING);
endtask

// Measures how long BUSY stays high after a command, from its write response
task automatic busy_measure(bit [31:0] cmd, output longint busy_len);
  longint done_cmd;
  longint last_busy;
  bit [31:0] status;
  csr_write(`OB_A_DIR_CMD, cmd);
  done_cmd = cyc;
  dir_poll(status, last_busy);
  busy_len = (last_busy < 0) ? 0 : last_busy - done_cmd;
  if (cyc - done_cmd > APPLY_LIMIT + 10)
    error($sformatf("DIR_CMD %0d kept BUSY high past %0d cycles", cmd, cyc - done_cmd));
  csr_check(`OB_A_DIR_STATUS);
endtask

task automatic t_dir_busy_error();
  int hot_set[$] = '{2, 3, 4, 5, 6, 7, 8, 9};
  dir_t e;
  dir_t staged;
  longint commit_len;
  longint bind_len;
  longint unbind_len;
  bringup(32);
  rd_on = 1;
  drv_period = 2;
  start_gen(2000);
  drain();

  // A COMMIT, then the same COMMIT, a READ, or an APPLY right behind it
  staged = default_entry(20);
  staged.lo = 2000;
  staged.tick = 7;
  dir_stage(20, staged);
  busy_measure(1, commit_len);
  $display("NOTE dir_busy_error: COMMIT keeps BUSY high at least %0d cycles", commit_len);
  if (commit_len < 6) error($sformatf("COMMIT BUSY seen for %0d cycles, too short to meet",
                                      commit_len));
  csr_write(`OB_A_DIR_INDEX, 0);
  csr_write(`OB_A_DIR_CMD, 4);
  wait_dir();
  csr_write(`OB_A_DIR_INDEX, 20);
  busy_pair(1, 1, commit_len, "COMMIT behind COMMIT");
  busy_pair(1, 4, commit_len, "READ behind COMMIT");
  csr_check(`OB_A_RB_CTRL);
  csr_check(`OB_A_RB_BAND_LO);
  csr_check(`OB_A_RB_TICK);
  busy_pair(1, 2, commit_len, "APPLY behind COMMIT with intake enabled");
  csr_write(`OB_A_CONTROL, 0);
  intake_ok = 0;
  busy_pair(1, 2, commit_len, "APPLY behind COMMIT with intake disabled");
  csr_check(`OB_A_DIR_PENDING);
  open_intake();

  // The pending entry is made active by a marker, not by the refused APPLY
  send_add(20, 0, 1, 1500, 1);
  send_epoch(0, 16'd7);
  send_add(20, 0, 2, 1500, 1);
  send_add(20, 0, 3, 2002, 1);
  drain();
  csr_check(`OB_A_DIR_PENDING);

  // Deep books on the instruments that move, so that the copies take time
  foreach (hot_set[k]) deep_book(hot_set[k]);
  drain();
  csr_write(`OB_A_CONTROL, 0);
  intake_ok = 0;
  for (int round = 0; round < 2; round++) begin
    foreach (hot_set[k]) begin
      e = model.active[hot_set[k]];
      e.hot = 1;
      dir_commit(hot_set[k], e);
    end
    if (round == 0) begin
      busy_measure(2, bind_len);
      ctl.check_bind();
      $display("NOTE dir_busy_error: APPLY binding 8 keeps BUSY high at least %0d cycles",
               bind_len);
      if (bind_len < 6) error($sformatf("APPLY BUSY seen for %0d cycles, too short to meet",
                                        bind_len));
    end else begin
      // Staging for a COMMIT of entry 21 that must be refused
      staged = default_entry(21);
      staged.hi = 400000;
      dir_stage(21, staged);
      busy_pair(2, 1, bind_len, "COMMIT behind APPLY binding 8");
      ctl.check_bind();
    end
    foreach (hot_set[k]) begin
      e = model.active[hot_set[k]];
      e.hot = 0;
      dir_commit(hot_set[k], e);
    end
    if (round == 0) begin
      busy_measure(2, unbind_len);
      ctl.check_bind();
      $display("NOTE dir_busy_error: APPLY unbinding 8 keeps BUSY high at least %0d cycles",
               unbind_len);
      if (unbind_len < 6) error($sformatf("APPLY BUSY seen for %0d cycles, too short to meet",
                                          unbind_len));
    end else begin
      csr_write(`OB_A_DIR_INDEX, 0);
      csr_write(`OB_A_DIR_CMD, 4);
      wait_dir();
      csr_write(`OB_A_DIR_INDEX, 21);
      busy_pair(2, 4, unbind_len, "READ behind APPLY unbinding 8");
      ctl.check_bind();
      csr_check(`OB_A_RB_CTRL);
      csr_check(`OB_A_RB_BAND_HI);
    end
  end
  open_intake();

  // Entry 21 kept its band after a marker, and the moved books are intact
  send_epoch(0, 16'd8);
  send_add(21, 0, 10, 450000, 1);
  foreach (hot_set[k]) empty_book(hot_set[k]);
  drain();
  csr_write(`OB_A_DIR_INDEX, 21);
  csr_check(`OB_A_DIR_STATUS);
  csr_check(`OB_A_DIR_PENDING);
  start_gen(2000);
endtask

// An APPLY that binds two instruments while m_depth is stopped, with the input FIFO full behind
// messages of the moving instruments. Only messages of other instruments are past the FIFO, so
// no cycle is left out of the APPLY bound of DIR_CMD. BUSY must fall within APPLY_LIMIT cycles of
// the command with m_depth_tready still low, and both migrations must have ended by then.
localparam int APPLY_STALL_POLL = 1000;  // cycles the test polls BUSY with m_depth stopped
localparam int APPLY_STALL_ADDS = 4000;
bit apply_reads = 0;

task automatic t_apply_depth_stall();
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] status;
  longint start;
  longint asked;
  longint busy_last = -1;
  longint fall = -1;
  int adds = 0;
  bit [63:0] id = 64'h7700_0000;
  hot_list = '{};
  wait_init();
  for (int i = 0; i < 8; i++) dir_commit(i, entry(1, i % CHANNELS, 0, 1000, 1));
  apply_dir();
  open_intake();
  csr_read(`OB_A_MIGR_COUNT, count_before);

  // Read port requests for instruments 1 to 4 in about a third of the cycles
  apply_reads = 1;
  fork
    while (apply_reads) begin
      @(posedge clk);
      if ($urandom() % 3 == 0) rd_sweep.push_back(1 + int'($urandom() % 4));
    end
  join_none

  // m_depth stops, then one beat per cycle until s_msg_tready falls
  bp_depth_mode = 3;
  drv_period = 1;
  for (int k = 0; k < 120; k++) send_add(5 + k % 3, 0, id++, 100, 1);
  send_epoch(0, 16'h0A00);
  while (!(s_msg_tvalid && !s_msg_tready)) begin
    if (adds >= APPLY_STALL_ADDS) begin
      error($sformatf("s_msg_tready still high after %0d ADDs with m_depth_tready low", adds));
      break;
    end
    if (stim.inj_data.size() < 2) begin
      send_add(1 + adds % 4, 0, id++, 100, 1);
      adds++;
    end
    @(posedge clk);
  end
  $display("NOTE apply_depth_stall: s_msg_tready fell at cycle %0d after %0d messages, %0d ADDs of instruments 1 to 4",
           cyc, msgs_taken, adds);

  // Intake off, band and hot requests committed, then APPLY with m_depth still stopped
  wait_cycles(50);
  csr_write(`OB_A_CONTROL, 0);
  intake_ok = 0;
  for (int i = 1; i <= 4; i++) begin
    dir_t e = model.active[i];
    e.hi  = 2000;
    e.hot = (i == 2 || i == 3);
    dir_commit(i, e);
    if (model.dir_error != 0)
      error($sformatf("commit of inst %0d refused, error %0d", i, model.dir_error));
  end
  csr_write(`OB_A_DIR_CMD, 2);
  start = cyc;
  do begin
    asked = cyc;
    csr_read(`OB_A_DIR_STATUS, status);
    if (status[0]) busy_last = asked;
    else fall = cyc;
  end while (status[0] && cyc < start + APPLY_STALL_POLL);
  csr_read(`OB_A_MIGR_COUNT, count_after);
  if (fall >= 0)
    $display("NOTE apply_depth_stall: BUSY read low %0d cycles after APPLY (last seen high at %0d), MIGR_COUNT rose by %0d, m_depth_tready low",
             fall - start, (busy_last < 0) ? 0 : busy_last - start, count_after - count_before);
  else
    $display("NOTE apply_depth_stall: BUSY still high %0d cycles after APPLY, MIGR_COUNT rose by %0d, m_depth_tready low",
             busy_last - start, count_after - count_before);
  if (busy_last > start + APPLY_LIMIT)
    error($sformatf("DIR_STATUS.BUSY high %0d cycles after APPLY with m_depth_tready low, limit %0d",
                    busy_last - start, APPLY_LIMIT));
  if (fall >= 0 && count_after - count_before != 2)
    error($sformatf("MIGR_COUNT rose by %0d by the time BUSY fell, expected 2",
                    count_after - count_before));
  if (fall >= 0) ctl.check_bind();

  // m_depth released, intake on again, and every record compared
  bp_depth_mode = 0;
  ctl.wait_dir();
  ctl.check_bind();
  apply_reads = 0;
  open_intake();
  drain();
  csr_read(`OB_A_MIGR_COUNT, count_after);
  if (count_after - count_before != 2)
    error($sformatf("MIGR_COUNT rose by %0d after the APPLY, expected 2", count_after - count_before));
endtask

// The same stall with ADDs of the two instruments that the APPLY binds among the first 120, so
// messages of both are past the FIFO and wait for output credit at the command. Their migrations
// cannot end before m_depth_tready rises. The APPLY bound leaves out the cycles in which such a
// message waits for credit, which is every cycle of the stall, so BUSY must fall within
// APPLY_LIMIT cycles of the rise.
localparam int APPLY_WAIT_STALL = 600;  // cycles m_depth_tready stays low after the command

task automatic t_apply_credit_wait();
  int first_insts[5] = '{5, 2, 6, 3, 7};
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] status;
  bit busy_at_rise;
  longint start;
  longint rise;
  longint asked;
  longint fall = -1;
  int adds = 0;
  bit [63:0] id = 64'h7800_0000;
  hot_list = '{};
  wait_init();
  for (int i = 0; i < 8; i++) dir_commit(i, entry(1, i % CHANNELS, 0, 1000, 1));
  apply_dir();
  open_intake();
  csr_read(`OB_A_MIGR_COUNT, count_before);

  // Read port requests for instruments 1 to 4 in about a third of the cycles
  apply_reads = 1;
  fork
    while (apply_reads) begin
      @(posedge clk);
      if ($urandom() % 3 == 0) rd_sweep.push_back(1 + int'($urandom() % 4));
    end
  join_none

  // m_depth stops, then one beat per cycle until s_msg_tready falls
  bp_depth_mode = 3;
  drv_period = 1;
  for (int k = 0; k < 120; k++) send_add(first_insts[k % 5], 0, id++, 100, 1);
  while (!(s_msg_tvalid && !s_msg_tready)) begin
    if (adds >= APPLY_STALL_ADDS) begin
      error($sformatf("s_msg_tready still high after %0d ADDs with m_depth_tready low", adds));
      break;
    end
    if (stim.inj_data.size() < 2) begin
      send_add(1 + adds % 4, 0, id++, 100, 1);
      adds++;
    end
    @(posedge clk);
  end
  $display("NOTE apply_credit_wait: s_msg_tready fell at cycle %0d after %0d messages, %0d ADDs of instruments 1 to 4",
           cyc, msgs_taken, adds);

  // Intake off, hot requests of 2 and 3 committed, then APPLY with m_depth still stopped
  wait_cycles(50);
  csr_write(`OB_A_CONTROL, 0);
  intake_ok = 0;
  for (int i = 2; i <= 3; i++) begin
    dir_t e = model.active[i];
    e.hot = 1;
    dir_commit(i, e);
    if (model.dir_error != 0)
      error($sformatf("commit of inst %0d refused, error %0d", i, model.dir_error));
  end
  csr_write(`OB_A_DIR_CMD, 2);
  start = cyc;
  wait_cycles(APPLY_WAIT_STALL);
  csr_read(`OB_A_DIR_STATUS, status);
  busy_at_rise = status[0];

  // m_depth released, then BUSY must fall within the limit counted from the rise
  bp_depth_mode = 0;
  while (!m_depth_tready) @(posedge clk);
  rise = cyc;
  do begin
    asked = cyc;
    csr_read(`OB_A_DIR_STATUS, status);
    if (!status[0]) fall = cyc;
    else if (asked > rise + APPLY_LIMIT) begin
      error($sformatf("DIR_STATUS.BUSY high %0d cycles after m_depth_tready rose, limit %0d",
                      asked - rise, APPLY_LIMIT));
      break;
    end
  end while (status[0]);
  $display("NOTE apply_credit_wait: APPLY at cycle %0d, BUSY read %0d at the end of the stall, m_depth_tready rose %0d cycles after APPLY, BUSY read low %0d cycles after the rise",
           start, busy_at_rise, rise - start, (fall < 0) ? -1 : fall - rise);
  if (fall < 0) error("DIR_STATUS.BUSY never fell after the APPLY");
  if (!busy_at_rise)
    error("DIR_STATUS.BUSY fell before m_depth_tready rose, so no migration waited for credit");
  ctl.wait_dir();
  ctl.check_bind();
  csr_read(`OB_A_MIGR_COUNT, count_after);
  if (count_after - count_before != 2)
    error($sformatf("MIGR_COUNT rose by %0d by the time BUSY fell, expected 2",
                    count_after - count_before));

  // Intake on again, and every record compared
  apply_reads = 0;
  open_intake();
  drain();
endtask

// Rebuild rescan and overflow CAM tests
`include "tests_rescan.svh"
// Migration tests, some of which use the rescan helpers
`include "tests_migr.svh"
// Counters, the integrity-fault interrupt, the register bus and the register header
`include "tests_counters.svh"
// Backdoor fault tests and the other tests that close coverage
`include "tests_cover.svh"
// Publisher latency and order, the read port, and the refill field limit
`include "tests_pub.svh"
// Issue order, engine latency and migration budgets under markers that follow each other
`include "tests_pick.svh"
// Migration budgets with a FIFO backlog left by a CLEAR that waits for its incarnations
`include "tests_budget.svh"

// The traffic of rate_hot_latency with refills kept open on deep books of the engine's
// instrument and of cold instruments. The latency limits and the input rate must hold. The deep
// sides take turns, and a turn starts only while no refill is open or waiting, so BUSY of
// RESCAN_STATUS, polled every 32 cycles, frames exactly one scan.
task automatic t_rate_rescan();
  int deep[$] = '{0, 1, 2, 3};
  int turn = 0;
  longint busy_from = -1;
  longint lap_max = 0;
  longint lap_sum = 0;
  int laps = 0;
  bit [31:0] count_at_rise = 0;
  bit [31:0] v;
  bit [31:0] done0;
  bit [31:0] aborted0;
  bit [31:0] done;
  bit [31:0] aborted;
  longint next_turn;
  hot_list = '{0};
  bringup(INSTS);
  rd_on = 1;
  drv_period = 2;
  foreach (deep[k]) begin
    deep_side(deep[k], 0, 100);
    deep_side(deep[k], 1, 100);
  end
  wait_sent();
  drain();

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
  stim.hot_inst = 0;
  stim.hot_pct = 60;
  stim.clear_hot_ok = 0;
  rescan_counts(done0, aborted0);
  watch_tready = 1;
  tready_low = 0;
  measure_start();
  start_gen(200000);
  next_turn = msgs_taken;

  while (gen_left > 0) begin
    csr_read(`OB_A_RESCAN_STATUS, v);
    if (v[0] && busy_from < 0) begin
      busy_from = cyc;
      csr_read(`OB_A_RESCAN_COUNT, count_at_rise);
    end else if (!v[0] && busy_from >= 0) begin
      csr_read(`OB_A_RESCAN_COUNT, done);
      if (done != count_at_rise && gen_left > 0) begin
        laps++;
        lap_sum += cyc - busy_from;
        if (cyc - busy_from > lap_max) lap_max = cyc - busy_from;
      end
      busy_from = -1;
    end

    // A deep side with beyond orders loses its best levels, and one that its refill emptied
    // of beyond orders gets deep again for a later turn
    if (!v[0] && v[27:16] == 0 && busy_from < 0 && msgs_taken >= next_turn) begin
      int inst = deep[(turn / 2) % deep.size()];
      int side = turn % 2;
      ob_book_side s = model.book[inst][side];
      if (s.bcnt != 0 && s.lv.size() >= 40)
        delete_best(inst, side, s.lv.size() - 12 - int'($urandom() % 16));
      else if (s.bcnt == 0) deep_side(inst, side, 100);
      turn++;
      next_turn = msgs_taken + 2000;
    end
    wait_cycles(32);
  end
  wait_sent();
  watch_tready = 0;
  drain();
  rescan_counts(done, aborted);
  $display("NOTE rate_rescan: s_msg_tready low in %0d cycles, RESCAN_COUNT %0d to %0d, RESCAN_ABORT %0d to %0d",
           tready_low, done0, done, aborted0, aborted);
  $display("NOTE rate_rescan: %0d scans timed at the full rate, mean %0d, worst %0d cycles from BUSY to BUSY low",
           laps, (laps > 0) ? lap_sum / laps : 0, lap_max);
  if (tready_low != 0) error($sformatf("s_msg_tready fell in %0d cycles", tready_low));
  if (laps < 3) error($sformatf("only %0d scans reached their fills at the full rate", laps));
  if (lap_max > RESCAN_QUIET)
    error($sformatf("a scan took %0d cycles, above the bound of %0d", lap_max, RESCAN_QUIET));
  check_latency(1, 1);
endtask

// A name ending in _hot runs its test with the instruments it names bound to engines
task automatic run_test(string name);
  string twins[$] = '{
      "msg_types",
      "rejects",
      "exec_after_insert",
      "delete_unknown",
      "modify_cross",
      "crossed_locked",
      "table_full",
      "snap_inflight",
      "epoch_inflight",
      "clear_inflight",
      "overflow_qty",
      "overflow_modify",
      "overflow_count",
      "b2b_one_inst",
      "rand_mix",
      "snap_gap",
      "disabled_stale",
      "one_inst_rate",
      "clear_older_ops",
      "clear_wrap",
      "rescan_basic",
      "rescan_abort_full",
      "rescan_empty_p",
      "rescan_cam",
      "rescan_abort_fills",
      "rescan_inert",
      "counters",
      "fault_irq",
      "fault_irq_count",
      "rescan_epoch",
      "snap_disabled_level"
  };
  if (name == "latency_hot") name = "latency_cold_hot";
  if (name.len() > 4 && name.substr(name.len() - 4, name.len() - 1) == "_hot") begin
    string base = name.substr(0, name.len() - 5);
    if (listed_name(twins, base) || base == "latency_cold") begin
      hot_mode = 1;
      name = base;
    end
  end
  case (name)
    "smoke": t_smoke();
    "msg_types": t_msg_types();
    "rejects": t_rejects();
    "exec_after_insert": t_exec_after_insert();
    "delete_unknown": t_delete_unknown();
    "modify_cross": t_modify_cross();
    "crossed_locked": t_crossed_locked();
    "table_full": t_table_full();
    "snap_inflight": t_snap_inflight();
    "epoch_inflight": t_epoch_inflight();
    "clear_inflight": t_clear_inflight();
    "clear_reuse": t_clear_reuse();
    "gap_recovery": t_gap_recovery();
    "overflow_qty": t_overflow_qty();
    "overflow_modify": t_overflow_modify();
    "overflow_count": t_overflow_count();
    "book_reset": t_book_reset();
    "rand_reset": t_rand_reset();
    "rand_mix": t_rand_mix();
    "csr_regs": t_csr_regs();
    "rate_uniform": t_rate(0, 0);
    "rate_uniform_latency": t_rate(0, 1);
    "rate_hot": t_rate(60, 0);
    "rate_hot_latency": t_rate(60, 1);
    "rate_rescan_latency": t_rate_rescan();
    "latency_cold": t_latency();
    "fifo_fill": t_fifo_fill();
    "b2b_one_inst": t_b2b_one_inst();
    "snap_gap": t_snap_gap();
    "disabled_stale": t_disabled_stale();
    "one_inst_rate": t_one_inst_rate();
    "same_row_bank": t_same_row_bank();
    "rd_reset_poll": t_rd_reset_poll();
    "book_reset_ports": t_book_reset_ports();
    "snap_disabled_level": t_snap_disabled_level();
    "fifo_level": t_fifo_level();
    "rebind": t_rebind();
    "clear_older_ops": t_clear_older_ops();
    "clear_wrap": t_clear_wrap();
    "purge_burst": t_purge_burst();
    "cam_hwm": t_cam_hwm();
    "clear_dead_ways": t_clear_dead_ways();
    "dir_commit_epoch": t_dir_commit_epoch();
    "dir_busy_error": t_dir_busy_error();
    "apply_depth_stall": t_apply_depth_stall();
    "apply_credit_wait": t_apply_credit_wait();
    "migr_target": t_migr_target();
    "migr_clear": t_migr_midstream(0);
    "migr_snapshot": t_migr_midstream(1);
    "migr_epoch_inflight": t_migr_epoch_inflight();
    "migr_quiet": t_migr_quiet();
    "migr_busy_inst": t_migr_busy_inst();
    "migr_all_engines": t_migr_all_engines();
    "migr_over_engines": t_migr_over_engines();
    "migr_deep_book": t_migr_deep_book();
    "migr_rebind": t_migr_rebind();
    "migr_park_at_copy": t_migr_offset(0);
    "migr_unbind_replay": t_migr_offset(1);
    "migr_worst": t_migr_worst();
    "migr_fault_side": t_migr_fault_side();
    "migr_rescan": t_migr_rescan();
    "migr_table_order": t_migr_table_order();
    "migr_fill_copy": t_migr_fill_copy();
    "migr_book_reset": t_migr_book_reset();
    "migr_order_age": t_migr_order_age();
    "migr_held_rejects": t_migr_held_rejects();
    "migr_stale_copy": t_migr_stale_copy();
    "migr_backlog_hold": t_migr_backlog_hold();
    "migr_share_100": t_migr_share(100);
    "migr_share_90": t_migr_share(90);
    "migr_share_80": t_migr_share(80);
    "migr_share_60": t_migr_share(60);
    "migr_queue_backlog": t_migr_queue_backlog();
    "migr_exec_clear": t_migr_exec_clear();
    "migr_busy_refill": t_migr_busy_refill();
    "migr_no_inst": t_migr_no_inst();
    "pick_share_80": t_pick_share_80(0);
    "pick_share_80_hot": t_pick_share_80(1);
    "pick_burst_clear": t_pick_burst_clear(0);
    "pick_burst_clear_hot": t_pick_burst_clear(1);
    "migr_hot_stationary": t_migr_hot_stationary();
    "bank_run_clear": t_bank_run(0, 0);
    "bank_run_clear_hot": t_bank_run(1, 0);
    "bank_run_rescan": t_bank_run(0, 1);
    "migr_burst_mix": t_migr_mix_flips(0);
    "migr_rated_mix": t_migr_mix_flips(1);
    // Rebuild rescan and target (d)
    "rescan_basic": t_rescan_basic();
    "rescan_changes": t_rescan_changes();
    "rescan_modify64": t_rescan_modify64();
    "rescan_fill_race": t_rescan_fill_race();
    "rescan_epoch": t_rescan_epoch();
    "rescan_full_side": t_rescan_full_side();
    "rescan_abort_clear": t_rescan_abort_clear();
    "rescan_abort_snap": t_rescan_abort_snap();
    "rescan_hot": t_rescan_hot();
    "rescan_random": t_rescan_random();
    "rescan_abort_full": t_rescan_abort_full();
    "rescan_abort_reset": t_rescan_abort_reset();
    "rescan_migrate": t_rescan_migrate();
    "rescan_empty_p": t_rescan_empty_p();
    "rescan_queue": t_rescan_queue();
    "rescan_cam": t_rescan_cam();
    "rescan_abort_fills": t_rescan_abort_fills();
    "rescan_inert": t_rescan_inert();
    "refill_worst_modify": t_refill_worst_modify();
    "cam_theorem": t_cam_theorem();
    "cam_theorem_zero": t_cam_theorem_zero();
    // Counters, interrupt, register bus and header
    "counters": t_counters();
    "fault_irq": t_fault_irq();
    "fault_irq_count": t_fault_irq_count();
    "csr_bus": t_csr_bus();
    "regs_header": t_regs_header();
    default: begin
      bit found;
      run_cover_test(name, found);
      if (!found) run_pub_test(name, found);
      if (!found) run_budget_test(name, found);
      if (!found) begin
        $display("TEST FAIL %s: no such test", name);
        $fatal(1, "no such test");
      end
    end
  endcase
  end_test();
endtask
