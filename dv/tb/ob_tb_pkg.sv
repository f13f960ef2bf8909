package ob_tb_pkg;

  `include "ob_defs.vh"

  // SIZES
  localparam int INSTS = `OB_INST;
  localparam int LEVELS = `OB_LEVELS;
  localparam int PUB = `OB_PUB;
  localparam int BUCKETS = `OB_BUCKETS;
  localparam int WAYS = `OB_WAYS;
  localparam int CAM = `OB_CAM;
  localparam int CHANNELS = `OB_CHANNELS;
  localparam int REASONS = `OB_REASONS;
  localparam int ENGINES = `OB_ENGINES;
  localparam int KEY_EPOCH = -1;

  // Registers of the counters (Registers section of the interface specification)
  localparam bit [11:0] A_FAULT_COUNT = 12'h06C;
  localparam bit [11:0] A_STALE_COUNT = 12'h074;
  localparam bit [11:0] A_COUNT_CLEAR = 12'h078;
  localparam bit [11:0] A_COUNT_HIGH = 12'h07C;
  localparam bit [11:0] A_ORDER_COUNT = 12'h0AC;
  localparam bit [11:0] A_ACC_BASE = 12'h140;  // ACC_COUNT t at A_ACC_BASE + 4(t-1)
  localparam bit [11:0] A_GAP_BASE = 12'h180;
  localparam int ORDER_LIMIT = 262400;
  localparam int STALE_LAG = 66;  // cycles STALE_COUNT may lag a change of a stale flag

  // FAULT.CAUSE, bits 20:16 of FAULT
  localparam bit [4:0] CAUSE_LEVEL_OVER = 5'b00001;
  localparam bit [4:0] CAUSE_LEVEL_UNDER = 5'b00010;
  localparam bit [4:0] CAUSE_BEYOND_OVER = 5'b00100;
  localparam bit [4:0] CAUSE_BEYOND_UNDER = 5'b01000;
  localparam bit [4:0] CAUSE_DUP_KEY = 5'b10000;

  localparam longint QTY_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam longint COUNT_MAX = 65535;
  localparam longint BCNT_MAX = (64'd1 << `OB_BCNT_W) - 1;
  localparam longint BQTY_MAX = (64'd1 << `OB_BQTY_W) - 1;

  typedef bit [`OB_MSG_W-1:0] beat_t;
  typedef bit [`OB_DREC_W-1:0] drec_t;
  typedef bit [`OB_BREC_W-1:0] brec_t;
  typedef bit [`OB_CHG_W-1:0] chg_t;

  typedef struct packed {
    bit [31:0] price;
    bit [31:0] qty;
    bit [15:0] count;
  } level_t;

  typedef struct packed {
    bit        en;
    bit        hot;
    bit [3:0]  chan;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] tick;
  } dir_t;

  typedef struct {
    bit        side;
    bit [31:0] price;
    bit [31:0] qty;
    bit        in_cam;
    int        bucket;
    int        pidx;
  } order_t;

  typedef struct {
    longint pos;
    bit     value;
  } ls_event_t;

  // Book action of one message, kept until its record is taken so that fills can be placed
  // ahead of it and the book replayed
  typedef struct {
    bit        level;     // runs the side datapath
    bit        clear;     // empties both sides
    bit        side;
    bit        sub_v;
    bit        adjust;    // MODIFY at the same price
    bit        remove;
    bit [31:0] sub_price;
    longint    sub_qty;
    longint    new_qty;
    bit        add_v;
    bit [31:0] add_price;
    longint    add_qty;
    bit        ord_v;     // the order changes
    bit        ord_gone;
    bit [63:0] id;
    bit [31:0] ord_price;
    bit [31:0] ord_qty;
    bit        bbo_rule;  // accepted message of an instrument
    bit        live;      // stale or snapshot open after the message
    bit        dup_v;     // the lookup found the key in a way and in the CAM
    bit        dup_side;  // side of the way copy, which faults
    drec_t     head;
    longint    pos;
  } bop_t;

  typedef struct {
    longint    pos;
    bit [15:0] epoch;
  } epoch_event_t;

  // Outcome of one message
  typedef struct {
    drec_t     drec;
    bit        bbo_v;
    brec_t     brec;
    int        key;
    bit [15:0] inst;
    longint    pos;
    bit        sig_v;
    bit [63:0] sig_bid;
    bit [63:0] sig_ask;
  } result_t;

  // HELPERS
  // Helpers live in a class so that the simulator calls them rather than inlining them.
  class ob_util;
    static function bit [63:0] rotl64(bit [63:0] x, int n);
      int s = n % 64;
      if (s == 0) return x;
      return (x << s) | (x >> (64 - s));
    endfunction

    static function bit [63:0] ob_hash(bit [127:0] key, bit [15:0] inst, bit [63:0] id);
      bit [63:0] ka = key[63:0];
      bit [63:0] kb = key[127:64];
      bit [63:0] l = id ^ ka;
      bit [63:0] r = {48'b0, inst} ^ kb;
      bit [63:0] f;
      bit [63:0] k;
      bit [63:0] t;
      for (int round = 0; round < 12; round++) begin
        f = (rotl64(l, 1) & rotl64(l, 8)) ^ rotl64(l, 2);
        k = rotl64((((round % 2) == 0) ? ka : kb) ^ 64'h9E3779B97F4A7C15, round);
        t = r ^ f ^ k;
        r = l;
        l = t;
      end
      return l ^ r;
    endfunction

    static function int bucket_of(bit [127:0] key, bit [15:0] inst, bit [63:0] id);
      bit [63:0] h = ob_hash(key, inst, id);
      return int'(h[`OB_BUCKET_W-1:0]);
    endfunction

    static function bit [63:0] sig_step(bit [63:0] s, int k, level_t lv);
      bit [63:0] x = {lv.price, lv.qty} ^ {lv.count, 16'h0, 24'h0, k[7:0]};
      return (s ^ x) * 64'h0000_0100_0000_01B3 + 64'h9E37;
    endfunction

    static function chg_t mk_chg(bit [1:0] op, int index, level_t lv);
      chg_t c = '0;
      if (op == `OB_CHG_NONE) return c;
      c[`OB_CHG_OP] = op;
      c[`OB_CHG_INDEX] = index[7:0];
      c[`OB_CHG_PRICE] = lv.price;
      c[`OB_CHG_QTY] = lv.qty;
      c[`OB_CHG_COUNT] = lv.count;
      return c;
    endfunction

    static function string type_name(bit [3:0] t);
      case (t)
        `OB_T_ADD: return "ADD";
        `OB_T_MODIFY: return "MODIFY";
        `OB_T_EXECUTE: return "EXECUTE";
        `OB_T_CANCEL: return "CANCEL";
        `OB_T_DELETE: return "DELETE";
        `OB_T_CLEAR: return "CLEAR";
        `OB_T_SNAP_BEGIN: return "SNAP_BEGIN";
        `OB_T_SNAP_LEVEL: return "SNAP_LEVEL";
        `OB_T_SNAP_END: return "SNAP_END";
        `OB_T_EPOCH: return "EPOCH";
        default: return $sformatf("T%0d", t);
      endcase
    endfunction

    static function string chg_str(chg_t c);
      return $sformatf(
          "op%0d idx%0d p%0d q%0d c%0d",
          c[`OB_CHG_OP],
          c[`OB_CHG_INDEX],
          c[`OB_CHG_PRICE],
          c[`OB_CHG_QTY],
          c[`OB_CHG_COUNT]
      );
    endfunction

    static function string drec_str(drec_t r);
      return $sformatf(
          "kind%0d side%0d rsn%0d %s ch%0d inst%0d ep%0d seq%0d | %s | %s | %s",
          r[`OB_DREC_KIND],
          r[`OB_DREC_SIDE],
          r[`OB_DREC_REASON],
          type_name(
              r[`OB_DREC_TYPE]
          ),
          r[`OB_DREC_CHAN],
          r[`OB_DREC_INST],
          r[`OB_DREC_EPOCH],
          r[`OB_DREC_SEQ],
          chg_str(
              r[`OB_DREC_CHG0+:`OB_CHG_W]
          ),
          chg_str(
              r[`OB_DREC_CHG0+`OB_CHG_W+:`OB_CHG_W]
          ),
          chg_str(
              r[`OB_DREC_CHG0+2*`OB_CHG_W+:`OB_CHG_W]
          )
      );
    endfunction

    static function string brec_str(brec_t b);
      return $sformatf(
          "inst%0d ep%0d ch%0d seq%0d st%0d x%0d lk%0d di%0d bid%0d:%0d@%0d ask%0d:%0d@%0d",
          b[`OB_BREC_INST],
          b[`OB_BREC_EPOCH],
          b[`OB_BREC_CHAN],
          b[`OB_BREC_SEQ],
          b[`OB_BREC_STALE],
          b[`OB_BREC_CROSSED],
          b[`OB_BREC_LOCKED],
          b[`OB_BREC_DINC],
          b[`OB_BREC_BID_V],
          b[`OB_BREC_BID_QTY],
          b[`OB_BREC_BID_PRICE],
          b[`OB_BREC_ASK_V],
          b[`OB_BREC_ASK_QTY],
          b[`OB_BREC_ASK_PRICE]
      );
    endfunction

    static function beat_t mk_beat(bit [3:0] typ, bit [3:0] chan, bit [31:0] seq, bit [15:0] inst,
                                   bit side, bit [63:0] id, bit [31:0] price, bit [31:0] qty,
                                   bit [15:0] epoch);
      beat_t d = '0;
      d[`OB_MSG_TYPE] = typ;
      d[`OB_MSG_CHAN] = chan;
      d[`OB_MSG_SEQ] = seq;
      d[`OB_MSG_INST] = inst;
      d[`OB_MSG_SIDE] = side;
      d[`OB_MSG_ID] = id;
      d[`OB_MSG_PRICE] = price;
      d[`OB_MSG_QTY] = qty;
      d[`OB_MSG_EPOCH] = epoch;
      return d;
    endfunction

    static function brec_t bbo_state_mask();
      brec_t m = '0;
      m[41:36]  = '1;
      m[207:80] = '1;
      return m;
    endfunction

  endclass

  function automatic bit [63:0] rotl64(bit [63:0] x, int n);
    return ob_util::rotl64(x, n);
  endfunction

  function automatic bit [63:0] ob_hash(bit [127:0] key, bit [15:0] inst, bit [63:0] id);
    return ob_util::ob_hash(key, inst, id);
  endfunction

  function automatic int bucket_of(bit [127:0] key, bit [15:0] inst, bit [63:0] id);
    return ob_util::bucket_of(key, inst, id);
  endfunction

  function automatic bit [63:0] sig_step(bit [63:0] s, int k, level_t lv);
    return ob_util::sig_step(s, k, lv);
  endfunction

  function automatic chg_t mk_chg(bit [1:0] op, int index, level_t lv);
    return ob_util::mk_chg(op, index, lv);
  endfunction

  function automatic string type_name(bit [3:0] t);
    return ob_util::type_name(t);
  endfunction

  function automatic string chg_str(chg_t c);
    return ob_util::chg_str(c);
  endfunction

  function automatic string drec_str(drec_t r);
    return ob_util::drec_str(r);
  endfunction

  function automatic string brec_str(brec_t b);
    return ob_util::brec_str(b);
  endfunction

  function automatic beat_t mk_beat(bit [3:0] typ, bit [3:0] chan, bit [31:0] seq, bit [15:0] inst,
                                    bit side, bit [63:0] id, bit [31:0] price, bit [31:0] qty,
                                    bit [15:0] epoch);
    return ob_util::mk_beat(typ, chan, seq, inst, side, id, price, qty, epoch);
  endfunction

  function automatic brec_t bbo_state_mask();
    return ob_util::bbo_state_mask();
  endfunction

  // ONE SIDE OF A BOOK
  class ob_book_side;
    level_t lv[$];
    bit [`OB_BCNT_W-1:0] bcnt;
    bit [`OB_BQTY_W-1:0] bqty;
    bit fault;
    bit is_ask;
    bit [31:0] bound;  // P, meaningful while bcnt is non-zero

    function new(bit ask);
      is_ask = ask;
      clear();
    endfunction

    function void clear();
      lv.delete();
      bcnt  = '0;
      bqty  = '0;
      fault = 0;
      bound = '0;
    endfunction

    function void copy_from(ob_book_side o);
      lv = o.lv;
      bcnt = o.bcnt;
      bqty = o.bqty;
      fault = o.fault;
      bound = o.bound;
    endfunction

    function bit better(bit [31:0] a, bit [31:0] b);
      return is_ask ? (a < b) : (a > b);
    endfunction

    function int find(bit [31:0] price);
      foreach (lv[k]) if (lv[k].price == price) return k;
      return -1;
    endfunction

    function bit [63:0] sig();
      bit [63:0] s = 64'h1234_5678;
      for (int k = 0; k < lv.size() && k < PUB; k++) s = sig_step(s, k, lv[k]);
      return s;
    endfunction

    function bit incomplete();
      return (lv.size() < PUB) && (bcnt != 0);
    endfunction
  endclass

  // SATURATING ARITHMETIC
  function automatic longint sat(longint value, longint delta, longint limit, ref bit f);
    longint r = value + delta;
    if (r > limit) begin
      f = 1;
      return limit;
    end
    if (r < 0) begin
      f = 1;
      return 0;
    end
    return r;
  endfunction

  // The same, telling an overflow from an underflow
  function automatic longint sat_dir(longint value, longint delta, longint limit, ref bit over,
                                     ref bit under);
    bit f = 0;
    longint r = sat(value, delta, limit, f);
    if (f && delta > 0) over = 1;
    if (f && delta < 0) under = 1;
    return r;
  endfunction

  // REFERENCE MODEL
  class ob_model;
    // Registers
    bit intake_en;
    bit book_rst;
    bit [15:0] inst_count;
    bit [127:0] hash_key;
    bit [15:0] dir_index;
    bit [31:0] stg_ctrl;
    bit [31:0] stg_lo;
    bit [31:0] stg_hi;
    bit [31:0] stg_tick;
    bit [3:0] dir_error;
    bit [31:0] rb_ctrl;
    bit [31:0] rb_lo;
    bit [31:0] rb_hi;
    bit [31:0] rb_tick;
    bit irq_enable;
    bit busy;  // set by a test that writes a command while DIR_STATUS.BUSY is high

    // Directory and instrument state
    dir_t active[INSTS];
    dir_t shadow[INSTS];
    bit pend[INSTS];
    bit stale[INSTS];
    bit snap_open[INSTS];
    bit snap_gap[INSTS];  // a gap or a DISABLED reject marked the instrument since its latest SNAP_BEGIN
    bit [31:0] last_seq[CHANNELS];
    bit sync[CHANNELS];
    bit [15:0] epoch;

    // Engine binding
    bit bind_v[ENGINES];
    bit [15:0] bind_i[ENGINES];

    // Books
    ob_book_side book[INSTS][2];
    brec_t last_bbo[INSTS];

    // Order table
    order_t orders[bit [79:0]];
    bit [63:0] pool[INSTS][$];
    int bucket_used[BUCKETS];
    int cam_used;
    int cam_high;
    // Ways that removed orders of cleared instruments may still hold, per bucket and
    // instrument: at least dead_lo and at most dead_hi
    int dead_lo[int][int];
    int dead_hi[int][int];
    bit dead_hold[int];  // set by a test that knows the walk has not taken the instrument up
    longint dead_undecided;  // placements that the walk's progress decides
    // CAM copies of live keys that a test wrote through a backdoor, which no message can do
    order_t dup_copy[bit [79:0]];

    // Committed books: the state after the last record taken from m_depth, with the book
    // actions of the records still due
    ob_book_side cbook[INSTS][2];
    brec_t clast_bbo[INSTS];
    order_t cord[INSTS][bit [63:0]];
    bop_t pend_ops[INSTS][$];
    longint cpos[INSTS];
    longint fill_floor[INSTS];  // stream position of the marker of the last fill taken
    epoch_event_t ep_hist[$];
    bit replaying;
    longint fills;

    // Status
    bit [31:0] rej_count[REASONS+1];
    bit fault_valid;
    bit [15:0] fault_inst;
    bit [`OB_CAUSES-1:0] fault_cause;
    longint fault_pos;  // stream position of the captured message
    bit irq_status;
    longint faults;

    // Counters of the register file. Each total_ array counts the same events from the start of
    // the run and is never cleared, so that a test can bound a counter read under traffic.
    bit [47:0] acc_count[11];
    bit [31:0] gap_count[CHANNELS];
    bit [31:0] fault_count;
    bit [15:0] count_high;
    longint total_rej[REASONS+1];
    longint total_acc[11];
    longint total_gap[CHANNELS];
    longint total_fault;
    longint fills_at_clear;  // fills seen when FAULT_COUNT was last cleared
    bit check_cause;  // compare FAULT.CAUSE, set by the tests of the interrupt

    // Stream position and live stale history for the read port
    longint pos;
    longint reset_pos;
    ls_event_t ls_hist[INSTS][$];

    // Statistics
    longint accepted;
    longint rejected;
    longint pushouts;
    longint beyond_adds;

    function new();
      for (int i = 0; i < INSTS; i++) begin
        book[i][0]  = new(0);
        book[i][1]  = new(1);
        cbook[i][0] = new(0);
        cbook[i][1] = new(1);
      end
      pos = 0;
      replaying = 0;
      fills = 0;
      hard_reset();
    endfunction

    // RESETS
    function void hard_reset();
      intake_en = 0;
      book_rst = 0;
      inst_count = INSTS;
      hash_key = '0;
      dir_index = '0;
      stg_ctrl = '0;
      stg_lo = '0;
      stg_hi = '0;
      stg_tick = 1;
      dir_error = '0;
      rb_ctrl = '0;
      rb_lo = '0;
      rb_hi = '0;
      rb_tick = '0;
      irq_enable = 0;
      busy = 0;
      book_state_reset();
    endfunction

    function void book_state_reset();
      dir_t d = '{en: 0, hot: 0, chan: 0, lo: 0, hi: 0, tick: 1};
      for (int i = 0; i < INSTS; i++) begin
        active[i] = d;
        shadow[i] = d;
        pend[i] = 0;
        stale[i] = 0;
        snap_open[i] = 0;
        snap_gap[i] = 0;
        book[i][0].clear();
        book[i][1].clear();
        last_bbo[i] = '0;
        cbook[i][0].clear();
        cbook[i][1].clear();
        clast_bbo[i] = '0;
        cord[i].delete();
        pend_ops[i].delete();
        cpos[i] = pos;
        fill_floor[i] = pos;
        pool[i].delete();
        ls_hist[i].delete();
      end
      for (int c = 0; c < CHANNELS; c++) begin
        last_seq[c] = '0;
        sync[c] = 0;
      end
      epoch = '0;
      for (int e = 0; e < ENGINES; e++) begin
        bind_v[e] = 0;
        bind_i[e] = '0;
      end
      orders.delete();
      for (int b = 0; b < BUCKETS; b++) bucket_used[b] = 0;
      cam_used = 0;
      cam_high = 0;
      dead_lo.delete();
      dead_hi.delete();
      dead_hold.delete();
      dead_undecided = 0;
      for (int r = 0; r <= REASONS; r++) rej_count[r] = '0;
      fault_valid = 0;
      fault_inst  = '0;
      fault_cause = '0;
      fault_pos   = -1;
      irq_status  = 0;
      clear_counts(4'hF);
      count_high  = '0;
      reset_pos   = pos;
      ep_hist.delete();
      ep_hist.push_back('{pos: pos, epoch: 16'h0});
    endfunction

    // CSR MODEL
    function void clear_counts(bit [3:0] groups);
      if (groups[0]) for (int r = 0; r <= REASONS; r++) rej_count[r] = '0;
      if (groups[1]) for (int t = 0; t <= 10; t++) acc_count[t] = '0;
      if (groups[2]) for (int c = 0; c < CHANNELS; c++) gap_count[c] = '0;
      if (groups[3]) begin
        fault_count = '0;
        fills_at_clear = fills;
      end
    endfunction

    function int stale_count();
      int n = 0;
      for (int i = 0; i < INSTS; i++) n += int'(stale[i]);
      return n;
    endfunction

    // A read of ACC_COUNT t copies the high bits of the same counter into COUNT_HIGH
    function void note_read(bit [11:0] addr);
      if (addr >= A_ACC_BASE && addr < A_ACC_BASE + 4 * 10 && addr[1:0] == 0)
        count_high = acc_count[((addr-A_ACC_BASE)>>2)+1][47:32];
    endfunction

    function int hot_count_except(int index);
      int n = 0;
      for (int i = 0; i < INSTS; i++) begin
        if (i == index) continue;
        if (pend[i] ? shadow[i].hot : active[i].hot) n++;
      end
      return n;
    endfunction

    function int pending_count();
      int n = 0;
      for (int i = 0; i < INSTS; i++) if (pend[i]) n++;
      return n;
    endfunction

    function void apply_pending();
      for (int i = 0; i < INSTS; i++) begin
        if (pend[i]) begin
          active[i] = shadow[i];
          pend[i]   = 0;
        end
      end
    endfunction

    function int engine_of(int inst);
      for (int e = 0; e < ENGINES; e++) if (bind_v[e] && bind_i[e] == inst) return e;
      return -1;
    endfunction

    // The binding that the migrations of a marker or an APPLY settle on: unbinds first, then binds
    // in rising instrument order to the lowest free engine. A marker that arrives while earlier
    // migrations still run can leave another engine order, so tests settle between such markers.
    function void apply_binding();
      for (int e = 0; e < ENGINES; e++) if (bind_v[e] && !active[bind_i[e]].hot) bind_v[e] = 0;
      for (int i = 0; i < INSTS; i++) begin
        if (!active[i].hot || engine_of(i) >= 0) continue;
        for (int e = 0; e < ENGINES; e++) begin
          if (!bind_v[e]) begin
            bind_v[e] = 1;
            bind_i[e] = 16'(i);
            break;
          end
        end
      end
    endfunction

    function void dir_command(bit [31:0] cmd);
      if (busy) begin
        dir_error = 5;
        return;
      end
      case (cmd)
        1: begin
          dir_t e;
          if (dir_index >= INSTS) dir_error = 4;
          else if (stg_tick == 0) dir_error = 1;
          else if (hot_count_except(dir_index) + int'(stg_ctrl[1]) > `OB_ENGINES) dir_error = 2;
          else begin
            e.en = stg_ctrl[0];
            e.hot = stg_ctrl[1];
            e.chan = stg_ctrl[7:4];
            e.lo = stg_lo;
            e.hi = stg_hi;
            e.tick = stg_tick;
            shadow[dir_index] = e;
            pend[dir_index] = 1;
            dir_error = 0;
          end
        end
        2: begin
          if (intake_en) dir_error = 3;
          else begin
            apply_pending();
            apply_binding();
            dir_error = 0;
          end
        end
        4: begin
          if (dir_index >= INSTS) dir_error = 4;
          else begin
            dir_t e = active[dir_index];
            rb_ctrl = {24'h0, e.chan, 2'b00, e.hot, e.en};
            rb_lo = e.lo;
            rb_hi = e.hi;
            rb_tick = e.tick;
            dir_error = 0;
          end
        end
        default: ;
      endcase
    endfunction

    function void csr_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      if (strb != 4'hf) return;
      case (addr)
        `OB_A_CONTROL: begin
          bit was_rst = book_rst;
          intake_en = data[0];
          book_rst  = data[1];
          if (book_rst && !was_rst) book_state_reset();
        end
        `OB_A_INST_COUNT: inst_count = (data[15:0] > INSTS) ? 16'(INSTS) : data[15:0];
        `OB_A_HASH_KEY0: if (book_rst) hash_key[31:0] = data;
        `OB_A_HASH_KEY1: if (book_rst) hash_key[63:32] = data;
        `OB_A_HASH_KEY2: if (book_rst) hash_key[95:64] = data;
        `OB_A_HASH_KEY3: if (book_rst) hash_key[127:96] = data;
        `OB_A_DIR_INDEX: dir_index = data[15:0];
        `OB_A_DIR_CTRL: stg_ctrl = data & 32'h0000_00F3;
        `OB_A_DIR_BAND_LO: stg_lo = data;
        `OB_A_DIR_BAND_HI: stg_hi = data;
        `OB_A_DIR_TICK: stg_tick = data;
        `OB_A_DIR_CMD: dir_command(data);
        `OB_A_IRQ_STATUS:
        if (data[0]) begin
          irq_status  = 0;
          fault_valid = 0;
          fault_inst  = '0;
          fault_cause = '0;
          fault_pos   = -1;
        end
        A_COUNT_CLEAR: clear_counts(data[3:0]);
        `OB_A_IRQ_ENABLE: irq_enable = data[0];
        default: ;
      endcase
    endfunction

    // Returns 0 in known when the value depends on timing
    function bit [31:0] csr_read(bit [11:0] addr, output bit known);
      known = 1;
      case (addr)
        `OB_A_ID: return `OB_ID_VALUE;
        `OB_A_CONTROL: return {30'h0, book_rst, intake_en};
        `OB_A_STATUS: begin
          known = 0;
          return 0;
        end
        `OB_A_INST_COUNT: return {16'h0, inst_count};
        `OB_A_HASH_KEY0: return hash_key[31:0];
        `OB_A_HASH_KEY1: return hash_key[63:32];
        `OB_A_HASH_KEY2: return hash_key[95:64];
        `OB_A_HASH_KEY3: return hash_key[127:96];
        `OB_A_DIR_INDEX: return {16'h0, dir_index};
        `OB_A_DIR_CTRL: return stg_ctrl;
        `OB_A_DIR_BAND_LO: return stg_lo;
        `OB_A_DIR_BAND_HI: return stg_hi;
        `OB_A_DIR_TICK: return stg_tick;
        `OB_A_DIR_CMD: begin
          known = 0;
          return 0;
        end
        `OB_A_DIR_STATUS:
        return {23'h0, (dir_index < INSTS) ? pend[dir_index] : 1'b0, dir_error, 4'h0};
        `OB_A_DIR_PENDING: return pending_count();
        `OB_A_RB_CTRL: return rb_ctrl;
        `OB_A_RB_BAND_LO: return rb_lo;
        `OB_A_RB_BAND_HI: return rb_hi;
        `OB_A_RB_TICK: return rb_tick;
        `OB_A_EPOCH: return {16'h0, epoch};
        `OB_A_FIFO_LEVEL: begin
          known = 0;
          return 0;
        end
        `OB_A_FAULT: return {fault_valid, 10'h0, fault_cause, fault_inst};
        A_FAULT_COUNT: begin
          known = (fills == fills_at_clear);
          return fault_count;
        end
        A_STALE_COUNT: return stale_count();
        A_COUNT_CLEAR: begin
          known = 0;
          return 0;
        end
        A_COUNT_HIGH: return {16'h0, count_high};
        A_ORDER_COUNT: begin
          known = 0;
          return orders.size();
        end
        `OB_A_IRQ_STATUS: return {31'h0, irq_status};
        `OB_A_IRQ_ENABLE: return {31'h0, irq_enable};
        `OB_A_SEQ_SYNC: begin
          bit [31:0] v = '0;
          for (int c = 0; c < CHANNELS; c++) v[c] = sync[c];
          return v;
        end
        default: begin
          if (addr >= `OB_A_REJ_BASE && addr < `OB_A_REJ_BASE + 4 * REASONS && addr[1:0] == 0)
            return rej_count[((addr-`OB_A_REJ_BASE)>>2)+1];
          if (addr >= `OB_A_SEQ_BASE && addr < `OB_A_SEQ_BASE + 4 * CHANNELS && addr[1:0] == 0)
            return last_seq[(addr-`OB_A_SEQ_BASE)>>2];
          if (addr >= A_ACC_BASE && addr < A_ACC_BASE + 4 * 10 && addr[1:0] == 0)
            return acc_count[((addr-A_ACC_BASE)>>2)+1][31:0];
          if (addr >= A_GAP_BASE && addr < A_GAP_BASE + 4 * CHANNELS && addr[1:0] == 0)
            return gap_count[(addr-A_GAP_BASE)>>2];
          if (addr >= `OB_A_BIND_BASE && addr < `OB_A_BIND_BASE + 4 * ENGINES && addr[1:0] == 0) begin
            int e = int'((addr - `OB_A_BIND_BASE) >> 2);
            return bind_v[e] ? {1'b1, 15'h0, bind_i[e]} : 32'h0;
          end
          return 0;
        end
      endcase
    endfunction

    // Bits of a known value that the specification fixes; an unbound engine names no instrument
    function bit [31:0] csr_mask(bit [11:0] addr);
      if (addr == `OB_A_FAULT && !check_cause) return 32'hFFE0_FFFF;
      if (addr >= `OB_A_BIND_BASE && addr < `OB_A_BIND_BASE + 4 * ENGINES && addr[1:0] == 0) begin
        int e = int'((addr - `OB_A_BIND_BASE) >> 2);
        return bind_v[e] ? 32'hFFFF_FFFF : 32'hFFFF_0000;
      end
      return 32'hFFFF_FFFF;
    endfunction

    function bit irq();
      return irq_status & irq_enable;
    endfunction

    // LIVE STALE HISTORY
    function bit live_stale(int inst);
      return stale[inst] | snap_open[inst];
    endfunction

    function void note_live(int inst, bit was_live);
      bit now = live_stale(inst);
      if (now != was_live) begin
        ls_hist[inst].push_back('{pos: pos, value: now});
        if (ls_hist[inst].size() > 256) void'(ls_hist[inst].pop_front());
      end
    endfunction

    // Values the live stale state of inst takes at stream positions a to b
    function void live_range(int inst, longint a, longint b, output bit can0, output bit can1);
      // The history holds changes only, so the state before its oldest entry is the opposite
      bit v = (ls_hist[inst].size() > 0) ? !ls_hist[inst][0].value : 1'b0;
      can0 = 0;
      can1 = 0;
      foreach (ls_hist[inst][k]) begin
        if (ls_hist[inst][k].pos <= a) v = ls_hist[inst][k].value;
      end
      if (v) can1 = 1;
      else can0 = 1;
      foreach (ls_hist[inst][k]) begin
        if (ls_hist[inst][k].pos > a && ls_hist[inst][k].pos <= b) begin
          if (ls_hist[inst][k].value) can1 = 1;
          else can0 = 1;
        end
      end
    endfunction

    // ORDER TABLE
    function bit [79:0] okey(bit [15:0] inst, bit [63:0] id);
      return {inst, id};
    endfunction

    function bit is_live(bit [15:0] inst, bit [63:0] id);
      return orders.exists(okey(inst, id));
    endfunction

    // Ways of bucket b that removed orders of instruments other than inst hold for certain
    // (lo) and at most (hi)
    function void dead_held(int b, bit [15:0] inst, output int lo, output int hi);
      int most[int];
      lo = 0;
      hi = 0;
      if (!dead_hi.exists(b)) return;
      most = dead_hi[b];
      foreach (most[i]) begin
        if (i == int'(inst)) continue;
        lo += dead_lo[b][i];
        hi += most[i];
      end
      if (hi > WAYS - bucket_used[b]) hi = WAYS - bucket_used[b];
    endfunction

    // Place of a new order of inst in bucket b: 0 a way, 1 the CAM, 2 none (TABLE_FULL). An
    // instrument's own removed orders never hold a way against it. Where the walk's progress
    // decides, the model takes the way and counts the case.
    function int placement(bit [15:0] inst, int b, bit count);
      int lo;
      int hi;
      int no_way = (cam_used < CAM) ? 1 : 2;
      if (bucket_used[b] >= WAYS) return no_way;
      dead_held(b, inst, lo, hi);
      if (bucket_used[b] + hi < WAYS) return 0;
      if (bucket_used[b] + lo >= WAYS) return no_way;
      if (count) dead_undecided++;
      return 0;
    endfunction

    // A new order of inst took a way of bucket b. Its write of the bucket frees every way of
    // the removed orders of inst there. No instrument can hold more ways than the live orders
    // and the certain ones leave.
    function void dead_take(int b, bit [15:0] inst);
      int lo_sum = 0;
      int least[int];
      int most[int];
      int gone[$];
      if (!dead_hi.exists(b)) return;
      if (dead_hi[b].exists(int'(inst))) begin
        dead_hi[b][int'(inst)] = 0;
        dead_lo[b][int'(inst)] = 0;
      end
      least = dead_lo[b];
      most  = dead_hi[b];
      foreach (least[i]) lo_sum += least[i];
      foreach (most[i]) begin
        int room = WAYS - bucket_used[b] - (lo_sum - least[i]);
        if (most[i] > room) dead_hi[b][i] = room;
        if (dead_lo[b][i] > dead_hi[b][i]) dead_lo[b][i] = dead_hi[b][i];
        if (dead_hi[b][i] <= 0) gone.push_back(i);
      end
      foreach (gone[k]) begin
        dead_hi[b].delete(gone[k]);
        dead_lo[b].delete(gone[k]);
      end
      if (dead_hi[b].num() == 0) begin
        dead_hi.delete(b);
        dead_lo.delete(b);
      end
    endfunction

    // From now on the walk may take inst up, so its removed orders hold no way for certain
    function void dead_release(int inst);
      int b;
      dead_hold.delete(inst);
      if (dead_lo.first(b)) begin
        do begin
          if (dead_lo[b].exists(inst)) dead_lo[b][inst] = 0;
        end while (dead_lo.next(b));
      end
    endfunction

    function void table_insert(bit [15:0] inst, bit [63:0] id, bit side, bit [31:0] price,
                               bit [31:0] qty);
      order_t o;
      o.side = side;
      o.price = price;
      o.qty = qty;
      o.bucket = bucket_of(hash_key, inst, id);
      o.in_cam = (placement(inst, o.bucket, 1) != 0);
      if (o.in_cam) begin
        cam_used++;
        if (cam_used > cam_high) cam_high = cam_used;
      end else begin
        bucket_used[o.bucket]++;
        dead_take(o.bucket, inst);
      end
      o.pidx = pool[inst].size();
      pool[inst].push_back(id);
      orders[okey(inst, id)] = o;
    endfunction

    function void table_remove(bit [15:0] inst, bit [63:0] id);
      order_t o = orders[okey(inst, id)];
      int last = pool[inst].size() - 1;
      if (o.in_cam) cam_used--;
      else bucket_used[o.bucket]--;
      if (o.pidx != last) begin
        bit [63:0] moved = pool[inst][last];
        pool[inst][o.pidx] = moved;
        orders[okey(inst, moved)].pidx = o.pidx;
      end
      void'(pool[inst].pop_back());
      orders.delete(okey(inst, id));
    endfunction

    // CAM entries are free at once, and ways stay held for other instruments until the walk
    // has taken the instrument up
    function void table_clear(bit [15:0] inst);
      int i = int'(inst);
      foreach (pool[inst][k]) begin
        order_t o = orders[okey(inst, pool[inst][k])];
        if (o.in_cam) cam_used--;
        else begin
          bucket_used[o.bucket]--;
          if (!dead_hi.exists(o.bucket) || !dead_hi[o.bucket].exists(i)) begin
            dead_hi[o.bucket][i] = 0;
            dead_lo[o.bucket][i] = 0;
          end
          dead_hi[o.bucket][i]++;
          if (dead_hold.exists(i)) dead_lo[o.bucket][i]++;
        end
        orders.delete(okey(inst, pool[inst][k]));
      end
      pool[inst].delete();
      begin
        bit [79:0] doubled[$];
        foreach (dup_copy[key]) if (key[79:64] == inst) doubled.push_back(key);
        foreach (doubled[k]) begin
          cam_used--;
          dup_copy.delete(doubled[k]);
        end
      end
    endfunction

    // A second copy of a live key placed in a free CAM entry. Lookups find both copies and
    // use the way copy with a DUP_KEY fault on its side, until the way copy is removed and
    // the CAM copy is the live order.
    function void place_dup(bit [15:0] inst, bit [63:0] id, bit side, bit [31:0] price,
                            bit [31:0] qty);
      order_t o;
      o.side = side;
      o.price = price;
      o.qty = qty;
      o.in_cam = 1;
      o.bucket = bucket_of(hash_key, inst, id);
      o.pidx = 0;
      dup_copy[okey(inst, id)] = o;
      cam_used++;
      if (cam_used > cam_high) cam_high = cam_used;
    endfunction

    // The way copy of a doubled key has gone, so the CAM copy is found alone from now on
    function void dup_promote(bit [15:0] inst, bit [63:0] id);
      bit [79:0] key = okey(inst, id);
      order_t o;
      if (!dup_copy.exists(key) || orders.exists(key)) return;
      o = dup_copy[key];
      o.pidx = pool[inst].size();
      pool[inst].push_back(id);
      orders[key] = o;
      dup_copy.delete(key);
    endfunction

    function bit table_full(bit [15:0] inst, bit [63:0] id);
      return placement(inst, bucket_of(hash_key, inst, id), 0) == 2;
    endfunction

    // BOOK ARITHMETIC
    // The steps of one message fault in one pass, so their causes are ORed
    function void raise_fault(int inst, ob_book_side s, bit [`OB_CAUSES-1:0] cause);
      s.fault = 1;
      if (replaying) return;
      if (fault_valid && fault_pos == pos && fault_inst == inst[15:0]) begin
        fault_cause |= cause;
        return;
      end
      faults++;
      if (!fault_valid) begin
        fault_valid = 1;
        fault_inst  = inst[15:0];
        fault_cause = cause;
        fault_pos   = pos;
        irq_status  = 1;
      end else if (fault_pos == pos) fault_cause |= cause;
    endfunction

    function bit [`OB_CAUSES-1:0] cause_of(bit level_over, bit level_under, bit beyond_over,
                                            bit beyond_under);
      bit [`OB_CAUSES-1:0] c = '0;
      c[`OB_CAUSE_LEVEL_OVER] = level_over;
      c[`OB_CAUSE_LEVEL_UNDER] = level_under;
      c[`OB_CAUSE_BEYOND_OVER] = beyond_over;
      c[`OB_CAUSE_BEYOND_UNDER] = beyond_under;
      return c;
    endfunction

    // Takes an order's quantity (and the order itself when remove is set) from its level
    function void book_sub(int inst, ob_book_side s, bit [31:0] price, longint dq, bit remove,
                           output int index, output bit deleted);
      bit lo = 0, lu = 0, bo = 0, bu = 0;
      index   = s.find(price);
      deleted = 0;
      if (index >= 0) begin
        s.lv[index].qty = 32'(sat_dir(longint'(s.lv[index].qty), -dq, QTY_MAX, lo, lu));
        if (remove)
          s.lv[index].count = 16'(sat_dir(longint'(s.lv[index].count), -1, COUNT_MAX, lo, lu));
        if (s.lv[index].count == 0) begin
          s.lv.delete(index);
          deleted = 1;
        end
      end else begin
        s.bqty = `OB_BQTY_W'(sat_dir(longint'(s.bqty), -dq, BQTY_MAX, bo, bu));
        if (remove) s.bcnt = `OB_BCNT_W'(sat_dir(longint'(s.bcnt), -1, BCNT_MAX, bo, bu));
      end
      if (lo | lu | bo | bu) raise_fault(inst, s, cause_of(lo, lu, bo, bu));
    endfunction

    // A new price goes to a kept level at or better than P while the side has beyond orders,
    // and otherwise while the side has room or the price beats its worst kept level
    function bit place_kept(ob_book_side s, bit [31:0] price);
      int n = s.lv.size();
      if (s.bcnt != 0) return (price == s.bound) || s.better(price, s.bound);
      return (n < LEVELS) || s.better(price, s.lv[n-1].price);
    endfunction

    // Places a new order, giving its level index (-1 beyond) and whether the level is new
    function void book_add(int inst, ob_book_side s, bit [31:0] price, longint q, output int index,
                           output bit inserted);
      bit lo = 0, lu = 0, bo = 0, bu = 0;
      int n = s.lv.size();
      index = s.find(price);
      inserted = 0;
      if (index >= 0) begin
        s.lv[index].qty   = 32'(sat_dir(longint'(s.lv[index].qty), q, QTY_MAX, lo, lu));
        s.lv[index].count = 16'(sat_dir(longint'(s.lv[index].count), 1, COUNT_MAX, lo, lu));
      end else if (place_kept(s, price)) begin
        level_t nl;
        int at = 0;
        while (at < n && s.better(s.lv[at].price, price)) at++;
        nl.price = price;
        nl.qty   = 32'(q);
        nl.count = 1;
        s.lv.insert(at, nl);
        index = at;
        inserted = 1;
        if (s.lv.size() > LEVELS) begin
          level_t out = s.lv.pop_back();
          if (!replaying) pushouts++;
          s.bcnt = `OB_BCNT_W'(sat_dir(longint'(s.bcnt), longint'(out.count), BCNT_MAX, bo, bu));
          s.bqty = `OB_BQTY_W'(sat_dir(longint'(s.bqty), longint'(out.qty), BQTY_MAX, bo, bu));
        end
        if (s.lv.size() == LEVELS) s.bound = s.lv[LEVELS-1].price;
      end else begin
        if (!replaying) beyond_adds++;
        s.bcnt = `OB_BCNT_W'(sat_dir(longint'(s.bcnt), 1, BCNT_MAX, bo, bu));
        s.bqty = `OB_BQTY_W'(sat_dir(longint'(s.bqty), q, BQTY_MAX, bo, bu));
      end
      if (lo | lu | bo | bu) raise_fault(inst, s, cause_of(lo, lu, bo, bu));
    endfunction

    // Quantity change in place (MODIFY at the same price): the old quantity
    // is taken off and the new one added, each step pinned on its own
    function void book_adjust(int inst, ob_book_side s, bit [31:0] price, longint old_qty,
                              longint new_qty, output int index);
      bit lo = 0, lu = 0, bo = 0, bu = 0;
      index = s.find(price);
      if (index >= 0) begin
        s.lv[index].qty = 32'(sat_dir(longint'(s.lv[index].qty), -old_qty, QTY_MAX, lo, lu));
        s.lv[index].qty = 32'(sat_dir(longint'(s.lv[index].qty), new_qty, QTY_MAX, lo, lu));
      end else begin
        s.bqty = `OB_BQTY_W'(sat_dir(longint'(s.bqty), -old_qty, BQTY_MAX, bo, bu));
        s.bqty = `OB_BQTY_W'(sat_dir(longint'(s.bqty), new_qty, BQTY_MAX, bo, bu));
      end
      if (lo | lu | bo | bu) raise_fault(inst, s, cause_of(lo, lu, bo, bu));
    endfunction

    // BBO STATE
    function brec_t bbo_state_of(ob_book_side bid, ob_book_side ask, bit live);
      brec_t b = '0;
      bit bv = bid.lv.size() > 0;
      bit av = ask.lv.size() > 0;
      b[`OB_BREC_STALE] = live | bid.fault | ask.fault;
      b[`OB_BREC_BID_V] = bv;
      b[`OB_BREC_ASK_V] = av;
      if (bv) begin
        b[`OB_BREC_BID_PRICE] = bid.lv[0].price;
        b[`OB_BREC_BID_QTY]   = bid.lv[0].qty;
      end
      if (av) begin
        b[`OB_BREC_ASK_PRICE] = ask.lv[0].price;
        b[`OB_BREC_ASK_QTY]   = ask.lv[0].qty;
      end
      b[`OB_BREC_CROSSED] = bv && av && (bid.lv[0].price > ask.lv[0].price);
      b[`OB_BREC_LOCKED] = bv && av && (bid.lv[0].price == ask.lv[0].price);
      b[`OB_BREC_DINC] = bid.incomplete() | ask.incomplete();
      return b;
    endfunction

    function brec_t bbo_state(int inst);
      return bbo_state_of(book[inst][0], book[inst][1], live_stale(inst));
    endfunction

    function void mark_gap(int chan);
      for (int i = 0; i < INSTS; i++) begin
        if (active[i].chan == chan) begin
          bit was_live = live_stale(i);
          stale[i] = 1;
          if (snap_open[i]) snap_gap[i] = 1;
          note_live(i, was_live);
        end
      end
    endfunction

    // Checks that come after the instrument checks, in table order
    function bit [3:0] check_msg(bit [3:0] typ, bit [15:0] inst, bit [63:0] id, bit [31:0] price,
                                 bit [31:0] qty);
      dir_t e = active[inst];
      bit priced = (typ == `OB_T_ADD) || (typ == `OB_T_MODIFY) || (typ == `OB_T_SNAP_LEVEL);
      bit creates = (typ == `OB_T_ADD) || (typ == `OB_T_SNAP_LEVEL);
      bit refers = (typ == `OB_T_MODIFY) || (typ == `OB_T_EXECUTE) || (typ == `OB_T_CANCEL) ||
          (typ == `OB_T_DELETE);
      bit reduces = (typ == `OB_T_EXECUTE) || (typ == `OB_T_CANCEL);
      bit live = is_live(inst, id);
      if ((typ == `OB_T_SNAP_LEVEL || typ == `OB_T_SNAP_END) && !snap_open[inst])
        return `OB_R_SNAP_STATE;
      if (priced && (price < e.lo || price > e.hi)) return `OB_R_PRICE_BAND;
      if (priced && (price % e.tick) != 0) return `OB_R_TICK;
      if ((priced || reduces) && qty == 0) return `OB_R_BAD_QTY;
      if (creates && live) return `OB_R_DUP_ORDER;
      if (refers && !live) return `OB_R_UNKNOWN;
      if (reduces && qty > orders[okey(inst, id)].qty) return `OB_R_BAD_QTY;
      if (creates && table_full(inst, id)) return `OB_R_TABLE_FULL;
      return `OB_R_NONE;
    endfunction

    // MESSAGE
    function result_t apply(beat_t d, bit tlast);
      result_t res;
      bop_t op;
      bit [3:0] typ = d[`OB_MSG_TYPE];
      bit [3:0] ch = d[`OB_MSG_CHAN];
      bit [31:0] seq = d[`OB_MSG_SEQ];
      bit [15:0] inst = d[`OB_MSG_INST];
      bit [63:0] id = d[`OB_MSG_ID];
      bit [31:0] price = d[`OB_MSG_PRICE];
      bit [31:0] qty = d[`OB_MSG_QTY];
      int ci = int'(ch) % CHANNELS;
      bit [3:0] rej = `OB_R_NONE;

      pos++;
      res.pos = pos;
      res.inst = inst;
      res.key = (typ == `OB_T_EPOCH) ? KEY_EPOCH : int'(inst);
      res.bbo_v = 0;
      res.brec = '0;
      res.sig_v = 0;
      res.sig_bid = '0;
      res.sig_ask = '0;
      res.drec = '0;
      res.drec[`OB_DREC_TYPE] = typ;
      res.drec[`OB_DREC_CHAN] = ch;
      res.drec[`OB_DREC_INST] = inst;
      res.drec[`OB_DREC_EPOCH] = epoch;
      res.drec[`OB_DREC_SEQ] = seq;
      op = '{default: 0};
      op.pos = pos;

      // Type, sequence and instrument checks
      if (typ == 0 || typ > `OB_T_EPOCH || !tlast) rej = `OB_R_BAD_TYPE;
      else if (sync[ci] && seq <= last_seq[ci]) rej = `OB_R_SEQ_STALE;
      else begin
        bit gap = sync[ci] && ({1'b0, seq} > {1'b0, last_seq[ci]} + 33'd1);
        sync[ci] = 1;
        last_seq[ci] = seq;
        // A marker with a gap applies the pending entries before the gap marks by channel
        if (typ == `OB_T_EPOCH) begin
          apply_pending();
          apply_binding();
        end
        if (gap) begin
          mark_gap(ci);
          gap_count[ci]++;
          total_gap[ci]++;
        end
        if (typ != `OB_T_EPOCH) begin
          if (inst >= inst_count) rej = `OB_R_BAD_INST;
          else if (!active[inst].en) rej = `OB_R_DISABLED;
          else rej = check_msg(typ, inst, id, price, qty);
        end
      end

      // A lookup that finds a key in a way and in the CAM faults the side of the way copy. Every
      // type that reaches the order table looks up its key, rejected there or not.
      if (typ != `OB_T_EPOCH && dup_copy.exists(okey(inst, id)) && orders.exists(okey(inst, id)) &&
          (typ == `OB_T_ADD || typ == `OB_T_SNAP_LEVEL || typ == `OB_T_MODIFY ||
           typ == `OB_T_EXECUTE || typ == `OB_T_CANCEL || typ == `OB_T_DELETE) &&
          (rej == `OB_R_NONE || rej == `OB_R_DUP_ORDER || (rej == `OB_R_BAD_QTY && qty != 0))) begin
        op.dup_v = 1;
        op.dup_side = orders[okey(inst, id)].side;
      end

      // A DISABLED reject marks its own instrument stale, because its book missed an update, and
      // an open snapshot then closes unclean as after a gap
      if (rej == `OB_R_DISABLED) begin
        bit was_live = live_stale(inst);
        stale[inst] = 1;
        if (snap_open[inst]) snap_gap[inst] = 1;
        note_live(inst, was_live);
      end

      if (rej != `OB_R_NONE) begin
        res.drec[`OB_DREC_KIND]   = `OB_KIND_REJECT;
        res.drec[`OB_DREC_REASON] = rej;
        rej_count[rej]++;
        total_rej[rej]++;
        rejected++;
        if (op.dup_v) begin
          raise_fault(int'(inst), book[inst][op.dup_side], CAUSE_DUP_KEY);
          fault_count++;
          total_fault++;
        end
        if (typ != `OB_T_EPOCH && inst < INSTS) begin
          op.head = res.drec;
          pend_ops[inst].push_back(op);
        end
        return res;
      end
      accepted++;
      acc_count[typ]++;
      total_acc[typ]++;

      if (typ == `OB_T_EPOCH) begin
        epoch = d[`OB_MSG_EPOCH];
        ep_hist.push_back('{pos: pos, epoch: epoch});
        if (ep_hist.size() > 4096) void'(ep_hist.pop_front());
        res.drec[`OB_DREC_EPOCH] = epoch;
        res.drec[`OB_DREC_KIND] = `OB_KIND_INFO;
        return res;
      end

      begin
        bit before_live = live_stale(inst);
        case (typ)
          `OB_T_CLEAR, `OB_T_SNAP_BEGIN: begin
            table_clear(inst);
            op.clear = 1;
            if (typ == `OB_T_SNAP_BEGIN) begin
              snap_open[inst] = 1;
              snap_gap[inst]  = 0;
            end
            res.drec[`OB_DREC_KIND] = `OB_KIND_CLEAR;
          end
          `OB_T_SNAP_END: begin
            // Only a clean snapshot clears stale
            snap_open[inst] = 0;
            if (!snap_gap[inst]) stale[inst] = 0;
            res.drec[`OB_DREC_KIND] = `OB_KIND_INFO;
          end
          default: begin
            table_level(typ, inst, id, d[`OB_MSG_SIDE], price, qty, op);
            if (op.dup_v) dup_promote(inst, id);
            res.drec[`OB_DREC_KIND] = `OB_KIND_LEVEL;
          end
        endcase
        note_live(inst, before_live);
      end

      op.head = res.drec;
      op.bbo_rule = 1;
      op.live = live_stale(inst);
      begin
        brec_t lb = last_bbo[inst];
        longint faults_before = faults;
        exec(int'(inst), book[inst], lb, op, res);
        last_bbo[inst] = lb;
        if (faults != faults_before) begin
          fault_count++;
          total_fault++;
        end
      end
      pend_ops[inst].push_back(op);
      return res;
    endfunction

    // Order-table part of ADD, MODIFY, EXECUTE, CANCEL, DELETE and SNAP_LEVEL, which fixes the
    // book action whatever fills come before it
    function void table_level(bit [3:0] typ, bit [15:0] inst, bit [63:0] id, bit beat_side,
                              bit [31:0] price, bit [31:0] qty, ref bop_t op);
      bit creates = (typ == `OB_T_ADD) || (typ == `OB_T_SNAP_LEVEL);
      op.level = 1;
      op.id = id;
      op.ord_v = 1;
      if (creates) begin
        op.side = beat_side;
        op.add_v = 1;
        op.add_price = price;
        op.add_qty = longint'(qty);
        op.ord_price = price;
        op.ord_qty = qty;
        table_insert(inst, id, beat_side, price, qty);
      end else begin
        order_t o = orders[okey(inst, id)];
        op.side = o.side;
        op.sub_price = o.price;
        op.ord_price = o.price;
        case (typ)
          `OB_T_EXECUTE, `OB_T_CANCEL: begin
            op.sub_v = 1;
            op.sub_qty = longint'(qty);
            op.remove = (qty == o.qty);
            op.ord_gone = op.remove;
            op.ord_qty = o.qty - qty;
            if (op.remove) table_remove(inst, id);
            else orders[okey(inst, id)].qty = o.qty - qty;
          end
          `OB_T_DELETE: begin
            op.sub_v = 1;
            op.sub_qty = longint'(o.qty);
            op.remove = 1;
            op.ord_gone = 1;
            table_remove(inst, id);
          end
          default: begin
            op.sub_v = 1;
            op.sub_qty = longint'(o.qty);
            if (price == o.price) begin
              op.adjust  = 1;
              op.new_qty = longint'(qty);
            end else begin
              op.remove = 1;
              op.add_v = 1;
              op.add_price = price;
              op.add_qty = longint'(qty);
            end
            op.ord_price = price;
            op.ord_qty = qty;
            orders[okey(inst, id)].price = price;
            orders[okey(inst, id)].qty   = qty;
          end
        endcase
      end
    endfunction

    // Book part of a message on the given sides, with its record and the m_bbo rule
    function void exec(int inst, ob_book_side sides[2], ref brec_t last, input bop_t op,
                       ref result_t res);
      res.drec = op.head;
      res.pos = op.pos;
      res.bbo_v = 0;
      res.brec = '0;
      res.sig_v = 0;
      if (op.clear) begin
        sides[0].clear();
        sides[1].clear();
      end
      if (op.dup_v) raise_fault(inst, sides[op.dup_side], CAUSE_DUP_KEY);
      if (op.level) book_level(inst, sides[op.side], op, res);
      if (!op.bbo_rule) return;
      res.sig_v   = 1;
      res.sig_bid = sides[0].sig();
      res.sig_ask = sides[1].sig();
      bbo_rule(bbo_state_of(sides[0], sides[1], op.live), last, op.head[`OB_DREC_INST],
               op.head[`OB_DREC_EPOCH], op.head[`OB_DREC_CHAN], op.head[`OB_DREC_SEQ], res);
    endfunction

    // m_bbo emission rule
    function void bbo_rule(brec_t st, ref brec_t last, input bit [15:0] inst, bit [15:0] ep,
                           bit [3:0] ch, bit [31:0] seq, ref result_t res);
      brec_t m = bbo_state_mask();
      if ((st & m) != (last & m)) begin
        brec_t b = st;
        b[`OB_BREC_INST] = inst;
        b[`OB_BREC_EPOCH] = ep;
        b[`OB_BREC_CHAN] = ch;
        b[`OB_BREC_SEQ] = seq;
        last = b;
        res.bbo_v = 1;
        res.brec = b;
      end
    endfunction

    // Level changes of one message on one side
    function void book_level(int inst, ob_book_side s, bop_t op, ref result_t res);
      int before_len = (s.lv.size() < PUB) ? s.lv.size() : PUB;
      int sub_index = -1;
      bit sub_deleted = 0;
      int add_index = -1;
      bit add_new = 0;
      int list_len;
      chg_t c0 = '0;
      chg_t c1 = '0;
      chg_t c2 = '0;

      if (op.adjust) book_adjust(inst, s, op.sub_price, op.sub_qty, op.new_qty, sub_index);
      else if (op.sub_v) book_sub(inst, s, op.sub_price, op.sub_qty, op.remove, sub_index, sub_deleted);
      if (op.add_v) book_add(inst, s, op.add_price, op.add_qty, add_index, add_new);

      // Change 0 at the old-price level, index before the message
      list_len = before_len;
      if (op.sub_v && sub_index >= 0 && sub_index < PUB) begin
        if (sub_deleted) begin
          // A delete carries the level price with zero quantity and count
          level_t z;
          z.price = op.sub_price;
          z.qty = 0;
          z.count = 0;
          c0 = mk_chg(`OB_CHG_DELETE, sub_index, z);
          list_len--;
        end else begin
          // The add of a MODIFY comes after the sub, so find the level again
          int now = s.find(op.sub_price);
          c0 = mk_chg(`OB_CHG_UPDATE, sub_index, s.lv[now]);
        end
      end

      // Change 1 at the new-price level, index after the message. A kept level that the
      // delete of change 0 pulls from index 32 to 31 has no list entry yet, so it is inserted.
      if (op.add_v && add_index >= 0 && add_index < PUB) begin
        int was_at = add_index;
        bit enters;
        if (!add_new && sub_deleted && sub_index >= 0 && sub_index <= add_index) was_at++;
        enters = add_new || (was_at >= PUB);
        c1 = mk_chg(enters ? `OB_CHG_INSERT : `OB_CHG_UPDATE, add_index, s.lv[add_index]);
        if (enters && list_len < PUB) list_len++;
      end

      // Change 2 refills the last published index
      if (list_len == PUB - 1 && s.lv.size() >= PUB)
        c2 = mk_chg(`OB_CHG_INSERT, PUB - 1, s.lv[PUB-1]);

      res.drec[`OB_DREC_SIDE] = op.side;
      res.drec[`OB_DREC_CHG0+:`OB_CHG_W] = c0;
      res.drec[`OB_DREC_CHG0+`OB_CHG_W+:`OB_CHG_W] = c1;
      res.drec[`OB_DREC_CHG0+2*`OB_CHG_W+:`OB_CHG_W] = c2;
    endfunction

    // COMMITTED BOOKS
    // The record of the oldest due message of inst has been taken
    function void commit_msg(int inst);
      bop_t op;
      result_t r;
      brec_t lb;
      if (inst < 0 || inst >= INSTS || pend_ops[inst].size() == 0) return;
      op = pend_ops[inst].pop_front();
      cpos[inst] = op.pos;
      if (op.clear) cord[inst].delete();
      if (op.ord_v) begin
        if (op.ord_gone) cord[inst].delete(op.id);
        else begin
          order_t o;
          o.side = op.side;
          o.price = op.ord_price;
          o.qty = op.ord_qty;
          o.in_cam = 0;
          o.bucket = 0;
          o.pidx = 0;
          cord[inst][op.id] = o;
        end
      end
      lb = clast_bbo[inst];
      replaying = 1;
      exec(inst, cbook[inst], lb, op, r);
      replaying = 0;
      clast_bbo[inst] = lb;
    endfunction

    // Epochs that a fill taken now may carry: from the one of the record of its instrument ahead
    // of it (a message or an earlier fill) to the one of the first message whose record is still
    // due, or to the present when none is due. The earliest marker that fits becomes the floor
    // of the next fill.
    function bit fill_epoch_ok(int inst, bit [15:0] ep);
      int first = 0;
      longint floor = cpos[inst];
      longint upto = (pend_ops[inst].size() > 0) ? pend_ops[inst][0].pos : pos + 1;
      if (fill_floor[inst] > floor) floor = fill_floor[inst];
      foreach (ep_hist[k]) if (ep_hist[k].pos <= floor) first = k;
      for (int k = first; k < ep_hist.size() && ep_hist[k].pos < upto; k++) begin
        if (ep_hist[k].epoch == ep) begin
          if (ep_hist[k].pos > fill_floor[inst]) fill_floor[inst] = ep_hist[k].pos;
          return 1;
        end
      end
      return 0;
    endfunction

    // A fill whose appended level is pinned at its field limit is an integrity fault of its
    // side with LEVEL_OVER, captured when its FILL record is taken. The fault position is
    // none, so the cause never merges with that of the latest message.
    function void fill_fault(int inst, ob_book_side s);
      s.fault = 1;
      faults++;
      fault_count++;
      total_fault++;
      if (fault_valid) return;
      fault_valid = 1;
      fault_inst  = inst[15:0];
      fault_cause = CAUSE_LEVEL_OVER;
      fault_pos   = -1;
      irq_status  = 1;
    endfunction

    // A FILL record of inst has been taken. It is applied to the committed book, its expected
    // record and m_bbo record go to fill, and the due messages are replayed on top of it into
    // the working book, with their new outcomes in redo. Returns an empty string or the error.
    function string commit_fill(int inst, drec_t got, output result_t fill, ref result_t redo[$]);
      bit side = got[`OB_DREC_SIDE];
      bit [15:0] ep = got[`OB_DREC_EPOCH];
      ob_book_side s;
      level_t lv;
      bit found = 0;
      bit f = 0;
      bit pinned = 0;
      int k;
      brec_t lb;
      string why = "";
      fill.drec = '0;
      fill.bbo_v = 0;
      fill.brec = '0;
      fill.sig_v = 0;
      fill.key = inst;
      fill.inst = 16'(inst);
      fill.pos = cpos[inst];
      redo.delete();
      if (inst < 0 || inst >= INSTS) return $sformatf("FILL of instrument %0d", inst);
      s = cbook[inst][side];
      if (!fill_epoch_ok(inst, ep))
        why = $sformatf("FILL carries epoch %0d, outside the epochs of the records around it", ep);
      fill.drec[`OB_DREC_KIND] = `OB_KIND_FILL;
      fill.drec[`OB_DREC_SIDE] = side;
      fill.drec[`OB_DREC_INST] = 16'(inst);
      fill.drec[`OB_DREC_EPOCH] = ep;
      if (s.bcnt == 0) return $sformatf("FILL on inst %0d side %0d, which has no beyond orders", inst, side);
      if (s.lv.size() >= LEVELS) return $sformatf("FILL on inst %0d side %0d, which keeps %0d levels", inst, side, LEVELS);

      // Best beyond price with its quantity and count
      lv = '0;
      foreach (cord[inst][id]) begin
        order_t o = cord[inst][id];
        if (o.side != side || s.find(o.price) >= 0) continue;
        if (!found || s.better(o.price, lv.price)) begin
          found = 1;
          lv.price = o.price;
          lv.qty = 0;
          lv.count = 0;
        end
        if (o.price == lv.price) begin
          lv.qty = 32'(sat(longint'(lv.qty), longint'(o.qty), QTY_MAX, pinned));
          lv.count = 16'(sat(longint'(lv.count), 1, COUNT_MAX, pinned));
        end
      end
      if (!found) return $sformatf("FILL on inst %0d side %0d, whose beyond counters hold no live order", inst, side);

      // Append, move P and take the level from the beyond counters
      s.lv.push_back(lv);
      k = s.lv.size() - 1;
      s.bound = lv.price;
      s.bcnt = `OB_BCNT_W'(sat(longint'(s.bcnt), -longint'(lv.count), BCNT_MAX, f));
      s.bqty = `OB_BQTY_W'(sat(longint'(s.bqty), -longint'(lv.qty), BQTY_MAX, f));
      if (f) begin
        replaying = 1;
        raise_fault(inst, s, '0);
        replaying = 0;
      end
      if (pinned) fill_fault(inst, s);
      fills++;
      if (k < PUB) fill.drec[`OB_DREC_CHG0+`OB_CHG_W+:`OB_CHG_W] = mk_chg(`OB_CHG_INSERT, k, lv);
      fill.sig_v   = 1;
      fill.sig_bid = cbook[inst][0].sig();
      fill.sig_ask = cbook[inst][1].sig();
      // The stale bit is that of the last published state, set by a fault of either side
      lb = clast_bbo[inst];
      bbo_rule(bbo_state_of(cbook[inst][0], cbook[inst][1], lb[`OB_BREC_STALE]), lb, 16'(inst),
               ep, 4'h0, 32'h0, fill);
      clast_bbo[inst] = lb;

      // Replay the due messages on the committed book
      book[inst][0].copy_from(cbook[inst][0]);
      book[inst][1].copy_from(cbook[inst][1]);
      replaying = 1;
      foreach (pend_ops[inst][n]) begin
        result_t r;
        r.key = inst;
        r.inst = 16'(inst);
        exec(inst, book[inst], lb, pend_ops[inst][n], r);
        redo.push_back(r);
      end
      replaying = 0;
      last_bbo[inst] = lb;
      return why;
    endfunction

    // Sides that keep fewer than the published depth while they have beyond orders
    function int incomplete_sides(output int first_inst, output int first_side);
      int n = 0;
      first_inst = -1;
      first_side = -1;
      for (int i = 0; i < INSTS; i++) begin
        for (int sd = 0; sd < 2; sd++) begin
          if (book[i][sd].incomplete()) begin
            if (n == 0) begin
              first_inst = i;
              first_side = sd;
            end
            n++;
          end
        end
      end
      return n;
    endfunction

    function bit may_fill(int inst);
      if (inst < 0 || inst >= INSTS) return 0;
      return (book[inst][0].bcnt != 0) || (book[inst][1].bcnt != 0) ||
          (cbook[inst][0].bcnt != 0) || (cbook[inst][1].bcnt != 0);
    endfunction

    // Published levels of one side, for the consumer check
    function int published_count(int inst, int side);
      int n = book[inst][side].lv.size();
      return (n < PUB) ? n : PUB;
    endfunction

    function level_t published(int inst, int side, int k);
      return book[inst][side].lv[k];
    endfunction
  endclass

  // STIMULUS
  class ob_stim;
    ob_model m;
    int insts[$];
    int disabled_insts[$];
    int hot_inst;
    int hot_pct;
    int live_target;
    int span;
    int w_add;
    int w_modify;
    int w_execute;
    int w_cancel;
    int w_delete;
    int w_clear;
    int w_snap;
    int w_epoch;
    int p_error;  // per mille
    int p_gap;  // per mille
    int p_stale;  // per mille
    int p_cross;  // percent
    int clear_hot_ok;
    int snap_max;
    bit [31:0] next_seq[CHANNELS];
    int snap_left[int];
    bit [63:0] id_base;
    bit [63:0] id_count;
    bit [15:0] epoch_next;
    longint made;
    int errors_made[16];

    function new(ob_model model);
      m = model;
      hot_inst = -1;
      hot_pct = 0;
      live_target = 20;
      span = 40;
      w_add = 40;
      w_modify = 12;
      w_execute = 12;
      w_cancel = 8;
      w_delete = 14;
      w_clear = 0;
      w_snap = 0;
      w_epoch = 0;
      p_error = 0;
      p_gap = 0;
      p_stale = 0;
      p_cross = 3;
      clear_hot_ok = 1;
      snap_max = 12;
      id_base = {$urandom(), 32'h0};
      id_count = 0;
      epoch_next = 1;
      made = 0;
      reset_seq();
    endfunction

    // Directed messages, sent ahead of generated ones
    beat_t inj_data[$];
    bit inj_last[$];

    function void inject(beat_t d, bit last);
      inj_data.push_back(d);
      inj_last.push_back(last);
    endfunction

    function int chan_of(int inst);
      return (inst < INSTS) ? int'(m.active[inst].chan) : 0;
    endfunction

    function bit [31:0] take_seq(int chan);
      bit [31:0] s = next_seq[chan];
      next_seq[chan]++;
      return s;
    endfunction

    function void send_msg(bit [3:0] typ, int inst, bit side, bit [63:0] id, bit [31:0] price,
                           bit [31:0] qty);
      int c = chan_of(inst);
      inject(mk_beat(typ, 4'(c), take_seq(c), 16'(inst), side, id, price, qty, 0), 1);
    endfunction

    function void send_epoch(int chan, bit [15:0] number);
      inject(mk_beat(`OB_T_EPOCH, 4'(chan), take_seq(chan), 16'($urandom()), 0, 0, 0, 0, number),
             1);
    endfunction

    function void reset_seq();
      for (int c = 0; c < CHANNELS; c++) next_seq[c] = 1 + ($urandom() % 1000);
      snap_left.delete();
    endfunction

    function bit [63:0] fresh_id();
      id_count++;
      return id_base ^ {id_count[31:0], $urandom()};
    endfunction

    function int pick(int n);
      return (n <= 1) ? 0 : int'($urandom() % n);
    endfunction

    function bit [31:0] mid_price(int inst);
      dir_t   e = m.active[inst];
      longint t = (e.tick == 0) ? 1 : e.tick;
      longint base = ((longint'(e.lo) + t - 1) / t) * t;
      longint ticks = (longint'(e.hi) - base) / t;
      return 32'(base + (ticks / 2) * t);
    endfunction

    function bit [31:0] price_for(int inst, bit side);
      dir_t e = m.active[inst];
      bit [31:0] mid = mid_price(inst);
      int k = pick(span);
      int shift = ((pick(100)) < p_cross) ? 1 + pick(3) : 0;
      longint p;
      if (side == 0) p = longint'(mid) - longint'(e.tick) * (1 + k - shift);
      else p = longint'(mid) + longint'(e.tick) * (k - shift);
      if (p < e.lo) p = mid;
      if (p > e.hi) p = mid;
      return 32'(p);
    endfunction

    function bit [31:0] qty_draw();
      int r = pick(100);
      if (r < 60) return 1 + pick(100);
      if (r < 95) return 1 + pick(5000);
      return 1 + pick(1000000);
    endfunction

    function bit [31:0] seq_for(int chan);
      int r = pick(1000);
      bit [31:0] s;
      if (r < p_stale && m.sync[chan]) begin
        s = m.last_seq[chan] - pick(3);
        return s;
      end
      if (r >= p_stale && r < p_stale + p_gap) next_seq[chan] += 1 + pick(4);
      s = next_seq[chan];
      next_seq[chan]++;
      return s;
    endfunction

    function int pick_inst();
      if (hot_inst >= 0 && pick(100) < hot_pct) return hot_inst;
      return insts[pick(insts.size())];
    endfunction

    // Next message, chosen from the model state after every message already taken
    function void next(output beat_t d, output bit tlast);
      int inst = pick_inst();
      dir_t e = m.active[inst];
      int chan = e.chan;
      bit [3:0] typ;
      bit side = pick(2);
      bit [63:0] id = fresh_id();
      bit [31:0] price;
      bit [31:0] qty = qty_draw();
      int live = m.pool[inst].size();
      int total;
      int r;
      tlast = 1;
      made++;

      // Snapshot in progress for this instrument
      if (snap_left.exists(inst)) begin
        if (snap_left[inst] > 0) begin
          snap_left[inst]--;
          price = price_for(inst, side);
          d = mk_beat(`OB_T_SNAP_LEVEL, 4'(chan), seq_for(chan), 16'(inst), side, id, price, qty,
                      0);
        end else begin
          snap_left.delete(inst);
          d = mk_beat(`OB_T_SNAP_END, 4'(chan), seq_for(chan), 16'(inst), 0, 0, 0, 0, 0);
        end
        return;
      end

      // Error injection
      if (pick(1000) < p_error) begin
        make_error(inst, d, tlast);
        return;
      end

      total = w_add + w_modify + w_execute + w_cancel + w_delete + w_clear + w_snap + w_epoch;
      r = pick(total);
      if (live == 0 || (live < live_target / 2 && pick(2) == 0)) r = 0;
      if (live > 2 * live_target && r < w_add) r = w_add;
      if (r < w_add) typ = `OB_T_ADD;
      else if ((r -= w_add) < w_modify) typ = `OB_T_MODIFY;
      else if ((r -= w_modify) < w_execute) typ = `OB_T_EXECUTE;
      else if ((r -= w_execute) < w_cancel) typ = `OB_T_CANCEL;
      else if ((r -= w_cancel) < w_delete) typ = `OB_T_DELETE;
      else if ((r -= w_delete) < w_clear) typ = `OB_T_CLEAR;
      else if ((r -= w_clear) < w_snap) typ = `OB_T_SNAP_BEGIN;
      else typ = `OB_T_EPOCH;

      if ((typ == `OB_T_CLEAR || typ == `OB_T_SNAP_BEGIN) && inst == hot_inst && !clear_hot_ok)
        typ = `OB_T_ADD;

      case (typ)
        `OB_T_ADD: begin
          price = price_for(inst, side);
          d = mk_beat(typ, 4'(chan), seq_for(chan), 16'(inst), side, id, price, qty, 0);
        end
        `OB_T_MODIFY, `OB_T_EXECUTE, `OB_T_CANCEL, `OB_T_DELETE: begin
          bit [63:0] oid = m.pool[inst][pick(live)];
          order_t o = m.orders[m.okey(16'(inst), oid)];
          price = o.price;
          if (typ == `OB_T_MODIFY) begin
            int mr = pick(3);
            if (mr != 1) price = price_for(inst, o.side);
            if (mr == 2) qty = o.qty;
          end else if (typ == `OB_T_EXECUTE || typ == `OB_T_CANCEL) begin
            qty = (pick(3) == 0) ? o.qty : 1 + pick(int'(o.qty));
            if (qty > o.qty) qty = o.qty;
          end
          d = mk_beat(typ, 4'(chan), seq_for(chan), 16'(inst), pick(2), oid, price, qty, 0);
        end
        `OB_T_SNAP_BEGIN: begin
          snap_left[inst] = pick(snap_max + 1);
          d = mk_beat(typ, 4'(chan), seq_for(chan), 16'(inst), 0, 0, 0, 0, 0);
        end
        `OB_T_EPOCH: begin
          d = mk_beat(typ, 4'(chan), seq_for(chan), 16'(pick(65536)), 0, 0, 0, 0, epoch_next);
          epoch_next++;
        end
        default: begin
          d = mk_beat(typ, 4'(chan), seq_for(chan), 16'(inst), 0, 0, 0, 0, 0);
        end
      endcase
    endfunction

    function void make_error(int inst, output beat_t d, output bit tlast);
      dir_t e = m.active[inst];
      int chan = e.chan;
      int kind = pick(14);
      int live = m.pool[inst].size();
      bit side = pick(2);
      bit [31:0] price = price_for(inst, side);
      bit [31:0] qty = qty_draw();
      tlast = 1;
      errors_made[kind]++;
      case (kind)
        0:
        d = mk_beat(
            4'(pick(
                2
            ) ? 0 : 11 + pick(
                5
            )),
            4'(chan),
            next_seq[chan],
            16'(inst),
            side,
            fresh_id(),
            price,
            qty,
            0
        );
        1: begin
          d = mk_beat(`OB_T_ADD, 4'(chan), next_seq[chan], 16'(inst), side, fresh_id(), price, qty,
                      0);
          tlast = 0;
        end
        2:
        d = mk_beat(
            `OB_T_ADD,
            4'(chan),
            m.sync[chan] ? m.last_seq[chan] : seq_for(
                chan
            ),
            16'(inst),
            side,
            fresh_id(),
            price,
            qty,
            0
        );
        3:
        d = mk_beat(
            `OB_T_ADD,
            4'(chan),
            seq_for(
                chan
            ),
            16'(INSTS + pick(
                100
            )),
            side,
            fresh_id(),
            price,
            qty,
            0
        );
        4: begin
          int di = (disabled_insts.size() > 0) ? disabled_insts[pick(disabled_insts.size())] : inst;
          d = mk_beat(`OB_T_ADD, 4'(chan), seq_for(chan), 16'(di), side, fresh_id(), price, qty, 0);
        end
        5:
        d = mk_beat(
            `OB_T_ADD,
            4'(chan),
            seq_for(
                chan
            ),
            16'(inst),
            side,
            fresh_id(),
            (pick(
                2
            ) != 0) ? e.hi + 32'(1 + pick(
                10
            )) : e.lo - 32'(1 + pick(
                10
            )),
            qty,
            0
        );
        6:
        d = mk_beat(
            `OB_T_ADD,
            4'(chan),
            seq_for(
                chan
            ),
            16'(inst),
            side,
            fresh_id(),
            (e.tick > 1) ? price + 1 : e.hi + 1,
            qty,
            0
        );
        7:
        d = mk_beat(`OB_T_ADD, 4'(chan), seq_for(chan), 16'(inst), side, fresh_id(), price, 0, 0);
        8: begin
          bit [63:0] oid = (live > 0) ? m.pool[inst][pick(live)] : fresh_id();
          d = mk_beat(`OB_T_ADD, 4'(chan), seq_for(chan), 16'(inst), side, oid, price, qty, 0);
        end
        9:
        d = mk_beat(
            4'(`OB_T_MODIFY + pick(
                4
            )),
            4'(chan),
            seq_for(
                chan
            ),
            16'(inst),
            side,
            fresh_id(),
            price,
            qty,
            0
        );
        10: begin
          if (live > 0) begin
            bit [63:0] oid = m.pool[inst][pick(live)];
            order_t o = m.orders[m.okey(16'(inst), oid)];
            d = mk_beat(
                pick(
                    2
                ) ? `OB_T_EXECUTE : `OB_T_CANCEL,
                4'(chan),
                seq_for(
                    chan
                ),
                16'(inst),
                side,
                oid,
                0,
                o.qty + 32'(1 + pick(
                    10
                )),
                0
            );
          end else
            d = mk_beat(
                `OB_T_EXECUTE, 4'(chan), seq_for(chan), 16'(inst), side, fresh_id(), 0, qty, 0
            );
        end
        11:
        d = mk_beat(
            m.snap_open[inst] ? `OB_T_DELETE : `OB_T_SNAP_LEVEL,
            4'(chan),
            seq_for(
                chan
            ),
            16'(inst),
            side,
            fresh_id(),
            price,
            qty,
            0
        );
        12:
        d = mk_beat(
            m.snap_open[inst] ? `OB_T_DELETE : `OB_T_SNAP_END,
            4'(chan),
            seq_for(
                chan
            ),
            16'(inst),
            side,
            fresh_id(),
            price,
            qty,
            0
        );
        default: begin
          // Zero quantity reduction
          bit [63:0] oid = (live > 0) ? m.pool[inst][pick(live)] : fresh_id();
          d = mk_beat(`OB_T_CANCEL, 4'(chan), seq_for(chan), 16'(inst), side, oid, 0, 0, 0);
        end
      endcase
    endfunction
  endclass

  // SCOREBOARD ENTRIES
  typedef struct {
    drec_t     drec;
    longint    hs;
    longint    pos;
    bit        sig_v;
    bit [63:0] sig_bid;
    bit [63:0] sig_ask;
  } exp_depth_t;

  typedef struct {
    brec_t  brec;
    longint hs;
    longint pos;
    longint present;
    bit     hot;
    bit     committed;  // its m_depth record has been taken, so no fill can come before it
    bit     fill;
  } exp_bbo_t;

  // m_bbo record of a message, kept for the migration latency split at the end of a test
  typedef struct {
    longint hs;
    longint pos;
    longint present;
    int     inst;
    bit     hot;
  } lat_rec_t;

  // Records that the migrations of one marker may hold. The start and the marked point of each
  // migration cannot be seen at the ports, so the window runs from the marker's handshake to
  // register reads that show its last marked point and then an empty FIFO.
  class ob_mlat_window;
    longint marker;  // handshake of the marker
    longint count;  // marked points since the measurement began, up to its last one
    longint ended = -1;  // first MIGR_COUNT answer that shows count
    longint drained = -1;  // first FIFO_LEVEL answer showing it empty, at or after ended
    longint first_pos = -1;  // first message of a moving instrument in flight at the marker or later
    bit moving[int];
  endclass

  // m_bbo record presented and not yet matched
  typedef struct {
    brec_t  brec;
    longint present;
  } got_bbo_t;

  // Read-port answer that matched no record known at the time, while a fill could explain it
  class ob_read_wait;
    longint t;
    int inst;
    brec_t ans;
    exp_bbo_t cand[$];
  endclass

  // Expected records, presented history and rebuilt levels of one instrument
  class ob_inst_track;
    exp_depth_t dq[$];
    exp_bbo_t bq[$];
    exp_bbo_t hist[$];
    got_bbo_t rq[$];
    level_t pub[2][$];
    longint last_hs;  // handshake of the message of the last m_depth record taken

    function void flush();
      dq.delete();
      bq.delete();
      hist.delete();
      rq.delete();
      last_hs = 0;
      pub[0].delete();
      pub[1].delete();
    endfunction

    function bit [63:0] sig(int side);
      bit [63:0] s = 64'h1234_5678;
      foreach (pub[side][k]) s = sig_step(s, k, pub[side][k]);
      return s;
    endfunction
  endclass

  // CSR REQUESTS
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } csr_req_t;

  // Register access for the tests, served by the AXI4-Lite master process of the testbench
  class ob_csr_ctl;
    virtual ob_clk_if vif;
    ob_model m;
    csr_req_t queue[$];
    longint issued;
    longint done;
    longint cycle;
    bit [31:0] result;
    string errs[$];

    function new(virtual ob_clk_if clock, ob_model model);
      vif = clock;
      m = model;
      issued = 0;
      done = 0;
      cycle = 0;
    endfunction

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
      longint id;
      queue.push_back('{write: 1, addr: addr, data: data, strb: strb});
      id = ++issued;
      while (done < id) @(posedge vif.clk);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      longint id;
      queue.push_back('{write: 0, addr: addr, data: 0, strb: 0});
      id = ++issued;
      while (done < id) @(posedge vif.clk);
      data = result;
    endtask

    task check(bit [11:0] addr);
      bit [31:0] got;
      bit known;
      bit [31:0] want;
      read(addr, got);
      want = m.csr_read(addr, known);
      if (known && ((got ^ want) & m.csr_mask(addr)) != 0)
        errs.push_back($sformatf("CSR 0x%03x read 0x%08x, expected 0x%08x", addr, got, want));
    endtask

    task wait_init();
      bit [31:0] v;
      int guard = 0;
      do begin
        read(`OB_A_STATUS, v);
        if (++guard > 10000) begin
          errs.push_back("INIT_DONE never rose");
          return;
        end
      end while (!v[0]);
    endtask

    // Polls BUSY; a read started more than limit cycles after start that still sees BUSY fails
    task wait_dir(longint start = -1, int limit = 0);
      bit [31:0] v;
      bit known;
      bit [31:0] want;
      int guard = 0;
      longint asked;
      do begin
        asked = cycle;
        read(`OB_A_DIR_STATUS, v);
        if (v[0] && start >= 0 && asked > start + limit) begin
          errs.push_back($sformatf(
                         "DIR_STATUS.BUSY still high %0d cycles after the command", asked - start));
          start = -1;
        end
        if (++guard > 200) begin
          errs.push_back("DIR_STATUS.BUSY never fell");
          return;
        end
      end while (v[0]);
      want = m.csr_read(`OB_A_DIR_STATUS, known);
      if (v != want) errs.push_back($sformatf("DIR_STATUS 0x%03x, expected 0x%03x", v, want));
    endtask

    // Writes only the staging registers that change, then commits
    task commit(int index, dir_t e);
      bit [31:0] ctrl = {24'h0, e.chan, 2'b00, e.hot, e.en};
      if (m.stg_ctrl != ctrl) write(`OB_A_DIR_CTRL, ctrl);
      if (m.stg_lo != e.lo) write(`OB_A_DIR_BAND_LO, e.lo);
      if (m.stg_hi != e.hi) write(`OB_A_DIR_BAND_HI, e.hi);
      if (m.stg_tick != e.tick) write(`OB_A_DIR_TICK, e.tick);
      if (m.dir_index != index) write(`OB_A_DIR_INDEX, index);
      write(`OB_A_DIR_CMD, 1);
      wait_dir();
    endtask

    task check_status();
      check(`OB_A_EPOCH);
      check(`OB_A_SEQ_SYNC);
      check(`OB_A_FAULT);
      check(`OB_A_IRQ_STATUS);
      check(`OB_A_DIR_PENDING);
      for (int r = 1; r <= REASONS; r++) check(12'(`OB_A_REJ_BASE + 4 * (r - 1)));
      for (int c = 0; c < CHANNELS; c++) check(12'(`OB_A_SEQ_BASE + 4 * c));
      check_bind();
    endtask

    // BIND e lags the marker while its migrations run, so it is read once MIGR_STATUS.BUSY is low
    task check_bind();
      wait_migr();
      for (int e = 0; e < ENGINES; e++) check(12'(`OB_A_BIND_BASE + 4 * e));
    endtask

    task wait_migr();
      bit [31:0] v;
      int guard = 0;
      do begin
        read(`OB_A_MIGR_STATUS, v);
        if (++guard > 20000) begin
          errs.push_back("MIGR_STATUS.BUSY never fell");
          return;
        end
      end while (v[0]);
    endtask
  endclass

endpackage
