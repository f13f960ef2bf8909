// REBUILD RESCAN HELPERS
longint rescan_id = 64'hE000_0000;

// Price of level k of a side counted from the middle of the band, step ticks apart
function automatic bit [31:0] rescan_price(int inst, int side, int k, int step = 1);
  longint tick = longint'(model.active[inst].tick);
  longint mid = longint'(stim.mid_price(inst));
  return side ? 32'(mid + tick * (1 + k * step)) : 32'(mid - tick * k * step);
endfunction

// Levels first to first+levels-1 of a side with one to three orders each
function automatic void deep_side(int inst, int side, int levels, int step = 1, int first = 0,
                                  bit [3:0] typ = `OB_T_ADD);
  for (int k = first; k < first + levels; k++) begin
    for (int j = 0; j <= k % 3; j++)
      send_msg(typ, inst, side[0], 64'(rescan_id++), rescan_price(inst, side, k, step),
               32'(1 + $urandom() % 50));
  end
endfunction

function automatic void delete_level(int inst, int side, bit [31:0] price);
  bit [63:0] ids[$];
  foreach (model.pool[inst][n]) begin
    order_t o = model.orders[model.okey(16'(inst), model.pool[inst][n])];
    if (o.side == side && o.price == price) ids.push_back(model.pool[inst][n]);
  end
  foreach (ids[k]) send_msg(`OB_T_DELETE, inst, 0, ids[k], 0, 0);
endfunction

// Deletes the orders of the best n kept levels of a side as the model holds it now
function automatic void delete_best(int inst, int side, int n);
  ob_book_side s = model.book[inst][side];
  bit [31:0] prices[$];
  for (int k = 0; k < n && k < s.lv.size(); k++) prices.push_back(s.lv[k].price);
  foreach (prices[k]) delete_level(inst, side, prices[k]);
endfunction

// Some live order of a side at a price, or none
function automatic bit [63:0] order_priced(int inst, int side, bit [31:0] price, output bit found);
  found = 0;
  foreach (model.pool[inst][n]) begin
    order_t o = model.orders[model.okey(16'(inst), model.pool[inst][n])];
    if (o.side == side && o.price == price) begin
      found = 1;
      return model.pool[inst][n];
    end
  end
  return 0;
endfunction

// A fresh order ID of inst whose bucket under the present key lies in [low, high)
function automatic bit [63:0] id_in_buckets(int inst, int low, int high);
  bit [63:0] id;
  int b;
  do begin
    id = 64'(rescan_id++);
    b  = bucket_of(model.hash_key, 16'(inst), id);
  end while (b < low || b >= high);
  return id;
endfunction

function automatic int fills_of(int inst, int side);
  return fill_count.exists(2 * inst + side) ? fill_count[2*inst+side] : 0;
endfunction

task automatic rescan_counts(output bit [31:0] done, output bit [31:0] aborted);
  csr_read(`OB_A_RESCAN_COUNT, done);
  csr_read(`OB_A_RESCAN_ABORT, aborted);
endtask

// Waits for the refills, then requires FILL records on the side since fills_before and
// RESCAN_COUNT above count_before
task automatic expect_refill(int inst, int side, int fills_before, bit [31:0] count_before,
                             string what);
  bit [31:0] done;
  bit [31:0] aborted;
  wait_refills();
  rescan_counts(done, aborted);
  $display("NOTE %s: %0d FILL records on inst %0d side %0d, RESCAN_COUNT %0d, RESCAN_ABORT %0d",
           what, fills_of(inst, side) - fills_before, inst, side, done, aborted);
  if (fills_of(inst, side) <= fills_before)
    error($sformatf("%s: no FILL record on inst %0d side %0d", what, inst, side));
  if (done == count_before) error($sformatf("%s: RESCAN_COUNT stayed at %0d", what, done));
endtask

// Waits until the scan of a side is open or queued
task automatic expect_scan_pending(string what);
  bit [31:0] v;
  wait_cycles(200);
  csr_read(`OB_A_RESCAN_STATUS, v);
  if (v[0] == 0 && v[27:16] == 0)
    error($sformatf("%s: RESCAN_STATUS 0x%08x shows no scan", what, v));
endtask

// Fills counted before and after the last message of the given type in the watched records
function automatic void fills_around(int typ, output int lead, output int trail);
  int at = -1;
  lead = 0;
  trail = 0;
  foreach (watch_log[k]) if (watch_log[k] == typ) at = k;
  foreach (watch_log[k]) begin
    if (watch_log[k] < 16) continue;
    if (k < at) lead++;
    else trail++;
  end
  if (at < 0) lead = -1;
endfunction

// TESTS
// Deletes that take deep sides below 32 kept levels, and the boundary rule without a refill
task automatic t_rescan_basic();
  int inst = 3;
  int other = 5;
  int f_bid;
  int f_ask;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] p;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 130);
  deep_side(inst, 1, 80, 2);
  deep_side(other, 0, 70);
  wait_sent();
  drain();

  // Both sides drop below 32 kept levels
  rescan_counts(done, aborted);
  f_bid = fills_of(inst, 0);
  f_ask = fills_of(inst, 1);
  delete_best(inst, 0, 40);
  delete_best(inst, 1, 35);
  wait_sent();
  expect_scan_pending("first deletes");
  expect_refill(inst, 0, f_bid, done, "bid refill to a full side");
  if (fills_of(inst, 1) <= f_ask) error("no FILL record on the ask side");
  if (model.book[inst][0].lv.size() != LEVELS)
    error($sformatf("bid keeps %0d levels after its refill", model.book[inst][0].lv.size()));

  // The refill runs out of beyond orders
  rescan_counts(done, aborted);
  f_bid = fills_of(inst, 0);
  delete_best(inst, 0, 50);
  wait_sent();
  expect_refill(inst, 0, f_bid, done, "bid refill that empties the beyond counters");
  if (model.book[inst][0].bcnt != 0)
    error($sformatf("bid keeps %0d beyond orders after its refill", model.book[inst][0].bcnt));

  // Worst kept levels deleted at 54 kept levels: no refill, and a new price between the worst
  // kept level and P is kept
  f_bid = fills_of(other, 0);
  delete_best(other, 0, 10);
  wait_sent();
  p = level_price(other, 0, model.book[other][0].lv.size() - 1);
  delete_level(other, 0, p);
  delete_level(other, 0, level_price(other, 0, model.book[other][0].lv.size() - 2));
  wait_sent();
  send_add(other, 0, 64'(rescan_id++), p, 7);
  send_add(other, 0, 64'(rescan_id++), rescan_price(other, 0, 63), 8);
  send_add(other, 0, 64'(rescan_id++), rescan_price(other, 0, 64), 9);
  wait_sent();

  // The level at P comes up to published index 31, which it reaches only as a kept level
  delete_best(other, 0, 21);
  drain();
  wait_refills();
  if (fills_of(other, 0) != f_bid)
    error($sformatf("%0d FILL records on a side that kept 32 levels or more", fills_of(other, 0) - f_bid));
endtask

// Beyond orders placed in buckets over the whole table and in the CAM, changed while the scan
// runs
task automatic t_rescan_changes();
  int inst = 3;
  int filler = 9;
  int zones = 16;
  int cam_bucket;
  bit [63:0] zone_ids[$];
  bit [63:0] cam_ids[$];
  bit [31:0] done;
  bit [31:0] aborted;
  int f0;
  int gap;
  bit [127:0] key = {$urandom(), $urandom(), $urandom(), $urandom()};
  wait_init();
  book_reset(key);
  use_hot('{inst});
  bringup(16);
  rd_on = 1;

  // Kept levels 0 to 63, beyond levels 64 to 139
  deep_side(inst, 0, 64);
  wait_sent();
  for (int k = 64; k < 140; k++) begin
    bit [63:0] id = id_in_buckets(inst, (k % zones) * (BUCKETS / zones),
                                  (k % zones + 1) * (BUCKETS / zones));
    zone_ids.push_back(id);
    send_add(inst, 0, id, rescan_price(inst, 0, k), 32'(10 + k));
  end

  // A full bucket of another instrument sends three beyond orders to the CAM
  cam_bucket = int'($urandom() % BUCKETS);
  for (int n = 0; n < WAYS; n++)
    send_add(filler, 1, id_in_buckets(filler, cam_bucket, cam_bucket + 1),
             rescan_price(filler, 1, n % 4), 5);
  for (int n = 0; n < 3; n++) begin
    bit [63:0] id = id_in_buckets(inst, cam_bucket, cam_bucket + 1);
    cam_ids.push_back(id);
    send_add(inst, 0, id, rescan_price(inst, 0, 70 + 2 * n), 3);
  end
  wait_sent();
  drain();
  foreach (cam_ids[k])
    if (!model.orders[model.okey(16'(inst), cam_ids[k])].in_cam)
      error($sformatf("order 0x%016x is not in the CAM", cam_ids[k]));

  // Trigger, then changes spread over one walk
  rescan_counts(done, aborted);
  f0 = fills_of(inst, 0);
  delete_best(inst, 0, 40);
  wait_sent();
  gap = int'(BUCKETS / 48);
  for (int n = 0; n < 48; n++) begin
    bit [63:0] id = (n % 8 == 7) ? cam_ids[(n/8)%3] : zone_ids[(n*5)%zone_ids.size()];
    bit [79:0] okey = model.okey(16'(inst), id);
    bit [31:0] p;
    if (!model.orders.exists(okey)) begin
      bit [63:0] fresh = id_in_buckets(inst, (n % zones) * (BUCKETS / zones),
                                       (n % zones + 1) * (BUCKETS / zones));
      zone_ids.push_back(fresh);
      send_add(inst, 0, fresh, rescan_price(inst, 0, 64 + int'($urandom() % 80)), 4);
    end else begin
      order_t o = model.orders[okey];
      case (n % 6)
        0: send_msg(`OB_T_EXECUTE, inst, 0, id, 0, (o.qty > 1) ? 1 : o.qty);
        1: send_msg(`OB_T_CANCEL, inst, 0, id, 0, o.qty);
        2: send_msg(`OB_T_MODIFY, inst, 0, id, o.price, o.qty + 5);
        3: send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, 0, 64 + int'($urandom() % 80)), 6);
        4: begin
          p = rescan_price(inst, 0, 26 + int'($urandom() % 12));
          send_msg(`OB_T_MODIFY, inst, 0, id, p, 7);
        end
        default: send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
      endcase
    end
    wait_sent();
    wait_cycles(gap);
  end
  expect_refill(inst, 0, f0, done, "refill with changes during the scan");
endtask

// A modify across level 64 while a refill is pending
task automatic t_rescan_modify64();
  int inst = 4;
  bit [31:0] done;
  bit [31:0] aborted;
  int f0;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 1, 100);
  wait_sent();
  drain();
  for (int round = 0; round < 2; round++) begin
    ob_book_side s;
    bit found;
    bit [63:0] id;
    // The first refill can take every beyond order, and a side without them asks for none
    if (round > 0) begin
      deep_side(inst, 1, 100);
      wait_sent();
      drain();
    end
    s = model.book[inst][1];
    if (s.bcnt == 0) error($sformatf("round %0d starts with no beyond orders", round));
    rescan_counts(done, aborted);
    f0 = fills_of(inst, 1);
    delete_best(inst, 1, 36);
    wait_sent();

    // Beyond to kept, kept to beyond, kept to between the worst kept level and P, and at P
    id = order_priced(inst, 1, rescan_price(inst, 1, 70 + round), found);
    if (found) send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, 1, 45), 11);
    id = order_at(inst, 1, 5, found);
    if (found) send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, 1, 80), 12);
    id = order_at(inst, 1, s.lv.size() - 1, found);
    if (found) send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
    id = order_at(inst, 1, 0, found);
    if (found) send_msg(`OB_T_MODIFY, inst, 0, id, s.bound, 13);
    id = order_priced(inst, 1, rescan_price(inst, 1, 64 + round), found);
    if (found) send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, 1, 62), 14);
    wait_sent();
    wait_cycles(int'(BUCKETS / 4));
    id = order_priced(inst, 1, rescan_price(inst, 1, 90), found);
    if (found) send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, 1, 30), 15);
    id = order_at(inst, 1, 2, found);
    if (found) send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, 1, 95), 16);
    expect_refill(inst, 1, f0, done, $sformatf("modify across level 64, round %0d", round));
  end
