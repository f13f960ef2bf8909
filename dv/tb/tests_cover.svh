// BACKDOOR WRITES
// BEYOND_OVER and DUP_KEY cannot be raised from s_msg, so these tasks write the design state
// that would raise them through hierarchical references into the RAM models and the CAM
// registers, and tell the model. The instrument must be quiet, so that no row or bucket of it
// is held in a pipeline.
function automatic bit [`OB_SIDE_W-1:0] backdoor_side_read(int inst, int side);
  int addr = inst / 2;
  case (2 * (inst % 2) + side)
    0: return dut.u_cold.u_rows.g_bank[0].u_bid_state.mem[addr];
    1: return dut.u_cold.u_rows.g_bank[0].u_ask_state.mem[addr];
    2: return dut.u_cold.u_rows.g_bank[1].u_bid_state.mem[addr];
    default: return dut.u_cold.u_rows.g_bank[1].u_ask_state.mem[addr];
  endcase
endfunction

function automatic void backdoor_side_write(int inst, int side, bit [`OB_SIDE_W-1:0] state);
  int addr = inst / 2;
  case (2 * (inst % 2) + side)
    0: dut.u_cold.u_rows.g_bank[0].u_bid_state.mem[addr] = state;
    1: dut.u_cold.u_rows.g_bank[0].u_ask_state.mem[addr] = state;
    2: dut.u_cold.u_rows.g_bank[1].u_bid_state.mem[addr] = state;
    default: dut.u_cold.u_rows.g_bank[1].u_ask_state.mem[addr] = state;
  endcase
  dut.u_copy_chk.backdoor_state(inst, side, state);
endfunction

