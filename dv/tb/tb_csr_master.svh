// CSR MASTER
// Channel timing is drawn from a generator of the master's own, seeded by +SEED, so that the
// feed and the risk gate draw the same values with or without it. A request is done for its
// test once its response is valid, and the response is taken later, so the next request can
// meet a slave that still holds one.
localparam int BUS_GUARD = 2000;
localparam int BUS_W_TOGETHER = 0;
localparam int BUS_AW_FIRST = 1;
localparam int BUS_W_FIRST = 2;

longint unsigned bus_rng = 0;
bit bus_w_lock = 0;
bit bus_r_lock = 0;
bit bus_side_read_busy = 0;
bit bus_side_write_busy = 0;
bit bus_w_taking = 0;  // between the first valid of a write and the taking of both halves
bit bus_b_owed = 0;
bit bus_r_owed = 0;
int bus_writes_open = 0;
int bus_reads_open = 0;
longint bus_last_ar = 0;  // cycle the address of the last read of a test was taken

// Bus statistics
longint bus_order_seen[3];
longint bus_b_stall = 0;  // cycles with BVALID high and BREADY low
longint bus_r_stall = 0;
longint bus_aw_wait = 0;  // cycles with AWVALID high and AWREADY low
longint bus_w_wait = 0;
longint bus_ar_wait = 0;
longint bus_overlap = 0;  // cycles with a read and a write both outstanding
longint bus_side_reads = 0;
longint bus_side_writes = 0;
longint bus_side_same = 0;  // side reads of the address being written

// A side read beside a write, checked once both have ended
class ob_bus_overlap;
  bit [11:0] addr;
  bit [31:0] old_value;
  bit [31:0] new_value;
  bit written;  // the write has been taken into the model
  longint pair_at;  // time both halves of the write were taken
  longint bvalid_at;  // time BVALID of the write was seen
endclass

// Every process samples at the clock edge, so $time orders handshakes where cyc could be a step
// behind in one of them
function automatic longint bus_now();
  return longint'($time);
endfunction

function automatic int bus_draw(int n);
  if (bus_rng == 0) bus_rng = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
  bus_rng ^= bus_rng << 13;
  bus_rng ^= bus_rng >> 7;
  bus_rng ^= bus_rng << 17;
  return int'((bus_rng >> 11) % 64'(n));
endfunction

// Registers a side access may use: no read side effect, a value the model holds exactly, and
// for a side write a staging register whose present value is written back
function automatic bit bus_quiet(bit [11:0] addr);
  case (addr)
    `OB_A_ID, `OB_A_CONTROL, `OB_A_INST_COUNT, `OB_A_HASH_KEY0, `OB_A_HASH_KEY1,
    `OB_A_HASH_KEY2, `OB_A_HASH_KEY3, `OB_A_DIR_INDEX, `OB_A_DIR_CTRL, `OB_A_DIR_BAND_LO,
    `OB_A_DIR_BAND_HI, `OB_A_DIR_TICK:
    return 1;
    default: return 0;
  endcase
endfunction

function automatic bit [11:0] bus_quiet_pick();
  case (bus_draw(12))
    0: return `OB_A_ID;
    1: return `OB_A_CONTROL;
    2: return `OB_A_INST_COUNT;
    3: return `OB_A_HASH_KEY0;
    4: return `OB_A_HASH_KEY1;
    5: return `OB_A_HASH_KEY2;
    6: return `OB_A_HASH_KEY3;
    7: return `OB_A_DIR_INDEX;
    8: return `OB_A_DIR_CTRL;
    9: return `OB_A_DIR_BAND_LO;
    10: return `OB_A_DIR_BAND_HI;
    default: return `OB_A_DIR_TICK;
  endcase
endfunction

function automatic bit [31:0] bus_model_value(bit [11:0] addr);
  bit known;
  bit [31:0] v = model.csr_read(addr, known);
  if (!known) error($sformatf("side access to 0x%03x, whose value the model does not hold", addr));
  return v;
endfunction