endtask

// Side shapes of the race tests on a cleared bid side, with base the worst of 64 kept levels.
// For the fill race (the protocol model's kept 70 and beyond 60 and 59) one order lies 10 and
// two 11 ticks below base, and every kept level but base is deleted. The second order at 11
// keeps that level collected when the MODIFY variant moves the first one up to 10, so a second
// fill still follows it. For the full side 70
// beyond levels lie 2 ticks apart below base and 40 kept levels are deleted, so 40 fills
// bring the side to 64 levels with P 80 ticks below base.
function automatic void race_setup(int inst, int variant, bit [31:0] base, longint tick);
  send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
  for (int k = 63; k >= 0; k--) send_add(inst, 0, 64'(rescan_id++), 32'(base + tick * k), 10);
  if (variant < 2) begin
    send_add(inst, 0, 64'(rescan_id++), 32'(base - tick * 10), 10);
    send_add(inst, 0, 64'(rescan_id++), 32'(base - tick * 11), 10);
    send_add(inst, 0, 64'(rescan_id++), 32'(base - tick * 11), 20);
  end else begin
    for (int k = 1; k <= 70; k++) send_add(inst, 0, 64'(rescan_id++), 32'(base - tick * 2 * k), 10);
  end
endfunction

function automatic void race_trigger(int inst, int variant, bit [31:0] base, longint tick);
  int keep = (variant < 2) ? 1 : 24;
  for (int k = 63; k >= keep; k--) delete_level(inst, 0, 32'(base + tick * k));
endfunction

// The change of a trial, returning the type of its last message
function automatic int race_change(int inst, int variant, bit [31:0] base, longint tick);
  bit found;
  bit [63:0] id;
  case (variant)
    0: begin
      id = order_priced(inst, 0, 32'(base - tick * 10), found);
      if (found) send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
      return `OB_T_DELETE;
    end
    1: begin
      id = order_priced(inst, 0, 32'(base - tick * 11), found);
      if (found) send_msg(`OB_T_MODIFY, inst, 0, id, 32'(base - tick * 10), 10);
      return `OB_T_MODIFY;
    end
    default: begin
      // The order at the last appended price moves one tick better, and a deeper one to it
      id = order_priced(inst, 0, 32'(base - tick * 80), found);
      if (found) send_msg(`OB_T_MODIFY, inst, 0, id, 32'(base - tick * 79), 10);
      id = order_priced(inst, 0, 32'(base - tick * 100), found);
      if (found) send_msg(`OB_T_MODIFY, inst, 0, id, 32'(base - tick * 80), 10);
      return `OB_T_MODIFY;
    end
  endcase
endfunction

// Runs one calibration trial, then trials whose change is sent at offsets swept from before
// the first FILL record to after the last one, and counts the changes that landed between two
// FILL records. A change reaches the book about 14 cycles before its record would appear.
// The two fills of the race variants are only a few cycles apart, so their offsets are not
// swept but steered: a change that came ahead of every FILL record moves the next trial later,
// one behind them moves it earlier, and the step halves at every turn.
task automatic race_sweep(int inst, int variant, int trials, output int hits);
  longint tick = longint'(model.active[inst].tick);
  bit [31:0] base = stim.mid_price(inst) - 32'(100 * tick);
  longint first = -1;
  longint span = 0;
  longint low;
  longint high;
  longint t0;
  longint steer = 0;
  int step = 4;
  int turn = 0;
  hits = 0;
  for (int trial = 0; trial <= trials; trial++) begin
    int lead;
    int trail;
    int typ = 0;
    longint offset;
    race_setup(inst, variant, base, tick);
    wait_sent();
    drain();
    watch_inst = inst;
    watch_log.delete();
    watch_fill_cyc = -1;
    watch_fill_last = -1;
    race_trigger(inst, variant, base, tick);
    wait_sent();
    t0 = last_hs;
    if (trial == 0) begin
      wait_refills();
      drain();
      if (watch_fill_cyc < 0) begin
        error($sformatf("race variant %0d: the refill produced no FILL record", variant));
        watch_inst = -1;
        return;
      end
      first = watch_fill_cyc - t0;
      span = watch_fill_last - watch_fill_cyc;
      $display("NOTE race variant %0d: FILL records from %0d to %0d cycles after the trigger",
               variant, first, first + span);
      steer = first - 16;
      continue;
    end
    low = first - 20;
    high = first + span + 10;
    offset = (variant < 2) ? steer : low + ((high - low) * (trial - 1)) / ((trials > 1) ? trials - 1 : 1);
    while (cyc < t0 + offset) @(posedge clk);
    typ = race_change(inst, variant, base, tick);
    wait_sent();
    wait_refills();
    drain();
    fills_around(typ, lead, trail);
    if (lead > 0 && trail > 0) hits++;
    if (lead == 0 || trail == 0) begin
      int dir = (lead == 0) ? 1 : -1;
      if (turn != 0 && dir != turn && step > 1) step = step / 2;
      turn = dir;
      steer = steer + dir * step;
    end
    $display("NOTE race variant %0d trial %0d offset %0d: %0d FILL records before the change, %0d after",
             variant, trial, offset, lead, trail);
  end
  watch_inst = -1;
endtask

// The fill race of the protocol model: a DELETE at the first appended price, and in a second
// sweep a MODIFY to it, between the two FILL records
// +TRIALS sets the trials of each sweep after its calibration.
task automatic t_rescan_fill_race();
  int inst = 6;
  int hits;
  int trials = 14;
  void'($value$plusargs("TRIALS=%d", trials));
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  for (int variant = 0; variant < 2; variant++) begin
    race_sweep(inst, variant, trials, hits);
    $display("NOTE race variant %0d: %0d trials between the two FILL records", variant, hits);
    if (hits == 0) error($sformatf("race variant %0d never landed between the FILL records", variant));
  end
endtask

// A fill starved behind its own instrument while EPOCH markers pass: bursts at one message per
// cycle of MODIFYs of one ask order of the instrument, with an EPOCH after every third, build a
// backlog in which the instrument's queued messages were checked before the newest marker. Each
// burst drains before the next, and the bid refill runs across them. A FILL record must carry
// an epoch between those of the records around it. The probe counts the cycles in which the fill
// had waited 64 cycles or more while a queued message of its instrument carried an epoch older
// than the one in force, which is the case this test must reach.
localparam int STARVE_PROBE_WAIT = 64;
int starve_epoch_cycles = 0;
int starve_cycles = 0;
bit starve_probe_on = 0;

task automatic starve_probe(int inst);
  int waited = 0;
  while (starve_probe_on) begin
    @(posedge clk);
    if (dut.u_hzd.fill_req_valid && !dut.u_hzd.fill_req_ready) waited++;
    else waited = 0;
    if (dut.u_hzd.fill_req_valid && waited >= STARVE_PROBE_WAIT &&
        dut.u_hzd.fill_req_op[`OB_OP_INST] == 16'(inst)) begin
      bit older = 0;
      starve_cycles++;
      for (int k = 0; k < 8; k++)
        if (k < int'(dut.u_hzd.count_reg) && dut.u_hzd.queue_reg[k][`OB_OP_INST] == 16'(inst) &&
            dut.u_hzd.queue_reg[k][`OB_OP_EPOCH] != dut.epoch_cur)
          older = 1;
      if (older) starve_epoch_cycles++;
    end
  end
endtask

task automatic t_rescan_epoch();
  int inst = 5;
  int f0;
  int bursts = 0;
  bit [15:0] number = 16'd100;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] v;
  bit found;
  bit [63:0] ask_id;
  bit [31:0] ask_price;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 100);
  deep_side(inst, 1, 4);
  wait_sent();
  drain();
  ask_price = level_price(inst, 1, 0);
  ask_id = order_priced(inst, 1, ask_price, found);
  if (!found) begin
    error("no ask order to modify");
    return;
  end

  rescan_counts(done, aborted);
  f0 = fills_of(inst, 0);
  starve_probe_on = 1;
  fork
    starve_probe(inst);
  join_none
  delete_best(inst, 0, 40);
  wait_sent();
  drv_period = 1;
  while (bursts < 400) begin
    for (int k = 0; k < 256; k++) begin
      if (k % 4 == 3) send_epoch(0, number++);
      else send_msg(`OB_T_MODIFY, inst, 1, ask_id, ask_price, 32'(5 + k % 2));
    end
    wait_sent();
    wait_cycles(200);
    bursts++;
    csr_read(`OB_A_RESCAN_STATUS, v);
    if (fills_of(inst, 0) > f0 && (v & 32'h0FFF_0001) == 0) break;
  end
  drv_period = 2;
  starve_probe_on = 0;
  wait_refills();
  expect_refill(inst, 0, f0, done, "refill across EPOCH bursts");
  $display("NOTE rescan_epoch: %0d bursts, %0d FILL records, %0d cycles with the fill starved, %0d of them behind a queued message of an older epoch",
           bursts, fills_of(inst, 0) - f0, starve_cycles, starve_epoch_cycles);
  if (fills_of(inst, 0) - f0 < 20)
    error($sformatf("only %0d FILL records across the bursts", fills_of(inst, 0) - f0));
  if (starve_epoch_cycles == 0)
    error("no fill was starved behind a queued message of its instrument checked before an EPOCH");
endtask

// Fills that bring the side to 64 levels, with the order at P moved one tick better and
// another order moved to P, from before the first fill to after the last
task automatic t_rescan_full_side();
  int inst = 7;
  int hits;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  race_sweep(inst, 2, 12, hits);
  $display("NOTE full side: %0d trials with the moves between FILL records", hits);
  if (hits == 0) error("full side: the moves never landed between FILL records");
endtask

// A CLEAR, or a snapshot, of the instrument while its scan is open, then a new deep book and
// a new refill
task automatic rescan_abort(bit snapshot);
  int inst = 3;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] done1;
  bit [31:0] aborted1;
  int f0;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 130);
  deep_side(inst, 1, 100);
  wait_sent();
  drain();
  for (int round = 0; round < 2; round++) begin
    rescan_counts(done, aborted);
    delete_best(inst, 0, 40);
    delete_best(inst, 1, 40);
    wait_sent();
    expect_scan_pending("deletes before the abort");

    // The new book is loaded while other messages of the instrument are in flight
    if (snapshot) begin
      send_msg(`OB_T_SNAP_BEGIN, inst, 0, 0, 0, 0);
      deep_side(inst, 0, 120, 1, 2, `OB_T_SNAP_LEVEL);
      deep_side(inst, 1, 90, 1, 2, `OB_T_SNAP_LEVEL);
      send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
    end else begin
      send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
      deep_side(inst, 0, 120, 1, 2);
      deep_side(inst, 1, 90, 1, 2);
    end
    wait_sent();
    drain();
    wait_refills();
    rescan_counts(done1, aborted1);
    $display("NOTE abort round %0d: RESCAN_ABORT %0d to %0d, RESCAN_COUNT %0d to %0d", round,
             aborted, aborted1, done, done1);
    if (aborted1 == aborted) error($sformatf("abort round %0d: RESCAN_ABORT stayed at %0d", round, aborted));

    // A refill of the new book
    f0 = fills_of(inst, 0);
    delete_best(inst, 0, 45);
    wait_sent();
    expect_refill(inst, 0, f0, done1, $sformatf("refill after the abort, round %0d", round));
  end
endtask

task automatic t_rescan_abort_clear();
  rescan_abort(0);
endtask

task automatic t_rescan_abort_snap();
  rescan_abort(1);
endtask

// The refill with changes during the scan on an engine
task automatic t_rescan_hot();
  hot_mode = 1;
  t_rescan_changes();
  if (model.engine_of(3) < 0) error("instrument 3 is not bound to an engine");
endtask

// Long random run on books deeper than 64 levels, with bursts of deletes at the best levels
task automatic t_rescan_random();
  int n = 8;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] done1;
  bit [31:0] aborted1;
  longint f0;
  hot_mode = 1;
  hot_list = '{1, 5};
  bringup(n);
  rd_on = 1;

  // Instruments 4 to 7 share the channels of 0 to 3, so that a gap of one marks another stale
  for (int i = n / 2; i < n; i++) begin
    dir_t e = model.active[i];
    e.chan = 4'(i - n / 2);
    dir_commit(i, e);
  end
  send_epoch(0, 16'd1);
  wait_sent();
  drain();
  for (int i = 0; i < n; i++) begin
    deep_side(i, 0, 90);
    deep_side(i, 1, 90);
  end
  wait_sent();
  drain();
  rescan_counts(done, aborted);
  f0 = fills_seen;
  // A lap of the scan spans several rounds, so the traffic must leave a short side short for
  // that long. At one message in two cycles a lap took about twenty rounds, in which the random
  // CLEARs and SNAP_BEGINs (one message in 430) reached every instrument several times and the
  // random adds rebuilt the deleted levels, so every scan ended by an abort. At one message in
  // four cycles a lap is a few rounds, CLEAR and SNAP_BEGIN are left to the abort tests, and the
  // deletes come every third round. Seed 1 opens 15 scans, of which 4 reach their fills (76 FILL
  // records) and 11 end by an abort. Seed 2 fills 3 of its 17 (32 FILL records) and seed 3 fills
  // 3 of its 16 (27 FILL records). The random adds still push levels out of full sides (48
  // push-outs in seed 1), and the causes of the aborts were not traced one by one.
  stim.w_add = 400;
  stim.w_modify = 120;
  stim.w_execute = 120;
  stim.w_cancel = 80;
  stim.w_delete = 140;
  stim.live_target = 240;
  stim.span = 110;
  stim.w_clear = 0;
  stim.w_snap = 0;
  stim.w_epoch = 1;
  stim.snap_max = 150;
  stim.p_error = 10;
  stim.p_stale = 2;
  stim.p_gap = 3;
  drv_period = 4;
  drv_idle_pct = 10;
  bp_depth_mode = 2;
  bp_bbo_mode = 2;
  for (int round = 0; round < 30; round++) begin
    start_gen(1500);
    wait_taken(1200);
    if (round % 3 != 0) continue;
    for (int b = 0; b < 2; b++) begin
      int inst = int'($urandom() % n);
      int side = int'($urandom() % 2);
      ob_book_side s = model.book[inst][side];
      if (s.lv.size() >= 40 && s.bcnt != 0) delete_best(inst, side, s.lv.size() - 12 - int'($urandom() % 16));
      else if (s.bcnt == 0) deep_side(inst, side, 90);
    end
  end
  wait_sent();
  drain();
  bp_depth_mode = 0;
  bp_bbo_mode = 0;
  wait_refills();
  rescan_counts(done1, aborted1);
  $display("NOTE random: %0d FILL records, RESCAN_COUNT %0d to %0d, RESCAN_ABORT %0d to %0d",
           fills_seen - f0, done, done1, aborted, aborted1);
  if (fills_seen - f0 < 20) error($sformatf("only %0d FILL records", fills_seen - f0));
  if (done1 - done < 3) error($sformatf("RESCAN_COUNT rose by %0d", done1 - done));
endtask

// OVERFLOW CAM UNDER A COLLIDING ID SEQUENCE
bit cam_poll_on = 0;
longint cam_poll_n = 0;
longint cam_poll_sum = 0;

// Reads OCCUPANCY every 64 cycles while cam_poll_on is set
task automatic cam_poll();
  bit [31:0] v;
  while (cam_poll_on) begin
    csr_read(`OB_A_OCCUPANCY, v);
    cam_poll_n++;
    cam_poll_sum += longint'(v[8:0]);
    wait_cycles(64);
  end
endtask

// Theorem 1 of the reference paper bounds the blocking of a d-dilated block at load h by
// (eh/d)^d e^-h
function automatic real theorem1_bound(real h, real d);
  return ((2.718281828459045 * h / d) ** d) * (2.718281828459045 ** (-h));
endfunction

// The rated 65,536 live orders over 16 instruments, with IDs whose bucket under the key zero
// lies in the lowest quarter of the table, first added and then replaced one by one
task automatic cam_theorem(bit zero_key);
  int insts = 16;
  int live = 65536;
  int per = live / insts;
  int churn = 16384;
  bit [63:0] ids[16][$];
  bit [127:0] key = zero_key ? 128'h0 : {$urandom(), $urandom(), $urandom(), $urandom()};
  bit [31:0] v;
  real bound;
  real expected;
  real mean_hold;
  int occupancy;
  int hwm;
  string name = zero_key ? "zero" : "random";
  wait_init();
  book_reset(key);
  bringup(insts);
  csr_write(`OB_A_CAM_HWM, 0);

  // The colliding sequence, found with the hash of the specification and the key zero
  for (int i = 0; i < insts; i++) begin
    bit [63:0] id = {8'hC0, 8'(i), 48'h0};
    while (ids[i].size() < per + churn / insts) begin
      if (bucket_of(128'h0, 16'(i), id) < BUCKETS / 4) ids[i].push_back(id);
      id++;
    end
  end

  // Load
  drv_period = 2;
  for (int k = 0; k < per; k++)
    for (int i = 0; i < insts; i++)
      send_add(i, k % 2, ids[i][k], rescan_price(i, k % 2, k % 30), 32'(1 + k % 50));
  wait_sent();
  drain();
  $display("NOTE cam: %0d orders live, %0d in the CAM, %0d TABLE_FULL after the load",
           model.orders.num(), model.cam_used, model.rej_count[`OB_R_TABLE_FULL]);

  // Hold at the rated load: each step deletes the oldest order of an instrument and adds the
  // next ID of the sequence
  cam_poll_on = 1;
  fork
    cam_poll();
  join_none
  for (int k = 0; k < churn / insts; k++) begin
    for (int i = 0; i < insts; i++) begin
      send_msg(`OB_T_DELETE, i, 0, ids[i][k], 0, 0);
      send_add(i, k % 2, ids[i][per+k], rescan_price(i, k % 2, k % 30), 32'(1 + k % 50));
    end
    if (k % 64 == 63) wait_sent();
  end
  wait_sent();
  drain();
  cam_poll_on = 0;
  wait_cycles(200);

  // Figures
  csr_read(`OB_A_CAM_HWM, v);
  hwm = int'(v[8:0]);
  csr_read(`OB_A_OCCUPANCY, v);
  occupancy = int'(v[8:0]);
  bound = theorem1_bound(real'(live) / real'(BUCKETS), real'(WAYS));
  expected = bound * real'(live);
  mean_hold = (cam_poll_n > 0) ? real'(cam_poll_sum) / real'(cam_poll_n) : -1.0;
  $display("NOTE cam %s key: load h %0.2f, d %0d, Theorem 1 bound %0.3e, expected CAM occupancy %0.3f",
           name, real'(live) / real'(BUCKETS), WAYS, bound, expected);
  $display("NOTE cam %s key: mean OCCUPANCY %0.3f over %0d polls at the rated load, CAM_HWM %0d, now %0d, model high %0d, TABLE_FULL %0d",
           name, mean_hold, cam_poll_n, hwm, occupancy, model.cam_high,
           model.rej_count[`OB_R_TABLE_FULL]);
  if (cam_poll_n < 100) error($sformatf("only %0d OCCUPANCY polls", cam_poll_n));
  if (occupancy != model.cam_used)
    error($sformatf("OCCUPANCY shows %0d CAM entries at rest, expected %0d", occupancy, model.cam_used));
  if (hwm != model.cam_high) error($sformatf("CAM_HWM %0d, expected %0d", hwm, model.cam_high));
  if (zero_key) begin
    if (model.rej_count[`OB_R_TABLE_FULL] == 0) error("the key zero gave no TABLE_FULL");
    if (hwm != CAM) error($sformatf("CAM_HWM %0d with the key zero, expected %0d", hwm, CAM));
    if (mean_hold <= expected)
      error($sformatf("mean CAM occupancy %0.3f is within the bound %0.3f with the key zero", mean_hold, expected));
  end else begin
    if (mean_hold > expected)
      error($sformatf("mean CAM occupancy %0.3f above the bound %0.3f", mean_hold, expected));
    if (model.rej_count[`OB_R_TABLE_FULL] != 0)
      error($sformatf("%0d TABLE_FULL with a random key", model.rej_count[`OB_R_TABLE_FULL]));
  end
endtask

task automatic t_cam_theorem();
  cam_theorem(0);
endtask

task automatic t_cam_theorem_zero();
  cam_theorem(1);
endtask

// REFILL ABORTS, QUEUE, MIGRATION AND CAM ENTRIES
// Counts FILL records of a side and RESCAN registers at the start of a step
typedef struct {
  bit [31:0] done;
  bit [31:0] aborted;
  int        fills;
} rescan_mark_t;

task automatic rescan_mark(int inst, int side, output rescan_mark_t m);
  rescan_counts(m.done, m.aborted);
  m.fills = fills_of(inst, side);
endtask

// Waits for the refills, then requires RESCAN_COUNT and RESCAN_ABORT to have risen by exactly
// the numbers given and the side to have had no FILL record since the mark
task automatic expect_aborted(int inst, int side, rescan_mark_t m, int done_rise, int abort_rise,
                              string what);
  bit [31:0] done;
  bit [31:0] aborted;
  wait_refills();
  rescan_counts(done, aborted);
  $display("NOTE %s: RESCAN_COUNT %0d to %0d, RESCAN_ABORT %0d to %0d, %0d FILL records",
           what, m.done, done, m.aborted, aborted, fills_of(inst, side) - m.fills);
  if (aborted - m.aborted != 32'(abort_rise))
    error($sformatf("%s: RESCAN_ABORT rose by %0d, expected %0d", what, aborted - m.aborted,
                    abort_rise));
  if (done - m.done != 32'(done_rise))
    error($sformatf("%s: RESCAN_COUNT rose by %0d, expected %0d", what, done - m.done, done_rise));
  if (fills_of(inst, side) != m.fills)
    error($sformatf("%s: %0d FILL records on inst %0d side %0d after the abort", what,
                    fills_of(inst, side) - m.fills, inst, side));
endtask

// Inserts during the scan bring the side back to 64 kept levels, and one more pushes a level
// out, so the refill is dropped. On a second instrument the scan loses every beyond order.
task automatic t_rescan_abort_full();
  int inst = 3;
  int other = 4;
  rescan_mark_t m;
  bit [31:0] freed[$];
  bit [63:0] far[$];
  ob_book_side s;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 130);
  deep_side(other, 1, 70);
  wait_sent();
  drain();

  // Kept levels back to 64 while the scan is open, then a push-out
  rescan_mark(inst, 0, m);
  for (int k = 0; k < 40; k++) freed.push_back(level_price(inst, 0, k));
  delete_best(inst, 0, 40);
  wait_sent();
  expect_scan_pending("deletes before the inserts");
  foreach (freed[k]) send_add(inst, 0, 64'(rescan_id++), freed[k], 32'(5 + k));
  send_add(inst, 0, 64'(rescan_id++), rescan_price(inst, 0, -1), 9);
  wait_sent();
  s = model.book[inst][0];
  if (s.lv.size() != LEVELS || s.bcnt == 0 || s.bound != s.lv[LEVELS-1].price)
    error($sformatf("bid of inst %0d keeps %0d levels and %0d beyond orders after the push-out",
                    inst, s.lv.size(), s.bcnt));
  expect_aborted(inst, 0, m, 0, 1, "side back to 64 levels during the scan");

  // The same side refills from the pushed-out level on
  rescan_mark(inst, 0, m);
  delete_best(inst, 0, 45);
  wait_sent();
  expect_refill(inst, 0, m.fills, m.done, "refill after the push-out");

  // Every beyond order of the other side is deleted while its scan is open
  rescan_mark(other, 1, m);
  delete_best(other, 1, 40);
  wait_sent();
  expect_scan_pending("deletes before the beyond orders go");
  beyond_orders(other, 1, far);
  if (far.size() == 0) error("the ask side of the other instrument has no beyond order");
  foreach (far[k]) send_msg(`OB_T_DELETE, other, 0, far[k], 0, 0);
  wait_sent();
  if (model.book[other][1].bcnt != 0) error("beyond orders left after the deletes");
  expect_aborted(other, 1, m, 0, 1, "last beyond order deleted during the scan");
endtask

// A book reset while one scan is open and another waits drops both, and the block refills
// again afterwards
task automatic t_rescan_abort_reset();
  int insts[2] = '{3, 6};
  bit [31:0] v;
  bit [31:0] done;
  bit [31:0] aborted;
  longint f0;
  int f3;
  use_hot('{3});
  bringup(16);
  rd_on = 1;
  foreach (insts[k]) deep_side(insts[k], k % 2, 120);
  wait_sent();
  drain();
  foreach (insts[k]) delete_best(insts[k], k % 2, 40);
  wait_sent();
  wait_cycles(200);
  csr_read(`OB_A_RESCAN_STATUS, v);
  $display("NOTE reset: RESCAN_STATUS 0x%08x before the book reset", v);
  if (v[0] != 1 || v[27:16] == 0)
    error($sformatf("RESCAN_STATUS 0x%08x before the book reset, expected a scan open and one waiting", v));

  // Nothing of the old requests survives the reset
  book_reset({$urandom(), $urandom(), $urandom(), $urandom()});
  bringup(16);
  csr_read(`OB_A_RESCAN_STATUS, v);
  if (v != 0) error($sformatf("RESCAN_STATUS 0x%08x after the book reset", v));
  f0 = fills_seen;
  wait_cycles(int'(RESCAN_QUIET / 64));
  if (fills_seen != f0) error($sformatf("%0d FILL records after the book reset", fills_seen - f0));
  csr_read(`OB_A_RESCAN_STATUS, v);
  if (v != 0) error($sformatf("RESCAN_STATUS 0x%08x on an idle book after the book reset", v));

  // A new deep book refills as usual
  rescan_counts(done, aborted);
  foreach (insts[k]) deep_side(insts[k], k % 2, 110);
  wait_sent();
  drain();
  f0 = fills_of(insts[1], 1);
  f3 = fills_of(insts[0], 0);
  foreach (insts[k]) delete_best(insts[k], k % 2, 40);
  wait_sent();
  expect_refill(insts[1], 1, int'(f0), done, "refill after the book reset");
  if (fills_of(insts[0], 0) == f3) error("no FILL record on the bid of the first instrument");
endtask

// A scan that is open while its instrument moves to an engine goes on, and its fills take the
// new path. Then the same from the engine back to the cold path.
task automatic t_rescan_migrate();
  int inst = 5;
  int side = 1;
  int moved;
  rescan_mark_t m;
  bit [31:0] done;
  bit [31:0] aborted;
  bringup(16);
  migr_start();
  rd_on = 1;
  deep_side(inst, side, 130);
  deep_side(inst, 1 - side, 40);
  wait_sent();
  drain();
  for (int round = 0; round < 2; round++) begin
    bit hot = (round == 0);
    rescan_mark(inst, side, m);
    delete_best(inst, side, 40);
    wait_sent();
    expect_scan_pending($sformatf("deletes before migration %0d", round));
    migr_request(inst, hot);
    migr_marker();
    send_add(inst, 1 - side, 64'(rescan_id++), rescan_price(inst, 1 - side, 5), 4);
    migr_settle(1, 1, $sformatf("migration %0d during the scan", round), moved);
    if ((model.engine_of(inst) >= 0) != hot)
      error($sformatf("inst %0d is %0sbound after migration %0d", inst, hot ? "not " : "", round));
    expect_refill(inst, side, m.fills, m.done, $sformatf("refill across migration %0d", round));
    rescan_counts(done, aborted);
    if (aborted != m.aborted)
      error($sformatf("migration %0d: RESCAN_ABORT rose by %0d", round, aborted - m.aborted));
    if (model.book[inst][side].lv.size() != LEVELS)
      error($sformatf("migration %0d: side keeps %0d levels after its refill", round,
                      model.book[inst][side].lv.size()));
    deep_side(inst, side, 60, 1, 200);
  end
endtask

// The level at P empties while the scan is open, and new prices come in at P, one tick better
// and one tick worse, with the levels two ticks apart
task automatic t_rescan_empty_p();
  int inst = 2;
  rescan_mark_t m;
  bit [31:0] p;
  bit [31:0] tick;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  tick = model.active[inst].tick;
  for (int side = 0; side < 2; side++) deep_side(inst, side, 130, 2);
  wait_sent();
  drain();
  for (int side = 0; side < 2; side++) begin
    bit ask = side[0];
    rescan_mark(inst, side, m);
    p = model.book[inst][side].bound;
    if (p != level_price(inst, side, LEVELS - 1)) error("P is not the worst kept level");
    delete_best(inst, side, 40);
    wait_sent();
    expect_scan_pending("deletes before the level at P empties");
    delete_level(inst, side, p);
    wait_sent();
    send_add(inst, ask, 64'(rescan_id++), p, 21);
    send_add(inst, ask, 64'(rescan_id++), ask ? p - tick : p + tick, 22);
    send_add(inst, ask, 64'(rescan_id++), ask ? p + tick : p - tick, 23);
    send_add(inst, ask, 64'(rescan_id++), ask ? p + 2 * tick : p - 2 * tick, 24);
    wait_sent();
    if (model.book[inst][side].find(p) < 0 || model.book[inst][side].find(ask ? p - tick : p + tick) < 0)
      error("the new levels at and better than P are not kept");
    expect_refill(inst, side, m.fills, m.done, $sformatf("refill after P emptied, side %0d", side));
    if (model.book[inst][side].lv.size() != LEVELS)
      error($sformatf("side %0d keeps %0d levels after its refill", side,
                      model.book[inst][side].lv.size()));
  end
endtask

// Nine sides ask in a row, on engines and on the cold path. They are served one at a time in
// the order they asked, and the last one, back above 32 kept levels before its turn, ends at its
// probe.
task automatic t_rescan_queue();
  int insts[5] = '{2, 3, 4, 5, 6};
  int order[$];
  int seen[$];
  int base[10];
  int last = 8;
  bit [31:0] v;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] done1;
  bit [31:0] aborted1;
  bit [31:0] freed[$];
  longint start;
  longint changed;
  hot_mode = 1;
  hot_list = '{3, 5};
  bringup(16);
  rd_on = 1;
  for (int k = 0; k < 9; k++) deep_side(insts[k/2], k % 2, 100);
  wait_sent();
  drain();
  rescan_counts(done, aborted);
  for (int k = 0; k < 9; k++) base[k] = fills_of(insts[k/2], k % 2);
  for (int k = 0; k < 9; k++) begin
    if (k == last) for (int j = 0; j < 12; j++) freed.push_back(level_price(insts[k/2], k % 2, j));
    delete_best(insts[k/2], k % 2, 40);
  end
  foreach (freed[j]) send_add(insts[last/2], last % 2, 64'(rescan_id++), freed[j], 3);
  wait_sent();
  wait_cycles(20);
  csr_read(`OB_A_RESCAN_STATUS, v);
  rescan_counts(done1, aborted1);
  $display("NOTE queue: RESCAN_STATUS 0x%08x after nine requests, RESCAN_COUNT rose by %0d",
           v, done1 - done);
  if (done1 != done) error("a refill ended before the last request was made");
  if (v[0] != 1 || v[27:16] < 8 || v[27:16] > 9)
    error($sformatf("RESCAN_STATUS 0x%08x after nine requests, expected a scan open and 8 or 9 waiting", v));

  // FILL records side by side in the order of the requests
  start = cyc;
  changed = cyc;
  while (cyc - start < 10 * RESCAN_QUIET && (seen.size() < 8 || cyc - changed < 5000)) begin
    @(posedge clk);
    for (int k = 0; k < 9; k++) begin
      int now = fills_of(insts[k/2], k % 2);
      if (now != base[k]) begin
        if (order.size() == 0 || order[order.size()-1] != k) order.push_back(k);
        if (!listed(seen, k)) seen.push_back(k);
        base[k] = now;
        changed = cyc;
      end
    end
  end
  wait_refills();
  foreach (order[n]) $display("NOTE queue: FILL records of request %0d (inst %0d side %0d)",
                              order[n], insts[order[n]/2], order[n] % 2);
  if (order.size() != 8) error($sformatf("FILL records came in %0d runs for 8 requests", order.size()));
  foreach (order[n]) if (order[n] != n) error($sformatf("run %0d of FILL records is request %0d", n, order[n]));
  rescan_counts(done1, aborted1);
  if (done1 - done != 8) error($sformatf("RESCAN_COUNT rose by %0d, expected 8", done1 - done));
  if (aborted1 - aborted != 1) error($sformatf("RESCAN_ABORT rose by %0d, expected 1", aborted1 - aborted));
endtask

// Beyond orders in the overflow CAM, behind four buckets filled by another instrument, changed
// from the trigger on, so that some changes meet CAM rows before and some after the CAM scan
task automatic t_rescan_cam();
  int inst = 3;
  int filler = 9;
  int buckets[4];
  int need[4];
  bit [63:0] cam_ids[$];
  bit [63:0] id = 64'hCA00_0000;
  rescan_mark_t m;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 64);
  wait_sent();
  drain();
  foreach (buckets[b]) begin
    buckets[b] = int'($urandom() % BUCKETS);
    need[b] = WAYS;
  end

  // Fill the buckets, then put 8 beyond orders of inst behind each
  for (int done_n = 0; done_n < 4 * WAYS; ) begin
    int b = bucket_of(model.hash_key, 16'(filler), id);
    foreach (buckets[j]) if (b == buckets[j] && need[j] > 0) begin
      send_add(filler, 1, id, rescan_price(filler, 1, done_n % 8), 5);
      need[j]--;
      done_n++;
      break;
    end
    id++;
  end
  foreach (need[j]) need[j] = 8;
  for (int done_n = 0; done_n < 32; ) begin
    int b = bucket_of(model.hash_key, 16'(inst), id);
    foreach (buckets[j]) if (b == buckets[j] && need[j] > 0) begin
      cam_ids.push_back(id);
      send_add(inst, 0, id, rescan_price(inst, 0, 64 + 2 * (done_n % 12)), 32'(3 + done_n));
      need[j]--;
      done_n++;
      break;
    end
    id++;
  end
  deep_side(inst, 0, 30, 2, 40);
  wait_sent();
  drain();
  foreach (cam_ids[k])
    if (!model.orders[model.okey(16'(inst), cam_ids[k])].in_cam)
      error($sformatf("order 0x%016x is not in the CAM", cam_ids[k]));

  // Changes to the CAM orders right behind the trigger
  rescan_mark(inst, 0, m);
  delete_best(inst, 0, 40);
  foreach (cam_ids[k]) begin
    order_t o = model.orders[model.okey(16'(inst), cam_ids[k])];
    case (k % 6)
      0: send_msg(`OB_T_EXECUTE, inst, 0, cam_ids[k], 0, 1);
      1: send_msg(`OB_T_DELETE, inst, 0, cam_ids[k], 0, 0);
      2: send_msg(`OB_T_MODIFY, inst, 0, cam_ids[k], o.price, o.qty + 7);
      3: send_msg(`OB_T_MODIFY, inst, 0, cam_ids[k], rescan_price(inst, 0, 65 + 2 * (k % 10)), 8);
      4: send_msg(`OB_T_MODIFY, inst, 0, cam_ids[k], rescan_price(inst, 0, 50), 9);
      default: send_msg(`OB_T_CANCEL, inst, 0, cam_ids[k], 0, o.qty);
    endcase
  end
  wait_sent();
  expect_refill(inst, 0, m.fills, m.done, "refill with CAM orders changed at the scan start");
endtask

// The side loses its last beyond order (variant 0, CANCELs) or comes back to 64 kept levels
// (variant 1, ADDs) at offsets swept from before the first FILL record to after the last one.
// On a cleared bid side 64 levels lie one tick apart from base up and 30 beyond levels below
// it. A scan with any FILL record has reached its fills and counts in RESCAN_COUNT, and one
// without counts in RESCAN_ABORT.
task automatic abort_sweep(int inst, int variant, int trials, output int hits);
  longint tick = longint'(model.active[inst].tick);
  bit [31:0] base = stim.mid_price(inst) - 32'(100 * tick);
  int event_type = variant ? `OB_T_ADD : `OB_T_CANCEL;
  longint first = -1;
  longint span = 0;
  longint t0;
  hits = 0;
  for (int trial = 0; trial <= trials; trial++) begin
    bit [31:0] done;
    bit [31:0] aborted;
    bit [31:0] done1;
    bit [31:0] aborted1;
    int lead = 0;
    int total = 0;
    int at = -1;
    longint offset;
    send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
    for (int k = 63; k >= 0; k--) send_add(inst, 0, 64'(rescan_id++), 32'(base + tick * k), 10);
    for (int k = 1; k <= 30; k++) send_add(inst, 0, 64'(rescan_id++), 32'(base - tick * k), 10);
    wait_sent();
    drain();
    rescan_counts(done, aborted);
    watch_inst = inst;
    watch_log.delete();
    watch_fill_cyc = -1;
    watch_fill_last = -1;
    for (int k = 63; k >= 24; k--) delete_level(inst, 0, 32'(base + tick * k));
    wait_sent();
    t0 = last_hs;
    if (trial == 0) begin
      wait_refills();
      drain();
      watch_inst = -1;
      if (watch_fill_cyc < 0) begin
        error($sformatf("abort sweep %0d: the refill produced no FILL record", variant));
        return;
      end
      first = watch_fill_cyc - t0;
      span = watch_fill_last - watch_fill_cyc;
      $display("NOTE abort sweep %0d: FILL records from %0d to %0d cycles after the trigger",
               variant, first, first + span);
      continue;
    end
    offset = first - 20 + ((span + 20) * (trial - 1)) / ((trials > 1) ? trials - 1 : 1);
    while (cyc < t0 + offset) @(posedge clk);
    if (variant == 0) begin
      bit [63:0] far[$];
      foreach (model.pool[inst][n]) begin
        order_t o = model.orders[model.okey(16'(inst), model.pool[inst][n])];
        if (o.side == 0 && o.price < base) far.push_back(model.pool[inst][n]);
      end
      foreach (far[k]) begin
        order_t o = model.orders[model.okey(16'(inst), far[k])];
        send_msg(`OB_T_CANCEL, inst, 0, far[k], 0, o.qty);
      end
    end else begin
      for (int k = 24; k < 64; k++) send_add(inst, 0, 64'(rescan_id++), 32'(base + tick * k), 10);
    end
    wait_sent();
    wait_refills();
    drain();
    watch_inst = -1;
    foreach (watch_log[k]) begin
      if (watch_log[k] == event_type && at < 0) at = k;
      if (watch_log[k] >= 16) begin
        total++;
        if (at < 0) lead++;
      end
    end
    rescan_counts(done1, aborted1);
    $display("NOTE abort sweep %0d trial %0d offset %0d: %0d FILL records, %0d before the first change, RESCAN_COUNT +%0d, RESCAN_ABORT +%0d",
             variant, trial, offset, total, lead, done1 - done, aborted1 - aborted);
    if (at < 0) error($sformatf("abort sweep %0d trial %0d: no record of the change", variant, trial));
    if (total > 0 && (done1 - done != 1 || aborted1 != aborted))
      error($sformatf("abort sweep %0d trial %0d: a scan with %0d FILL records moved RESCAN_COUNT by %0d and RESCAN_ABORT by %0d",
                      variant, trial, total, done1 - done, aborted1 - aborted));
    if (total == 0 && (aborted1 - aborted != 1 || done1 != done))
      error($sformatf("abort sweep %0d trial %0d: a scan without FILL records moved RESCAN_COUNT by %0d and RESCAN_ABORT by %0d",
                      variant, trial, done1 - done, aborted1 - aborted));
    if (lead > 0) hits++;
  end
endtask

// +TRIALS sets the trials of each sweep. The first trial lands before the first FILL record and
// the last after it, so three already give both outcomes.
task automatic t_rescan_abort_fills();
  int inst = 7;
  int hits;
  int trials = 12;
  void'($value$plusargs("TRIALS=%d", trials));
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  for (int variant = 0; variant < 2; variant++) begin
    abort_sweep(inst, variant, trials, hits);
    $display("NOTE abort sweep %0d: %0d trials with the change after the first FILL record", variant, hits);
    if (hits == 0) error($sformatf("abort sweep %0d: the change never came after a FILL record", variant));
  end
endtask

// Messages of the instrument that act on no side, sent while its bid refill is open: DELETEs and
// EXECUTEs of unknown IDs, EPOCH markers that carry the instrument and SNAP_ENDs without a
// snapshot. Their reports have zero side fields, which read as a side without beyond orders
// would end the scan. The refill must run to its fills as one scan, with no abort.
task automatic t_rescan_inert();
  int inst = 4;
  int chan;
  bit [15:0] number = 16'd200;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] v;
  rescan_mark_t m;
  int sent = 0;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  chan = stim.chan_of(inst);
  deep_side(inst, 0, 100);
  wait_sent();
  drain();

  rescan_mark(inst, 0, m);
  delete_best(inst, 0, 45);
  wait_sent();
  expect_scan_pending("deletes below 32 kept levels");

  // Rounds spread over the walk while the scan stays open
  for (int round = 0; round < 8; round++) begin
    csr_read(`OB_A_RESCAN_STATUS, v);
    if (!v[0]) break;
    send_msg(`OB_T_DELETE, inst, 0, 64'(rescan_id++), 0, 0);
    send_msg(`OB_T_EXECUTE, inst, 0, 64'(rescan_id++), 0, 1);
    stim.inject(mk_beat(`OB_T_EPOCH, 4'(chan), stim.take_seq(chan), 16'(inst), 0, 0, 0, 0, number++), 1);
    send_msg(`OB_T_SNAP_END, inst, 0, 0, 0, 0);
    wait_sent();
    sent += 4;
    wait_cycles(400);
  end
  if (sent == 0) error("the scan closed before the first inert message");

  wait_refills();
  drain();
  rescan_counts(done, aborted);
  $display("NOTE inert: %0d inert messages during the scan, %0d FILL records, RESCAN_COUNT %0d to %0d, RESCAN_ABORT %0d to %0d",
           sent, fills_of(inst, 0) - m.fills, m.done, done, m.aborted, aborted);
  if (aborted != m.aborted) error($sformatf("RESCAN_ABORT rose by %0d", aborted - m.aborted));
  if (done - m.done != 1) error($sformatf("RESCAN_COUNT rose by %0d, expected 1", done - m.done));
  if (fills_of(inst, 0) - m.fills != 36)
    error($sformatf("%0d FILL records, expected 36 (every beyond level)", fills_of(inst, 0) - m.fills));
  if (model.book[inst][0].lv.size() != 55 || model.book[inst][0].bcnt != 0)
    error($sformatf("bid keeps %0d levels and %0d beyond orders, expected 55 and none",
                    model.book[inst][0].lv.size(), model.book[inst][0].bcnt));
endtask

// REFILL RACE ON THE WORST ENTRY
// The 64 best beyond prices of the side lie in the CAM, which the scan reads first, so the
// refill array holds exactly them from the start of the bucket scan whatever the bucket order.
// rwm_array follows it: a MODIFY from its worst price to a better price not in it drops the
// worst, and a MODIFY between its prices changes only their totals.
bit [31:0] rwm_array[$];  // collected prices, best first

// Live orders of a side at a price
function automatic void orders_at(int inst, int side, bit [31:0] price, ref bit [63:0] ids[$]);
  ids.delete();
  foreach (model.pool[inst][n]) begin
    order_t o = model.orders[model.okey(16'(inst), model.pool[inst][n])];
    if (o.side == side && o.price == price) ids.push_back(model.pool[inst][n]);
  end
endfunction

function automatic void rwm_insert(bit [31:0] price);
  int at = 0;
  while (at < rwm_array.size() && rwm_array[at] > price) at++;
  rwm_array.insert(at, price);
endfunction

// Fresh IDs of inst whose buckets are among the given ones
function automatic bit [63:0] id_in_list(int inst, int buckets[$]);
  forever begin
    bit [63:0] id = 64'(rescan_id++);
    if (listed(buckets, bucket_of(model.hash_key, 16'(inst), id))) return id;
  end
endfunction

// A bid side with 10 kept levels and 196 beyond prices, 2 ticks apart from 104 ticks below the
// middle. The best 64 (two orders each) sit in the CAM behind four buckets full of another
// instrument's orders, and the other 132 in the buckets. During the scan an order moves every 10
// to 80 cycles: from the array's worst price to a better empty price 65 to 125 ticks below the
// middle, between two collected prices, or between beyond prices worse than the array. The
// first kind is the case in which the full array drops the entry the same update subtracted
// from. Every FILL record is checked against the model's live totals. +TRIALS sets the rounds.
task automatic t_refill_worst_modify();
  int inst = 3;
  int filler = 9;
  int rounds = 2;
  int buckets[$];
  longint tick;
  longint mid;
  void'($value$plusargs("TRIALS=%d", rounds));
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  tick = longint'(model.active[inst].tick);
  mid = longint'(stim.mid_price(inst));
  while (buckets.size() < 4) begin
    int b = int'($urandom() % BUCKETS);
    if (!listed(buckets, b)) buckets.push_back(b);
  end
  begin
    int need[int];
    foreach (buckets[k]) need[buckets[k]] = WAYS;
    for (int placed = 0; placed < 4 * WAYS; ) begin
      bit [63:0] id = id_in_list(filler, buckets);
      int b = bucket_of(model.hash_key, 16'(filler), id);
      if (need[b] == 0) continue;
      need[b]--;
      placed++;
      send_add(filler, 1, id, rescan_price(filler, 1, placed % 8), 5);
    end
  end

  for (int round = 0; round < rounds; round++) begin
    bit [63:0] cam_ids[$];
    bit [63:0] ids[$];
    bit [31:0] empty[$];
    bit [31:0] done0;
    bit [31:0] aborted0;
    int f0;
    int moves[3] = '{0, 0, 0};
    int worst_moves = 0;
    longint t0;
    ob_book_side s;

    // Side shape: kept levels, CAM prices, bucket prices
    send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
    for (int k = 0; k < 64; k++)
      send_add(inst, 0, 64'(rescan_id++), 32'(mid - tick * k), 32'(1 + $urandom() % 20));
    rwm_array.delete();
    for (int j = 0; j < 196; j++) begin
      bit [31:0] p = 32'(mid - tick * (104 + 2 * j));
      if (j < 64) begin
        for (int n = 0; n < 2; n++) begin
          bit [63:0] id = id_in_list(inst, buckets);
          cam_ids.push_back(id);
          send_add(inst, 0, id, p, 32'(1 + $urandom() % 15));
        end
        rwm_array.push_back(p);
      end else begin
        for (int n = 0; n <= j % 2; n++) send_add(inst, 0, 64'(rescan_id++), p, 32'(1 + $urandom() % 30));
      end
    end
    for (int k = 65; k <= 103; k++) empty.push_back(32'(mid - tick * k));
    for (int m = 0; m < 10; m++) empty.push_back(32'(mid - tick * (105 + 2 * m)));
    wait_sent();
    drain();
    foreach (cam_ids[k])
      if (!model.orders[model.okey(16'(inst), cam_ids[k])].in_cam)
        error($sformatf("round %0d: order 0x%016x is not in the CAM", round, cam_ids[k]));
    s = model.book[inst][0];
    if (s.lv.size() != LEVELS || s.bcnt != 128 + 132 + 66)
      error($sformatf("round %0d: model keeps %0d levels with %0d beyond orders before the trigger",
                      round, s.lv.size(), s.bcnt));

    // Trigger, then the moves until the first FILL record
    rescan_counts(done0, aborted0);
    f0 = fills_of(inst, 0);
    watch_inst = inst;
    watch_log.delete();
    watch_fill_cyc = -1;
    watch_fill_last = -1;
    delete_best(inst, 0, 54);
    wait_sent();
    t0 = cyc;
    while (watch_fill_cyc < 0 && cyc - t0 < 4 * RESCAN_QUIET) begin
      int kind = int'($urandom() % 4);
      wait_cycles(10 + int'($urandom() % 71));
      if (watch_fill_cyc >= 0) break;
      if (kind < 2 && empty.size() > 0) begin
        bit [31:0] worst = rwm_array[rwm_array.size()-1];
        bit [31:0] to = empty.pop_front();
        orders_at(inst, 0, worst, ids);
        if (ids.size() == 0) begin
          error($sformatf("round %0d: no order at the worst collected price %0d", round, worst));
          break;
        end
        send_msg(`OB_T_MODIFY, inst, 0, ids[$urandom()%ids.size()], to, 32'(1 + $urandom() % 15));
        void'(rwm_array.pop_back());
        rwm_insert(to);
        if (ids.size() > 1) worst_moves++;
        moves[0]++;
      end else if (kind < 3) begin
        int from = int'($urandom() % rwm_array.size());
        int into = int'($urandom() % rwm_array.size());
        orders_at(inst, 0, rwm_array[from], ids);
        if (ids.size() < 2) continue;
        send_msg(`OB_T_MODIFY, inst, 0, ids[$urandom()%ids.size()], rwm_array[into],
                 32'(1 + $urandom() % 15));
        moves[1]++;
      end else begin
        int j = 64 + int'($urandom() % 132);
        int k = 64 + int'($urandom() % 132);
        orders_at(inst, 0, 32'(mid - tick * (104 + 2 * j)), ids);
        if (ids.size() == 0) continue;
        send_msg(`OB_T_MODIFY, inst, 0, ids[$urandom()%ids.size()],
                 32'(mid - tick * (104 + 2 * k + ($urandom() % 2))), 32'(1 + $urandom() % 30));
        moves[2]++;
      end
      wait_sent();
    end
    wait_refills();
    drain();
    watch_inst = -1;
    s = model.book[inst][0];
    $display("NOTE refill_worst_modify round %0d: first FILL record %0d cycles after the trigger, %0d FILL records, moves from the worst price %0d (%0d leaving an order there), between collected prices %0d, beyond the array %0d",
             round, watch_fill_cyc - t0, fills_of(inst, 0) - f0, moves[0], worst_moves, moves[1],
             moves[2]);
    expect_refill(inst, 0, f0, done0, $sformatf("refill_worst_modify round %0d", round));
    if (worst_moves < 8)
      error($sformatf("round %0d: only %0d moves from the worst collected price before the fills",
                      round, worst_moves));
    if (s.lv.size() != LEVELS)
      error($sformatf("round %0d: bid keeps %0d levels after its refill", round, s.lv.size()));
  end
endtask