// Sets the beyond counters of a cold side, after checking them against the model
task automatic backdoor_beyond(int inst, int side, longint bcnt, longint bqty);
  bit [`OB_SIDE_W-1:0] state;
  ob_book_side s = model.book[inst][side];
  if (model.engine_of(inst) >= 0) error($sformatf("backdoor: inst %0d is on an engine", inst));
  wait_cycles(20);
  state = backdoor_side_read(inst, side);
  if (longint'(state[`OB_SIDE_BCNT]) != longint'(s.bcnt) ||
      longint'(state[`OB_SIDE_BQTY]) != longint'(s.bqty))
    error($sformatf("backdoor: side state of inst %0d side %0d holds %0d orders and %0d beyond, model %0d and %0d",
                    inst, side, state[`OB_SIDE_BCNT], state[`OB_SIDE_BQTY], s.bcnt, s.bqty));
  state[`OB_SIDE_BCNT] = `OB_BCNT_W'(bcnt);
  state[`OB_SIDE_BQTY] = `OB_BQTY_W'(bqty);
  backdoor_side_write(inst, side, state);
  s.bcnt = `OB_BCNT_W'(bcnt);
  s.bqty = `OB_BQTY_W'(bqty);
  model.cbook[inst][side].bcnt = s.bcnt;
  model.cbook[inst][side].bqty = s.bqty;
  $display("NOTE backdoor: inst %0d side %0d beyond counters set to %0d orders, quantity %0d", inst,
           side, bcnt, bqty);
endtask

// Copies the way slot of a live key into CAM entry 0 with another side, price and quantity
task automatic backdoor_cam_copy(int inst, bit [63:0] id, bit side, bit [31:0] price,
                                 bit [31:0] qty);
  int b = bucket_of(model.hash_key, 16'(inst), id);
  int row = b / 2;
  bit [`OB_WAYS*`OB_SLOT_W-1:0] image;
  bit [`OB_SLOT_W-1:0] slot;
  bit found = 0;
  wait_cycles(20);
  if (b % 2 == 0) image = dut.u_otab.g_bank[0].u_ram.mem[row];
  else image = dut.u_otab.g_bank[1].u_ram.mem[row];
  for (int w = 0; w < `OB_WAYS; w++) begin
    bit [`OB_SLOT_W-1:0] way_slot = image[w*`OB_SLOT_W+:`OB_SLOT_W];
    if (way_slot[`OB_SLOT_VALID] && way_slot[`OB_SLOT_ID] == id &&
        int'(way_slot[`OB_SLOT_INST]) == inst) begin
      slot  = way_slot;
      found = 1;
    end
  end
  if (!found) begin
    error($sformatf("backdoor: key %0h of inst %0d is in no way of bucket %0d", id, inst, b));
    return;
  end
  if (dut.u_otab.u_cam.g_bank[0].u_bank.valid_reg[0] !== 1'b0) begin
    error("backdoor: CAM entry 0 is taken");
    return;
  end
  slot[`OB_SLOT_SIDE] = side;
  slot[`OB_SLOT_PRICE] = price;
  slot[`OB_SLOT_QTY] = qty;
  dut.u_otab.u_cam.g_bank[0].u_bank.slot_reg[0] = slot;
  dut.u_otab.u_cam.g_bank[0].u_bank.valid_reg[0] = 1'b1;
  dut.u_otab.u_otab_chk.double_placed = 1'b1;
  model.place_dup(16'(inst), id, side, price, qty);
  $display("NOTE backdoor: key %0h of inst %0d copied from bucket %0d to CAM entry 0", id, inst, b);
endtask

// FAULT CHECKS
// FAULT, IRQ_STATUS, FAULT_COUNT and irq as the model has them, and the stale rule on the
// record and the read port
task automatic expect_fault(int inst, bit [4:0] cause, bit on_record, string what);
  if (!model.fault_valid || model.fault_inst != 16'(inst) || model.fault_cause != cause)
    error($sformatf("model: %s: FAULT valid %0d inst %0d cause %05b, expected inst %0d cause %05b",
                    what, model.fault_valid, model.fault_inst, model.fault_cause, inst, cause));
  irq_status_check(what);
  expect_stale(inst, 1, on_record, what);
endtask

// TESTS
// The beyond order count of a full bid at its limit, then an order beyond it, and the beyond
// quantity of a full ask at its limit, then a push-out into it. The hot run moves both
// instruments to engines after the backdoor write, so the copy carries the counters.
task automatic t_backdoor_beyond_over(bit hot);
  int count_inst = 5;
  int qty_inst = 6;
  int moved;
  bit [31:0] v;
  ob_book_side s;
  bringup(16);
  rd_on = 1;
  model.check_cause = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  if (hot) migr_start();
  deep_side(count_inst, 0, 70);
  deep_side(qty_inst, 1, 70);
  send_add(count_inst, 1, 64'(rescan_id++), rescan_price(count_inst, 1, 5), 4);
  send_add(qty_inst, 0, 64'(rescan_id++), rescan_price(qty_inst, 0, 5), 4);
  drain();
  for (int k = 0; k < 2; k++) begin
    int inst = (k == 0) ? count_inst : qty_inst;
    s = model.book[inst][k];
    if (s.lv.size() != LEVELS || s.bcnt == 0)
      error($sformatf("model: inst %0d side %0d keeps %0d levels with %0d beyond orders", inst,
                      k, s.lv.size(), s.bcnt));
  end
  backdoor_beyond(count_inst, 0, BCNT_MAX, longint'(model.book[count_inst][0].bqty));
  backdoor_beyond(qty_inst, 1, longint'(model.book[qty_inst][1].bcnt), BQTY_MAX);
  if (hot) begin
    migr_request(count_inst, 1);
    migr_request(qty_inst, 1);
    migr_marker();
    migr_settle(2, 2, "moves after the backdoor write", moved);
    if (model.engine_of(count_inst) < 0 || model.engine_of(qty_inst) < 0)
      error("model: instruments not on engines after the moves");
  end

  // One more beyond order pins the count
  send_add(count_inst, 0, 64'(rescan_id++), rescan_price(count_inst, 0, 80), 3);
  drain();
  if (model.book[count_inst][0].bcnt != BCNT_MAX) error("model: beyond count not pinned");
  expect_fault(count_inst, CAUSE_BEYOND_OVER, 1, "beyond count over");
  irq_clear("the beyond count fault");

  // A new best ask pushes level 63 out, whose quantity passes the limit
  send_add(qty_inst, 1, 64'(rescan_id++), rescan_price(qty_inst, 1, -1), 2);
  drain();
  if (model.book[qty_inst][1].bqty != BQTY_MAX) error("model: beyond quantity not pinned");
  expect_fault(qty_inst, CAUSE_BEYOND_OVER, 1, "beyond quantity over by a push-out");
  csr_read(`OB_A_FAULT_COUNT, v);
  if (v != 2) error($sformatf("FAULT_COUNT read %0d, expected 2", v));

  // Recovery by CLEAR, with the status cleared after it
  send_msg(`OB_T_CLEAR, count_inst, 0, 0, 0, 0);
  send_msg(`OB_T_CLEAR, qty_inst, 0, 0, 0, 0);
  send_add(count_inst, 0, 64'(rescan_id++), rescan_price(count_inst, 0, 0), 5);
  send_add(qty_inst, 1, 64'(rescan_id++), rescan_price(qty_inst, 1, 0), 5);
  drain();
  expect_stale(count_inst, 0, 1, "beyond count instrument after its CLEAR");
  expect_stale(qty_inst, 0, 1, "beyond quantity instrument after its CLEAR");
  if (irq !== 1'b1) error("irq fell without the clearing write");
  irq_clear("the beyond quantity fault");
  start_gen(1000);
endtask

// A key live in a way and in the CAM: every lookup of it faults the side of the way copy, also
// when it is rejected, until the way copy goes and the CAM copy is found alone
task automatic t_backdoor_dup_key();
  int inst = 7;
  bit [63:0] id = 64'h0D0B_0001;
  bit [31:0] v;
  bit [31:0] faults;
  longint bbo_before;
  brec_t ans;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  model.check_cause = 1;
  csr_write(`OB_A_IRQ_ENABLE, 1);
  send_add(inst, 0, id, 5000, 10);
  send_add(inst, 0, 64'h0D0B_0002, 5010, 5);
  send_add(inst, 1, 64'h0D0B_0003, 5100, 8);
  drain();
  backdoor_cam_copy(inst, id, 1, 5200, 77);
  wait_cycles(4);
  csr_read(`OB_A_OCCUPANCY, v);
  if (v[8:0] != 1) error($sformatf("OCCUPANCY shows %0d CAM entries after the backdoor write", v[8:0]));

  // A DUP_ORDER reject faults the bid and makes no m_bbo record, so the read port still shows
  // the last record until the next record of the instrument
  bbo_before = bbo_taken;
  send_add(inst, 1, id, 5300, 4);
  drain();
  if (!model.fault_valid || model.fault_cause != CAUSE_DUP_KEY || model.fault_inst != 16'(inst))
    error("model: no DUP_KEY fault for the DUP_ORDER reject");
  irq_status_check("ADD rejected as DUP_ORDER");
  if (bbo_taken != bbo_before) error("m_bbo record after a DUP_ORDER reject");
  probe_read(inst, ans);
  if (ans[`OB_BREC_STALE]) error("read port shows stale before any record after the reject");
  irq_clear("the fault of the DUP_ORDER reject");

  // An accepted EXECUTE of part of the way copy, whose record shows the faulted side
  send_msg(`OB_T_EXECUTE, inst, 0, id, 0, 3);
  drain();
  expect_fault(inst, CAUSE_DUP_KEY, 1, "EXECUTE of a doubled key");
  irq_clear("the fault of the EXECUTE");

  // BAD_QTY above the remaining quantity also looks the key up
  send_msg(`OB_T_CANCEL, inst, 0, id, 0, 100);
  drain();
  expect_fault(inst, CAUSE_DUP_KEY, 0, "CANCEL rejected as BAD_QTY");
  irq_clear("the fault of the BAD_QTY reject");

  // MODIFY and DELETE act on the way copy
  send_msg(`OB_T_MODIFY, inst, 0, id, 4990, 4);
  drain();
  expect_fault(inst, CAUSE_DUP_KEY, 1, "MODIFY of a doubled key");
  irq_clear("the fault of the MODIFY");
  send_msg(`OB_T_DELETE, inst, 0, id, 0, 0);
  drain();
  expect_fault(inst, CAUSE_DUP_KEY, 1, "DELETE of a doubled key");
  irq_clear("the fault of the DELETE");

  // The CAM copy alone is live, so an ADD of the key is a DUP_ORDER reject without a fault
  csr_read(`OB_A_FAULT_COUNT, faults);
  if (faults != 5) error($sformatf("FAULT_COUNT read %0d after five faulting lookups", faults));
  send_add(inst, 0, id, 5020, 6);
  drain();
  irq_status_check("ADD of the key found in the CAM alone");
  csr_read(`OB_A_FAULT_COUNT, v);
  if (v != faults) error($sformatf("FAULT_COUNT rose from %0d to %0d without a doubled key", faults, v));

  // CLEAR takes the CAM copy and the fault marks
  send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
  send_add(inst, 0, id, 5000, 3);
  drain();
  dut.u_otab.u_otab_chk.double_placed = 1'b0;
  csr_read(`OB_A_OCCUPANCY, v);
  if (v[8:0] != 0) error($sformatf("OCCUPANCY shows %0d CAM entries after the CLEAR", v[8:0]));
  expect_stale(inst, 0, 1, "after the CLEAR");
  irq_status_check("after the CLEAR");
  start_gen(1000);
endtask

// A MODIFY of one of two orders at the worst of 64 kept levels to a price between kept levels.
// The insert pushes out the worst level after the sub has taken the order from it, on a bid
// without beyond orders and on an ask with them.
task automatic t_modify_push_sub();
  int inst = 9;
  bit found;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 64, 2);
  deep_side(inst, 1, 70, 2);
  for (int side = 0; side < 2; side++)
    send_add(inst, side[0], 64'(rescan_id++), rescan_price(inst, side, 63, 2), 11);
  drain();
  for (int side = 0; side < 2; side++) begin
    ob_book_side s = model.book[inst][side];
    bit [31:0] worst = s.lv[LEVELS-1].price;
    bit [63:0] id = order_priced(inst, side, worst, found);
    longint bcnt = longint'(s.bcnt);
    int left = int'(s.lv[LEVELS-1].count) - 1;
    if (s.lv.size() != LEVELS || left < 1 || !found) begin
      error($sformatf("model: side %0d keeps %0d levels, %0d orders at the worst", side,
                      s.lv.size(), s.lv[LEVELS-1].count));
      continue;
    end
    send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, side, 21), 5);
    drain();
    if (s.lv.size() != LEVELS || longint'(s.bcnt) != bcnt + left || s.find(worst) >= 0)
      error($sformatf("model: side %0d keeps %0d levels and %0d beyond orders after the move",
                      side, s.lv.size(), s.bcnt));
  end
  start_gen(1000);
endtask

// A MODIFY that takes the only order of a kept level to a beyond price, on a side that keeps 32
// levels with beyond orders, so that the move leaves the side at 31 levels and asks for a refill.
task automatic t_modify_across_32();
  int inst = 11;
  bit found;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  for (int side = 0; side < 2; side++) deep_side(inst, side, LEVELS + 6);
  drain();
  for (int side = 0; side < 2; side++) delete_best(inst, side, LEVELS - PUB);
  drain();
  for (int side = 0; side < 2; side++) begin
    ob_book_side s = model.book[inst][side];
    int single = -1;
    bit [63:0] id;
    for (int k = 0; k < s.lv.size() && single < 0; k++) if (s.lv[k].count == 1) single = k;
    if (s.lv.size() != PUB || s.bcnt == 0 || single < 0) begin
      error($sformatf("model: side %0d keeps %0d levels with %0d beyond orders before the move",
                      side, s.lv.size(), s.bcnt));
      continue;
    end
    id = order_priced(inst, side, s.lv[single].price, found);
    if (!found) begin
      error($sformatf("model: no order at level %0d of side %0d", single, side));
      continue;
    end
    send_msg(`OB_T_MODIFY, inst, 0, id, rescan_price(inst, side, LEVELS + 4), 7);
    drain();
  end
  start_gen(1000);
endtask

// Beyond orders packed into one range of buckets, about two in each, so that walk visits
// with several slots to collect follow each other. Orders of the range change while the scan
// runs: quantity changes at one beyond price, and single orders moved to new beyond prices
// worse and better than their own.
task automatic t_rescan_dense();
  int inst = 10;
  int first = int'($urandom() % (BUCKETS - 1024));
  bit [63:0] dense[$];
  bit [63:0] single[$];
  bit [31:0] done;
  bit [31:0] aborted;
  int f0;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  deep_side(inst, 0, 64);
  for (int n = 0; n < 2048; n++) begin
    bit [63:0] id = id_in_buckets(inst, first, first + 1024);
    dense.push_back(id);
    send_add(inst, 0, id, rescan_price(inst, 0, 64 + n % 8), 32'(1 + n % 40));
  end
  for (int n = 0; n < 8; n++) begin
    bit [63:0] id = id_in_buckets(inst, first, first + 1024);
    single.push_back(id);
    send_add(inst, 0, id, rescan_price(inst, 0, 80 + 4 * n), 6);
  end
  drain();

  rescan_counts(done, aborted);
  f0 = fills_of(inst, 0);
  delete_best(inst, 0, 40);
  wait_sent();
  for (int n = 0; n < 160; n++) begin
    bit [63:0] id;
    order_t o;
    longint step;
    int pick;
    if (n % 4 == 3) begin
      pick = (n / 4) % 8;
      id = single[pick];
      o = model.orders[model.okey(16'(inst), id)];
      step = (pick % 2) ? longint'(model.active[inst].tick) : -longint'(model.active[inst].tick);
      send_msg(`OB_T_MODIFY, inst, 0, id, 32'(longint'(o.price) + step), o.qty);
    end else begin
      pick = int'($urandom_range(2047, 0));
      id = dense[pick];
      o = model.orders[model.okey(16'(inst), id)];
      send_msg(`OB_T_MODIFY, inst, 0, id, o.price, 32'(1 + $urandom() % 40));
    end
    wait_sent();
    wait_cycles(60);
  end
  expect_refill(inst, 0, f0, done, "refill of a dense bucket range");
endtask

// COUNT_CLEAR writes of the reject, accepted and gap groups spaced a few cycles apart under
// dense traffic with rejects and gaps, so that some writes meet an event of a cleared counter in
// their own cycle. A gap is counted when its message leaves the check stage, after the model
// has taken it, so GAP_COUNT has no bound under traffic. Once the block is idle the reject and
// accepted counters are checked against their bounds, and the gap group is cleared again and
// read exactly.
task automatic t_count_clear_race();
  bringup(16);
  rd_on = 1;
  drv_period = 1;
  stim.live_target = 40;
  stim.p_error = 400;
  stim.p_gap = 150;
  start_gen(6000);
  wait_cycles(200);
  for (int n = 0; n < 60 && gen_left > 0; n++) begin
    count_clear(4'b0111);
    wait_cycles(int'($urandom() % 7));
  end
  wait_sent();
  counters_idle();
  count_clear(4'b0100);
  read_counters(1);
  stim.p_error = 0;
  stim.p_gap = 0;
  drv_period = 2;
  start_gen(500);
endtask

// Refills of a side with 200 beyond prices of one order each, so that each scan meets a full
// refill array and drops prices. A price that arrives worse than every entry of a full array
// becomes the cutoff itself, which needs many more beyond prices than the array holds.
task automatic t_rescan_many_prices();
  int inst = 11;
  bit [31:0] done;
  bit [31:0] aborted;
  int f0;
  use_hot('{inst});
  bringup(16);
  rd_on = 1;
  for (int k = 0; k < 264; k++)
    send_add(inst, 1, 64'(rescan_id++), rescan_price(inst, 1, k), 32'(1 + k % 30));
  drain();
  for (int round = 0; round < 3; round++) begin
    rescan_counts(done, aborted);
    f0 = fills_of(inst, 1);
    delete_best(inst, 1, 40);
    wait_sent();
    expect_refill(inst, 1, f0, done, $sformatf("refill from 200 beyond prices, round %0d", round));
  end
endtask

// Dispatch of the tests of this file
task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "backdoor_beyond_over": t_backdoor_beyond_over(0);
    "backdoor_beyond_over_hot": t_backdoor_beyond_over(1);
    "backdoor_dup_key": t_backdoor_dup_key();
    "backdoor_dup_key_hot": begin
      hot_mode = 1;
      t_backdoor_dup_key();
    end
    "modify_push_sub": t_modify_push_sub();
    "modify_push_sub_hot": begin
      hot_mode = 1;
      t_modify_push_sub();
    end
    "modify_across_32": t_modify_across_32();
    "modify_across_32_hot": begin
      hot_mode = 1;
      t_modify_across_32();
    end
    "count_clear_race": t_count_clear_race();
    "rescan_many_prices": t_rescan_many_prices();
    "rescan_dense": t_rescan_dense();
    "rescan_dense_hot": begin
      hot_mode = 1;
      t_rescan_dense();
    end
    default: found = 0;
  endcase
endtask