// CHANNEL DRIVERS
task automatic bus_aw(input bit [11:0] addr);
  int guard = 0;
  s_csr_awvalid <= 1;
  s_csr_awaddr  <= addr;
  do begin
    @(posedge clk);
    guard++;
  end while (!(s_csr_awvalid && s_csr_awready) && rst_n && guard <= BUS_GUARD);
  s_csr_awvalid <= 0;
  if (guard > BUS_GUARD) error($sformatf("CSR write address 0x%03x not taken", addr));
endtask

task automatic bus_w(input bit [31:0] data, input bit [3:0] strb);
  int guard = 0;
  s_csr_wvalid <= 1;
  s_csr_wdata  <= data;
  s_csr_wstrb  <= strb;
  do begin
    @(posedge clk);
    guard++;
  end while (!(s_csr_wvalid && s_csr_wready) && rst_n && guard <= BUS_GUARD);
  s_csr_wvalid <= 0;
  if (guard > BUS_GUARD) error("CSR write data not taken");
endtask

task automatic bus_ar(input bit [11:0] addr);
  int guard = 0;
  s_csr_arvalid <= 1;
  s_csr_araddr  <= addr;
  do begin
    @(posedge clk);
    guard++;
  end while (!(s_csr_arvalid && s_csr_arready) && rst_n && guard <= BUS_GUARD);
  s_csr_arvalid <= 0;
  if (guard > BUS_GUARD) error($sformatf("CSR read address 0x%03x not taken", addr));
endtask

// Takes a write response that has been seen, after hold cycles with BREADY low
task automatic bus_b_take(input int hold, input bit [1:0] resp);
  int guard = 0;
  repeat (hold) @(posedge clk);
  s_csr_bready <= 1;
  while (!(s_csr_bvalid && s_csr_bready) && rst_n && guard <= BUS_GUARD) begin
    @(posedge clk);
    guard++;
  end
  s_csr_bready <= 0;
  if (guard > BUS_GUARD) error("CSR write response never taken");
  else if (rst_n && s_csr_bresp != resp) error("CSR write response changed before BREADY");
  bus_b_owed = 0;
endtask

task automatic bus_r_take(input int hold, input bit [31:0] data, input bit [1:0] resp);
  int guard = 0;
  repeat (hold) @(posedge clk);
  s_csr_rready <= 1;
  while (!(s_csr_rvalid && s_csr_rready) && rst_n && guard <= BUS_GUARD) begin
    @(posedge clk);
    guard++;
  end
  s_csr_rready <= 0;
  if (guard > BUS_GUARD) error("CSR read response never taken");
  else if (rst_n && (s_csr_rdata != data || s_csr_rresp != resp))
    error("CSR read response changed before RREADY");
  bus_r_owed = 0;
endtask

