// COUNTER BOUNDS
// Records taken from m_depth by kind, from the start of the run. A counter read under traffic
// lies between the records taken a few cycles before its address was taken and the messages
// the model has taken, both counted from the last clear of the counter.
localparam int COUNT_LAG = 4;  // cycles a counter may trail its record, with one of sampling
localparam int TAKEN_RING = 64;

longint taken_rej[16];
longint taken_acc[16];
longint taken_ring_rej[TAKEN_RING][16];
longint taken_ring_acc[TAKEN_RING][16];
longint base_taken_rej[16];  // records taken before the last clear
longint base_model_rej[16];  // messages the model had taken after it
longint base_taken_acc[16];
longint base_model_acc[16];
bit [31:0] floor_gap[CHANNELS];  // last value read, a counter never falls between clears
bit [31:0] floor_fault = 0;
longint counter_reads = 0;

function automatic void count_taken(drec_t r);
  case (r[`OB_DREC_KIND])
    `OB_KIND_REJECT: taken_rej[r[`OB_DREC_REASON]]++;
    `OB_KIND_LEVEL, `OB_KIND_CLEAR, `OB_KIND_INFO: taken_acc[r[`OB_DREC_TYPE]]++;
    default: ;
  endcase
endfunction

always @(posedge clk) begin
  for (int k = 0; k < 16; k++) begin
    taken_ring_rej[cyc%TAKEN_RING][k] = taken_rej[k];
    taken_ring_acc[cyc%TAKEN_RING][k] = taken_acc[k];
  end
end

function automatic bit [11:0] rej_addr(int r);
  return 12'(`OB_A_REJ_BASE + 4 * (r - 1));
endfunction

function automatic bit [11:0] acc_addr(int t);
  return 12'(A_ACC_BASE + 4 * (t - 1));
endfunction

function automatic bit [11:0] gap_addr(int c);
  return 12'(A_GAP_BASE + 4 * c);
endfunction

// Restarts the bounds of the groups cleared by a write that was issued with taken_before
// records behind it
function automatic void restart_bounds(bit [3:0] groups, longint rej_before[16],
                                       longint acc_before[16]);
  for (int k = 0; k < 16; k++) begin
    if (groups[0]) begin
      base_taken_rej[k] = rej_before[k];
      base_model_rej[k] = (k <= REASONS) ? model.total_rej[k] : 0;
    end
    if (groups[1]) begin
      base_taken_acc[k] = acc_before[k];
      base_model_acc[k] = (k <= 10) ? model.total_acc[k] : 0;
    end
  end
  if (groups[2]) for (int c = 0; c < CHANNELS; c++) floor_gap[c] = 0;
  if (groups[3]) floor_fault = 0;
endfunction

task automatic count_clear(input bit [3:0] groups);
  longint rej_before[16] = taken_rej;
  longint acc_before[16] = taken_acc;
  csr_write(A_COUNT_CLEAR, 32'(groups));
  restart_bounds(groups, rej_before, acc_before);
endtask

// Book reset restarts every counter
task automatic counters_book_reset(input bit [127:0] key);
  longint rej_before[16] = taken_rej;
  longint acc_before[16] = taken_acc;
  book_reset(key);
  restart_bounds(4'hF, rej_before, acc_before);
endtask

function automatic void bound_check(string what, longint got, longint low, longint high);
  if (got < low || got > high)
    error($sformatf("%s read %0d, outside %0d to %0d", what, got, low, high));
endfunction

// Reads every counter. Under traffic each is checked against its bounds. When idle every
// record has been taken, so the bounds meet unless a clear met traffic, and a counter cleared
// under traffic is then taken into the model once it lies within them.
task automatic read_counters(input bit idle);
  bit [31:0] v;
  bit [31:0] high;
  longint low_at;
  for (int r = 1; r <= REASONS; r++) begin
    longint low;
    longint top;
    csr_read(rej_addr(r), v);
    low_at = idle ? cyc : bus_last_ar - COUNT_LAG;
    low = (idle ? taken_rej[r] : taken_ring_rej[low_at%TAKEN_RING][r]) - base_model_rej[r];
    top = model.total_rej[r] - base_taken_rej[r];
    if (low < 0) low = 0;
    bound_check($sformatf("REJ_COUNT %0d", r), longint'(v), low, top);
    if (idle) model.rej_count[r] = v;
  end
  for (int t = 1; t <= 10; t++) begin
    longint low;
    longint top;
    csr_read(acc_addr(t), v);
    low_at = idle ? cyc : bus_last_ar - COUNT_LAG;
    low = (idle ? taken_acc[t] : taken_ring_acc[low_at%TAKEN_RING][t]) - base_model_acc[t];
    top = model.total_acc[t] - base_taken_acc[t];
    if (low < 0) low = 0;
    bound_check($sformatf("ACC_COUNT %0d", t), longint'(v), low, top);
    if (idle) model.acc_count[t][31:0] = v;
    csr_read(A_COUNT_HIGH, high);
    if (high != {16'h0, model.count_high})
      error($sformatf("COUNT_HIGH read 0x%08x after ACC_COUNT %0d, expected 0x%08x", high, t,
                      model.count_high));
  end
  for (int c = 0; c < CHANNELS; c++) begin
    csr_read(gap_addr(c), v);
    if (idle) begin
      if (v != model.gap_count[c])
        error($sformatf("GAP_COUNT %0d read %0d, expected %0d", c, v, model.gap_count[c]));
    end else bound_check($sformatf("GAP_COUNT %0d", c), longint'(v), longint'(floor_gap[c]),
                         longint'(model.gap_count[c]));
    floor_gap[c] = v;
  end
  csr_read(A_FAULT_COUNT, v);
  if (model.fills != model.fills_at_clear)
    error("FAULT_COUNT cannot be predicted, because a fill was taken since its clear");
  else if (idle) begin
    if (v != model.fault_count)
      error($sformatf("FAULT_COUNT read %0d, expected %0d", v, model.fault_count));
  end else bound_check("FAULT_COUNT", longint'(v), longint'(floor_fault),
                       longint'(model.fault_count));
  floor_fault = v;
  csr_read(A_STALE_COUNT, v);
  if (v[31:12] != 0) error($sformatf("STALE_COUNT read 0x%08x", v));
  else if (idle) begin
    if (int'(v) != model.stale_count())
      error($sformatf("STALE_COUNT read %0d, expected %0d", v, model.stale_count()));
  end else bound_check("STALE_COUNT", longint'(v), 0, INSTS);
  csr_read(A_ORDER_COUNT, v);
  if (v[31:19] != 0) error($sformatf("ORDER_COUNT read 0x%08x", v));
  else if (!idle) bound_check("ORDER_COUNT", longint'(v), 0, ORDER_LIMIT);
  counter_reads++;
  if (idle) begin
    check_order_count();
    csr_check(`OB_A_FAULT);
    csr_check(`OB_A_IRQ_STATUS);
  end
endtask

// ORDER_COUNT counts the ways of cleared orders until the walk frees them, so it is compared
// with the live orders once OCCUPANCY shows no cleared instrument in two reads 64 cycles apart
localparam int WALK_WAIT = 400000;
task automatic check_order_count();
  bit [31:0] occ;
  bit [31:0] v;
  longint start = cyc;
  int quiet = 0;
  while (quiet < 2) begin
    csr_read(`OB_A_OCCUPANCY, occ);
    if (occ[22:16] == 0) quiet++;
    else quiet = 0;
    if (cyc - start > WALK_WAIT) begin
      error($sformatf("OCCUPANCY 0x%08x, the walk still held cleared instruments after %0d cycles",
                      occ, cyc - start));
      return;
    end
    wait_cycles((quiet == 0) ? 256 : 64);
  end
  csr_read(A_ORDER_COUNT, v);
  if (int'(v) != model.orders.size())
    error($sformatf("ORDER_COUNT read %0d, expected %0d live orders", v, model.orders.size()));
endtask

// Waits until every record is taken and the stale sum has had time to settle
task automatic counters_idle();
  drain();
  wait_cycles(STALE_LAG + 8);
endtask

// Fails when the traffic so far produced no REJECT of some reason
function automatic void require_reasons();
  for (int r = 1; r <= REASONS; r++)
    if (model.total_rej[r] == 0) error($sformatf("no message was rejected with reason %0d", r));
  for (int t = 1; t <= 10; t++)
    if (model.total_acc[t] == 0) error($sformatf("no message of type %0d was accepted", t));
endfunction

// Fills a bucket of inst and the whole CAM, so that later ADDs of that bucket meet TABLE_FULL,
// then removes them with a CLEAR
task automatic fill_table(input int inst);
  bit [63:0] ids[$];
  bit [63:0] probe = 64'hC0FF_EE00_0000_0000;
  int target = bucket_of(model.hash_key, 16'(inst), probe);
  while (ids.size() < WAYS + CAM + 4) begin
    if (bucket_of(model.hash_key, 16'(inst), probe) == target) ids.push_back(probe);
    probe++;
  end
  for (int n = 0; n < WAYS + CAM + 4; n++)
    send_add(inst, n[0], ids[n], 32'(400000 + 100 * (n % 40)), 32'(1 + n));
  wait_sent();
  if (model.total_rej[`OB_R_TABLE_FULL] == 0) error("the filled bucket raised no TABLE_FULL");
  send_msg(`OB_T_CLEAR, inst, 0, 0, 0, 0);
endtask

// TESTS
// Long random traffic with every reject reason, the counters read while it runs and when idle,
// and clears of each group both under traffic and when idle
task automatic t_counters();
  use_hot('{0, 3, 5, 9});
  bringup(64);
  rd_on = 1;
  drv_period = 1;
  fill_table(6);
  counters_idle();
  read_counters(1);
  // Sides stay within the kept levels, so no refill runs and every fault is predicted
  stim.live_target = 60;
  stim.span = 50;
  stim.w_clear = 1;
  stim.w_snap = 1;
  stim.w_epoch = 1;
  stim.p_error = 60;
  stim.p_gap = 4;
  stim.p_stale = 3;
  drv_idle_pct = 30;
  burst_len = 20;
  burst_gap = 30;
  bp_depth_mode = 2;
  bp_bbo_mode = 2;
  for (int round = 0; round < 6; round++) begin
    start_gen(4000);
    while (gen_left > 0) begin
      read_counters(0);
      if (round == 1 && gen_left < 2500 && gen_left > 1000) count_clear(4'b0011);
      if (round == 4 && gen_left < 2500 && gen_left > 1000) count_clear(4'b0001);
      wait_cycles(200 + int'($urandom() % 200));
    end
    counters_idle();
    read_counters(1);
    if (round == 2) begin
      count_clear(4'b1100);
      read_counters(1);
    end
    if (round == 3) begin
      count_clear(4'b0000);
      read_counters(1);
      count_clear(4'b1111);
      read_counters(1);
    end
    epoch_round(1 + round % 3, 72);
  end
  require_reasons();

  // Book reset restarts every counter
  pause_feed();
  counters_book_reset(model.hash_key);
  bringup(32);
  drv_pause = 0;
  counters_idle();
  read_counters(1);
  start_gen(3000);
  wait_sent();
  counters_idle();
  read_counters(1);
  $display("NOTE counters: %0d passes over the counters, %0d accepted and %0d rejected messages",
           counter_reads, model.accepted, model.rejected);
endtask

// FAULT, IRQ_STATUS, IRQ_ENABLE, FAULT_COUNT and irq for each fault kind the stream can raise
task automatic expect_irq(input bit want, input string what);
  wait_cycles(2);
  if (irq !== want) error($sformatf("irq %b %s, expected %b", irq, what, want));
endtask

task automatic irq_status_check(input string what);
  bit [31:0] v;
  csr_check(`OB_A_FAULT);
  csr_check(`OB_A_IRQ_STATUS);
  csr_check(`OB_A_IRQ_ENABLE);
  csr_read(A_FAULT_COUNT, v);
  if (v != model.fault_count)
    error($sformatf("%s: FAULT_COUNT read %0d, expected %0d", what, v, model.fault_count));
  expect_irq(model.irq(), what);
endtask

task automatic irq_clear(input string what);
  if (irq !== model.irq()) error($sformatf("irq %b before the clear of %s", irq, what));
  csr_write(`OB_A_IRQ_STATUS, 0);
  expect_irq(model.irq(), {"after writing 0 to IRQ_STATUS, ", what});
  csr_write(`OB_A_IRQ_STATUS, 1);
  expect_irq(0, {"after the clear of ", what});
  irq_status_check({"cleared ", what});
endtask

task automatic t_fault_irq();
  int kinds = 0;
  use_hot('{7, 8, 9, 10});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  model.check_cause = 1;

  // Quantity over the level limit with the interrupt masked, then a second fault
  csr_write(`OB_A_IRQ_ENABLE, 0);
  send_add(7, 0, 1, 5000, 32'hFFFF_FFFF);
  send_add(7, 0, 2, 5000, 5);
  drain();
  if (model.fault_cause != CAUSE_LEVEL_OVER) error("model: no LEVEL_OVER fault");
  irq_status_check("level quantity over, masked");
  send_add(8, 1, 1, 6000, 32'hFFFF_FFF0);
  send_add(8, 1, 2, 6000, 32'h20);
  drain();
  if (model.fault_inst != 7 || model.fault_count != 2) error("model: second fault captured");
  irq_status_check("second fault, masked");
  csr_write(`OB_A_IRQ_ENABLE, 1);
  expect_irq(1, "once IRQ_ENABLE is set with the status set");
  irq_status_check("unmasked");
  csr_write(`OB_A_IRQ_ENABLE, 0);
  expect_irq(0, "once IRQ_ENABLE is written 0");
  csr_write(`OB_A_IRQ_ENABLE, 1);
  irq_clear("the level quantity fault");
  kinds++;

  // Quantity below zero on the pinned level, unmasked
  send_msg(`OB_T_DELETE, 7, 0, 1, 0, 0);
  send_msg(`OB_T_DELETE, 7, 0, 2, 0, 0);
  drain();
  if (model.fault_cause != CAUSE_LEVEL_UNDER || model.fault_inst != 7)
    error("model: no LEVEL_UNDER fault");
  irq_status_check("level quantity under");
  irq_clear("the level underflow");
  kinds++;

  // Recovery of instrument 7 by CLEAR and of 8 by a snapshot, with no new fault
  send_msg(`OB_T_CLEAR, 7, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_BEGIN, 8, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_LEVEL, 8, 1, 3, 6000, 40);
  send_msg(`OB_T_SNAP_END, 8, 0, 0, 0, 0);
  send_add(7, 0, 3, 5000, 7);
  send_add(7, 1, 4, 5100, 7);
  send_add(8, 1, 5, 6000, 9);
  drain();
  irq_status_check("after recovery of 7 and 8");
  expect_stale(7, 0, 1, "instrument 7 after its CLEAR");
  expect_stale(8, 0, 1, "instrument 8 after its snapshot");

  // A pinned level pushed out of the kept levels, then its orders removed from the beyond
  // counters, which falls below zero
  send_add(9, 0, 1, 5000, 32'hFFFF_FFFF);
  send_add(9, 0, 2, 5000, 5);
  drain();
  irq_clear("the level fault of instrument 9");
  for (int k = 1; k <= LEVELS; k++) send_add(9, 0, 64'(100 + k), 32'(5000 + k), 1);
  drain();
  if (model.book[9][0].bcnt != 2) error("model: the pinned level did not go beyond");
  send_msg(`OB_T_DELETE, 9, 0, 1, 0, 0);
  send_msg(`OB_T_DELETE, 9, 0, 2, 0, 0);
  drain();
  if (model.fault_cause != CAUSE_BEYOND_UNDER || model.fault_inst != 9)
    error("model: no BEYOND_UNDER fault");
  irq_status_check("beyond quantity under");
  irq_clear("the beyond underflow");
  kinds++;

  // Count over the level limit is run by fault_irq_count, and the other causes cannot be
  // raised by any message stream
  send_msg(`OB_T_SNAP_BEGIN, 9, 0, 0, 0, 0);
  send_msg(`OB_T_SNAP_END, 9, 0, 0, 0, 0);
  drain();
  expect_stale(9, 0, 1, "instrument 9 after its snapshot");

  // FAULT_COUNT clear, and book reset with a fault held
  count_clear(4'b1000);
  irq_status_check("FAULT_COUNT cleared");
  send_add(10, 1, 1, 7000, 32'hFFFF_FFFF);
  send_add(10, 1, 2, 7000, 1);
  drain();
  irq_status_check("fault before book reset");
  pause_feed();
  book_reset(model.hash_key);
  irq_status_check("after book reset");
  if (model.irq_enable != 1) error("model: IRQ_ENABLE lost at book reset");
  bringup(16);
  drv_pause = 0;
  send_add(10, 1, 1, 7000, 32'hFFFF_FFFF);
  send_add(10, 1, 2, 7000, 1);
  drain();
  irq_status_check("fault after book reset");
  irq_clear("the fault after book reset");
  $display("NOTE fault_irq: %0d fault kinds raised and cleared", kinds);
  start_gen(1000);
endtask

// Count over 65,535 orders at one price, masked first
task automatic t_fault_irq_count();
  int n = 65536 + 2;
  use_hot('{11});
  bringup(16);
  rd_on = 1;
  drv_period = 2;
  model.check_cause = 1;
  csr_write(`OB_A_IRQ_ENABLE, 0);
  for (int k = 0; k < n; k++) send_add(11, 0, 64'(k) * 64'h9E37_79B9 + 1, 5000, 1);
  drain();
  if (model.fault_cause != CAUSE_LEVEL_OVER || model.fault_inst != 11)
    error("model: no count fault");
  irq_status_check("level count over, masked");
  csr_write(`OB_A_IRQ_ENABLE, 1);
  expect_irq(1, "once IRQ_ENABLE is set with the status set");
  irq_clear("the count fault");
  send_msg(`OB_T_CLEAR, 11, 0, 0, 0, 0);
  send_add(11, 0, 1, 5000, 1);
  drain();
  irq_status_check("after the CLEAR");
  expect_stale(11, 0, 1, "instrument 11 after its CLEAR");
  start_gen(500);
endtask

// The register bus rules, on their own with the book idle
task automatic t_csr_bus();
  bit [31:0] v;
  wait_init();
  for (int k = 0; k < 400; k++) begin
    bit [11:0] addr = bus_quiet_pick();
    if (addr == `OB_A_ID) continue;
    if (addr == `OB_A_CONTROL) begin
      csr_check(addr);
      continue;
    end
    csr_write(addr, {$urandom()});
    csr_check(addr);
    csr_check(`OB_A_ID);
  end
  csr_write(`OB_A_INST_COUNT, INSTS);
  bringup(16);
  rd_on = 1;
  start_gen(1000);
  wait_sent();
  require_bus();
endtask

// REGISTER HEADER
// The offsets and masks come from sw/ob_regs.h through the C file beside this testbench, and
// every access of the header test goes to the offset the header gives.
import "DPI-C" function longint ob_header_value(input string name, output int found);
import "DPI-C" function longint ob_header_indexed(input string name, input int index,
                                                  output int found);

localparam int REG_RO = 0;
localparam int REG_RW = 1;
localparam int REG_WO = 2;
localparam int REG_W1C = 3;

typedef struct {
  string name;
  bit [11:0] addr;
  bit [31:0] fields;
  int access;
} spec_reg_t;

// The register table of the specification
function automatic void spec_regs(ref spec_reg_t regs[$]);
  regs = '{
      '{"ID", 12'h000, 32'hFFFF_FFFF, REG_RO},
      '{"CONTROL", 12'h004, 32'h0000_0003, REG_RW},
      '{"STATUS", 12'h008, 32'h0000_0003, REG_RO},
      '{"INST_COUNT", 12'h00C, 32'h0000_FFFF, REG_RW},
      '{"DIR_INDEX", 12'h020, 32'h0000_FFFF, REG_RW},
      '{"DIR_CTRL", 12'h024, 32'h0000_00F3, REG_RW},
      '{"DIR_BAND_LO", 12'h028, 32'hFFFF_FFFF, REG_RW},
      '{"DIR_BAND_HI", 12'h02C, 32'hFFFF_FFFF, REG_RW},
      '{"DIR_TICK", 12'h030, 32'hFFFF_FFFF, REG_RW},
      '{"DIR_CMD", 12'h034, 32'h0000_0007, REG_WO},
      '{"DIR_STATUS", 12'h038, 32'h0000_01F1, REG_RO},
      '{"DIR_PENDING", 12'h03C, 32'hFFFF_FFFF, REG_RO},
      '{"RB_CTRL", 12'h040, 32'h0000_00F3, REG_RO},
      '{"RB_BAND_LO", 12'h044, 32'hFFFF_FFFF, REG_RO},
      '{"RB_BAND_HI", 12'h048, 32'hFFFF_FFFF, REG_RO},
      '{"RB_TICK", 12'h04C, 32'hFFFF_FFFF, REG_RO},
      '{"EPOCH", 12'h050, 32'h0000_FFFF, REG_RO},
      '{"OCCUPANCY", 12'h054, 32'hFF7F_01FF, REG_RO},
      '{"FIFO_LEVEL", 12'h058, 32'h03FF_03FF, REG_RO},
      '{"CAM_HWM", 12'h05C, 32'h0000_01FF, REG_RO},
      '{"FAULT", 12'h060, 32'h801F_FFFF, REG_RO},
      '{"IRQ_STATUS", 12'h064, 32'h0000_0001, REG_W1C},
      '{"IRQ_ENABLE", 12'h068, 32'h0000_0001, REG_RW},
      '{"FAULT_COUNT", 12'h06C, 32'hFFFF_FFFF, REG_RO},
      '{"SEQ_SYNC", 12'h070, 32'h0000_FFFF, REG_RO},
      '{"STALE_COUNT", 12'h074, 32'h0000_0FFF, REG_RO},
      '{"COUNT_CLEAR", 12'h078, 32'h0000_000F, REG_WO},
      '{"COUNT_HIGH", 12'h07C, 32'h0000_FFFF, REG_RO},
      '{"ORDER_COUNT", 12'h0AC, 32'h0007_FFFF, REG_RO},
      '{"MIGR_STATUS", 12'h0E0, 32'h0000_0001, REG_RO},
      '{"MIGR_COUNT", 12'h0E4, 32'hFFFF_FFFF, REG_RO},
      '{"MIGR_WORST", 12'h0E8, 32'hFFFF_FFFF, REG_RO},
      '{"RESCAN_STATUS", 12'h0F0, 32'h0FFF_0001, REG_RO},
      '{"RESCAN_COUNT", 12'h0F4, 32'hFFFF_FFFF, REG_RO},
      '{"RESCAN_ABORT", 12'h0F8, 32'hFFFF_FFFF, REG_RO}
  };
endfunction

typedef struct {
  string name;
  int first;
  int last;
  bit [11:0] base;
  int stride;
  int from;  // index of the register at base
} spec_group_t;

function automatic void spec_groups(ref spec_group_t groups[$]);
  groups = '{
      '{"OB_REG_HASH_KEY", 0, 3, 12'h010, 4, 0},
      '{"OB_REG_REJ_COUNT", 1, REASONS, 12'h080, 4, 1},
      '{"OB_REG_BIND", 0, ENGINES - 1, 12'h0C0, 4, 0},
      '{"OB_REG_SEQ_LAST", 0, CHANNELS - 1, 12'h100, 4, 0},
      '{"OB_REG_ACC_COUNT", 1, 10, 12'h140, 4, 1},
      '{"OB_REG_GAP_COUNT", 0, CHANNELS - 1, 12'h180, 4, 0}
  };
endfunction

// Field masks of the header against the fields of the specification
typedef struct {
  string reg_name;
  string masks;  // macro names, separated by spaces
  bit [31:0] fields;
} spec_fields_t;

function automatic void spec_fields(ref spec_fields_t list[$]);
  list = '{
      '{"CONTROL", "OB_CONTROL_INTAKE_EN_MASK OB_CONTROL_BOOK_RESET_MASK", 32'h0000_0003},
      '{"STATUS", "OB_STATUS_INIT_DONE_MASK OB_STATUS_DIR_BUSY_MASK", 32'h0000_0003},
      '{"INST_COUNT", "OB_INST_COUNT_MASK", 32'h0000_FFFF},
      '{"DIR_INDEX", "OB_DIR_INDEX_MASK", 32'h0000_FFFF},
      '{"DIR_CTRL", "OB_DIR_CTRL_ENABLE_MASK OB_DIR_CTRL_HOT_MASK OB_DIR_CTRL_CHANNEL_MASK",
        32'h0000_00F3},
      '{"DIR_STATUS",
        "OB_DIR_STATUS_BUSY_MASK OB_DIR_STATUS_ERROR_MASK OB_DIR_STATUS_PENDING_MASK",
        32'h0000_01F1},
      '{"EPOCH", "OB_EPOCH_MASK", 32'h0000_FFFF},
      '{"OCCUPANCY", "OB_OCCUPANCY_CAM_MASK OB_OCCUPANCY_PURGE_MASK OB_OCCUPANCY_INFLIGHT_MASK",
        32'hFF7F_01FF},
      '{"FIFO_LEVEL", "OB_FIFO_LEVEL_NOW_MASK OB_FIFO_LEVEL_HIGH_MASK", 32'h03FF_03FF},
      '{"CAM_HWM", "OB_CAM_HWM_MASK", 32'h0000_01FF},
      '{"FAULT", "OB_FAULT_INST_MASK OB_FAULT_CAUSE_MASK OB_FAULT_VALID_MASK", 32'h801F_FFFF},
      '{"FAULT_CAUSE",
        "OB_FAULT_LEVEL_OVER_MASK OB_FAULT_LEVEL_UNDER_MASK OB_FAULT_BEYOND_OVER_MASK OB_FAULT_BEYOND_UNDER_MASK OB_FAULT_DUP_KEY_MASK",
        32'h001F_0000},
      '{"IRQ", "OB_IRQ_INTEGRITY_MASK", 32'h0000_0001},
      '{"BIND", "OB_BIND_INST_MASK OB_BIND_BOUND_MASK", 32'h8000_FFFF},
      '{"MIGR_STATUS", "OB_MIGR_STATUS_BUSY_MASK", 32'h0000_0001},
      '{"MIGR_WORST", "OB_MIGR_WORST_CYCLES_MASK OB_MIGR_WORST_STALL_MASK", 32'hFFFF_FFFF},
      '{"SEQ_SYNC", "OB_SEQ_SYNC_MASK", 32'h0000_FFFF},
      '{"RESCAN_STATUS", "OB_RESCAN_STATUS_BUSY_MASK OB_RESCAN_STATUS_WAITING_MASK",
        32'h0FFF_0001},
      '{"STALE_COUNT", "OB_STALE_COUNT_MASK", 32'h0000_0FFF},
      '{"COUNT_CLEAR",
        "OB_COUNT_CLEAR_REJ_MASK OB_COUNT_CLEAR_ACC_MASK OB_COUNT_CLEAR_GAP_MASK OB_COUNT_CLEAR_FAULT_MASK",
        32'h0000_000F},
      '{"COUNT_HIGH", "OB_COUNT_HIGH_MASK", 32'h0000_FFFF},
      '{"ORDER_COUNT", "OB_ORDER_COUNT_MASK", 32'h0007_FFFF}
  };
endfunction

function automatic longint header(string name);
  int found;
  longint v = ob_header_value(name, found);
  if (!found) error($sformatf("sw/ob_regs.h defines no %s", name));
  return v;
endfunction

function automatic bit [11:0] header_reg(string name);
  return 12'(header({"OB_REG_", name}));
endfunction

function automatic bit [11:0] header_at(string group, int index);
  int found;
  longint v = ob_header_indexed(group, index, found);
  if (!found) error($sformatf("sw/ob_regs.h defines no %s(n)", group));
  return 12'(v);
endfunction

// Splits a list of macro names and ORs their values
function automatic bit [31:0] header_masks(string list);
  bit [31:0] all = '0;
  int start = 0;
  for (int k = 0; k <= list.len(); k++) begin
    if (k == list.len() || list[k] == " ") begin
      if (k > start) begin
        bit [31:0] m = 32'(header(list.substr(start, k - 1)));
        if ((all & m) != 0) error($sformatf("%s overlaps another field", list.substr(start, k - 1)));
        all |= m;
      end
      start = k + 1;
    end
  end
  return all;
endfunction

// A write of all ones and of zero to a read-write register through the header offset, read
// back through it
task automatic header_rw(input string name, input bit [31:0] fields);
  bit [11:0] a = header_reg(name);
  bit [31:0] v;
  bit known;
  bit [31:0] keep = model.csr_read(a, known);
  csr_write(a, 32'hFFFF_FFFF);
  csr_read(a, v);
  csr_check(a);
  if ((v & ~fields) != 0) error($sformatf("%s read 0x%08x outside its fields", name, v));
  csr_write(a, 32'h0);
  csr_check(a);
  csr_write(a, keep);
  csr_check(a);
endtask

task automatic t_regs_header();
  spec_reg_t regs[$];
  spec_group_t groups[$];
  spec_fields_t fields[$];
  bit [31:0] v;
  bit [31:0] m;
  int reject_codes[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
  string reject_names[$] = '{
      "OB_REJ_BAD_TYPE",
      "OB_REJ_SEQ_STALE",
      "OB_REJ_BAD_INSTRUMENT",
      "OB_REJ_DISABLED",
      "OB_REJ_PRICE_BAND",
      "OB_REJ_TICK",
      "OB_REJ_BAD_QTY",
      "OB_REJ_DUP_ORDER",
      "OB_REJ_UNKNOWN_ORDER",
      "OB_REJ_TABLE_FULL",
      "OB_REJ_SNAP_STATE"
  };
  string type_names[$] = '{
      "OB_TYPE_ADD",
      "OB_TYPE_MODIFY",
      "OB_TYPE_EXECUTE",
      "OB_TYPE_CANCEL",
      "OB_TYPE_DELETE",
      "OB_TYPE_CLEAR",
      "OB_TYPE_SNAP_BEGIN",
      "OB_TYPE_SNAP_LEVEL",
      "OB_TYPE_SNAP_END",
      "OB_TYPE_EPOCH"
  };
  spec_regs(regs);
  spec_groups(groups);
  spec_fields(fields);
  wait_init();

  // Offsets and masks
  foreach (regs[k]) begin
    bit [11:0] a = header_reg(regs[k].name);
    if (a != regs[k].addr)
      error($sformatf("OB_REG_%s is 0x%03x, the register is at 0x%03x", regs[k].name, a,
                      regs[k].addr));
  end
  foreach (groups[k]) begin
    for (int n = groups[k].first; n <= groups[k].last; n++) begin
      bit [11:0] want = 12'(groups[k].base + groups[k].stride * (n - groups[k].from));
      bit [11:0] a = header_at(groups[k].name, n);
      if (a != want)
        error($sformatf("%s(%0d) is 0x%03x, the register is at 0x%03x", groups[k].name, n, a,
                        want));
    end
  end
  foreach (fields[k]) begin
    m = header_masks(fields[k].masks);
    if (m != fields[k].fields)
      error($sformatf("fields of %s in sw/ob_regs.h cover 0x%08x, the register has 0x%08x",
                      fields[k].reg_name, m, fields[k].fields));
  end
  if (header("OB_ID_VALUE") != `OB_ID_VALUE) error("OB_ID_VALUE differs from the ID register");
  if (header("OB_INST_MAX") != INSTS) error("OB_INST_MAX differs from the instrument count");
  foreach (reject_names[k])
    if (header(reject_names[k]) != reject_codes[k])
      error($sformatf("%s is %0d, the reason code is %0d", reject_names[k],
                      header(reject_names[k]), reject_codes[k]));
  foreach (type_names[k])
    if (header(type_names[k]) != k + 1)
      error($sformatf("%s is %0d, the message type is %0d", type_names[k], header(type_names[k]),
                      k + 1));

  // Reset values through the header, and writes to registers that are read only
  foreach (regs[k]) begin
    bit [11:0] a = header_reg(regs[k].name);
    if (regs[k].access == REG_WO) continue;
    csr_check(a);
    if (regs[k].access == REG_RO && regs[k].name != "FIFO_LEVEL" && regs[k].name != "CAM_HWM" &&
        regs[k].name != "MIGR_WORST") begin
      csr_write(a, 32'hFFFF_FFFF);
      csr_check(a);
    end
  end
  for (int n = 1; n <= 10; n++) begin
    csr_check(header_at("OB_REG_ACC_COUNT", n));
    csr_check(header_reg("COUNT_HIGH"));
  end
  for (int n = 0; n < CHANNELS; n++) csr_check(header_at("OB_REG_GAP_COUNT", n));

  // Read-write registers and their fields
  foreach (regs[k])
    if (regs[k].access == REG_RW && regs[k].name != "CONTROL") header_rw(regs[k].name, regs[k].fields);
  csr_write(header_reg("INST_COUNT"), 32'(header("OB_INST_COUNT_MASK")));
  csr_check(header_reg("INST_COUNT"));
  csr_write(header_reg("INST_COUNT"), 32'(INSTS));
  csr_write(header_reg("CONTROL"), 32'(header("OB_CONTROL_BOOK_RESET_MASK")));
  csr_check(header_reg("CONTROL"));
  for (int n = 0; n < 4; n++) begin
    bit [11:0] a = header_at("OB_REG_HASH_KEY", n);
    csr_write(a, 32'hFFFF_FFFF);
    csr_check(a);
    csr_write(a, 32'h0);
    csr_check(a);
  end
  csr_write(header_reg("CONTROL"), 0);
  wait_init();

  // A command error in the ERROR field, and PENDING of a commit
  csr_write(header_reg("DIR_TICK"), 0);
  csr_write(header_reg("DIR_CMD"), 32'(header("OB_DIR_CMD_COMMIT")));
  wait_dir();
  csr_read(header_reg("DIR_STATUS"), v);
  if (((v & header("OB_DIR_STATUS_ERROR_MASK")) >> header("OB_DIR_STATUS_ERROR_SHIFT")) !=
      header("OB_DIR_ERR_TICK_ZERO"))
    error($sformatf("DIR_STATUS 0x%08x has no tick error in its ERROR field", v));

  // Traffic with every reason, then the counters through the header offsets
  bringup(16);
  rd_on = 1;
  csr_write(header_reg("IRQ_ENABLE"), 32'(header("OB_IRQ_INTEGRITY_MASK")));
  stim.p_error = 200;
  stim.p_gap = 10;
  start_gen(3000);
  wait_sent();
  send_add(5, 0, 64'hFACE, 5000, 32'hFFFF_FFFF);
  send_add(5, 0, 64'hFACF, 5000, 32'h10);
  counters_idle();
  model.check_cause = 1;
  csr_read(header_reg("FAULT"), v);
  csr_check(header_reg("FAULT"));
  if ((v & header("OB_FAULT_VALID_MASK")) == 0 || (v & header("OB_FAULT_LEVEL_OVER_MASK")) == 0 ||
      (v & header("OB_FAULT_INST_MASK")) != 5)
    error($sformatf("FAULT 0x%08x does not show a level overflow of instrument 5", v));
  if (irq !== 1) error("irq low with IRQ_STATUS and IRQ_ENABLE set through the header");
  csr_write(header_reg("IRQ_STATUS"), 32'(header("OB_IRQ_INTEGRITY_MASK")));
  csr_check(header_reg("IRQ_STATUS"));
  for (int r = 1; r <= REASONS; r++) csr_check(header_at("OB_REG_REJ_COUNT", r));
  for (int t = 1; t <= 10; t++) begin
    csr_check(header_at("OB_REG_ACC_COUNT", t));
    csr_check(header_reg("COUNT_HIGH"));
  end
  for (int c = 0; c < CHANNELS; c++) begin
    csr_check(header_at("OB_REG_GAP_COUNT", c));
    csr_check(header_at("OB_REG_SEQ_LAST", c));
  end
  csr_check(header_reg("SEQ_SYNC"));
  csr_check(header_reg("FAULT_COUNT"));
  csr_check(header_reg("STALE_COUNT"));
  csr_read(header_reg("ORDER_COUNT"), v);
  if (v == 0 || int'(v) < model.orders.size())
    error($sformatf("ORDER_COUNT read %0d with %0d live orders", v, model.orders.size()));

  // Each bit of COUNT_CLEAR clears its own group
  begin
    string clear_names[4] = '{
        "OB_COUNT_CLEAR_REJ_MASK",
        "OB_COUNT_CLEAR_ACC_MASK",
        "OB_COUNT_CLEAR_GAP_MASK",
        "OB_COUNT_CLEAR_FAULT_MASK"
    };
    for (int g = 0; g < 4; g++) begin
      m = 32'(header(clear_names[g]));
      csr_write(header_reg("COUNT_CLEAR"), m);
      for (int r = 1; r <= REASONS; r++) csr_check(header_at("OB_REG_REJ_COUNT", r));
      for (int t = 1; t <= 10; t++) csr_check(header_at("OB_REG_ACC_COUNT", t));
      for (int c = 0; c < CHANNELS; c++) csr_check(header_at("OB_REG_GAP_COUNT", c));
      csr_check(header_reg("FAULT_COUNT"));
    end
  end

  // Binding of an engine through the BIND fields
  csr_write(header_reg("CONTROL"), 0);
  intake_ok = 0;
  begin
    dir_t e = model.active[3];
    e.hot = 1;
    dir_commit(3, e);
  end
  apply_dir();
  csr_read(header_at("OB_REG_BIND", 0), v);
  if ((v & header("OB_BIND_BOUND_MASK")) == 0 || (v & header("OB_BIND_INST_MASK")) != 3)
    error($sformatf("BIND 0 read 0x%08x, expected instrument 3 bound", v));
  open_intake();
  start_gen(500);
endtask
