`include "ob_defs.vh"

typedef logic [`OB_OP_W-1:0] op_t;
typedef logic [`OB_DEC_W-1:0] info_t;
typedef logic [82:0] key_t;  // instrument, order ID, incarnation
typedef logic [79:0] name_t;  // instrument, order ID

typedef struct {
  logic        side;
  logic [31:0] price;
  logic [31:0] qty;
  int          bucket;
  bit          in_cam;
} order_t;

typedef struct {
  longint due;
  int     entry;
} purge_event_t;

// Reference model of the order table and the stimulus source. It knows the
// operations in stream order only and nothing of the pipeline inside.
class otab_model;
  localparam int Ways = `OB_WAYS;
  localparam int Buckets = `OB_BUCKETS;
  localparam int CamEntries = `OB_CAM;
  localparam int Purge = `OB_PURGE;
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int BankRows = `OB_BANK_ROWS;
  // Dead incarnations the bench lets one instrument hold
  localparam int DeadCap = 6;

  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;
  int errors = 0;

  // table in stream order
  order_t orders[key_t];
  int bucket_live[int];
  int cam_live = 0;
  int key_bucket[name_t];
  logic [IncW-1:0] inst_inc[Insts];

  // live keys per bank, for picking targets
  key_t live_list[2][$];
  int live_pos[key_t];

  // purge table as driven to the DUT
  bit pv[Purge];
  int pi[Purge];
  logic [IncW-1:0] pb[Purge];
  int pd[Purge];
  int p_reserved[Purge];
  int p_visits[Purge];  // walk visits issued since the last CLEAR
  longint p_retire_due[Purge];
  purge_event_t commit_events[$];
  logic [Purge-1:0] purge_valid;
  logic [Purge*InstW-1:0] purge_inst;
  logic [Purge*IncW-1:0] purge_base;
  logic [Purge*IncW-1:0] purge_dead;

  int walk_cursor = 0;
  key_t last_key[2];  // last order key used in each bank
  int id_pool;
  int hot_rows;
  int live_target;
  int next_id = 1;

  function new(int seed);
    rng_state = rng_state ^ (64'(seed) * 64'hD1B5_4A32_D192_ED03);
    void'(rnd());
    id_pool = Buckets <= 8 ? 24 : 6000;
    hot_rows = Buckets <= 8 ? 0 : 6;
    live_target = Buckets <= 8 ? 14 : 4000;
  endfunction

  // RANDOM SOURCE
  function logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function int rnd_below(int limit);
    return int'(rnd() % limit);
  endfunction

  function bit chance(int percent);
    return rnd_below(100) < percent;
  endfunction

  function logic [63:0] fresh_id();
    next_id++;
    return 64'(next_id) * 64'h0000_0001_0000_0003;
  endfunction

  // RESET
  function void reset();
    orders.delete();
    bucket_live.delete();
    key_bucket.delete();
    live_list[0].delete();
    live_list[1].delete();
    live_pos.delete();
    cam_live = 0;
    commit_events.delete();
    walk_cursor = 0;
    for (int entry = 0; entry < Purge; entry++) begin
      pv[entry] = 1'b0;
      pi[entry] = 0;
      pb[entry] = '0;
      pd[entry] = 0;
      p_reserved[entry] = 0;
      p_visits[entry] = 0;
      p_retire_due[entry] = -1;
    end
    foreach (inst_inc[inst]) inst_inc[inst] = 3'(rnd());
    pack_purge();
  endfunction

  // KEYS
  function key_t make_key(int inst, logic [63:0] id, logic [IncW-1:0] inc);
    return {inst[15:0], id, inc};
  endfunction

  function int key_inst(key_t key);
    return int'(key[82:67]);
  endfunction

  function void live_add(key_t key, int bank);
    live_pos[key] = live_list[bank].size();
    live_list[bank].push_back(key);
  endfunction

  function void live_remove(key_t key, int bank);
    int   pos = live_pos[key];
    key_t last = live_list[bank][live_list[bank].size()-1];
    live_list[bank][pos] = last;
    live_pos[last] = pos;
    void'(live_list[bank].pop_back());
    live_pos.delete(key);
  endfunction

  // OPERATIONS
  function op_t make_op(logic [3:0] op_type, logic [3:0] rej, bit is_msg, logic [1:0] kind,
                        bit use_otab, int inst, int bucket, logic side, logic [IncW-1:0] inc,
                        logic [63:0] id, logic [31:0] price, logic [31:0] qty);
    op_t op;
    for (int word = 0; word < `OB_OP_W; word += 32) op[word+:32] = rnd();
    op[`OB_OP_TYPE] = op_type;
    op[`OB_OP_REJ] = rej;
    op[`OB_OP_IS_MSG] = is_msg;
    op[`OB_OP_KIND] = kind;
    op[`OB_OP_SIDE] = side;
    op[`OB_OP_INC] = inc;
    op[`OB_OP_INST] = inst[15:0];
    op[`OB_OP_BUCKET] = bucket[15:0];
    op[`OB_OP_USE_OTAB] = use_otab;
    op[`OB_OP_ID] = id;
    op[`OB_OP_PRICE] = price;
    op[`OB_OP_QTY] = qty;
    return op;
  endfunction

  function int bucket_of(int inst, logic [63:0] id, int bank);
    name_t name = {inst[15:0], id};
    if (!key_bucket.exists(name)) key_bucket[name] = rnd_below(BankRows) * 2 + bank;
    return key_bucket[name];
  endfunction

  function op_t order_op(logic [3:0] op_type, int inst, logic [63:0] id, logic side,
                         logic [31:0] price, logic [31:0] qty);
    name_t name = {inst[15:0], id};
    if (!key_bucket.exists(name)) begin
      $error("tb_otab: key %0d/%0h has no bucket", inst, id);
      errors++;
      return '0;
    end
    return make_op(op_type, `OB_R_NONE, 1'b1, `OB_K_WALK, 1'b1, inst, key_bucket[name], side,
                   inst_inc[inst], id, price, qty);
  endfunction

  function op_t clear_op(int inst, logic [3:0] op_type);
    inst_inc[inst] = inst_inc[inst] + 1'b1;
    return make_op(op_type, `OB_R_NONE, 1'b1, `OB_K_WALK, 1'b0, inst, rnd_below(Buckets), 1'b0,
                   inst_inc[inst], {rnd(), rnd()}, rnd(), rnd());
  endfunction

  function op_t walk_op();
    op_t op = make_op(4'(rnd()), `OB_R_NONE, 1'b0, `OB_K_WALK, 1'b1, rnd_below(Insts),
                      walk_cursor, rnd_below(2) == 1, 3'(rnd()), {rnd(), rnd()}, rnd(), rnd());
    walk_cursor = (walk_cursor + 1) % Buckets;
    return op;
  endfunction

  function op_t filler_op();
    logic [3:0] types[4] = '{`OB_T_EPOCH, `OB_T_SNAP_END, `OB_T_ADD, `OB_T_EXECUTE};
    logic [3:0] rej = chance(50) ? 4'(1 + rnd_below(`OB_REASONS)) : `OB_R_NONE;
    int inst = rnd_below(Insts);
    return make_op(types[rnd_below(4)], rej, 1'b1, `OB_K_WALK, 1'b0, inst, rnd_below(Buckets),
                   rnd_below(2) == 1, inst_inc[inst], {rnd(), rnd()}, rnd(), rnd());
  endfunction

  // PREDICTION
  // Decision of one operation by the rules of the specification, applied in
  // stream order.
  function info_t predict(op_t op);
    info_t info = '0;
    logic [3:0] op_type = op[`OB_OP_TYPE];
    int inst = int'(op[`OB_OP_INST]);
    int bucket = int'(op[`OB_OP_BUCKET]);
    key_t key = make_key(inst, op[`OB_OP_ID], op[`OB_OP_INC]);
    logic [31:0] qty = op[`OB_OP_QTY];
    bit accepted = op[`OB_OP_IS_MSG] && (op[`OB_OP_REJ] == `OB_R_NONE);
    order_t order;

    info[`OB_DEC_REJ] = op[`OB_OP_REJ];
    info[`OB_DEC_SIDE] = op[`OB_OP_SIDE];

    if (accepted && (op_type == `OB_T_CLEAR || op_type == `OB_T_SNAP_BEGIN)) begin
      logic [IncW-1:0] old_inc = op[`OB_OP_INC] - 1'b1;
      key_t gone[$];
      foreach (orders[k]) if (key_inst(k) == inst && k[IncW-1:0] == old_inc) gone.push_back(k);
      foreach (gone[g]) begin
        order = orders[gone[g]];
        if (order.in_cam) cam_live--;
        else bucket_live[order.bucket]--;
        live_remove(gone[g], order.bucket % 2);
        orders.delete(gone[g]);
      end
    end

    if (!accepted || !op[`OB_OP_USE_OTAB]) return info;

    case (op_type)
      `OB_T_ADD, `OB_T_SNAP_LEVEL: begin
        if (orders.exists(key)) begin
          info[`OB_DEC_REJ] = `OB_R_DUP_ORDER;
        end else begin
          if (!bucket_live.exists(bucket)) bucket_live[bucket] = 0;
          order.side = op[`OB_OP_SIDE];
          order.price = op[`OB_OP_PRICE];
          order.qty = qty;
          order.bucket = bucket;
          order.in_cam = bucket_live[bucket] >= Ways;
          if (order.in_cam && cam_live >= CamEntries) begin
            info[`OB_DEC_REJ] = `OB_R_TABLE_FULL;
          end else begin
            if (order.in_cam) cam_live++;
            else bucket_live[bucket]++;
            orders[key] = order;
            live_add(key, bucket % 2);
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = order.price;
            info[`OB_DEC_ADD_QTY] = qty;
          end
        end
      end

      `OB_T_MODIFY, `OB_T_EXECUTE, `OB_T_CANCEL, `OB_T_DELETE: begin
        if (!orders.exists(key)) begin
          info[`OB_DEC_REJ] = `OB_R_UNKNOWN;
        end else begin
          order = orders[key];
          info[`OB_DEC_SIDE] = order.side;
          if (op_type == `OB_T_MODIFY) begin
            info[`OB_DEC_SUB_V] = 1'b1;
            info[`OB_DEC_SUB_CNT] = 1'b1;
            info[`OB_DEC_SUB_PRICE] = order.price;
            info[`OB_DEC_SUB_QTY] = order.qty;
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = op[`OB_OP_PRICE];
            info[`OB_DEC_ADD_QTY] = qty;
            order.price = op[`OB_OP_PRICE];
            order.qty = qty;
            orders[key] = order;
          end else if (op_type != `OB_T_DELETE && qty > order.qty) begin
            info[`OB_DEC_REJ] = `OB_R_BAD_QTY;
          end else begin
            bit gone = (op_type == `OB_T_DELETE) || (qty == order.qty);
            info[`OB_DEC_SUB_V] = 1'b1;
            info[`OB_DEC_SUB_CNT] = gone;
            info[`OB_DEC_SUB_PRICE] = order.price;
            info[`OB_DEC_SUB_QTY] = (op_type == `OB_T_DELETE) ? order.qty : qty;
            if (gone) begin
              if (order.in_cam) cam_live--;
              else bucket_live[order.bucket]--;
              live_remove(key, order.bucket % 2);
              orders.delete(key);
            end else begin
              order.qty = order.qty - qty;
              orders[key] = order;
            end
          end
        end
      end

      default: begin
      end
    endcase
    return info;
  endfunction

  // PURGE TABLE
  // Reservation at issue, commit visible in T4, retirement once a full walk
  // lap has been issued after the last CLEAR and has passed T3.
  function int purge_find(int inst);
    for (int entry = 0; entry < Purge; entry++) if (pv[entry] && pi[entry] == inst) return entry;
    return -1;
  endfunction

  function int purge_free();
    for (int entry = 0; entry < Purge; entry++) if (!pv[entry]) return entry;
    return -1;
  endfunction

  function bit clear_allowed(int inst);
    int entry = purge_find(inst);
    if (entry >= 0) return p_reserved[entry] < DeadCap;
    return purge_free() >= 0;
  endfunction

  function void pack_purge();
    for (int entry = 0; entry < Purge; entry++) begin
      purge_valid[entry] = pv[entry];
      purge_inst[entry*InstW+:InstW] = pi[entry][InstW-1:0];
      purge_base[entry*IncW+:IncW] = pb[entry];
      purge_dead[entry*IncW+:IncW] = pd[entry][IncW-1:0];
    end
  endfunction

  function void purge_issue(op_t op, longint cycle);
    int inst = int'(op[`OB_OP_INST]);
    bit is_clear = op[`OB_OP_IS_MSG] && (op[`OB_OP_REJ] == `OB_R_NONE) &&
        (op[`OB_OP_TYPE] == `OB_T_CLEAR || op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN);
    bit is_walk = !op[`OB_OP_IS_MSG] && op[`OB_OP_USE_OTAB] && (op[`OB_OP_KIND] == `OB_K_WALK);
    if (is_clear) begin
      int entry = purge_find(inst);
      if (entry < 0) begin
        entry = purge_free();
        if (entry < 0) begin
          $error("tb_otab: CLEAR issued with the purge table full");
          errors++;
          return;
        end
        pv[entry] = 1'b1;
        pi[entry] = inst;
        pb[entry] = op[`OB_OP_INC] - 1'b1;
        pd[entry] = 0;
        p_reserved[entry] = 0;
      end
      if (p_reserved[entry] >= DeadCap) begin
        $error("tb_otab: CLEAR of %0d beyond the dead range limit", inst);
        errors++;
      end
      p_reserved[entry]++;
      p_visits[entry] = 0;
      p_retire_due[entry] = -1;
      commit_events.push_back('{due: cycle + 4, entry: entry});
    end
    if (is_walk) begin
      for (int entry = 0; entry < Purge; entry++) begin
        if (pv[entry] && p_retire_due[entry] < 0) begin
          p_visits[entry]++;
          if (p_visits[entry] >= Buckets) p_retire_due[entry] = cycle + 4;
        end
      end
    end
  endfunction

  function void purge_tick(longint cycle);
    while (commit_events.size() > 0 && commit_events[0].due <= cycle) begin
      pd[commit_events[0].entry]++;
      void'(commit_events.pop_front());
    end
    for (int entry = 0; entry < Purge; entry++) begin
      if (pv[entry] && p_retire_due[entry] >= 0 && p_retire_due[entry] <= cycle &&
          pd[entry] == p_reserved[entry]) begin
        pv[entry] = 1'b0;
        pd[entry] = 0;
        p_reserved[entry] = 0;
      end
    end
    pack_purge();
  endfunction

  function bit purge_busy();
    foreach (pv[entry]) if (pv[entry]) return 1'b1;
    return 1'b0;
  endfunction

  // RANDOM TRAFFIC
  function op_t random_new_add(int bank, bit snapshot);
    int inst = rnd_below(Insts);
    logic [63:0] id = 64'(rnd_below(id_pool));
    name_t name = {inst[15:0], id};
    if (!key_bucket.exists(name)) begin
      int row = (hot_rows > 0 && chance(15)) ? rnd_below(hot_rows) : rnd_below(BankRows);
      key_bucket[name] = row * 2 + bank;
    end
    if (key_bucket[name] % 2 != bank) return '0;
    last_key[bank] = make_key(inst, id, inst_inc[inst]);
    return order_op(snapshot ? `OB_T_SNAP_LEVEL : `OB_T_ADD, inst, id, rnd_below(2) == 1,
                    32'(100 + rnd_below(50)), 32'(1 + rnd_below(20)));
  endfunction

  function op_t random_live_op(int bank);
    key_t key;
    order_t order;
    logic [31:0] qty;
    logic [3:0] op_type;
    op_t op;
    int pick = rnd_below(100);
    if (live_list[bank].size() == 0) return '0;
    key = live_list[bank][rnd_below(live_list[bank].size())];
    if (chance(30) && orders.exists(last_key[bank])) key = last_key[bank];
    last_key[bank] = key;
    order = orders[key];
    if (pick < 40) op_type = `OB_T_EXECUTE;
    else if (pick < 55) op_type = `OB_T_CANCEL;
    else if (pick < 75) op_type = `OB_T_DELETE;
    else if (pick < 92) op_type = `OB_T_MODIFY;
    else op_type = `OB_T_ADD;
    case (rnd_below(4))
      0: qty = order.qty;
      1: qty = order.qty + 1;
      default: qty = 32'(1 + rnd_below(int'(order.qty)));
    endcase
    op = order_op(op_type, key_inst(key), key[66:3], rnd_below(2) == 1,
                  (op_type == `OB_T_MODIFY && chance(50)) ? order.price : 32'(100 + rnd_below(50)),
                  qty);
    // A wrong incarnation never falls in a dead range, because the bench
    // keeps at most six dead incarnations per instrument.
    if (op_type != `OB_T_ADD && chance(3)) op[`OB_OP_INC] = op[`OB_OP_INC] + 1'b1;
    return op;
  endfunction

  // One cycle of random traffic for the bank of the given phase; returns 0
  // for an idle cycle.
  function op_t random_cycle(int bank, output bit valid);
    op_t op = '0;
    int pick = rnd_below(100);
    int live = live_list[0].size() + live_list[1].size();
    valid = 1'b1;
    if (pick < 4) begin
      valid = 1'b0;
    end else if (pick < 22 && walk_cursor % 2 == bank) begin
      op = walk_op();
    end else if (pick < 27) begin
      op = filler_op();
    end else if (pick < 29) begin
      int inst = rnd_below(Insts);
      if (clear_allowed(inst)) op = clear_op(inst, chance(50) ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN);
    end else if (pick < 32) begin
      op = random_new_add(bank, 1'b0);
      if (op != '0) op[`OB_OP_REJ] = 4'(1 + rnd_below(`OB_REASONS));
    end else if (pick < 62 - (live > live_target ? 25 : 0)) begin
      op = random_new_add(bank, chance(15));
    end else begin
      op = random_live_op(bank);
      if (op == '0) op = random_new_add(bank, 1'b0);
    end
    if (op == '0) valid = 1'b0;
    return op;
  endfunction

endclass

module tb_otab;

  localparam int Ways = `OB_WAYS;
  localparam int Buckets = `OB_BUCKETS;
  localparam int CamEntries = `OB_CAM;
  localparam int Purge = `OB_PURGE;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int BankRows = `OB_BANK_ROWS;
  localparam int BucketBits = `OB_WAYS * `OB_SLOT_W;
  // Cycles from the lookup to the cam_used change it causes
  localparam longint CamUsedLag = 5;
  // Lookup to raw decision, and frame to book bus
  localparam longint LookupToDecision = 3;
  localparam longint FrameToBook = 4;

  typedef struct {
    longint cycle;  // frame F
    longint read;   // lookup cycle, F or F+1
    op_t    op;
    info_t  info;
  } expect_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = !clk;

  logic book_rst = 1'b1;
  logic phase = 1'b0;
  logic iss_valid = 1'b0;
  op_t iss_op = '0;
  logic [Purge-1:0] purge_valid = '0;
  logic [Purge*InstW-1:0] purge_inst = '0;
  logic [Purge*IncW-1:0] purge_base = '0;
  logic [Purge*IncW-1:0] purge_dead = '0;
  wire dec_valid;
  op_t dec_op;
  info_t dec_info;
  wire bk_valid;
  op_t bk_op;
  info_t bk_info;
  wire [`OB_CAM_W:0] cam_used;
  wire init_done;

  ob_otab dut (
      .clk        (clk),
      .book_rst   (book_rst),
      .phase      (phase),
      .iss_valid  (iss_valid),
      .iss_op     (iss_op),
      .purge_valid(purge_valid),
      .purge_inst (purge_inst),
      .purge_base (purge_base),
      .purge_dead (purge_dead),
      .dec_valid  (dec_valid),
      .dec_op     (dec_op),
      .dec_info   (dec_info),
      .bk_valid   (bk_valid),
      .bk_op      (bk_op),
      .bk_info    (bk_info),
      .cam_used   (cam_used),
      .init_done  (init_done)
  );

  // BENCH STATE
  otab_model m;
  longint cycle = 0;
  longint release_cycle = 0;
  longint watchdog_limit = 0;
  bit cur_phase = 1'b0;
  bit late_last = 1'b0;  // the operation of the previous frame reads in this cycle
  bit fill_mode = 1'b0;
  int late_reads = 0;
  int errors = 0;
  int checked = 0;
  int checked_bk = 0;
  int forwards = 0;
  int t1_commit_cases = 0;
  int t2_commit_cases = 0;
  int reject_count[int];
  expect_t expected[$];
  expect_t expected_bk[$];
  int cam_level[longint];

  // DRIVER
  // The frame rules: a table operation reads its bank in F when the phase
  // equals the bank and in F+1 otherwise, and any other operation takes F+1
  // only behind a late one.
  function automatic bit frame_late(op_t op);
    return op[`OB_OP_USE_OTAB] ? (op[`OB_OP_BANK] != cur_phase) : late_last;
  endfunction

  function automatic bit frame_ok(op_t op);
    return !(op[`OB_OP_USE_OTAB] && op[`OB_OP_BANK] == cur_phase && late_last);
  endfunction

  // Called at a rising edge, drives one cycle and waits for the next edge.
  task automatic drive(bit valid, op_t op);
    longint read;
    int live_before;
    bit late;
    expect_t want;
    m.purge_tick(cycle);
    late = valid && frame_late(op);
    read = late ? cycle + 1 : cycle;
    live_before = m.cam_live;
    if (valid) begin
      if (!frame_ok(op)) begin
        $error("tb_otab: bench broke the frame rule");
        errors++;
      end
      if (late && op[`OB_OP_USE_OTAB]) late_reads++;
      m.purge_issue(op, read);
      m.pack_purge();
      want = '{cycle: cycle, read: read, op: op, info: m.predict(op)};
      expected.push_back(want);
      expected_bk.push_back(want);
    end
    purge_valid <= m.purge_valid;
    purge_inst <= m.purge_inst;
    purge_base <= m.purge_base;
    purge_dead <= m.purge_dead;
    iss_valid <= valid;
    iss_op <= op;
    phase <= cur_phase;
    cam_level[cycle] = late ? live_before : m.cam_live;
    cur_phase = !cur_phase;
    late_last = late;
    @(posedge clk);
    cycle++;
  endtask

  // Issue one operation at the first cycle the frame rules allow.
  task automatic send(op_t op);
    while (!frame_ok(op)) begin
      drive(fill_mode, m.filler_op());
    end
    drive(1'b1, op);
  endtask

  task automatic idle(int count);
    repeat (count) drive(1'b0, '0);
  endtask

  // The next frame has the given phase and a free lookup.
  task automatic align(bit phase);
    while (cur_phase != phase || late_last) drive(1'b0, '0);
  endtask

  task automatic drain();
    idle(7);
    if (expected.size() != 0 || expected_bk.size() != 0) begin
      $error("tb_otab: %0d decisions and %0d book-bus operations missing after drain",
             expected.size(), expected_bk.size());
      errors++;
      expected.delete();
      expected_bk.delete();
    end
  endtask

  task automatic add_at(int inst, logic [63:0] id, int bucket, logic [31:0] price = 1000,
                        logic [31:0] qty = 10, logic side = 1'b1);
    m.key_bucket[{inst[15:0], id}] = bucket;
    send(m.order_op(`OB_T_ADD, inst, id, side, price, qty));
  endtask

  task automatic msg(logic [3:0] op_type, int inst, logic [63:0] id, logic [31:0] price = 0,
                     logic [31:0] qty = 0);
    send(m.order_op(op_type, inst, id, m.rnd_below(2) == 1, price, qty));
  endtask

  task automatic clear(int inst, logic [3:0] op_type = `OB_T_CLEAR);
    if (!m.clear_allowed(inst)) begin
      $error("tb_otab: directed CLEAR of %0d not allowed by the purge table", inst);
      errors++;
    end
    send(m.clear_op(inst, op_type));
  endtask

  task automatic walk_lap();
    repeat (Buckets) send(m.walk_op());
  endtask

  // RESET
  task automatic book_reset();
    book_rst  <= 1'b1;
    iss_valid <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      cycle++;
    end
    expected.delete();
    expected_bk.delete();
    cam_level.delete();
    m.reset();
    purge_valid <= m.purge_valid;
    book_rst <= 1'b0;
    release_cycle = cycle;
    cur_phase = 1'b0;
    late_last = 1'b0;
    while (!init_done) drive(1'b0, '0);
  endtask

  // MONITOR
  // Shadow of the last image written to every bucket, to show that the T1
  // image is never older than the latest write.
  logic [BucketBits-1:0] shadow[int];

  always @(negedge clk) begin
    int key;
    logic [BucketBits-1:0] latest;
    expect_t want;
    if (!book_rst) begin
      if (dut.t1_touch_reg) begin
        key = int'(dut.t1_row) * 2 + int'(dut.t1_bank);
        if (dut.t3_we_reg && dut.t3_bank_reg == dut.t1_bank && dut.t3_row_reg == dut.t1_row) begin
          latest = dut.t3_image_reg;
        end else if (shadow.exists(key)) begin
          latest = shadow[key];
        end else begin
          $error("tb_otab: bucket %0d read before any write", key);
          errors++;
          latest = 'x;
        end
        if (dut.t1_bucket !== latest) begin
          $error("tb_otab: stale image of bucket %0d used in T1 at cycle %0d", key, cycle);
          errors++;
        end
        if (dut.t1_forward) forwards++;
        if (dut.t3_commit_reg) t1_commit_cases++;
        if (dut.t2_commit_reg) t2_commit_cases++;
      end
      if (dut.init_busy_reg) begin
        shadow[int'(dut.init_row_reg)*2] = '0;
        shadow[int'(dut.init_row_reg)*2+1] = '0;
      end else if (dut.t3_we_reg) begin
        shadow[int'(dut.t3_row_reg)*2+int'(dut.t3_bank_reg)] = dut.t3_image_reg;
      end

      // raw decisions, in lookup order
      if (dec_valid) begin
        if (expected.size() == 0) begin
          $error("tb_otab: unexpected decision at cycle %0d", cycle);
          errors++;
        end else begin
          want = expected.pop_front();
          checked++;
          if (want.read + LookupToDecision != cycle) begin
            $error("tb_otab: decision of frame %0d (lookup %0d) arrived at %0d", want.cycle,
                   want.read, cycle);
            errors++;
          end
          if (dec_op !== want.op) begin
            $error("tb_otab: dec_op differs for the op of frame %0d", want.cycle);
            errors++;
          end
          if (dec_info !== want.info) begin
            $error("tb_otab: op of frame %0d type %0d id %0h: dec_info %h, expected %h",
                   want.cycle, want.op[`OB_OP_TYPE], want.op[`OB_OP_ID], dec_info, want.info);
            errors++;
          end
          if (!reject_count.exists(int'(dec_info[`OB_DEC_REJ])))
            reject_count[int'(dec_info[`OB_DEC_REJ])] = 0;
          reject_count[int'(dec_info[`OB_DEC_REJ])]++;
        end
      end
      if (expected.size() > 0 && expected[0].read + LookupToDecision < cycle) begin
        $error("tb_otab: decision of frame %0d missing", expected[0].cycle);
        errors++;
        void'(expected.pop_front());
      end

      // book bus, in frame order at F+4
      if (bk_valid) begin
        if (expected_bk.size() == 0) begin
          $error("tb_otab: unexpected book-bus operation at cycle %0d", cycle);
          errors++;
        end else begin
          want = expected_bk.pop_front();
          checked_bk++;
          if (want.cycle + FrameToBook != cycle) begin
            $error("tb_otab: book bus of frame %0d arrived at %0d", want.cycle, cycle);
            errors++;
          end
          if (bk_op !== want.op || bk_info !== want.info) begin
            $error("tb_otab: book bus of frame %0d: info %h, expected %h", want.cycle, bk_info,
                   want.info);
            errors++;
          end
        end
      end
      if (expected_bk.size() > 0 && expected_bk[0].cycle + FrameToBook < cycle) begin
        $error("tb_otab: book bus of frame %0d missing", expected_bk[0].cycle);
        errors++;
        void'(expected_bk.pop_front());
      end

      // occupancy
      if (cycle >= release_cycle + CamUsedLag && cam_level.exists(cycle - CamUsedLag)) begin
        if (int'(cam_used) != cam_level[cycle-CamUsedLag]) begin
          $error("tb_otab: cam_used %0d, expected %0d at cycle %0d", cam_used,
                 cam_level[cycle-CamUsedLag], cycle);
          errors++;
        end
      end

      if (errors + m.errors > 20) $fatal(1, "tb_otab: FAIL, too many errors");
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (watchdog_limit > 0 && cycle > watchdog_limit)
      $fatal(1, "tb_otab: FAIL, watchdog at cycle %0d", cycle);
  end

  // DIRECTED TESTS
  task automatic expect_count(string what, int got, int floor);
    if (got < floor) begin
      $error("tb_otab: %s seen %0d times, expected at least %0d", what, got, floor);
      errors++;
    end
  endtask

  function automatic int rejects(logic [3:0] code);
    return reject_count.exists(int'(code)) ? reject_count[int'(code)] : 0;
  endfunction

  // Same-bucket operations two cycles apart
  task automatic test_same_bucket();
    logic [63:0] id = m.fresh_id();
    int bucket = 2 * m.rnd_below(BankRows);
    int forwards_before = forwards;
    fill_mode = 1'b1;
    add_at(0, id, bucket, 1000, 50, 1'b0);
    msg(`OB_T_EXECUTE, 0, id, 0, 20);
    msg(`OB_T_CANCEL, 0, id, 0, 40);
    msg(`OB_T_EXECUTE, 0, id, 0, 30);
    msg(`OB_T_EXECUTE, 0, id, 0, 1);
    add_at(0, id, bucket, 990, 7, 1'b1);
    add_at(0, id, bucket, 980, 8, 1'b0);
    msg(`OB_T_DELETE, 0, id);
    add_at(0, id, bucket, 970, 9, 1'b0);
    msg(`OB_T_MODIFY, 0, id, 1010, 5);
    msg(`OB_T_MODIFY, 0, id, 1010, 6);
    msg(`OB_T_CANCEL, 0, id, 0, 2);
    msg(`OB_T_DELETE, 0, id);
    msg(`OB_T_DELETE, 0, id);
    fill_mode = 1'b0;
    drain();
    expect_count("forwarded images", forwards - forwards_before, 10);
  endtask

  // Bucket full, then CAM, then TABLE_FULL, and reuse of freed ways and entries
  task automatic test_bucket_cam();
    logic [63:0] in_way[$];
    logic [63:0] in_cam[$];
    logic [63:0] id;
    int bucket_a = 0;
    int bucket_b = 1;
    int full_before = rejects(`OB_R_TABLE_FULL);
    for (int way = 0; way < Ways; way++) begin
      id = m.fresh_id();
      in_way.push_back(id);
      add_at(1, id, bucket_a, 500 + way, 3);
      add_at(1, m.fresh_id(), bucket_b, 600 + way, 4);
    end
    for (int entry = 0; entry < CamEntries; entry++) begin
      id = m.fresh_id();
      in_cam.push_back(id);
      add_at(1, id, bucket_a, 700 + entry, 5);
    end
    add_at(1, m.fresh_id(), bucket_a);
    add_at(1, m.fresh_id(), bucket_b);
    msg(`OB_T_EXECUTE, 1, in_cam[0], 0, 2);
    msg(`OB_T_MODIFY, 1, in_cam[0], 777, 9);
    msg(`OB_T_CANCEL, 1, in_cam[0], 0, 10);
    add_at(1, in_cam[0], bucket_a);

    // way freed and taken by the next op of the bucket
    msg(`OB_T_DELETE, 1, in_way[1]);
    add_at(1, m.fresh_id(), bucket_a);
    add_at(1, m.fresh_id(), bucket_a);

    // CAM entry freed in T3 while the next op of the other bank decides
    align(0);
    msg(`OB_T_DELETE, 1, in_cam[CamEntries-1]);
    add_at(1, m.fresh_id(), bucket_b);
    add_at(1, m.fresh_id(), bucket_a);

    // last CAM entry taken in T3 while the other bank decides
    msg(`OB_T_EXECUTE, 1, in_cam[0], 0, 9);
    add_at(1, m.fresh_id(), bucket_a);
    add_at(1, m.fresh_id(), bucket_b);
    add_at(1, m.fresh_id(), bucket_a);
    drain();
    expect_count("TABLE_FULL", rejects(`OB_R_TABLE_FULL) - full_before, 6);
  endtask

  // CAM filled from two buckets, then every full bucket rejects
  task automatic test_cam_full();
    int full_before = rejects(`OB_R_TABLE_FULL);
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int way = 0; way < Ways; way++) add_at(0, m.fresh_id(), bucket);
    end
    for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), entry % 2);
    for (int bucket = 2; bucket < 4; bucket++) begin
      for (int way = 0; way < Ways; way++) add_at(1, m.fresh_id(), bucket);
    end
    for (int bucket = 0; bucket < 4; bucket++) add_at(1, m.fresh_id(), bucket);
    drain();
    expect_count("TABLE_FULL", rejects(`OB_R_TABLE_FULL) - full_before, 4);
  endtask

  // Walk visits free dead slots, shown after the purge entry retires
  task automatic test_walk();
    int bucket = 1;
    logic [63:0] ids[$];
    for (int way = 0; way < Ways; way++) begin
      ids.push_back(m.fresh_id());
      add_at(1, ids[way], bucket);
    end
    clear(1);
    msg(`OB_T_EXECUTE, 1, ids[0], 0, 1);
    walk_lap();
    idle(8);
    if (m.purge_busy()) begin
      $error("tb_otab: purge entry did not retire after a lap");
      errors++;
    end
    for (int way = 0; way < Ways; way++) add_at(0, m.fresh_id(), bucket);
    for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), bucket);
    add_at(0, m.fresh_id(), bucket);
    drain();

    // walk visits between messages of the same bucket
    fill_mode = 1'b1;
    clear(0);
    m.walk_cursor = bucket;
    send(m.walk_op());
    add_at(1, m.fresh_id(), bucket);
    m.walk_cursor = bucket;
    send(m.walk_op());
    add_at(1, m.fresh_id(), bucket);
    fill_mode = 1'b0;
    drain();
  endtask

  // CLEAR commit seen by the ops right behind it, one to four cycles later
  task automatic test_clear_commit();
    int bucket_x = 2;
    int bucket_y = 3;
    logic [63:0] old_ids[$];
    logic [63:0] id;
    int t1_before = t1_commit_cases;
    int t2_before = t2_commit_cases;
    for (int offset = 1; offset <= 4; offset++) begin
      old_ids.delete();
      for (int way = 0; way < Ways; way++) begin
        id = m.fresh_id();
        old_ids.push_back(id);
        add_at(0, id, bucket_x % Buckets);
      end
      for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), bucket_x % Buckets);
      for (int way = 0; way < Ways; way++) add_at(1, m.fresh_id(), bucket_y % Buckets);

      // ADD of the cleared instrument into the dead ways
      align(((bucket_x % 2) + offset) % 2 == 1);
      clear(0);
      idle(offset - 1);
      add_at(0, m.fresh_id(), bucket_x % Buckets);
      msg(`OB_T_EXECUTE, 0, old_ids[0], 0, 1);
      for (int way = 1; way < Ways; way++) add_at(0, m.fresh_id(), bucket_x % Buckets);
      add_at(0, m.fresh_id(), bucket_x % Buckets);
      drain();

      // ADD of another instrument into the killed CAM entries
      for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), bucket_x % Buckets);
      align(((bucket_y % 2) + offset) % 2 == 1);
      clear(0);
      idle(offset - 1);
      add_at(1, m.fresh_id(), bucket_y % Buckets);
      drain();
      book_reset();
    end
    expect_count("commit in T3 during a lookup", t1_commit_cases - t1_before, 2);
    expect_count("commit in T2 during a lookup", t2_commit_cases - t2_before, 2);
  endtask

  // Several CLEARs of one instrument, so the dead range spans incarnations
  task automatic test_dead_range();
    int bucket = 0;
    for (int round = 0; round < 3; round++) begin
      for (int way = 0; way < Ways / 2; way++) add_at(1, m.fresh_id(), bucket);
      clear(1, round % 2 == 0 ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN);
      idle(m.rnd_below(4));
    end
    for (int way = 0; way < Ways + CamEntries + 1; way++) add_at(1, m.fresh_id(), bucket);
    drain();
  endtask

  // Incarnation mismatch misses the live order
  task automatic test_incarnation();
    logic [63:0] id = m.fresh_id();
    logic [3:0] types[3] = '{`OB_T_EXECUTE, `OB_T_MODIFY, `OB_T_DELETE};
    op_t op;
    add_at(0, id, 2 % Buckets, 1200, 40);
    for (int step = 0; step < 3; step++) begin
      op = m.order_op(types[step], 0, id, 1'b0, 1300, 5);
      op[`OB_OP_INC] = op[`OB_OP_INC] + 3'(1 + step);
      send(op);
    end
    add_at(1, id, 2 % Buckets, 1200, 1);
    msg(`OB_T_EXECUTE, 0, id, 0, 40);
    msg(`OB_T_EXECUTE, 1, id, 0, 1);
    drain();
  endtask

  // RANDOM TEST
  task automatic test_random(int ops);
    int sent = 0;
    bit valid;
    op_t op;
    while (sent < ops) begin
      // Any bank may go in a frame, except the phase bank behind a late read.
      op = m.random_cycle(late_last ? int'(!cur_phase) : m.rnd_below(2), valid);
      if (valid) sent++;
      drive(valid, op);
    end
    drain();
  endtask

  // MAIN
  initial begin
    automatic int seed = 1;
    automatic int random_ops = 20000;
    automatic string mode = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", random_ops));
    void'($value$plusargs("mode=%s", mode));
    m = new(seed);
    watchdog_limit = 64'(BankRows) * 40 + 64'(random_ops) * 4 + 200000;
    $display("tb_otab: seed %0d mode %s, %0d buckets of %0d ways, %0d CAM entries", seed, mode,
             Buckets, Ways, CamEntries);

    @(posedge clk);
    cycle++;
    book_reset();
    if (mode == "all" || mode == "directed") begin
      test_same_bucket();
      book_reset();
      test_bucket_cam();
      book_reset();
      test_cam_full();
      book_reset();
      test_walk();
      book_reset();
      test_dead_range();
      book_reset();
      test_incarnation();
      book_reset();
      test_clear_commit();
    end
    if (mode == "all" || mode == "random") begin
      test_random(random_ops);
    end

    errors += m.errors;
    $display("tb_otab: %0d decisions and %0d book-bus operations checked, %0d late reads",
             checked, checked_bk, late_reads);
    $display("tb_otab: %0d forwarded images, %0d errors", forwards, errors);
    if (late_reads == 0 || checked_bk != checked) begin
      $error("tb_otab: %0d late reads, %0d book-bus operations for %0d decisions", late_reads,
             checked_bk, checked);
      errors++;
    end
    foreach (reject_count[code]) $display("tb_otab:   reason %0d: %0d", code, reject_count[code]);
    if (checked == 0) $fatal(1, "tb_otab: FAIL, nothing was checked");
    if (errors != 0) $fatal(1, "tb_otab: FAIL");
    $display("tb_otab: PASS");
    $finish;
  end

endmodule