// WRITE
// Returns once BVALID is seen, with the times both halves were taken and BVALID was seen. The
// caller holds bus_w_lock until the model has taken the write.
task automatic bus_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                         output longint pair_at, output longint bvalid_at);
  int order = bus_draw(3);
  int gap = 1 + bus_draw(4);
  int hold = bus_draw(7) - 1;  // -1 raises BREADY ahead of the response
  int guard = 0;
  bit [1:0] resp;
  bus_writes_open++;
  bus_w_taking = 1;
  bus_order_seen[order]++;
  fork
    begin
      if (order == BUS_W_FIRST) wait_cycles(gap);
      bus_aw(addr);
    end
    begin
      if (order == BUS_AW_FIRST) wait_cycles(gap);
      bus_w(data, strb);
    end
  join
  bus_w_taking = 0;
  pair_at = bus_now();
  if (addr == `OB_A_CONTROL && strb == 4'hf && data[1] != book_rst_held) begin
    book_rst_held = data[1];
    init_seen = 0;
    rd_edge = cyc;
  end

  // The response of the write before must be taken first
  while (bus_b_owed) @(posedge clk);
  if (hold < 0) s_csr_bready <= 1;
  do begin
    @(posedge clk);
    guard++;
  end while (!s_csr_bvalid && rst_n && guard <= BUS_GUARD);
  bvalid_at = bus_now();
  resp = s_csr_bresp;
  if (guard > BUS_GUARD) error($sformatf("CSR write 0x%03x got no response", addr));
  else if (rst_n && resp != 2'b00) error($sformatf("CSR write 0x%03x bresp %0d", addr, resp));
  if (hold < 0) begin
    s_csr_bready <= 0;
  end else if (rst_n) begin
    bus_b_owed = 1;
    fork
      automatic int b_hold = hold;
      automatic bit [1:0] b_resp = resp;
      bus_b_take(b_hold, b_resp);
    join_none
  end
  bus_writes_open--;
endtask

// READ
// The caller holds bus_r_lock. With a second process waiting inside this task, Verilator 5.052
// gave the read in progress the address of the waiting one, so the locks are taken before the
// call and no two processes are ever inside bus_read or bus_write at once.
task automatic bus_read(input bit [11:0] addr, output bit [31:0] data, output longint ar_at,
                        output longint rvalid_at);
  int hold = bus_draw(7) - 1;
  int guard = 0;
  bit [1:0] resp;
  bus_reads_open++;
  bus_ar(addr);
  ar_at = bus_now();
  while (bus_r_owed) @(posedge clk);
  if (hold < 0) s_csr_rready <= 1;
  do begin
    @(posedge clk);
    guard++;
  end while (!s_csr_rvalid && rst_n && guard <= BUS_GUARD);
  rvalid_at = bus_now();
  data = s_csr_rdata;
  resp = s_csr_rresp;
  if (guard > BUS_GUARD) error($sformatf("CSR read 0x%03x got no answer", addr));
  else if (rst_n && resp != 2'b00) error($sformatf("CSR read 0x%03x rresp %0d", addr, resp));
  if (hold < 0) begin
    s_csr_rready <= 0;
  end else if (rst_n) begin
    bus_r_owed = 1;
    fork
      automatic int r_hold = hold;
      automatic bit [31:0] r_data = data;
      automatic bit [1:0] r_resp = resp;
      bus_r_take(r_hold, r_data, r_resp);
    join_none
  end
  bus_reads_open--;
endtask

// SIDE ACCESSES
// A read beside a write returns the value before the write when its data was presented before
// the write was taken, the value after it when its address was taken after the write response,
// and one of the two otherwise.
task automatic bus_side_read(input ob_bus_overlap o, input int delay);
  bit [31:0] got;
  longint ar_at;
  longint rvalid_at;
  wait_cycles(delay);
  while (bus_r_lock) @(posedge clk);
  bus_r_lock = 1;
  bus_read(o.addr, got, ar_at, rvalid_at);
  bus_r_lock = 0;
  bus_side_reads++;
  while (!o.written && rst_n) @(posedge clk);
  bus_side_read_busy = 0;
  if (!rst_n) return;
  if (rvalid_at <= o.pair_at) begin
    if (got != o.old_value)
      error($sformatf("CSR 0x%03x read 0x%08x before the write was taken, expected 0x%08x",
                      o.addr, got, o.old_value));
  end else if (ar_at > o.bvalid_at) begin
    if (got != o.new_value)
      error($sformatf("CSR 0x%03x read 0x%08x after the write response, expected 0x%08x",
                      o.addr, got, o.new_value));
  end else if (got != o.old_value && got != o.new_value) begin
    error($sformatf("CSR 0x%03x read 0x%08x beside a write, expected 0x%08x or 0x%08x", o.addr,
                    got, o.old_value, o.new_value));
  end
endtask

task automatic bus_side_write(input bit [11:0] addr, input int delay);
  longint pair_at;
  longint bvalid_at;
  bit [31:0] value;
  wait_cycles(delay);
  while (bus_w_lock) @(posedge clk);
  bus_w_lock = 1;
  value = bus_model_value(addr);
  bus_write(addr, value, 4'hf, pair_at, bvalid_at);
  model.csr_write(addr, value, 4'hf);
  bus_w_lock = 0;
  bus_side_writes++;
  bus_side_write_busy = 0;
endtask

// REQUESTS OF THE TESTS
task automatic master_write(input csr_req_t req);
  ob_bus_overlap o = null;
  int offset = bus_draw(10) - 3;
  longint pair_at;
  longint bvalid_at;

  // A side read still open must not see this write
  while (bus_side_read_busy) @(posedge clk);
  if (bus_draw(3) == 0) begin
    bus_side_read_busy = 1;
    o = new();
    if (bus_quiet(req.addr) && bus_draw(2) == 0) begin
      o.addr = req.addr;
      bus_side_same++;
    end else o.addr = bus_quiet_pick();
    o.old_value  = bus_model_value(o.addr);
    o.written = 0;
    fork
      automatic ob_bus_overlap side = o;
      automatic int delay = (offset < 0) ? 0 : offset;
      bus_side_read(side, delay);
    join_none
    if (offset < 0) wait_cycles(-offset);
  end
  while (bus_w_lock) @(posedge clk);
  bus_w_lock = 1;
  bus_write(req.addr, req.data, req.strb, pair_at, bvalid_at);
  model.csr_write(req.addr, req.data, req.strb);
  bus_w_lock = 0;
  ctl.result = 0;
  if (o != null) begin
    o.pair_at = pair_at;
    o.bvalid_at = bvalid_at;
    o.new_value = bus_model_value(o.addr);
    o.written = 1;
  end
endtask

task automatic master_read(input csr_req_t req);
  int offset = bus_draw(8) - 3;
  longint ar_at;
  longint rvalid_at;
  bit [31:0] data;
  if (bus_draw(4) == 0 && !bus_side_write_busy) begin
    bit [11:0] addr = bus_draw(2) ? `OB_A_DIR_BAND_LO : `OB_A_DIR_BAND_HI;
    bus_side_write_busy = 1;
    fork
      automatic bit [11:0] side_addr = addr;
      automatic int delay = (offset < 0) ? 0 : offset;
      bus_side_write(side_addr, delay);
    join_none
    if (offset < 0) wait_cycles(-offset);
  end
  while (bus_r_lock) @(posedge clk);
  bus_r_lock = 1;
  bus_read(req.addr, data, ar_at, rvalid_at);
  bus_r_lock = 0;
  bus_last_ar = cyc - (longint'($time) - ar_at) / 2;
  model.note_read(req.addr);
  ctl.result = data;
endtask

initial begin : csr_master
  csr_req_t req;
  forever begin
    @(posedge clk);
    if (ctl == null || ctl.queue.size() == 0) continue;
    req = ctl.queue.pop_front();
    if (req.write) master_write(req);
    else master_read(req);
    ctl.done++;
  end
end

always @(posedge clk) begin
  if (rst_n) begin
    if (s_csr_bvalid && !s_csr_bready) bus_b_stall++;
    if (s_csr_rvalid && !s_csr_rready) bus_r_stall++;
    if (s_csr_awvalid && !s_csr_awready) bus_aw_wait++;
    if (s_csr_wvalid && !s_csr_wready) bus_w_wait++;
    if (s_csr_arvalid && !s_csr_arready) bus_ar_wait++;
    if ((bus_writes_open > 0 || bus_b_owed) && (bus_reads_open > 0 || bus_r_owed)) bus_overlap++;
    // A response taken in this cycle belongs to the write before
    if (s_csr_bvalid && !s_csr_bready && bus_w_taking && !bus_b_owed)
      error("bvalid before the write was taken");
  end
end

function automatic void report_bus();
  $display(
      "BUS csr writes together %0d, aw first %0d, w first %0d, side reads %0d (%0d of the written address), side writes %0d, overlap %0d cycles, held BVALID %0d, RVALID %0d, waits AW %0d W %0d AR %0d",
      bus_order_seen[BUS_W_TOGETHER], bus_order_seen[BUS_AW_FIRST], bus_order_seen[BUS_W_FIRST],
      bus_side_reads, bus_side_same, bus_side_writes, bus_overlap, bus_b_stall, bus_r_stall,
      bus_aw_wait, bus_w_wait, bus_ar_wait);
endfunction

// Fails a test that is meant to exercise every rule of the register bus and missed one
function automatic void require_bus();
  if (bus_order_seen[BUS_AW_FIRST] == 0 || bus_order_seen[BUS_W_FIRST] == 0 ||
      bus_order_seen[BUS_W_TOGETHER] == 0)
    error("the register master did not send every order of AW and W");
  if (bus_b_stall == 0 || bus_r_stall == 0) error("the register master never held a ready low");
  if (bus_side_same == 0 || bus_side_writes == 0 || bus_overlap == 0)
    error("the register master never overlapped a read and a write");
  if (bus_aw_wait == 0 || bus_ar_wait == 0)
    error("no request met a slave that still held a response");
endfunction
