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

// Reference model of the order table and the stimulus source. It knows the
// operations in stream order only and nothing of the pipeline inside. The
// purge table is an input of the order table, so the model takes the table
// that the order table sees in the lookup cycle of each operation.
class otab_model;
  localparam int Ways = `OB_WAYS;
  localparam int Buckets = `OB_BUCKETS;
  localparam int CamEntries = `OB_CAM;
  localparam int Purge = `OB_PURGE;
  localparam int Insts = `OB_INST;
  localparam int IncW = `OB_INC_W;
  localparam int IncVals = `OB_INC_VALS;
  localparam int BankRows = `OB_BANK_ROWS;

  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;
  int errors = 0;

  // table in stream order
  order_t orders[key_t];
  order_t doubled[key_t];  // CAM copies placed beside a bucket copy by the bench
  key_t bucket_slots[int][$];  // keys held in the ways, live or dead
  int cam_live = 0;
  int key_bucket[name_t];
  logic [IncW-1:0] inst_inc[Insts];

  // purge table in the lookup cycle of the operation being predicted
  int table_inst[Purge];
  logic [IncVals-1:0] table_mask[Purge];

  // live keys per bank, for picking targets
  key_t live_list[2][$];
  int live_pos[key_t];

  key_t last_key[2];  // last order key used in each bank
  int id_pool;
  int hot_rows;
  int live_target;
  int next_id = 1;

  // what the predictions met
  int own_reuse = 0;  // ADD into a way of its own cleared incarnation
  int other_taken = 0;  // dead slot of another instrument not yet in the table
  int other_reuse = 0;  // dead slot of another instrument freed through the table
  int walk_drops = 0;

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
  // Incarnations restart at zero with the book, as the instrument state does.
  function void reset();
    orders.delete();
    doubled.delete();
    bucket_slots.delete();
    key_bucket.delete();
    live_list[0].delete();
    live_list[1].delete();
    live_pos.delete();
    cam_live = 0;
    foreach (inst_inc[inst]) inst_inc[inst] = '0;
    foreach (table_inst[entry]) begin
      table_inst[entry] = -1;
      table_mask[entry] = '0;
    end
  endfunction

  // KEYS
  function key_t make_key(int inst, logic [63:0] id, logic [IncW-1:0] inc);
    return {inst[15:0], id, inc};
  endfunction

  function int key_inst(key_t key);
    return int'(key[82:67]);
  endfunction

  function logic [IncW-1:0] key_inc(key_t key);
    return key[IncW-1:0];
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

  function op_t walk_op(int bucket);
    return make_op(4'(rnd()), `OB_R_NONE, 1'b0, `OB_K_WALK, 1'b1, rnd_below(Insts), bucket,
                   rnd_below(2) == 1, 3'(rnd()), {rnd(), rnd()}, rnd(), rnd());
  endfunction

  function op_t filler_op();
    logic [3:0] types[4] = '{`OB_T_EPOCH, `OB_T_SNAP_END, `OB_T_ADD, `OB_T_EXECUTE};
    logic [3:0] rej = chance(50) ? 4'(1 + rnd_below(`OB_REASONS)) : `OB_R_NONE;
    int inst = rnd_below(Insts);
    return make_op(types[rnd_below(4)], rej, 1'b1, `OB_K_WALK, 1'b0, inst, rnd_below(Buckets),
                   rnd_below(2) == 1, inst_inc[inst], {rnd(), rnd()}, rnd(), rnd());
  endfunction

  // DEAD SLOTS
  function bit in_table(key_t key);
    foreach (table_inst[entry])
    if (table_inst[entry] == key_inst(key) && table_mask[entry][key_inc(key)]) return 1'b1;
    return 1'b0;
  endfunction

  // A way that holds no live order is free for the operation when it is the
  // operation's own instrument with another incarnation, or when the purge
  // table holds its instrument and incarnation.
  function bit dead_for(op_t op, key_t key);
    bit own = op[`OB_OP_IS_MSG] && key_inst(key) == int'(op[`OB_OP_INST]);
    if (orders.exists(key)) begin
      if (in_table(key)) begin
        $error("tb_otab: purge table marks live order %0d/%0h dead", key_inst(key), key[66:3]);
        errors++;
      end
      return 1'b0;
    end
    if (own && key_inc(key) == op[`OB_OP_INC]) begin
      $error("tb_otab: incarnation %0d of instrument %0d wrapped onto a slot still held",
             key_inc(key), key_inst(key));
      errors++;
    end
    return (own && key_inc(key) != op[`OB_OP_INC]) || in_table(key);
  endfunction

  // The ways after a write of the bucket, which drops every slot dead for
  // the writer.
  function void drop_dead(op_t op, int bucket);
    key_t kept[$];
    if (!bucket_slots.exists(bucket)) return;
    foreach (bucket_slots[bucket][k]) begin
      if (!dead_for(op, bucket_slots[bucket][k])) kept.push_back(bucket_slots[bucket][k]);
      else if (!op[`OB_OP_IS_MSG]) walk_drops++;
    end
    bucket_slots[bucket] = kept;
  endfunction

  function int free_ways(op_t op, int bucket);
    int free = Ways;
    if (!bucket_slots.exists(bucket)) return free;
    foreach (bucket_slots[bucket][k]) begin
      key_t key = bucket_slots[bucket][k];
      if (!dead_for(op, key)) begin
        free--;
        if (!orders.exists(key)) other_taken++;
      end else if (key_inst(key) == int'(op[`OB_OP_INST])) begin
        own_reuse++;
      end else begin
        other_reuse++;
      end
    end
    return free;
  endfunction

  function void remove_key(key_t key, int bucket);
    foreach (bucket_slots[bucket][k]) begin
      if (bucket_slots[bucket][k] == key) begin
        bucket_slots[bucket].delete(k);
        return;
      end
    end
  endfunction

  function int dead_slots(int bucket);
    int count = 0;
    if (!bucket_slots.exists(bucket)) return 0;
    foreach (bucket_slots[bucket][k]) if (!orders.exists(bucket_slots[bucket][k])) count++;
    return count;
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

    if (!op[`OB_OP_IS_MSG] && op[`OB_OP_USE_OTAB] && op[`OB_OP_KIND] == `OB_K_WALK) begin
      drop_dead(op, bucket);
      return info;
    end

    // CLEAR: the orders of the old incarnation are dead, and their CAM
    // entries are free at once
    if (accepted && (op_type == `OB_T_CLEAR || op_type == `OB_T_SNAP_BEGIN)) begin
      logic [IncW-1:0] old_inc = op[`OB_OP_INC] - 1'b1;
      key_t gone[$];
      foreach (orders[k]) if (key_inst(k) == inst && key_inc(k) == old_inc) gone.push_back(k);
      foreach (gone[g]) begin
        order = orders[gone[g]];
        if (order.in_cam) cam_live--;
        live_remove(gone[g], order.bucket % 2);
        orders.delete(gone[g]);
      end
    end

    if (!accepted || !op[`OB_OP_USE_OTAB]) return info;

    // A key in a bucket and in the CAM is an integrity fault. The bucket copy
    // decides, and a rejected ADD names its side.
    if (doubled.exists(key)) info[`OB_DEC_FAULT] = 1'b1;

    case (op_type)
      `OB_T_ADD, `OB_T_SNAP_LEVEL: begin
        if (orders.exists(key)) begin
          info[`OB_DEC_REJ] = `OB_R_DUP_ORDER;
          if (doubled.exists(key)) info[`OB_DEC_SIDE] = orders[key].side;
        end else begin
          order.side = op[`OB_OP_SIDE];
          order.price = op[`OB_OP_PRICE];
          order.qty = qty;
          order.bucket = bucket;
          order.in_cam = free_ways(op, bucket) == 0;
          if (order.in_cam && cam_live >= CamEntries) begin
            info[`OB_DEC_REJ] = `OB_R_TABLE_FULL;
          end else begin
            if (order.in_cam) begin
              cam_live++;
            end else begin
              drop_dead(op, bucket);
              bucket_slots[bucket].push_back(key);
            end
            orders[key] = order;
            live_add(key, bucket % 2);
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = order.price;
            info[`OB_DEC_ADD_QTY] = qty;
            info[`OB_DEC_IN_CAM] = order.in_cam;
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
            info[`OB_DEC_IN_CAM] = order.in_cam;
            if (!order.in_cam) drop_dead(op, bucket);
          end else if (op_type != `OB_T_DELETE && qty > order.qty) begin
            info[`OB_DEC_REJ] = `OB_R_BAD_QTY;
          end else begin
            bit gone = (op_type == `OB_T_DELETE) || (qty == order.qty);
            info[`OB_DEC_IN_CAM] = order.in_cam;
            info[`OB_DEC_SUB_V] = 1'b1;
            info[`OB_DEC_SUB_CNT] = gone;
            info[`OB_DEC_SUB_PRICE] = order.price;
            info[`OB_DEC_SUB_QTY] = (op_type == `OB_T_DELETE) ? order.qty : qty;
            if (!order.in_cam) drop_dead(op, bucket);
            if (gone) begin
              if (order.in_cam) cam_live--;
              else remove_key(key, bucket);
              live_remove(key, order.bucket % 2);
              orders.delete(key);
              // the CAM copy is found alone from now on
              if (doubled.exists(key)) begin
                orders[key] = doubled[key];
                live_add(key, order.bucket % 2);
                doubled.delete(key);
              end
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
    return order_op(op_type, key_inst(key), key[66:3], rnd_below(2) == 1,
                    (op_type == `OB_T_MODIFY && chance(50)) ? order.price : 32'(100 + rnd_below(50)),
                    qty);
  endfunction

  // One operation of random traffic for the bank of the given phase; returns
  // 0 for an idle cycle. CLEARs are sent by the bench, which checks the wrap
  // first.
  function op_t random_cycle(int bank, output bit valid);
    op_t op = '0;
    int pick = rnd_below(100);
    int live = live_list[0].size() + live_list[1].size();
    valid = 1'b1;
    if (pick < 6) begin
      valid = 1'b0;
    end else if (pick < 13) begin
      op = filler_op();
    end else if (pick < 17) begin
      op = random_new_add(bank, 1'b0);
      if (op != '0) op[`OB_OP_REJ] = 4'(1 + rnd_below(`OB_REASONS));
    end else if (pick < 55 - (live > live_target ? 25 : 0)) begin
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
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int IncVals = `OB_INC_VALS;
  localparam int BankRows = `OB_BANK_ROWS;
  localparam int BucketBits = `OB_WAYS * `OB_SLOT_W;
  // Cycles from the lookup to the cam_used change it causes
  localparam longint CamUsedLag = 5;
  // Lookup to raw decision, and frame to book bus
  localparam longint LookupToDecision = 3;
  localparam longint FrameToBook = 4;
  // Incarnations one instrument can hold besides its live one
  localparam int IncHeld = (1 << `OB_INC_W) - 1;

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
  logic iss_next_valid = 1'b0;
  op_t iss_next_op = '0;
  logic iss_valid = 1'b0;
  op_t iss_op = '0;
  logic dir_rd_valid = 1'b0;
  logic [InstW-1:0] dir_rd_inst = '0;
  logic [1:0] walk_req_ready = 2'b00;
  wire [IncW-1:0] st_base;
  wire [Purge*InstW-1:0] purge_inst;
  wire [`OB_PURGE_MASK_W-1:0] purge_mask;
  wire [1:0] walk_req_valid;
  wire [`OB_BANK_ROW_W-1:0] walk_req_row0;
  wire [`OB_BANK_ROW_W-1:0] walk_req_row1;
  wire [`OB_PURGE_W:0] purge_used;
  wire dec_valid;
  op_t dec_op;
  info_t dec_info;
  wire bk_valid;
  op_t bk_op;
  info_t bk_info;
  wire [`OB_CAM_W:0] cam_used;
  wire init_done;

  ob_otab dut (
      .clk           (clk),
      .book_rst      (book_rst),
      .phase         (phase),
      .iss_valid     (iss_valid),
      .iss_op        (iss_op),
      .iss_next_valid(iss_next_valid && !book_rst),
      .iss_next_op   (iss_next_op),
      .purge_inst    (purge_inst),
      .purge_mask    (purge_mask),
      .dec_valid     (dec_valid),
      .dec_op        (dec_op),
      .dec_info      (dec_info),
      .bk_valid      (bk_valid),
      .bk_op         (bk_op),
      .bk_info       (bk_info),
      .cam_used      (cam_used),
      .init_done     (init_done)
  );

  ob_rebuild u_rebuild (
      .clk           (clk),
      .book_rst      (book_rst),
      .dir_rd_valid  (dir_rd_valid),
      .dir_rd_inst   (dir_rd_inst),
      .st_base       (st_base),
      .dec_valid     (dec_valid),
      .dec_op        (dec_op),
      .dec_info      (dec_info),
      .purge_inst    (purge_inst),
      .purge_mask    (purge_mask),
      .walk_req_valid(walk_req_valid),
      .walk_req_row0 (walk_req_row0),
      .walk_req_row1 (walk_req_row1),
      .walk_req_ready(walk_req_ready),
      .purge_used    (purge_used)
  );

  // BENCH STATE
  otab_model m;
  longint cycle = 0;
  longint release_cycle = 0;
  longint watchdog_limit = 0;
  bit cur_phase = 1'b0;  // phase of the frame being driven, one cycle ahead of the bus
  bit late_last = 1'b0;  // the operation of the previous frame reads in this cycle
  bit fill_mode = 1'b0;
  bit walk_on = 1'b1;  // grant walk visits that ob_rebuild asks for
  int walk_rate = 100;  // percent of the cycles in which a visit may be granted
  int visit_bank = -1;  // visit granted in the previous cycle, on the bus now
  bit read_req = 1'b0;  // check-stage read of read_inst in the next driven cycle
  int read_inst = 0;
  int late_reads = 0;
  int errors = 0;
  int checked = 0;
  int checked_bk = 0;
  int forwards = 0;
  int double_faults = 0;
  int visits = 0;
  int t1_commit_cases = 0;
  int t2_commit_cases = 0;
  int wrap_waits = 0;
  int reject_count[int];
  expect_t to_predict[$];
  expect_t expected[$];
  expect_t expected_bk[$];
  longint cam_read[$];  // lookup cycle of each prediction, with the CAM level after it
  int cam_after[$];
  int cam_ref = 0;

  // values seen at the falling edge, for the driver of the next cycle
  logic [1:0] walk_valid_seen = 2'b00;
  logic [`OB_BANK_ROW_W-1:0] walk_row_seen[2];
  logic [IncW-1:0] st_base_seen = '0;

  // ISSUE REGISTER
  // The bench drives the inputs of the issue register, as ob_hzd does, so an
  // operation driven in one cycle is on the issue bus in the next.
  always @(posedge clk) begin
    iss_valid <= iss_next_valid && !book_rst;
    if (iss_next_valid) iss_op <= iss_next_op;
  end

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

  // Called at a rising edge, drives the issue register for the next frame and
  // waits for the next edge. A visit granted in the previous cycle takes the
  // frame instead, and the return value says whether the given operation went.
  task automatic drive(bit valid, op_t op, output bit taken);
    longint read;
    bit late;
    bit bank_ok[2];
    expect_t want;
    taken = 1'b1;
    if (visit_bank >= 0) begin
      op = m.walk_op(int'(walk_row_seen[visit_bank]) * 2 + visit_bank);
      valid = 1'b1;
      taken = 1'b0;
      visits++;
    end
    late = valid && frame_late(op);
    read = late ? cycle + 2 : cycle + 1;
    if (valid) begin
      if (!frame_ok(op)) begin
        $error("tb_otab: bench broke the frame rule at cycle %0d", cycle);
        errors++;
      end
      if (late && op[`OB_OP_USE_OTAB]) late_reads++;
      to_predict.push_back('{cycle: cycle + 1, read: read, op: op, info: '0});
    end
    iss_next_valid <= valid;
    iss_next_op <= op;
    phase <= !cur_phase;
    dir_rd_valid <= read_req;
    dir_rd_inst <= read_inst[InstW-1:0];
    read_req = 1'b0;

    // Grant a visit for the next frame in a bank that reads legally there.
    visit_bank = -1;
    bank_ok[0] = walk_valid_seen[0] && !(cur_phase == 1'b1 && late);
    bank_ok[1] = walk_valid_seen[1] && !(cur_phase == 1'b0 && late);
    if (walk_on && m.chance(walk_rate)) begin
      if (bank_ok[!cur_phase]) visit_bank = int'(!cur_phase);
      else if (bank_ok[cur_phase]) visit_bank = int'(cur_phase);
    end
    walk_req_ready <= (visit_bank >= 0) ? 2'(1 << visit_bank) : 2'b00;

    cur_phase = !cur_phase;
    late_last = late;
    @(posedge clk);
    cycle++;
  endtask

  // Issue one operation at the first cycle the frame rules allow.
  task automatic send(op_t op);
    bit taken = 1'b0;
    bit filler_taken;
    while (!taken) begin
      if (visit_bank < 0 && frame_ok(op)) drive(1'b1, op, taken);
      else drive(fill_mode, m.filler_op(), filler_taken);
    end
  endtask

  task automatic idle(int count);
    bit taken;
    repeat (count) drive(1'b0, '0, taken);
  endtask

  // The next frame has the given phase and a free lookup.
  task automatic align(bit phase);
    while (cur_phase != phase || late_last || visit_bank >= 0) idle(1);
  endtask

  task automatic drain();
    bit was_on = walk_on;
    walk_on = 1'b0;
    idle(8);
    walk_on = was_on;
    if (to_predict.size() != 0 || expected.size() != 0 || expected_bk.size() != 0) begin
      $error("tb_otab: %0d decisions and %0d book-bus operations missing after drain",
             expected.size() + to_predict.size(), expected_bk.size());
      errors++;
      to_predict.delete();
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

  // The check stage: read the base of the instrument, wait while its next
  // incarnation is the base, then send the CLEAR. Returns the cycles waited.
  task automatic clear_wait(int inst, logic [3:0] op_type, int limit, output int waited);
    logic [IncW-1:0] next_inc = m.inst_inc[inst] + 1'b1;
    read_req = 1'b1;
    read_inst = inst;
    idle(2);
    waited = 0;
    while (st_base_seen == next_inc) begin
      if (waited == 0) wrap_waits++;
      if (fill_mode) send(m.filler_op());
      else idle(1);
      waited++;
      if (waited > limit) begin
        $error("tb_otab: CLEAR of %0d waited %0d cycles for its incarnations", inst, waited);
        errors++;
        return;
      end
    end
    send(m.clear_op(inst, op_type));
  endtask

  task automatic clear(int inst, logic [3:0] op_type = `OB_T_CLEAR);
    int waited;
    clear_wait(inst, op_type, 0, waited);
  endtask

  // Visits until ob_rebuild has no instrument left, within the given laps
  task automatic walk_until_idle(int laps, string what);
    longint start = cycle;
    bit was_on = walk_on;
    walk_on = 1'b1;
    while (walk_valid_seen != 2'b00 || purge_used != 0 || u_rebuild.pend_reg != '0) begin
      idle(1);
      if (cycle - start > longint'(laps * (Buckets + 64))) begin
        $error("tb_otab: %s: purge state not idle after %0d laps", what, laps);
        errors++;
        break;
      end
    end
    walk_on = was_on;
    drain();
  endtask

  // RESET
  task automatic book_reset();
    book_rst  <= 1'b1;
    iss_next_valid <= 1'b0;
    walk_req_ready <= 2'b00;
    dir_rd_valid <= 1'b0;
    read_req = 1'b0;
    visit_bank = -1;
    repeat (3) begin
      @(posedge clk);
      cycle++;
    end
    to_predict.delete();
    expected.delete();
    expected_bk.delete();
    cam_read.delete();
    cam_after.delete();
    cam_ref = 0;
    m.reset();
    book_rst <= 1'b0;
    release_cycle = cycle;
    cur_phase = 1'b1;
    late_last = 1'b0;
    while (!init_done) idle(1);
  endtask

  // MONITOR
  // Shadow of the last image written to every bucket, to show that the T1
  // image is never older than the latest write.
  logic [BucketBits-1:0] shadow[int];

  always @(negedge clk) begin
    int key;
    logic [BucketBits-1:0] latest;
    expect_t want;
    walk_valid_seen = walk_req_valid;
    walk_row_seen[0] = walk_req_row0;
    walk_row_seen[1] = walk_req_row1;
    st_base_seen = st_base;
    if (!book_rst) begin
      // predictions in the lookup cycle T1, with the purge table of that cycle
      while (to_predict.size() > 0 && to_predict[0].read + 1 <= cycle) begin
        want = to_predict.pop_front();
        if (want.read + 1 != cycle) begin
          $error("tb_otab: prediction of frame %0d is late", want.cycle);
          errors++;
        end
        for (int entry = 0; entry < Purge; entry++) begin
          m.table_inst[entry] = int'(purge_inst[entry*InstW+:InstW]);
          m.table_mask[entry] = purge_mask[entry*IncVals+:IncVals];
        end
        want.info = m.predict(want.op);
        expected.push_back(want);
        expected_bk.push_back(want);
        cam_read.push_back(want.read);
        cam_after.push_back(m.cam_live);
      end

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
          if (dec_info[`OB_DEC_FAULT]) double_faults++;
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

      // occupancy, after every lookup at least CamUsedLag cycles old
      while (cam_read.size() > 0 && cam_read[0] + CamUsedLag <= cycle) begin
        void'(cam_read.pop_front());
        cam_ref = cam_after.pop_front();
      end
      if (cycle >= release_cycle + CamUsedLag && int'(cam_used) != cam_ref) begin
        $error("tb_otab: cam_used %0d, expected %0d at cycle %0d", cam_used, cam_ref, cycle);
        errors++;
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

  // Dead slots of another instrument: taken for others until the walk has
  // them in the purge table, then free, and gone once the walk is done
  task automatic test_walk();
    int bucket = 1;
    int drops_before;
    int reuse_before;
    logic [63:0] ids[$];
    walk_on = 1'b0;
    for (int way = 0; way < Ways; way++) begin
      ids.push_back(m.fresh_id());
      add_at(1, ids[way], bucket);
    end
    clear(1);
    msg(`OB_T_EXECUTE, 1, ids[0], 0, 1);
    idle(Insts / 8 + 16);
    if (purge_used == 0) begin
      $error("tb_otab: the cleared instrument has no purge entry");
      errors++;
    end
    reuse_before = m.other_reuse;
    for (int way = 0; way < Ways; way++) add_at(0, m.fresh_id(), bucket);
    drain();
    expect_count("dead ways of another instrument taken through the table",
                 m.other_reuse - reuse_before, Ways);
    walk_until_idle(2, "single CLEAR");
    if (m.dead_slots(bucket) != 0) begin
      $error("tb_otab: %0d dead slots left after the walk", m.dead_slots(bucket));
      errors++;
    end
    for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), bucket);
    add_at(0, m.fresh_id(), bucket);
    drain();

    // walk visits among messages of the same bucket, and visits that free
    // dead ways no message touches
    book_reset();
    walk_on = 1'b0;
    for (int way = 0; way < Ways; way++) begin
      add_at(0, m.fresh_id(), bucket);
      add_at(0, m.fresh_id(), (bucket + 2) % Buckets);
    end
    fill_mode = 1'b1;
    clear(0);
    drops_before = m.walk_drops;
    walk_on = 1'b1;
    for (int k = 0; k < 24; k++) add_at(1, m.fresh_id(), bucket);
    fill_mode = 1'b0;
    drain();
    walk_until_idle(2, "visits among messages");
    expect_count("dead ways freed by walk visits", m.walk_drops - drops_before, Ways);
    if (m.dead_slots(bucket) + m.dead_slots((bucket + 2) % Buckets) != 0) begin
      $error("tb_otab: dead slots left after the walk");
      errors++;
    end
  endtask

  // CLEARs of more instruments than the purge table holds, none waiting, with
  // the dead ways of the first one taken by another instrument
  task automatic test_burst();
    int count = (Insts - 2 < 3 * Purge) ? Insts - 2 : 3 * Purge;
    int bucket = 2 % Buckets;
    int other = Insts - 1;
    int waited;
    int total_wait = 0;
    int taken_before;
    longint start;
    if (count <= Purge) begin
      $display("tb_otab: burst skipped, %0d instruments do not exceed the %0d-entry purge table",
               Insts, Purge);
      return;
    end
    walk_on = 1'b0;
    for (int way = 0; way < Ways; way++) add_at(0, m.fresh_id(), bucket);
    for (int inst = 1; inst < count; inst++) add_at(inst, m.fresh_id(), m.rnd_below(Buckets));
    start = cycle;
    for (int inst = count - 1; inst >= 0; inst--) begin
      clear_wait(inst, inst[0] ? `OB_T_SNAP_BEGIN : `OB_T_CLEAR, 0, waited);
      total_wait += waited;
    end
    $display("tb_otab: burst of %0d CLEARs in %0d cycles, %0d cycles of wrap wait", count,
             cycle - start, total_wait);

    // Instrument 0 came last, so the table is full ahead of it
    idle(8);
    if (int'(purge_used) != Purge) begin
      $error("tb_otab: purge table holds %0d entries after the burst", purge_used);
      errors++;
    end
    taken_before = m.other_taken;
    for (int way = 0; way < 2; way++) add_at(other, m.fresh_id(), bucket);
    drain();
    expect_count("dead ways of a pending instrument held", m.other_taken - taken_before, Ways);
    walk_until_idle(count / Purge + 2, "burst");
    if (m.dead_slots(bucket) != 0) begin
      $error("tb_otab: %0d dead slots left after the burst", m.dead_slots(bucket));
      errors++;
    end
    for (int way = 0; way < Ways; way++) add_at(other, m.fresh_id(), bucket);
    drain();
  endtask

  // More CLEARs of one instrument than it has incarnations: the one that would
  // come back to a held incarnation waits for the walk, then goes
  task automatic test_wrap();
    int inst = 0;
    int bucket = 3 % Buckets;
    int waited;
    logic [63:0] ids[$];
    walk_on = 1'b0;
    for (int round = 0; round < IncHeld + 3; round++) begin
      ids.push_back(m.fresh_id());
      add_at(inst, ids[round], bucket, 1000 + round, 5);
      if (round == IncHeld) walk_on = 1'b1;
      clear_wait(inst, round % 3 == 2 ? `OB_T_SNAP_BEGIN : `OB_T_CLEAR, 3 * (Buckets + 64),
                 waited);
      if (round < IncHeld && waited != 0) begin
        $error("tb_otab: CLEAR %0d of one instrument waited %0d cycles", round + 1, waited);
        errors++;
      end
      if (round == IncHeld) begin
        $display("tb_otab: CLEAR %0d of one instrument waited %0d cycles for the walk",
                 round + 1, waited);
        if (waited == 0) begin
          $error("tb_otab: CLEAR %0d of one instrument did not wait", round + 1);
          errors++;
        end
      end
    end
    // Every old key is unknown after the wrap, and the old slots stay dead
    foreach (ids[k]) msg(`OB_T_EXECUTE, inst, ids[k], 0, 1);
    for (int way = 0; way < Ways; way++) add_at(inst, m.fresh_id(), bucket);
    drain();
    walk_until_idle(4, "wrap");
  endtask

  // CLEAR commit seen by the ops right behind it, one to four cycles later
  task automatic test_clear_commit();
    int bucket_x = 2;
    int bucket_y = 3;
    logic [63:0] old_ids[$];
    logic [63:0] id;
    int t1_before = t1_commit_cases;
    int t2_before = t2_commit_cases;
    int reuse_before = m.own_reuse;
    for (int offset = 1; offset <= 4; offset++) begin
      old_ids.delete();
      for (int way = 0; way < Ways; way++) begin
        id = m.fresh_id();
        old_ids.push_back(id);
        add_at(0, id, bucket_x % Buckets);
      end
      for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), bucket_x % Buckets);
      for (int way = 0; way < Ways; way++) add_at(1, m.fresh_id(), bucket_y % Buckets);

      // ADD of the cleared instrument into its own dead ways
      align(((bucket_x % 2) + offset) % 2 == 1);
      send(m.clear_op(0, `OB_T_CLEAR));
      idle(offset - 1);
      add_at(0, m.fresh_id(), bucket_x % Buckets);
      msg(`OB_T_EXECUTE, 0, old_ids[0], 0, 1);
      for (int way = 1; way < Ways; way++) add_at(0, m.fresh_id(), bucket_x % Buckets);
      add_at(0, m.fresh_id(), bucket_x % Buckets);
      drain();

      // ADD of another instrument into the killed CAM entries
      for (int entry = 0; entry < CamEntries; entry++) add_at(0, m.fresh_id(), bucket_x % Buckets);
      align(((bucket_y % 2) + offset) % 2 == 1);
      send(m.clear_op(0, `OB_T_CLEAR));
      idle(offset - 1);
      add_at(1, m.fresh_id(), bucket_y % Buckets);
      drain();
      book_reset();
    end
    expect_count("commit in T3 during a lookup", t1_commit_cases - t1_before, 2);
    expect_count("commit in T2 during a lookup", t2_commit_cases - t2_before, 2);
    expect_count("ADDs into their own dead ways", m.own_reuse - reuse_before, 4 * Ways);
  endtask

  // Several CLEARs of one instrument, so the dead range spans incarnations
  task automatic test_dead_range();
    int bucket = 0;
    walk_on = 1'b0;
    for (int round = 0; round < 3; round++) begin
      for (int way = 0; way < Ways / 2; way++) add_at(1, m.fresh_id(), bucket);
      clear(1, round % 2 == 0 ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN);
      idle(m.rnd_below(4));
    end
    for (int way = 0; way < Ways + CamEntries + 1; way++) add_at(0, m.fresh_id(), bucket);
    for (int way = 0; way < Ways + 1; way++) add_at(1, m.fresh_id(), bucket);
    drain();
    walk_until_idle(3, "dead range");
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

  // A key in a bucket and in the CAM, placed by writing a CAM entry through
  // the backdoor. Every lookup that finds both copies faults and takes the
  // bucket copy, a rejected ADD names the side of that copy, and once the
  // bucket copy is deleted the CAM copy is found alone.
  task automatic test_double_key();
    int inst = 1;
    int bucket = 2 % Buckets;
    logic [63:0] id = m.fresh_id();
    logic [`OB_SLOT_W-1:0] slot;
    int faults_before;
    key_t key;
    order_t copy;
    add_at(inst, id, bucket, 1000, 10, 1'b0);
    add_at(inst, m.fresh_id(), bucket, 1001, 4, 1'b1);
    drain();

    // CAM entry 0 is free, and the copy differs from the bucket copy in side,
    // price and quantity
    key = m.make_key(inst, id, m.inst_inc[inst]);
    copy = '{side: 1'b1, price: 2000, qty: 77, bucket: bucket, in_cam: 1'b1};
    slot = '0;
    slot[`OB_SLOT_VALID] = 1'b1;
    slot[`OB_SLOT_INC] = m.inst_inc[inst];
    slot[`OB_SLOT_ID] = id;
    slot[`OB_SLOT_INST] = inst[15:0];
    slot[`OB_SLOT_SIDE] = copy.side;
    slot[`OB_SLOT_PRICE] = copy.price;
    slot[`OB_SLOT_QTY] = copy.qty;
    if (dut.u_cam.g_bank[0].u_bank.valid_reg[0] !== 1'b0) begin
      $error("tb_otab: CAM entry 0 is taken before the backdoor write");
      errors++;
    end
    dut.u_cam.g_bank[0].u_bank.slot_reg[0] = slot;
    dut.u_cam.g_bank[0].u_bank.valid_reg[0] = 1'b1;
    dut.u_otab_chk.double_placed = 1'b1;
    m.doubled[key] = copy;
    m.cam_live++;
    cam_ref = m.cam_live;
    release_cycle = cycle;  // cam_used shows the entry one cycle later
    idle(CamUsedLag);

    faults_before = double_faults;
    msg(`OB_T_EXECUTE, inst, id, 0, 3);
    msg(`OB_T_MODIFY, inst, id, 1010, 5);
    send(m.order_op(`OB_T_ADD, inst, id, 1'b1, 990, 6));
    msg(`OB_T_CANCEL, inst, id, 0, 9);
    msg(`OB_T_DELETE, inst, id);
    msg(`OB_T_EXECUTE, inst, id, 0, 7);
    msg(`OB_T_DELETE, inst, id);
    msg(`OB_T_DELETE, inst, id);
    drain();
    if (double_faults - faults_before != 5) begin
      $error("tb_otab: %0d decisions faulted on the doubled key, expected 5",
             double_faults - faults_before);
      errors++;
    end
    if (m.doubled.size() != 0 || m.orders.exists(key)) begin
      $error("tb_otab: doubled key %0h still held by the model", id);
      errors++;
    end
    dut.u_otab_chk.double_placed = 1'b0;
  endtask

  // RANDOM TEST
  // Every few hundred operations one instrument is read for a CLEAR, and the
  // CLEAR goes two cycles later unless its incarnations would wrap.
  task automatic test_random(int ops);
    int sent = 0;
    int clear_inst = -1;
    int clear_age = 0;
    int clears = 0;
    int clears_held = 0;
    bit valid;
    bit taken;
    op_t op;
    walk_on = 1'b1;
    walk_rate = 30;
    while (sent < ops) begin
      if (clear_inst < 0 && m.chance(3)) begin
        clear_inst = m.rnd_below(Insts);
        clear_age = 0;
        read_req = 1'b1;
        read_inst = clear_inst;
      end else if (clear_inst >= 0 && clear_age >= 2) begin
        if (st_base_seen == m.inst_inc[clear_inst] + 1'b1) begin
          clears_held++;
          wrap_waits++;
        end else begin
          op = m.clear_op(clear_inst, m.chance(50) ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN);
          send(op);
          clears++;
          sent++;
        end
        clear_inst = -1;
      end
      if (clear_inst >= 0) clear_age++;
      // Any bank may go in a frame, except the phase bank behind a late read.
      op = m.random_cycle(late_last ? int'(!cur_phase) : m.rnd_below(2), valid);
      if (visit_bank >= 0 || !frame_ok(op)) valid = 1'b0;
      if (valid) sent++;
      drive(valid, op, taken);
    end
    // Every instrument can need two passes, the second for CLEARs that came
    // during its first one.
    drain();
    walk_rate = 100;
    walk_until_idle(2 * Insts / Purge + 4, "random");
    $display("tb_otab: random: %0d CLEARs, %0d held for the wrap, %0d visits", clears, clears_held,
             visits);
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
    watchdog_limit = 64'(Buckets) * 160 + 64'(random_ops) * 6 + 400000;
    $display("tb_otab: seed %0d mode %s, %0d buckets of %0d ways, %0d CAM entries, %0d purge entries",
             seed, mode, Buckets, Ways, CamEntries, Purge);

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
      test_burst();
      book_reset();
      test_wrap();
      book_reset();
      test_clear_commit();
      book_reset();
      test_double_key();
    end
    if (mode == "all" || mode == "random") begin
      book_reset();
      test_random(random_ops);
    end

    errors += m.errors;
    $display("tb_otab: %0d decisions and %0d book-bus operations checked, %0d late reads",
             checked, checked_bk, late_reads);
    $display("tb_otab: %0d forwarded images, %0d walk visits, %0d wrap waits, %0d errors", forwards,
             visits, wrap_waits, errors);
    $display("tb_otab: own dead ways reused %0d, other dead ways held %0d and reused %0d, walk drops %0d",
             m.own_reuse, m.other_taken, m.other_reuse, m.walk_drops);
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
