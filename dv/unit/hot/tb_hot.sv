`include "ob_defs.vh"

module tb_hot;

  localparam int Engines = `OB_ENGINES;
  localparam int Levels = `OB_LEVELS;
  localparam int Pub = `OB_PUB;
  localparam int Insts = `OB_INST;
  localparam int LvlW = `OB_LVL_W;
  localparam int RowW = `OB_ROW_W;
  localparam int SideW = `OB_SIDE_W;
  localparam int ChgW = `OB_CHG_W;
  localparam int Chg1 = `OB_DREC_CHG0 + `OB_CHG_W;
  localparam int Chg2 = `OB_DREC_CHG0 + 2 * `OB_CHG_W;
  localparam longint QtyMax = 64'hFFFF_FFFF;
  localparam longint CountMax = 65535;
  localparam longint BcntMax = (64'd1 << `OB_BCNT_W) - 1;
  localparam longint BqtyMax = (64'd1 << `OB_BQTY_W) - 1;
  localparam int BookToResult = 2;
  localparam int BookToUnload = 1;

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 4_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("FAIL tb_hot: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // DUT
  logic                    book_rst = 1'b1;
  logic                    bk_valid = 1'b0;
  logic [    `OB_OP_W-1:0] bk_op = '0;
  logic [   `OB_DEC_W-1:0] bk_info = '0;
  logic                    load_valid = 1'b0;
  logic [`OB_ENGINE_W-1:0] load_engine = '0;
  logic [   `OB_ROW_W-1:0] load_bid_row = '0;
  logic [   `OB_ROW_W-1:0] load_ask_row = '0;
  logic [  `OB_SIDE_W-1:0] load_bid_state = '0;
  logic [  `OB_SIDE_W-1:0] load_ask_state = '0;
  wire                     unload_valid;
  wire  [   `OB_ROW_W-1:0] unload_bid_row;
  wire  [   `OB_ROW_W-1:0] unload_ask_row;
  wire  [  `OB_SIDE_W-1:0] unload_bid_state;
  wire  [  `OB_SIDE_W-1:0] unload_ask_state;
  logic                    fill_append = 1'b0;
  logic [            31:0] fill_price = '0;
  logic [            31:0] fill_qty = '0;
  logic [            15:0] fill_cnt = '0;
  logic                    fill_end = 1'b0;
  wire                     res_valid;
  wire                     res_none;
  wire  [  `OB_DREC_W-1:0] res_depth;
  wire                     res_bbo_valid;
  wire  [  `OB_BREC_W-1:0] res_bbo;
  wire                     fault_valid;
  wire  [            15:0] fault_inst;
  wire                    hrpt_valid;
  wire  [  `OB_INST_W-1:0] hrpt_inst;
  wire                    hrpt_side;
  wire                    hrpt_request;
  wire  [   `OB_LEVEL_W:0] hrpt_kept;
  wire                    hrpt_beyond;
  wire  [            31:0] hrpt_bound;
  wire                    hrpt_fill;

  ob_hot u_dut (
      .clk             (clk),
      .book_rst        (book_rst),
      .bk_valid        (bk_valid),
      .bk_op           (bk_op),
      .bk_info         (bk_info),
      .fill_append     (fill_append),
      .fill_price      (fill_price),
      .fill_qty        (fill_qty),
      .fill_cnt        (fill_cnt),
      .fill_over       (1'b0),
      .fill_end        (fill_end),
      .load_valid      (load_valid),
      .load_engine     (load_engine),
      .load_bid_row    (load_bid_row),
      .load_ask_row    (load_ask_row),
      .load_bid_state  (load_bid_state),
      .load_ask_state  (load_ask_state),
      .unload_valid    (unload_valid),
      .unload_bid_row  (unload_bid_row),
      .unload_ask_row  (unload_ask_row),
      .unload_bid_state(unload_bid_state),
      .unload_ask_state(unload_ask_state),
      .res_valid       (res_valid),
      .res_none        (res_none),
      .res_depth       (res_depth),
      .res_bbo_valid   (res_bbo_valid),
      .res_bbo         (res_bbo),
      .fault_valid     (fault_valid),
      .fault_inst      (fault_inst),
      .hrpt_valid       (hrpt_valid),
      .hrpt_inst        (hrpt_inst),
      .hrpt_side        (hrpt_side),
      .hrpt_request     (hrpt_request),
      .hrpt_kept        (hrpt_kept),
      .hrpt_beyond      (hrpt_beyond),
      .hrpt_bound       (hrpt_bound),
      .hrpt_fill        (hrpt_fill)
  );

  // The side datapath's beyond changes, clear and fill outcome of every
  // engine, registered beside the report and merged as the report is.
  localparam int SrptW = `OB_SRPT_W;
  wire [`OB_ENGINES*SrptW-1:0] engine_side_report;
  wire [`OB_ENGINES-1:0] engine_clear;
  wire [`OB_ENGINES-1:0] engine_filled;
  for (genvar g = 0; g < `OB_ENGINES; g++) begin : g_mirror
    assign engine_side_report[g*SrptW+:SrptW] = u_dut.g_engine[g].u_engine.side_acted ?
        u_dut.g_engine[g].u_engine.side_report : '0;
    assign engine_clear[g] = u_dut.g_engine[g].u_engine.a2_clear_reg;
    assign engine_filled[g] = u_dut.g_engine[g].u_engine.filled &&
        u_dut.g_engine[g].u_engine.side_acted;
  end

  logic                  hrpt_clear = 1'b0;
  logic                  hrpt_sub_v = 1'b0;
  logic [          31:0] hrpt_sub_price = '0;
  logic [          31:0] hrpt_sub_qty = '0;
  logic                  hrpt_sub_cnt = 1'b0;
  logic                  hrpt_add_v = 1'b0;
  logic [          31:0] hrpt_add_price = '0;
  logic [          31:0] hrpt_add_qty = '0;
  logic                  hrpt_add_cnt = 1'b0;
  logic                  hrpt_push_v = 1'b0;
  logic [          31:0] hrpt_push_price = '0;
  logic [          31:0] hrpt_push_qty = '0;
  logic [          15:0] hrpt_push_cnt = '0;
  logic                  hrpt_fill_done = 1'b0;

  always @(posedge clk) begin
    logic [SrptW-1:0] r;
    r = '0;
    for (int g = 0; g < `OB_ENGINES; g++) r = r | engine_side_report[g*SrptW+:SrptW];
    hrpt_clear      <= |engine_clear;
    hrpt_sub_v      <= r[`OB_SRPT_SUB_V];
    hrpt_sub_price  <= r[`OB_SRPT_SUB_PRICE];
    hrpt_sub_qty    <= r[`OB_SRPT_SUB_QTY];
    hrpt_sub_cnt    <= r[`OB_SRPT_SUB_CNT];
    hrpt_add_v      <= r[`OB_SRPT_ADD_V];
    hrpt_add_price  <= r[`OB_SRPT_ADD_PRICE];
    hrpt_add_qty    <= r[`OB_SRPT_ADD_QTY];
    hrpt_add_cnt    <= r[`OB_SRPT_ADD_CNT];
    hrpt_push_v     <= r[`OB_SRPT_PUSH_V];
    hrpt_push_price <= r[`OB_SRPT_PUSH_PRICE];
    hrpt_push_qty   <= r[`OB_SRPT_PUSH_QTY];
    hrpt_push_cnt   <= r[`OB_SRPT_PUSH_CNT];
    hrpt_fill_done  <= |engine_filled;
  end

  // BOOK MODEL
  // One side: kept levels best first, the beyond counters, the fault flag and
  // the state bits that only travel with the side. The rules are those of the
  // Book and Integrity faults sections of the interface specification.
  class side_c;
    bit side;
    int unsigned price[$];
    longint qty[$];
    longint count[$];
    longint bcnt;
    longint bqty;
    bit fault;
    bit rescan;
    int unsigned bound;
    bit tampered;  // loaded with totals that no set of live orders gives
    logic [SideW-1:0] carry;  // bits outside the counters and the fault bit

    function new(bit s);
      side = s;
      bcnt = 0;
      bqty = 0;
      fault = 0;
      rescan = 0;
      bound = 0;
      tampered = 0;
      carry = '0;
    endfunction

    function automatic bit better(int unsigned a, int unsigned b);
      return side ? (a < b) : (a > b);
    endfunction

    function automatic int find(int unsigned p);
      foreach (price[i]) if (price[i] == p) return i;
      return -1;
    endfunction

    function automatic int kept();
      return price.size();
    endfunction

    function automatic int listed();
      return (price.size() < Pub) ? price.size() : Pub;
    endfunction

    function automatic logic [RowW-1:0] row();
      logic [RowW-1:0] bits = '0;
      logic [LvlW-1:0] level;
      foreach (price[i]) begin
        level = '0;
        level[`OB_LVL_PRICE] = price[i];
        level[`OB_LVL_QTY] = qty[i][31:0];
        level[`OB_LVL_COUNT] = count[i][15:0];
        bits[i*LvlW+:LvlW] = level;
      end
      return bits;
    endfunction

    function automatic logic [SideW-1:0] state();
      logic [SideW-1:0] bits = carry;
      bits[`OB_SIDE_BCNT]  = bcnt[`OB_BCNT_W-1:0];
      bits[`OB_SIDE_BQTY]  = bqty[`OB_BQTY_W-1:0];
      bits[`OB_SIDE_FAULT] = fault;
      bits[`OB_SIDE_RESCAN] = rescan;
      bits[`OB_SIDE_BOUND] = bound;
      return bits;
    endfunction

    function automatic void empty();
      price.delete();
      qty.delete();
      count.delete();
      bcnt = 0;
      bqty = 0;
      fault = 0;
      rescan = 0;
      bound = 0;
      tampered = 0;
    endfunction
  endclass

  // Report of one operation, with each group compared where its flag is set
  typedef struct {
    longint unsigned cycle;
    int unsigned inst;
    bit side;
    bit clear;
    bit request;
    int unsigned kept;
    bit beyond;
    int unsigned bound;
    bit sub_v;
    int unsigned sub_price;
    int unsigned sub_qty;
    bit sub_cnt;
    bit add_v;
    int unsigned add_price;
    int unsigned add_qty;
    bit add_cnt;
    bit push_v;
    int unsigned push_price;
    int unsigned push_qty;
    int unsigned push_cnt;
    bit fill;
    bit fill_done;
  } report_t;

  report_t report_q[$];
  report_t rep;  // report of the operation being modelled

  typedef struct {
    bit side;
    int unsigned price;
    int unsigned qty;
  } order_t;

  class book_c;
    int unsigned inst;
    bit bound;
    side_c sides[2];
    order_t orders[longint unsigned];
    longint unsigned ids[$];
    longint unsigned last_cycle;

    function new();
      sides[0] = new(1'b0);
      sides[1] = new(1'b1);
      bound = 0;
      last_cycle = 0;
    endfunction

    function automatic void drop(longint unsigned id);
      orders.delete(id);
      foreach (ids[i]) begin
        if (ids[i] == id) begin
          ids.delete(i);
          break;
        end
      end
    endfunction
  endclass

  book_c books[Engines];
  logic [`OB_BREC_W-1:0] last_pub[Insts];  // BBO state fields of the last m_bbo record
  bit inst_stale[Insts];
  int unsigned epoch_now = 0;
  int unsigned seq_now = 0;
  longint unsigned next_id = 1;

  // Scratch of the operation being modelled
  bit op_fault;
  bit counting = 1'b0;  // set while a message is modelled
  logic [ChgW-1:0] chg[3];

  function automatic logic [ChgW-1:0] change(int op, int index, int unsigned price, longint qty,
                                             longint count);
    logic [ChgW-1:0] c = '0;
    c[`OB_CHG_OP] = op[1:0];
    c[`OB_CHG_INDEX] = index[7:0];
    c[`OB_CHG_PRICE] = price;
    c[`OB_CHG_QTY] = qty[31:0];
    c[`OB_CHG_COUNT] = count[15:0];
    return c;
  endfunction

  // Pinned fields, for the fault counts: level quantity, level count,
  // beyond quantity and beyond count.
  localparam int PinQty = 0;
  localparam int PinCount = 1;
  localparam int PinBqty = 2;
  localparam int PinBcnt = 3;
  longint unsigned pins_under[4];
  longint unsigned pins_over [4];

  function automatic longint pin(longint value, int field);
    longint limit = (field == PinQty) ? QtyMax : (field == PinCount) ? CountMax :
        (field == PinBqty) ? BqtyMax : BcntMax;
    if (value < 0) begin
      op_fault = 1'b1;
      if (counting) pins_under[field]++;
      return 0;
    end
    if (value > limit) begin
      op_fault = 1'b1;
      if (counting) pins_over[field]++;
      return limit;
    end
    return value;
  endfunction

  // Take an order off: from its kept level when one has the price, else from beyond.
  function automatic void take(side_c s, int unsigned p, longint q, longint n, bit report);
    int k = s.find(p);
    if (k < 0) begin
      if (report) begin
        rep.sub_v = 1'b1;
        rep.sub_price = p;
        rep.sub_qty = q[31:0];
        rep.sub_cnt = n[0];
      end
      s.bqty = pin(s.bqty - q, PinBqty);
      s.bcnt = pin(s.bcnt - n, PinBcnt);
      return;
    end
    s.qty[k]   = pin(s.qty[k] - q, PinQty);
    s.count[k] = pin(s.count[k] - n, PinCount);
    if (s.count[k] == 0) begin
      if (report && k < Pub) chg[0] = change(`OB_CHG_DELETE, k, p, 0, 0);
      s.price.delete(k);
      s.qty.delete(k);
      s.count.delete(k);
    end else if (report && k < Pub) begin
      chg[0] = change(`OB_CHG_UPDATE, k, p, s.qty[k], s.count[k]);
    end
  endfunction

  // Place an order: its kept level, a new kept level, or the beyond counters.
  function automatic void place(side_c s, int unsigned p, longint q, longint n,
                                int unsigned listed_before[$], bit report);
    int k = s.find(p);
    int at;
    if (k >= 0) begin
      s.qty[k]   = pin(s.qty[k] + q, PinQty);
      s.count[k] = pin(s.count[k] + n, PinCount);
      if (report && k < Pub) begin
        bit was_listed = 0;
        foreach (listed_before[i]) if (listed_before[i] == p) was_listed = 1;
        chg[1] = change(was_listed ? `OB_CHG_UPDATE : `OB_CHG_INSERT, k, p, s.qty[k], s.count[k]);
      end
      return;
    end
    at = s.kept();
    foreach (s.price[i]) begin
      if (s.better(p, s.price[i])) begin
        at = i;
        break;
      end
    end
    // Behind the worst kept level a new level needs a free cell, and while
    // orders lie beyond it must be at or better than the boundary.
    if (n > 0 && (at < s.kept() || (s.kept() < Levels && (s.bcnt == 0 ||
                                                         !s.better(s.bound, p))))) begin
      if (report && at == s.kept() && s.bcnt != 0) inside_bound++;
      s.price.insert(at, p);
      s.qty.insert(at, q);
      s.count.insert(at, n);
      if (s.kept() > Levels) begin
        if (report) begin
          rep.push_v = 1'b1;
          rep.push_price = s.price[Levels];
          rep.push_qty = s.qty[Levels][31:0];
          rep.push_cnt = s.count[Levels][15:0];
        end
        s.bcnt = pin(s.bcnt + s.count[Levels], PinBcnt);
        s.bqty = pin(s.bqty + s.qty[Levels], PinBqty);
        void'(s.price.pop_back());
        void'(s.qty.pop_back());
        void'(s.count.pop_back());
        pushes++;
      end
      if (s.kept() == Levels) s.bound = s.price[Levels-1];
      if (report && at < Pub) chg[1] = change(`OB_CHG_INSERT, at, p, q, n);
    end else begin
      s.bqty = pin(s.bqty + q, PinBqty);
      s.bcnt = pin(s.bcnt + n, PinBcnt);
      if (report) begin
        beyond_adds++;
        rep.add_v = 1'b1;
        rep.add_price = p;
        rep.add_qty = q[31:0];
        rep.add_cnt = n[0];
      end
    end
  endfunction

  // A fill appends behind the worst kept level and takes its orders out of
  // the beyond counters.
  function automatic void fill(side_c s, bit append, int unsigned p, longint q, longint n);
    if (!append || s.kept() >= Levels) return;
    rep.fill_done = 1'b1;
    if (s.kept() < Pub) chg[1] = change(`OB_CHG_INSERT, s.kept(), p, q, n);
    s.price.push_back(p);
    s.qty.push_back(q);
    s.count.push_back(n);
    s.bound = p;
    s.bqty = pin(s.bqty - q, PinBqty);
    s.bcnt = pin(s.bcnt - n, PinBcnt);
  endfunction

  // A fill that ends a refill drops the flag first, so a short side asks again.
  function automatic void request(side_c s, bit ending);
    if (ending) s.rescan = 1'b0;
    if (!s.rescan && s.kept() < Pub && s.bcnt > 0) begin
      s.rescan = 1'b1;
      rep.request = 1'b1;
      requests++;
    end
    rep.kept = s.kept();
    rep.beyond = s.bcnt > 0;
    rep.bound = s.bound;
  endfunction

  // A same-price modify sets the remaining quantity and keeps the order's region.
  function automatic void requote(side_c s, int unsigned p, longint old_q, longint new_q);
    int k = s.find(p);
    if (k < 0) begin
      rep.sub_v = 1'b1;
      rep.sub_price = p;
      rep.sub_qty = old_q[31:0];
      rep.sub_cnt = 1'b1;
      rep.add_v = 1'b1;
      rep.add_price = p;
      rep.add_qty = new_q[31:0];
      rep.add_cnt = 1'b1;
      s.bqty = pin(pin(s.bqty - old_q, PinBqty) + new_q, PinBqty);
      s.bcnt = pin(pin(s.bcnt - 1, PinBcnt) + 1, PinBcnt);
      return;
    end
    s.qty[k]   = pin(pin(s.qty[k] - old_q, PinQty) + new_q, PinQty);
    s.count[k] = pin(pin(s.count[k] - 1, PinCount) + 1, PinCount);
    if (k < Pub) chg[0] = change(`OB_CHG_UPDATE, k, p, s.qty[k], s.count[k]);
  endfunction

  function automatic void refill(side_c s, int listed);
    int n = listed;
    if (chg[0][`OB_CHG_OP] == `OB_CHG_DELETE) n--;
    if (chg[1][`OB_CHG_OP] == `OB_CHG_INSERT) n = (n + 1 > Pub) ? Pub : n + 1;
    if (n == Pub - 1 && s.kept() >= Pub) begin
      chg[2] = change(`OB_CHG_INSERT, Pub - 1, s.price[Pub-1], s.qty[Pub-1], s.count[Pub-1]);
      refills++;
    end
  endfunction

  function automatic logic [`OB_BREC_W-1:0] bbo_state(book_c b, bit stale);
    logic [`OB_BREC_W-1:0] r = '0;
    side_c bid = b.sides[0];
    side_c ask = b.sides[1];
    r[`OB_BREC_STALE] = stale || bid.fault || ask.fault;
    r[`OB_BREC_DINC]  = (bid.kept() < Pub && bid.bcnt > 0) || (ask.kept() < Pub && ask.bcnt > 0);
    if (bid.kept() > 0) begin
      r[`OB_BREC_BID_V] = 1'b1;
      r[`OB_BREC_BID_PRICE] = bid.price[0];
      r[`OB_BREC_BID_QTY] = bid.qty[0][31:0];
    end
    if (ask.kept() > 0) begin
      r[`OB_BREC_ASK_V] = 1'b1;
      r[`OB_BREC_ASK_PRICE] = ask.price[0];
      r[`OB_BREC_ASK_QTY] = ask.qty[0][31:0];
    end
    if (bid.kept() > 0 && ask.kept() > 0) begin
      r[`OB_BREC_CROSSED] = bid.price[0] > ask.price[0];
      r[`OB_BREC_LOCKED]  = bid.price[0] == ask.price[0];
    end
    return r;
  endfunction

  // MODEL SELF-CHECK
  // A side with no beyond orders and no fault holds every live order in its
  // kept levels, so those levels must equal the live orders summed by price.
  function automatic string derived_mismatch(book_c b, int si);
    side_c s = b.sides[si];
    longint by_qty[int unsigned];
    longint by_count[int unsigned];
    int unsigned prices[$];
    longint orders_total = 0;
    longint qty_total = 0;
    longint kept_count = s.bcnt;
    longint kept_qty = s.bqty;
    if (s.fault || s.tampered) return "";
    foreach (b.orders[id]) begin
      if (b.orders[id].side != si[0]) continue;
      orders_total++;
      qty_total += b.orders[id].qty;
      if (!by_qty.exists(b.orders[id].price)) begin
        by_qty[b.orders[id].price]   = 0;
        by_count[b.orders[id].price] = 0;
      end
      by_qty[b.orders[id].price] += b.orders[id].qty;
      by_count[b.orders[id].price] += 1;
    end
    foreach (s.count[i]) begin
      kept_count += s.count[i];
      kept_qty += s.qty[i];
    end
    if (kept_count != orders_total || kept_qty != qty_total)
      return $sformatf(
          "side %0d totals %0d/%0d, live orders %0d/%0d",
          si,
          kept_count,
          kept_qty,
          orders_total,
          qty_total
      );
    if (s.bcnt != 0) return "";
    foreach (by_qty[p]) prices.push_back(p);
    if (si == 0) prices.rsort();
    else prices.sort();
    if (prices.size() != s.kept())
      return $sformatf(
          "side %0d keeps %0d levels, live orders have %0d prices", si, s.kept(), prices.size()
      );
    foreach (prices[i]) begin
      if (prices[i] != s.price[i] || by_qty[prices[i]] != s.qty[i] ||
          by_count[prices[i]] != s.count[i])
        return $sformatf("side %0d level %0d differs from its live orders", si, i);
    end
    return "";
  endfunction

  // EXPECTATIONS
  class expect_c;
    longint unsigned cycle;
    int kind;  // 0 record, 1 unload, 2 fill without a record
    logic [`OB_DREC_W-1:0] depth;
    bit bbo_valid;
    logic [`OB_BREC_W-1:0] bbo;
    bit fault;
    int unsigned inst;
    int side_index;  // engine*2+side whose published list changed, -1 for none
    bit clear;
    int unsigned pub_n;
    logic [LvlW-1:0] pub[Pub];
    logic [RowW-1:0] rows[2];
    logic [SideW-1:0] states[2];
  endclass

  expect_c expect_q[$];

  // Published lists rebuilt from the records, per engine and side
  logic [LvlW-1:0] cons[2*Engines][Pub];
  int cons_n[2*Engines];

  // COUNTS
  int errors = 0;
  longint unsigned records = 0;
  longint unsigned bbo_records = 0;
  longint unsigned fault_records = 0;
  longint unsigned double_faults = 0;
  longint unsigned level_changes = 0;
  longint unsigned unloads = 0;
  longint unsigned loads = 0;
  longint unsigned pushes = 0;
  longint unsigned beyond_adds = 0;
  longint unsigned refills = 0;
  longint unsigned rejects = 0;
  longint unsigned clears = 0;
  longint unsigned crossed_records = 0;
  longint unsigned locked_records = 0;
  longint unsigned dinc_records = 0;
  longint unsigned stale_records = 0;
  longint unsigned same_cycle_pairs = 0;
  longint unsigned spacing_two = 0;
  longint unsigned best_emptied = 0;
  longint unsigned cross_pub = 0;
  longint unsigned cross_kept = 0;
  longint unsigned ignored_ops = 0;
  longint unsigned fills_done = 0;
  longint unsigned fills_none = 0;
  longint unsigned fill_bbo = 0;
  longint unsigned requests = 0;
  longint unsigned inside_bound = 0;
  longint unsigned reports = 0;

  longint unsigned now = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, what);
  endtask

  function automatic bit consumer_apply(int ci, logic [ChgW-1:0] c);
    int op = c[`OB_CHG_OP];
    int k = c[`OB_CHG_INDEX];
    logic [LvlW-1:0] level = '0;
    level[`OB_LVL_PRICE] = c[`OB_CHG_PRICE];
    level[`OB_LVL_QTY]   = c[`OB_CHG_QTY];
    level[`OB_LVL_COUNT] = c[`OB_CHG_COUNT];
    if (op == `OB_CHG_INSERT && k > cons_n[ci]) return 1'b0;
    if ((op == `OB_CHG_UPDATE || op == `OB_CHG_DELETE) && k >= cons_n[ci]) return 1'b0;
    if (op == `OB_CHG_INSERT) begin
      for (int i = Pub - 1; i > k; i--) cons[ci][i] = cons[ci][i-1];
      cons[ci][k] = level;
      cons_n[ci]  = (cons_n[ci] + 1 > Pub) ? Pub : cons_n[ci] + 1;
    end else if (op == `OB_CHG_UPDATE) begin
      cons[ci][k][`OB_LVL_QTY]   = level[`OB_LVL_QTY];
      cons[ci][k][`OB_LVL_COUNT] = level[`OB_LVL_COUNT];
    end else if (op == `OB_CHG_DELETE) begin
      for (int i = k; i < Pub - 1; i++) cons[ci][i] = cons[ci][i+1];
      cons_n[ci]--;
    end
    return 1'b1;
  endfunction

  function automatic void consumer_load(int e);
    for (int si = 0; si < 2; si++) begin
      side_c s = books[e].sides[si];
      cons_n[2*e+si] = s.listed();
      for (int i = 0; i < s.listed(); i++) cons[2*e+si][i] = s.row() [i*LvlW+:LvlW];
    end
  endfunction

  // FIELD COMPARE
  function automatic string field(string name, logic [63:0] got, logic [63:0] want);
    if (got === want) return "";
    return $sformatf(" %s %0h/%0h", name, got, want);
  endfunction

  function automatic string change_diff(string name, logic [ChgW-1:0] got, logic [ChgW-1:0] want);
    return {
      field({name, ".op"}, 64'(got[`OB_CHG_OP]), 64'(want[`OB_CHG_OP])),
      field({name, ".index"}, 64'(got[`OB_CHG_INDEX]), 64'(want[`OB_CHG_INDEX])),
      field({name, ".price"}, 64'(got[`OB_CHG_PRICE]), 64'(want[`OB_CHG_PRICE])),
      field({name, ".qty"}, 64'(got[`OB_CHG_QTY]), 64'(want[`OB_CHG_QTY])),
      field({name, ".count"}, 64'(got[`OB_CHG_COUNT]), 64'(want[`OB_CHG_COUNT]))
    };
  endfunction

  function automatic string depth_diff(logic [`OB_DREC_W-1:0] got, logic [`OB_DREC_W-1:0] want);
    string d = {
      field("kind", 64'(got[`OB_DREC_KIND]), 64'(want[`OB_DREC_KIND])),
      field("side", 64'(got[`OB_DREC_SIDE]), 64'(want[`OB_DREC_SIDE])),
      field("reason", 64'(got[`OB_DREC_REASON]), 64'(want[`OB_DREC_REASON])),
      field("type", 64'(got[`OB_DREC_TYPE]), 64'(want[`OB_DREC_TYPE])),
      field("channel", 64'(got[`OB_DREC_CHAN]), 64'(want[`OB_DREC_CHAN])),
      field("instrument", 64'(got[`OB_DREC_INST]), 64'(want[`OB_DREC_INST])),
      field("epoch", 64'(got[`OB_DREC_EPOCH]), 64'(want[`OB_DREC_EPOCH])),
      field("sequence", 64'(got[`OB_DREC_SEQ]), 64'(want[`OB_DREC_SEQ])),
      field("spare", 64'(got[`OB_DREC_CHG0-1:80]), 64'(want[`OB_DREC_CHG0-1:80]))
    };
    d = {
      d,
      change_diff("chg0", got[`OB_DREC_CHG0+:ChgW], want[`OB_DREC_CHG0+:ChgW]),
      change_diff("chg1", got[Chg1+:ChgW], want[Chg1+:ChgW]),
      change_diff("chg2", got[Chg2+:ChgW], want[Chg2+:ChgW])
    };
    if (d == "" && got !== want) d = " unused bits";
    return d;
  endfunction

  function automatic string bbo_diff(logic [`OB_BREC_W-1:0] got, logic [`OB_BREC_W-1:0] want);
    string d = {
      field("instrument", 64'(got[`OB_BREC_INST]), 64'(want[`OB_BREC_INST])),
      field("epoch", 64'(got[`OB_BREC_EPOCH]), 64'(want[`OB_BREC_EPOCH])),
      field("channel", 64'(got[`OB_BREC_CHAN]), 64'(want[`OB_BREC_CHAN])),
      field("stale", 64'(got[`OB_BREC_STALE]), 64'(want[`OB_BREC_STALE])),
      field("crossed", 64'(got[`OB_BREC_CROSSED]), 64'(want[`OB_BREC_CROSSED])),
      field("locked", 64'(got[`OB_BREC_LOCKED]), 64'(want[`OB_BREC_LOCKED])),
      field("depth-incomplete", 64'(got[`OB_BREC_DINC]), 64'(want[`OB_BREC_DINC])),
      field("bid valid", 64'(got[`OB_BREC_BID_V]), 64'(want[`OB_BREC_BID_V])),
      field("ask valid", 64'(got[`OB_BREC_ASK_V]), 64'(want[`OB_BREC_ASK_V])),
      field("sequence", 64'(got[`OB_BREC_SEQ]), 64'(want[`OB_BREC_SEQ])),
      field("bid price", 64'(got[`OB_BREC_BID_PRICE]), 64'(want[`OB_BREC_BID_PRICE])),
      field("bid size", 64'(got[`OB_BREC_BID_QTY]), 64'(want[`OB_BREC_BID_QTY])),
      field("ask price", 64'(got[`OB_BREC_ASK_PRICE]), 64'(want[`OB_BREC_ASK_PRICE])),
      field("ask size", 64'(got[`OB_BREC_ASK_QTY]), 64'(want[`OB_BREC_ASK_QTY]))
    };
    if (d == "" && got !== want) d = " unused bits";
    return d;
  endfunction

  // OUTPUT CHECK
  bit checking = 1'b0;

  task automatic check_record(expect_c e);
    records++;
    if (fault_valid !== e.fault)
      fail($sformatf("fault_valid %0b, expected %0b", fault_valid, e.fault));
    else if (e.fault && fault_inst !== e.inst[15:0])
      fail($sformatf("fault_inst %0d, expected %0d", fault_inst, e.inst));
    if (e.fault) fault_records++;
    if (res_depth !== e.depth)
      fail($sformatf(
           "m_depth record of instrument %0d differs (got/expected):%s",
           e.inst,
           depth_diff(
               res_depth, e.depth
           )
           ));
    if (res_bbo_valid !== e.bbo_valid) begin
      fail($sformatf(
           "res_bbo_valid %0b, expected %0b (inst %0d type %0d)",
           res_bbo_valid,
           e.bbo_valid,
           e.inst,
           e.depth[`OB_DREC_TYPE]
           ));
    end else if (e.bbo_valid) begin
      bbo_records++;
      if (res_bbo !== e.bbo)
        fail($sformatf(
             "m_bbo record of instrument %0d differs (got/expected):%s",
             e.inst,
             bbo_diff(
                 res_bbo, e.bbo
             )
             ));
    end
    if (e.clear) begin
      cons_n[e.side_index]   = 0;
      cons_n[e.side_index^1] = 0;
    end else if (e.side_index >= 0) begin
      if (!consumer_apply(
              e.side_index, res_depth[`OB_DREC_CHG0+:ChgW]
          ) || !consumer_apply(
              e.side_index, res_depth[Chg1+:ChgW]
          ) || !consumer_apply(
              e.side_index, res_depth[Chg2+:ChgW]
          ))
        fail($sformatf("change index outside the published list %0d", e.side_index));
      if (cons_n[e.side_index] != e.pub_n) begin
        fail($sformatf(
             "published list %0d has %0d levels, expected %0d",
             e.side_index,
             cons_n[e.side_index],
             e.pub_n
             ));
      end else begin
        for (int i = 0; i < e.pub_n; i++)
        if (cons[e.side_index][i] !== e.pub[i])
          fail($sformatf("published level %0d of list %0d differs", i, e.side_index));
      end
    end
  endtask

  task automatic check_unload(expect_c e);
    unloads++;
    if (unload_bid_row !== e.rows[0]) fail("unloaded bid row differs from the model");
    if (unload_ask_row !== e.rows[1]) fail("unloaded ask row differs from the model");
    if (unload_bid_state !== e.states[0])
      fail($sformatf("unloaded bid state %h, expected %h", unload_bid_state, e.states[0]));
    if (unload_ask_state !== e.states[1])
      fail($sformatf("unloaded ask state %h, expected %h", unload_ask_state, e.states[1]));
  endtask

  task automatic check_report();
    report_t r;
    bit bad;
    if (report_q.size() == 0 || report_q[0].cycle != now) begin
      if (hrpt_valid !== 1'b0) fail("hrpt_valid without an engine message or fill");
      if ({hrpt_inst, hrpt_kept, hrpt_bound, hrpt_sub_price, hrpt_add_price, hrpt_push_price} !== '0)
        fail("report fields not zero without a report");
      return;
    end
    r = report_q.pop_front();
    reports++;
    bad = hrpt_valid !== 1'b1 || hrpt_inst !== r.inst[`OB_INST_W-1:0] || hrpt_side !== r.side ||
        hrpt_clear !== r.clear || hrpt_request !== r.request ||
        hrpt_kept !== r.kept[`OB_LEVEL_W:0] || hrpt_beyond !== r.beyond ||
        hrpt_bound !== r.bound || hrpt_sub_v !== r.sub_v || hrpt_add_v !== r.add_v ||
        hrpt_push_v !== r.push_v || hrpt_fill !== r.fill || hrpt_fill_done !== r.fill_done;
    if (r.sub_v && (hrpt_sub_price !== r.sub_price || hrpt_sub_qty !== r.sub_qty ||
                    hrpt_sub_cnt !== r.sub_cnt))
      bad = 1'b1;
    if (r.add_v && (hrpt_add_price !== r.add_price || hrpt_add_qty !== r.add_qty ||
                    hrpt_add_cnt !== r.add_cnt))
      bad = 1'b1;
    if (r.push_v && (hrpt_push_price !== r.push_price || hrpt_push_qty !== r.push_qty ||
                     hrpt_push_cnt !== r.push_cnt[15:0]))
      bad = 1'b1;
    if (bad)
      fail($sformatf(
           "report of instrument %0d: valid %0b side %0b clear %0b request %0b kept %0d beyond %0b bound %0d sub %0b add %0b push %0b fill %0b/%0b, expected side %0b clear %0b request %0b kept %0d beyond %0b bound %0d sub %0b add %0b push %0b fill %0b/%0b",
           r.inst, hrpt_valid, hrpt_side, hrpt_clear, hrpt_request, hrpt_kept, hrpt_beyond,
           hrpt_bound, hrpt_sub_v, hrpt_add_v, hrpt_push_v, hrpt_fill, hrpt_fill_done, r.side,
           r.clear, r.request, r.kept, r.beyond, r.bound, r.sub_v, r.add_v, r.push_v, r.fill,
           r.fill_done));
  endtask

  task automatic check_outputs();
    expect_c record_e = null;
    expect_c unload_e = null;
    bit none_expected = 1'b0;
    if (!checking) return;
    while (expect_q.size() > 0 && expect_q[0].cycle == now) begin
      expect_c e = expect_q.pop_front();
      if (e.kind == 0) record_e = e;
      else if (e.kind == 2) none_expected = 1'b1;
      else unload_e = e;
    end
    if (res_none !== none_expected)
      fail($sformatf("res_none %0b, expected %0b", res_none, none_expected));
    check_report();
    if (expect_q.size() > 0 && expect_q[0].cycle < now) fail("expectation left behind");
    if (record_e != null) begin
      if (res_valid !== 1'b1) fail("res_valid low where a record was expected");
      else check_record(record_e);
    end else begin
      if (res_valid !== 1'b0) fail("res_valid without a message");
      if (res_bbo_valid !== 1'b0) fail("res_bbo_valid without a message");
      if (fault_valid !== 1'b0) fail("fault_valid without a message");
    end
    if (unload_e != null) begin
      if (unload_valid !== 1'b1) fail("unload_valid low after an unbind");
      else check_unload(unload_e);
    end else if (unload_valid !== 1'b0) begin
      fail("unload_valid without an unbind");
    end
  endtask

  // DRIVER
  // Loads wait one cycle in a small ring, as ob_cold drives them in B0+1.
  bit ring_load[4];
  int ring_engine[4];
  logic [RowW-1:0] ring_rows[4][2];
  logic [SideW-1:0] ring_states[4][2];
  longint unsigned last_book = 0;

  // Every cycle the outputs are checked and the inputs go idle before any
  // driver runs, so each check is elaborated once.
  event cycle_start;

  always @(negedge clk) begin
    int slot;
    now++;
    check_outputs();
    bk_valid = 1'b0;
    bk_op = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    bk_info = {$urandom, $urandom, $urandom, $urandom, $urandom};
    // Fill data outside a fill's book cycle is noise the engines must ignore.
    fill_append = 1'($urandom);
    fill_price = $urandom;
    fill_qty = $urandom;
    fill_cnt = 16'($urandom);
    fill_end = 1'($urandom);
    slot = int'(now % 4);
    load_valid = ring_load[slot];
    load_engine = ring_engine[slot][`OB_ENGINE_W-1:0];
    load_bid_row = ring_load[slot] ? ring_rows[slot][0] : {RowW{1'b1}};
    load_ask_row = ring_load[slot] ? ring_rows[slot][1] : {RowW{1'b1}};
    load_bid_state = ring_load[slot] ? ring_states[slot][0] : {SideW{1'b1}};
    load_ask_state = ring_load[slot] ? ring_states[slot][1] : {SideW{1'b1}};
    ring_load[slot] = 1'b0;
    ->cycle_start;
  end

  function automatic logic [`OB_OP_W-1:0] base_op(int e, int unsigned typ, bit msg);
    logic [`OB_OP_W-1:0] op = '0;
    op[`OB_OP_TYPE] = typ[3:0];
    op[`OB_OP_IS_MSG] = msg;
    op[`OB_OP_KIND] = msg ? 2'(0) : `OB_K_COPY;
    op[`OB_OP_STALE] = msg && inst_stale[books[e].inst];
    op[`OB_OP_SIDE] = 1'($urandom);
    op[`OB_OP_INC] = 3'($urandom);
    op[`OB_OP_INST] = 16'(books[e].inst);
    op[`OB_OP_BUCKET] = 16'($urandom);
    op[`OB_OP_CHAN] = 4'(books[e].inst);
    op[`OB_OP_PATH] = 4'(e + 1);
    op[`OB_OP_USE_OTAB] = 1'($urandom);
    op[`OB_OP_USE_ROW] = !msg;
    op[`OB_OP_GAP] = 1'($urandom);
    op[`OB_OP_EPOCH] = 16'(epoch_now);
    op[`OB_OP_SEQ] = msg ? seq_now : 32'd0;
    op[`OB_OP_ID] = {$urandom, $urandom};
    op[`OB_OP_PRICE] = $urandom;
    op[`OB_OP_QTY] = $urandom;
    return op;
  endfunction

  // MESSAGES
  typedef struct {
    int unsigned typ;
    bit side;
    longint unsigned id;
    int unsigned price;
    int unsigned qty;
    int unsigned check_rej;  // reason raised ahead of the order table
    int unsigned table_rej;  // TABLE_FULL, which the bench decides
    bit dec_fault;
  } msg_t;

  function automatic msg_t blank(int unsigned typ);
    msg_t m;
    m.typ = typ;
    m.side = 1'b0;
    m.id = 0;
    m.price = 0;
    m.qty = 0;
    m.check_rej = 0;
    m.table_rej = 0;
    m.dec_fault = 1'b0;
    return m;
  endfunction

  // Model one message on engine e and put it on the book bus in this cycle.
  task automatic issue_msg(int e, msg_t m);
    book_c b = books[e];
    logic [`OB_OP_W-1:0] op;
    logic [`OB_DEC_W-1:0] info;
    expect_c x = new;
    int unsigned rej = m.check_rej;
    int si = m.side;
    int listed_before = 0;
    int unsigned listed_prices[$];
    bit accepted;
    bit stale;
    order_t o;
    bit have;

    if (!b.bound) $fatal(1, "tb_hot: message for unbound engine %0d", e);
    seq_now++;
    rep = '{default: 0};
    op_fault = 1'b0;
    chg[0] = '0;
    chg[1] = '0;
    chg[2] = '0;
    info = '0;
    have = b.orders.exists(m.id);
    if (have) o = b.orders[m.id];

    // order-table decision
    if (rej == 0) begin
      case (m.typ)
        `OB_T_ADD, `OB_T_SNAP_LEVEL: begin
          if (have) rej = `OB_R_DUP_ORDER;
          else if (m.table_rej != 0) rej = m.table_rej;
          else begin
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = m.price;
            info[`OB_DEC_ADD_QTY] = m.qty;
          end
        end
        `OB_T_MODIFY: begin
          if (!have) rej = `OB_R_UNKNOWN;
          else begin
            si = o.side;
            info[`OB_DEC_SUB_V] = 1'b1;
            info[`OB_DEC_SUB_CNT] = 1'b1;
            info[`OB_DEC_SUB_PRICE] = o.price;
            info[`OB_DEC_SUB_QTY] = o.qty;
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = m.price;
            info[`OB_DEC_ADD_QTY] = m.qty;
          end
        end
        `OB_T_EXECUTE, `OB_T_CANCEL, `OB_T_DELETE: begin
          if (!have) rej = `OB_R_UNKNOWN;
          else if (m.typ != `OB_T_DELETE && m.qty > o.qty) rej = `OB_R_BAD_QTY;
          else begin
            si = o.side;
            info[`OB_DEC_SUB_V] = 1'b1;
            info[`OB_DEC_SUB_PRICE] = o.price;
            if (m.typ == `OB_T_DELETE || m.qty == o.qty) begin
              info[`OB_DEC_SUB_CNT] = 1'b1;
              info[`OB_DEC_SUB_QTY] = o.qty;
            end else begin
              info[`OB_DEC_SUB_QTY] = m.qty;
            end
          end
        end
        default: ;
      endcase
    end
    accepted = (rej == 0);
    if (!accepted) begin
      // a rejected decision carries nothing the book may use
      info[`OB_DEC_SUB_PRICE] = $urandom;
      info[`OB_DEC_ADD_PRICE] = $urandom;
      info[`OB_DEC_SUB_QTY] = $urandom;
      info[`OB_DEC_ADD_QTY] = $urandom;
      info[`OB_DEC_SUB_V] = 1'($urandom);
      info[`OB_DEC_ADD_V] = 1'($urandom);
      rejects++;
    end
    info[`OB_DEC_SIDE] = si[0];
    info[`OB_DEC_REJ] = rej[3:0];
    info[`OB_DEC_FAULT] = m.dec_fault;

    // book
    counting = 1'b1;
    x.side_index = -1;
    x.clear = 1'b0;
    if (accepted) begin
      side_c s = b.sides[si];
      listed_before = s.listed();
      for (int i = 0; i < listed_before; i++) listed_prices.push_back(s.price[i]);
      case (m.typ)
        `OB_T_CLEAR, `OB_T_SNAP_BEGIN: begin
          b.sides[0].empty();
          b.sides[1].empty();
          b.sides[0].carry = '0;
          b.sides[1].carry &= SideW'(1) << `OB_SIDE_PSTALE;
          b.orders.delete();
          b.ids.delete();
          x.clear = 1'b1;
          x.side_index = 2 * e;
          rep.clear = 1'b1;
          clears++;
        end
        `OB_T_SNAP_END: ;
        default: begin
          if (m.typ == `OB_T_MODIFY && o.price == m.price) begin
            requote(s, o.price, o.qty, m.qty);
          end else begin
            if (info[`OB_DEC_SUB_V])
              take(s, info[`OB_DEC_SUB_PRICE], info[`OB_DEC_SUB_QTY], info[`OB_DEC_SUB_CNT], 1);
            if (info[`OB_DEC_ADD_V])
              place(s, info[`OB_DEC_ADD_PRICE], info[`OB_DEC_ADD_QTY], info[`OB_DEC_ADD_CNT],
                    listed_prices, 1);
          end
          refill(s, listed_before);
          request(s, 1'b0);
          if (op_fault) s.fault = 1'b1;
          x.side_index = 2 * e + si;
        end
      endcase
      // order table
      case (m.typ)
        `OB_T_ADD, `OB_T_SNAP_LEVEL: begin
          b.orders[m.id] = '{side: m.side, price: m.price, qty: m.qty};
          b.ids.push_back(m.id);
        end
        `OB_T_MODIFY: b.orders[m.id] = '{side: o.side, price: m.price, qty: m.qty};
        `OB_T_EXECUTE, `OB_T_CANCEL: begin
          if (m.qty == o.qty) b.drop(m.id);
          else b.orders[m.id] = '{side: o.side, price: o.price, qty: o.qty - m.qty};
        end
        `OB_T_DELETE: b.drop(m.id);
        default: ;
      endcase
      for (int k = 0; k < 2; k++) begin
        string why = derived_mismatch(b, k);
        if (why != "") fail({"model: ", why});
      end
    end

    counting = 1'b0;

    // A key found twice faults the side of the decision, rejected ADD included
    if (m.dec_fault && !(accepted && (m.typ == `OB_T_CLEAR || m.typ == `OB_T_SNAP_BEGIN))) begin
      b.sides[si].fault = 1'b1;
      double_faults++;
    end

    // operation bus
    op = base_op(e, m.typ, 1'b1);
    op[`OB_OP_REJ] = m.check_rej[3:0];
    op[`OB_OP_SIDE] = m.side;
    op[`OB_OP_ID] = m.id;
    op[`OB_OP_PRICE] = m.price;
    op[`OB_OP_QTY] = m.qty;
    stale = op[`OB_OP_STALE];
    rep.cycle = now + BookToResult;
    rep.inst = b.inst;
    rep.side = si[0];
    report_q.push_back(rep);

    // expected records
    x.kind = 0;
    x.cycle = now + BookToResult;
    x.inst = b.inst;
    x.fault = m.dec_fault || op_fault;
    x.depth = '0;
    x.depth[`OB_DREC_TYPE] = op[`OB_OP_TYPE];
    x.depth[`OB_DREC_CHAN] = op[`OB_OP_CHAN];
    x.depth[`OB_DREC_INST] = op[`OB_OP_INST];
    x.depth[`OB_DREC_EPOCH] = op[`OB_OP_EPOCH];
    x.depth[`OB_DREC_SEQ] = op[`OB_OP_SEQ];
    if (!accepted) begin
      x.depth[`OB_DREC_KIND]   = `OB_KIND_REJECT;
      x.depth[`OB_DREC_REASON] = rej[3:0];
    end else if (m.typ == `OB_T_CLEAR || m.typ == `OB_T_SNAP_BEGIN) begin
      x.depth[`OB_DREC_KIND] = `OB_KIND_CLEAR;
    end else if (m.typ == `OB_T_SNAP_END) begin
      x.depth[`OB_DREC_KIND] = `OB_KIND_INFO;
    end else begin
      x.depth[`OB_DREC_KIND] = `OB_KIND_LEVEL;
      x.depth[`OB_DREC_SIDE] = si[0];
      x.depth[`OB_DREC_CHG0+:ChgW] = chg[0];
      x.depth[Chg1+:ChgW] = chg[1];
      x.depth[Chg2+:ChgW] = chg[2];
      for (int c = 0; c < 3; c++) if (chg[c][`OB_CHG_OP] != `OB_CHG_NONE) level_changes++;
    end
    if (x.side_index >= 0 && !x.clear) begin
      side_c s = b.sides[si];
      x.pub_n = s.listed();
      for (int i = 0; i < x.pub_n; i++) x.pub[i] = s.row() [i*LvlW+:LvlW];
    end
    x.bbo_valid = 1'b0;
    x.bbo = '0;
    if (accepted) begin
      logic [`OB_BREC_W-1:0] now_state = bbo_state(b, stale);
      if (now_state != last_pub[b.inst]) begin
        x.bbo_valid = 1'b1;
        last_pub[b.inst] = now_state;
        x.bbo = now_state;
        x.bbo[`OB_BREC_INST] = op[`OB_OP_INST];
        x.bbo[`OB_BREC_EPOCH] = op[`OB_OP_EPOCH];
        x.bbo[`OB_BREC_CHAN] = op[`OB_OP_CHAN];
        x.bbo[`OB_BREC_SEQ] = op[`OB_OP_SEQ];
        if (now_state[`OB_BREC_CROSSED]) crossed_records++;
        if (now_state[`OB_BREC_LOCKED]) locked_records++;
        if (now_state[`OB_BREC_DINC]) dinc_records++;
        if (now_state[`OB_BREC_STALE]) stale_records++;
      end
      // the bid state keeps the stale bit of the last m_bbo state
      b.sides[0].carry[`OB_SIDE_PSTALE] = last_pub[b.inst][`OB_BREC_STALE];
    end
    expect_q.push_back(x);

    if (b.last_cycle == now - 2) spacing_two++;
    if (last_book == now - 1) same_cycle_pairs++;
    b.last_cycle = now;
    last_book = now;
    bk_valid = 1'b1;
    bk_op = op;
    bk_info = info;
  endtask

  // A fill of the best beyond price with the exact total of its live orders,
  // as the rescan collects it, with its data on the bus in its book cycle.
  task automatic issue_fill(int e, bit side, bit want_append, bit ending);
    book_c b = books[e];
    side_c s = b.sides[side];
    logic [`OB_OP_W-1:0] op;
    logic [`OB_DEC_W-1:0] info;
    expect_c x = new;
    bit found = 1'b0;
    bit append;
    int unsigned best = 0;
    longint qty = 0;
    longint count = 0;
    if (!b.bound) $fatal(1, "tb_hot: fill for unbound engine %0d", e);
    foreach (b.orders[id]) begin
      if (b.orders[id].side != side || s.find(b.orders[id].price) >= 0) continue;
      if (!found || s.better(b.orders[id].price, best)) best = b.orders[id].price;
      found = 1'b1;
    end
    foreach (b.orders[id]) begin
      if (found && b.orders[id].side == side && b.orders[id].price == best) begin
        qty += b.orders[id].qty;
        count++;
      end
    end
    // A faulted or tampered side may not add up, so the bench fills only
    // sides whose books do.
    append = want_append && found && qty <= QtyMax && count <= CountMax && !s.fault &&
        !s.tampered;
    if (!append) begin
      best  = $urandom;
      qty   = $urandom;
      count = $urandom_range(65535);
    end

    rep = '{default: 0};
    op_fault = 1'b0;
    chg[0] = '0;
    chg[1] = '0;
    chg[2] = '0;
    counting = 1'b1;
    fill(s, append, best, qty, count);
    request(s, ending);
    if (op_fault) s.fault = 1'b1;
    counting = 1'b0;

    op = base_op(e, $urandom_range(15), 1'b0);
    op[`OB_OP_KIND] = `OB_K_FILL;
    op[`OB_OP_SIDE] = side;
    op[`OB_OP_USE_OTAB] = 1'b0;
    op[`OB_OP_USE_ROW] = 1'b0;
    op[`OB_OP_CHAN] = 4'($urandom);
    op[`OB_OP_SEQ] = $urandom;
    info = '0;
    info[`OB_DEC_SIDE] = side;

    rep.cycle = now + BookToResult;
    rep.inst = b.inst;
    rep.side = side;
    rep.fill = 1'b1;
    report_q.push_back(rep);

    x.cycle = now + BookToResult;
    x.inst = b.inst;
    x.fault = op_fault;
    x.clear = 1'b0;
    x.side_index = -1;
    x.bbo_valid = 1'b0;
    x.bbo = '0;
    x.depth = '0;
    if (rep.fill_done) begin
      logic [`OB_BREC_W-1:0] now_state;
      fills_done++;
      x.kind = 0;
      x.depth[`OB_DREC_KIND] = `OB_KIND_FILL;
      x.depth[`OB_DREC_SIDE] = side;
      x.depth[`OB_DREC_INST] = op[`OB_OP_INST];
      x.depth[`OB_DREC_EPOCH] = op[`OB_OP_EPOCH];
      x.depth[Chg1+:ChgW] = chg[1];
      x.side_index = 2 * e + side;
      x.pub_n = s.listed();
      for (int i = 0; i < x.pub_n; i++) x.pub[i] = s.row() [i*LvlW+:LvlW];
      // A fill keeps the stale bit of the last m_bbo state unless it faults a side.
      now_state = bbo_state(b, last_pub[b.inst][`OB_BREC_STALE]);
      if (now_state != last_pub[b.inst]) begin
        fill_bbo++;
        x.bbo_valid = 1'b1;
        last_pub[b.inst] = now_state;
        x.bbo = now_state;
        x.bbo[`OB_BREC_INST] = op[`OB_OP_INST];
        x.bbo[`OB_BREC_EPOCH] = op[`OB_OP_EPOCH];
        if (now_state[`OB_BREC_DINC]) dinc_records++;
      end
      b.sides[0].carry[`OB_SIDE_PSTALE] = last_pub[b.inst][`OB_BREC_STALE];
    end else begin
      fills_none++;
      x.kind = 2;
    end
    expect_q.push_back(x);

    b.last_cycle = now;
    last_book = now;
    bk_valid = 1'b1;
    bk_op = op;
    bk_info = info;
    fill_append = append;
    fill_price = best;
    fill_qty = qty[31:0];
    fill_cnt = count[15:0];
    fill_end = ending;
  endtask

  // COPY OPERATIONS
  task automatic issue_bind(int e);
    book_c b = books[e];
    int slot = int'((now + 1) % 4);
    if (b.bound) $fatal(1, "tb_hot: bind of bound engine %0d", e);
    bk_valid = 1'b1;
    bk_op = base_op(e, `OB_COPY_BIND, 1'b0);
    ring_load[slot] = 1'b1;
    ring_engine[slot] = e;
    ring_rows[slot][0] = b.sides[0].row();
    ring_rows[slot][1] = b.sides[1].row();
    ring_states[slot][0] = b.sides[0].state();
    ring_states[slot][1] = b.sides[1].state();
    b.bound = 1'b1;
    b.last_cycle = now;
    last_book = now;
    consumer_load(e);
    loads++;
  endtask

  task automatic issue_unbind(int e);
    book_c   b = books[e];
    expect_c x = new;
    if (!b.bound) $fatal(1, "tb_hot: unbind of free engine %0d", e);
    bk_valid = 1'b1;
    bk_op = base_op(e, `OB_COPY_UNBIND, 1'b0);
    x.kind = 1;
    x.cycle = now + BookToUnload;
    for (int k = 0; k < 2; k++) begin
      x.rows[k]   = b.sides[k].row();
      x.states[k] = b.sides[k].state();
    end
    expect_q.push_back(x);
    b.bound = 1'b0;
    b.last_cycle = now;
    last_book = now;
  endtask

  // Operations the engines must ignore: other paths and walks.
  task automatic issue_noise();
    logic [`OB_OP_W-1:0] op = base_op(0, $urandom_range(10, 1), 1'b1);
    int unsigned pick = $urandom_range(3);
    if (pick == 0) op[`OB_OP_PATH] = `OB_PATH_COLD;
    else if (pick == 1) op[`OB_OP_PATH] = 4'($urandom_range(15, Engines + 1));
    else begin
      // a walk of an engine path, kept off busy engines to keep the spacing rule
      int e = $urandom_range(Engines - 1);
      op[`OB_OP_PATH]   = 4'(e + 1);
      op[`OB_OP_IS_MSG] = 1'b0;
      op[`OB_OP_KIND]   = `OB_K_WALK;
      if (now < books[e].last_cycle + 2) op[`OB_OP_PATH] = `OB_PATH_COLD;
      else books[e].last_cycle = now;
    end
    bk_valid = 1'b1;
    bk_op = op;
    ignored_ops++;
  endtask

  // BOOK BUILDING
  int unsigned mid_price = 100_000;
  int unsigned span = Levels + 8;

  function automatic int unsigned pick_price(bit side);
    int unsigned offset = $urandom_range(span);
    // a few prices cross the mid, so crossed and locked books occur
    return side ? mid_price - 2 + offset : mid_price + 2 - offset;
  endfunction

  function automatic int unsigned pick_qty();
    if ($urandom_range(49) == 0) return 32'h4000_0000 + $urandom_range(1000);
    return $urandom_range(1000, 1);
  endfunction

  // A random book for engine e, built by the model's own rules and loaded whole.
  function automatic void random_book(int e, int unsigned inst, int orders);
    book_c b = books[e];
    int unsigned empty_list[$];
    b.inst = inst;
    b.orders.delete();
    b.ids.delete();
    for (int k = 0; k < 2; k++) begin
      b.sides[k].empty();
      b.sides[k].carry = '0;
      b.sides[k].carry[SideW-1:`OB_SIDE_PSTALE] = (SideW - `OB_SIDE_PSTALE)'({
        $urandom, $urandom, $urandom
      });
    end
    for (int i = 0; i < orders; i++) begin
      bit side = 1'($urandom);
      int unsigned p = pick_price(side);
      int unsigned q = $urandom_range(1000, 1);
      longint unsigned id = next_id++;
      place(b.sides[side], p, q, 1, empty_list, 0);
      b.orders[id] = '{side: side, price: p, qty: q};
      b.ids.push_back(id);
    end
    op_fault = 1'b0;
    publish_loaded(e);
  endfunction

  // The path before published the book as it is loaded. The side state
  // travels whole, so the stale bit of that record comes along in PSTALE.
  function automatic void publish_loaded(int e);
    book_c b = books[e];
    bit pstale = b.sides[0].carry[`OB_SIDE_PSTALE];
    last_pub[b.inst] = bbo_state(b, pstale);
    last_pub[b.inst][`OB_BREC_STALE] = pstale;
  endfunction

  // Give one side of the book more levels than it keeps.
  function automatic void deepen(int e, bit side);
    book_c b = books[e];
    int unsigned empty_list[$];
    for (int i = 0; i < Levels + 4; i++) begin
      int unsigned p = side ? mid_price + 10 + i : mid_price - 10 - i;
      longint unsigned id = next_id++;
      place(b.sides[side], p, 7, 1, empty_list, 0);
      b.orders[id] = '{side: side, price: p, qty: 7};
      b.ids.push_back(id);
    end
    publish_loaded(e);
  endfunction

  // Load the model's book of a free engine, after any change the test made to it.
  // RUNNER
  // One process puts every operation on the bus, so the model and the bus
  // code are elaborated once however many calls the scenarios make.
  localparam int CmdIdle = 0;
  localparam int CmdMsg = 1;
  localparam int CmdBind = 2;
  localparam int CmdUnbind = 3;
  localparam int CmdMixed = 4;
  localparam int CmdFill = 5;

  int   cmd_kind;
  int   cmd_engine;
  int   cmd_count;
  msg_t cmd_msg;
  bit   cmd_go = 1'b0;

  task automatic run(int kind, int e, int n, msg_t m);
    cmd_kind = kind;
    cmd_engine = e;
    cmd_count = n;
    cmd_msg = m;
    cmd_go = 1'b1;
    wait (!cmd_go);
  endtask

  initial begin : runner
    forever begin
      wait (cmd_go);
      case (cmd_kind)
        CmdIdle: repeat (cmd_count) @(cycle_start);
        CmdMixed: begin
          for (int i = 0; i < cmd_count; i++) begin
            @(cycle_start);
            mixed_step();
          end
        end
        default: begin
          @(cycle_start);
          while (now < books[cmd_engine].last_cycle + 2) @(cycle_start);
          if (cmd_kind == CmdMsg) issue_msg(cmd_engine, cmd_msg);
          else if (cmd_kind == CmdBind) issue_bind(cmd_engine);
          else if (cmd_kind == CmdFill)
            issue_fill(cmd_engine, cmd_msg.side, cmd_msg.qty[0], cmd_msg.qty[1]);
          else issue_unbind(cmd_engine);
        end
      endcase
      cmd_go = 1'b0;
    end
  end

  task automatic idle(int n);
    run(CmdIdle, 0, n, blank(0));
  endtask

  task automatic send(int e, msg_t m);
    run(CmdMsg, e, 1, m);
  endtask

  // Load the model's book into a free engine, after any change the test made to it.
  task automatic rebind(int e);
    publish_loaded(e);
    run(CmdBind, e, 1, blank(0));
  endtask

  task automatic bind_new(int e, int unsigned inst, int orders);
    random_book(e, inst, orders);
    run(CmdBind, e, 1, blank(0));
  endtask

  task automatic unbind(int e);
    run(CmdUnbind, e, 1, blank(0));
  endtask

  // The append and end flags of a fill ride in the quantity field of the command.
  task automatic send_fill(int e, bit side, bit append, bit ending);
    msg_t m = blank(0);
    m.side = side;
    m.qty = {ending, append};
    run(CmdFill, e, 1, m);
  endtask

  function automatic longint unsigned pick_live(int e);
    book_c b = books[e];
    if (b.ids.size() == 0) return next_id + 100_000;
    return b.ids[$urandom_range(b.ids.size()-1)];
  endfunction

  // An order of the side outside its kept levels
  function automatic longint unsigned beyond_order(int e, bit side);
    book_c b = books[e];
    foreach (b.ids[i]) begin
      order_t o = b.orders[b.ids[i]];
      if (o.side == side && b.sides[side].find(o.price) < 0) return b.ids[i];
    end
    errors++;
    $display("ERROR engine %0d side %0d has no beyond order", e, side);
    return pick_live(e);
  endfunction

  function automatic msg_t make_add(int e);
    msg_t m = blank(($urandom_range(6) == 0) ? `OB_T_SNAP_LEVEL : `OB_T_ADD);
    m.side = 1'($urandom);
    m.id = next_id++;
    m.price = pick_price(m.side);
    m.qty = pick_qty();
    return m;
  endfunction

  function automatic msg_t make_random(int e);
    book_c b = books[e];
    msg_t m;
    int unsigned dice = $urandom_range(99);
    longint unsigned id = pick_live(e);
    bit have = b.orders.exists(id);
    order_t o;
    if (have) o = b.orders[id];
    if (dice < 34 || !have) begin
      m = make_add(e);
      if ($urandom_range(40) == 0 && have) m.id = id;  // duplicate
    end else if (dice < 52) begin
      m = blank(`OB_T_MODIFY);
      m.id = id;
      m.price = ($urandom_range(2) == 0) ? o.price : pick_price(o.side);
      m.qty = pick_qty();
    end else if (dice < 68) begin
      m = blank(($urandom_range(1) == 0) ? `OB_T_EXECUTE : `OB_T_CANCEL);
      m.id = id;
      m.qty = ($urandom_range(2) == 0) ? o.qty : $urandom_range(o.qty + 2, 1);
    end else if (dice < 84) begin
      m = blank(`OB_T_DELETE);
      m.id = ($urandom_range(15) == 0) ? next_id + 50_000 : id;
    end else if (dice < 86) begin
      m = blank(($urandom_range(1) == 0) ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN);
    end else if (dice < 89) begin
      m = blank(`OB_T_SNAP_END);
    end else if (dice < 95) begin
      // rejected ahead of the order table, BAD_INSTRUMENT excepted because it takes the cold path
      int unsigned reasons[7] = '{1, 2, 4, 5, 6, 7, 11};
      m = make_add(e);
      m.check_rej = reasons[$urandom_range(6)];
      if (m.check_rej == `OB_R_BAD_TYPE)
        m.typ = ($urandom_range(1) == 0) ? 0 : $urandom_range(15, 11);
    end else if (dice < 97) begin
      m = make_add(e);
      m.table_rej = `OB_R_TABLE_FULL;
    end else begin
      m = blank(`OB_T_EXECUTE);
      m.id = id;
      m.qty = 32'hFFFF_FFFF;  // BAD_QTY
    end
    if ($urandom_range(199) == 0) m.dec_fault = 1'b1;
    return m;
  endfunction

  function automatic void flip_stale(int e);
    if ($urandom_range(40) == 0) inst_stale[books[e].inst] = !inst_stale[books[e].inst];
  endfunction

  // Keep books from growing without bound.
  function automatic msg_t make_bounded(int e);
    if (books[e].ids.size() > 3 * Levels && $urandom_range(7) == 0) return blank(`OB_T_CLEAR);
    return make_random(e);
  endfunction

  // SCENARIOS
  int unsigned engine_inst[Engines];

  task automatic bind_all(int orders);
    for (int e = 0; e < Engines; e++) if (!books[e].bound) bind_new(e, engine_inst[e], orders);
  endtask

  task automatic unbind_all();
    for (int e = 0; e < Engines; e++) if (books[e].bound) unbind(e);
  endtask

  // One engine at one message every two cycles.
  task automatic test_full_rate(int e, int n);
    for (int i = 0; i < n; i++) begin
      flip_stale(e);
      send(e, make_bounded(e));
    end
  endtask

  // Two engines, one message in every cycle, each engine every other cycle.
  task automatic test_interleave(int a, int b, int n);
    for (int i = 0; i < n; i++) begin
      int e = (i % 2 == 0) ? a : b;
      flip_stale(e);
      send(e, make_bounded(e));
    end
  endtask

  // Every engine, every cycle, with noise, binds and unbinds in between.
  task automatic mixed_step();
    int e = $urandom_range(Engines - 1);
    int unsigned dice = $urandom_range(99);
    if (now < books[e].last_cycle + 2) begin
      if (dice < 20) issue_noise();
    end else if (!books[e].bound) begin
      random_book(e, engine_inst[e], $urandom_range(3 * Levels));
      issue_bind(e);
    end else if (dice < 2) begin
      issue_unbind(e);
    end else if (dice < 8) begin
      issue_noise();
    end else if (dice < 12) begin
      issue_fill(e, 1'($urandom), $urandom_range(9) != 0, $urandom_range(2) == 0);
    end else begin
      flip_stale(e);
      issue_msg(e, make_bounded(e));
    end
  endtask

  task automatic test_mixed(int n);
    run(CmdMixed, 0, n, blank(0));
  endtask

  // Level indices of a moved order before and after, -1 for beyond.
  function automatic void count_cross(int from, int to);
    if ((from >= 0 && from < Pub) != (to >= 0 && to < Pub)) cross_pub++;
    if ((from >= 0) != (to >= 0)) cross_kept++;
  endfunction

  // A MODIFY that moves an order across the published depth and the kept depth.
  task automatic test_modify_cross(int e);
    msg_t m;
    for (int side = 0; side < 2; side++) begin
      send(e, blank(`OB_T_CLEAR));
      // one level per price step, two orders each, well past the kept depth
      for (int i = 0; i < Levels + 4; i++) begin
        for (int j = 0; j < 2; j++) begin
          m = blank(`OB_T_ADD);
          m.side = side[0];
          m.id = next_id++;
          m.price = side ? mid_price + 10 + i : mid_price - 10 - i;
          m.qty = 100 + i;
          send(e, m);
        end
      end
      for (int round = 0; round < 8; round++) begin
        side_c s = books[e].sides[side];
        longint unsigned id;
        int from;
        int to;
        foreach (books[e].ids[i]) begin
          id = books[e].ids[i];
          if (books[e].orders[id].side == side[0]) break;
        end
        from = s.find(books[e].orders[id].price);
        case (round % 4)
          0: to = Pub;
          1: to = Levels + 2;
          2: to = 0;
          default: to = Pub - 1;
        endcase
        m = blank(`OB_T_MODIFY);
        m.id = id;
        m.price = side ? mid_price + 10 + to : mid_price - 10 - to;
        if (to == 0) m.price = side ? s.price[0] - 1 : s.price[0] + 1;
        m.qty = 55;
        send(e, m);
        count_cross(from, s.find(m.price));
        // and one from beyond the kept levels back into them
        m = blank(`OB_T_MODIFY);
        foreach (books[e].ids[i]) begin
          longint unsigned other = books[e].ids[i];
          if (books[e].orders[other].side == side[0] && s.find(
              books[e].orders[other].price
              ) < 0) begin
            m.id = other;
            break;
          end
        end
        if (m.id == 0) continue;
        m.price = side ? s.price[0] + 1 : s.price[0] - 1;
        if (round % 2 == 1) m.price = side ? mid_price + 10 + Pub / 2 : mid_price - 10 - Pub / 2;
        m.qty = 66;
        send(e, m);
        count_cross(-1, s.find(m.price));
      end
    end
  endtask

  // An execute that empties the best level in the message after an insert there.
  task automatic test_exec_after_insert(int e);
    msg_t m;
    msg_t x;
    for (int round = 0; round < 6; round++) begin
      side_c s;
      m = blank(`OB_T_ADD);
      m.side = round[0];
      s = books[e].sides[m.side];
      m.id = next_id++;
      m.price = (s.kept() == 0) ? pick_price(m.side) : (m.side ? s.price[0] - 1 : s.price[0] + 1);
      m.qty = 500 + round;
      send(e, m);
      x = blank(round < 4 ? `OB_T_EXECUTE : `OB_T_DELETE);
      x.id = m.id;
      x.qty = m.qty;
      if (s.find(m.price) == 0 && s.count[0] == 1) best_emptied++;
      send(e, x);
      // the same at an existing best level, taken by a partial then a full execute
      if (s.kept() == 0) continue;
      m.id = next_id++;
      m.price = s.price[0];
      send(e, m);
      x = blank(`OB_T_EXECUTE);
      x.id = m.id;
      x.qty = 10;
      send(e, x);
      x.qty = m.qty - 10;
      send(e, x);
    end
  endtask

  // Level quantity and count overflow, level and beyond underflow, beyond overflow.
  task automatic test_faults(int e);
    msg_t m;
    int unsigned p;
    for (int side = 0; side < 2; side++) begin
      // two large orders at one price pin the level quantity
      send(e, blank(`OB_T_SNAP_BEGIN));
      m = blank(`OB_T_ADD);
      m.side = side[0];
      m.id = next_id++;
      m.price = pick_price(m.side);
      m.qty = 32'hC000_0000;
      send(e, m);
      m.id = next_id++;
      send(e, m);
      send(e, make_add(e));
      m = blank(`OB_T_DELETE);
      m.id = books[e].ids[0];
      send(e, m);
      send(e, blank(`OB_T_SNAP_END));

      // a level one order short of 65,535 takes two more
      unbind(e);
      random_book(e, engine_inst[e], Levels);
      begin
        side_c s = books[e].sides[side];
        if (s.kept() == 0) begin
          s.price.push_back(pick_price(side[0]));
          s.qty.push_back(10);
          s.count.push_back(1);
        end
        s.count[0] = CountMax - 1;
        s.qty[0] = QtyMax - 5;
        s.tampered = 1;
        p = s.price[0];
      end
      rebind(e);
      for (int j = 0; j < 3; j++) begin
        m = blank(`OB_T_ADD);
        m.side = side[0];
        m.id = next_id++;
        m.price = p;
        m.qty = 2;
        send(e, m);
      end

      // a level holding less than its orders underflows
      unbind(e);
      books[e].sides[side].qty[0] = 1;
      books[e].sides[side].fault  = 1'b0;
      rebind(e);
      m = blank(`OB_T_DELETE);
      m.id = books[e].ids[$];
      send(e, m);

      // beyond counters at their limits, then below their orders
      unbind(e);
      random_book(e, engine_inst[e], Levels);
      deepen(e, side[0]);
      books[e].sides[side].bcnt = BcntMax;
      books[e].sides[side].bqty = BqtyMax - 3;
      books[e].sides[side].tampered = 1;
      rebind(e);
      for (int j = 0; j < 4; j++) begin
        m = blank(`OB_T_ADD);
        m.side = side[0];
        m.id = next_id++;
        m.price = side ? mid_price - 50 - j : mid_price + 50 + j;  // new best, pushes a level
        m.qty = 100;
        send(e, m);
      end
      unbind(e);
      books[e].sides[side].bcnt  = 0;
      books[e].sides[side].bqty  = 0;
      books[e].sides[side].fault = 1'b0;
      rebind(e);
      // the first delete takes a beyond order, so both counters pin at zero on every seed
      for (int j = 0; j < 12; j++) begin
        m = blank(`OB_T_DELETE);
        m.id = (j == 0) ? beyond_order(e, side[0]) : pick_live(e);
        m.dec_fault = (j == 5);
        send(e, m);
      end
      send(e, blank(`OB_T_CLEAR));

      // a key found twice on a rejected ADD faults its side with no m_bbo
      // record, so the next record shows stale
      m = make_add(e);
      send(e, m);
      m.dec_fault = 1'b1;
      send(e, m);
      send(e, make_add(e));
      send(e, blank(`OB_T_CLEAR));
      send(e, make_add(e));
    end
  endtask

  // A deep side thinned from its best level down past the published depth
  // while orders remain beyond its kept levels.
  task automatic test_thin(int e);
    msg_t m;
    for (int side = 0; side < 2; side++) begin
      side_c s;
      unbind(e);
      random_book(e, engine_inst[e], Levels);
      deepen(e, side[0]);
      rebind(e);
      s = books[e].sides[side];
      while (s.kept() > Pub / 2 - 1) begin
        m = blank(`OB_T_DELETE);
        foreach (books[e].ids[i]) begin
          longint unsigned id = books[e].ids[i];
          if (books[e].orders[id].side == side[0] && books[e].orders[id].price == s.price[0]) begin
            m.id = id;
            break;
          end
        end
        if (m.id == 0) break;
        send(e, m);
      end
      // orders arriving while the side is short
      for (int i = 0; i < 8; i++) send(e, make_random(e));
    end
  endtask

  function automatic longint unsigned order_at(int e, bit side, int unsigned p);
    foreach (books[e].orders[id])
    if (books[e].orders[id].side == side && books[e].orders[id].price == p) return id;
    return 0;
  endfunction

  task automatic send_delete(int e, longint unsigned id);
    msg_t m = blank(`OB_T_DELETE);
    m.id = id;
    send(e, m);
  endtask

  // A side with orders beyond level 64, thinned so that fills append past the
  // published levels, into them and into an empty side, and then full again.
  task automatic test_fills(int e);
    msg_t m;
    for (int side = 0; side < 2; side++) begin
      side_c s = books[e].sides[side];
      send(e, blank(`OB_T_CLEAR));
      for (int i = 0; i < Levels + 8; i++) begin
        m = blank(`OB_T_ADD);
        m.side = side[0];
        m.id = next_id++;
        m.price = side ? mid_price + 10 + i : mid_price - 10 - i;
        m.qty = 100 + i;
        send(e, m);
      end
      // the worst kept level goes, and an order at the boundary it leaves is kept
      send_delete(e, order_at(e, side[0], s.price[s.kept()-1]));
      m = blank(`OB_T_ADD);
      m.side = side[0];
      m.id = next_id++;
      m.price = s.bound;
      m.qty = 40;
      send(e, m);
      while (s.kept() > Pub + 1) send_delete(e, order_at(e, side[0], s.price[s.kept()-1]));
      send_fill(e, side[0], 1'b1, 1'b0);
      while (s.kept() > 2) send_delete(e, order_at(e, side[0], s.price[1]));
      send_fill(e, side[0], 1'b1, 1'b0);
      while (s.kept() > 0) send_delete(e, order_at(e, side[0], s.price[0]));
      send_fill(e, side[0], 1'b1, 1'b1);
      send_fill(e, side[0], 1'b1, 1'b0);
      for (int i = 0; i < Levels; i++) begin
        m = blank(`OB_T_ADD);
        m.side = side[0];
        m.id = next_id++;
        m.price = side ? mid_price + 9 - i : mid_price - 9 + i;
        m.qty = 7;
        send(e, m);
      end
      send_fill(e, side[0], 1'b1, 1'b0);
      send_fill(e, side[0], 1'b0, 1'b1);
    end
    send(e, blank(`OB_T_CLEAR));
  endtask

  // CLEAR and SNAP_BEGIN followed at once by new orders, then SNAP_END.
  task automatic test_clear(int e);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 2 * Levels; i++) send(e, make_add(e));
      inst_stale[books[e].inst] = round[0];
      send(e, blank(round[1] ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN));
      send(e, make_add(e));
      send(e, make_add(e));
      inst_stale[books[e].inst] = 1'b0;
      send(e, blank(`OB_T_SNAP_END));
      send(e, make_random(e));
    end
  endtask

  task automatic drain();
    idle(BookToResult + 3);
    if (expect_q.size() != 0) fail($sformatf("%0d expectations never met", expect_q.size()));
  endtask

  task automatic do_reset();
    checking = 1'b0;
    book_rst = 1'b1;
    bk_valid = 1'b0;
    for (int i = 0; i < 4; i++) ring_load[i] = 1'b0;
    idle(3);
    expect_q.delete();
    report_q.delete();
    for (int e = 0; e < Engines; e++) begin
      books[e].bound = 1'b0;
      books[e].last_cycle = 0;
    end
    idle(1);
    book_rst  = 1'b0;
    checking  = 1'b1;
    last_book = 0;
  endtask

  int unsigned seed = 1;
  int unsigned random_ops = 20000;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", random_ops));
    void'($urandom(seed));
    for (int e = 0; e < Engines; e++) begin
      books[e] = new();
      engine_inst[e] = (Insts > Engines) ? e * (Insts / Engines) + 1 : e;
    end
    for (int i = 0; i < Insts; i++) begin
      inst_stale[i] = 1'b0;
      last_pub[i]   = '0;
    end
    $display("tb_hot: %0d engines, %0d levels, %0d published, seed %0d", Engines, Levels, Pub,
             seed);

    do_reset();
    bind_all(2 * Levels);
    for (int e = 0; e < Engines; e++) test_full_rate(e, 150);
    drain();
    for (int e = 0; e + 1 < Engines; e += 2) test_interleave(e, e + 1, 400);
    test_interleave(0, Engines - 1, 400);
    drain();
    unbind_all();
    drain();
    bind_all(3 * Levels);
    test_modify_cross(0);
    test_exec_after_insert(Engines - 1);
    test_clear(0);
    test_thin(0);
    test_fills(Engines - 1);
    drain();
    test_faults(Engines - 1);
    drain();
    unbind_all();
    drain();
    test_mixed(random_ops);
    drain();
    // book reset under traffic drops the records in flight and every binding
    test_mixed(300);
    do_reset();
    test_mixed(random_ops / 4);
    unbind_all();
    drain();

    $display("tb_hot: %0d records, %0d m_bbo, %0d faults (%0d keys found twice), %0d level changes, %0d rejects",
             records, bbo_records, fault_records, double_faults, level_changes, rejects);
    $display("tb_hot: %0d loads, %0d unloads, %0d clears, %0d ignored operations", loads, unloads,
             clears, ignored_ops);
    $display("tb_hot: %0d push-outs, %0d beyond adds, %0d refills", pushes, beyond_adds, refills);
    $display("tb_hot: m_bbo crossed %0d, locked %0d, depth-incomplete %0d, stale %0d",
             crossed_records, locked_records, dinc_records, stale_records);
    $display("tb_hot: spacing two %0d, back-to-back engines %0d, best emptied %0d", spacing_two,
             same_cycle_pairs, best_emptied);
    $display("tb_hot: modify across published depth %0d, across kept depth %0d", cross_pub,
             cross_kept);
    $display("tb_hot: fills %0d appended (%0d with m_bbo), %0d without a record", fills_done,
             fill_bbo, fills_none);
    $display("tb_hot: %0d reports, %0d refill requests, %0d new levels inside the boundary",
             reports, requests, inside_bound);
    $display(
        "tb_hot: pinned over/under: level qty %0d/%0d, count %0d/%0d, beyond qty %0d/%0d, beyond count %0d/%0d",
        pins_over[PinQty], pins_under[PinQty], pins_over[PinCount], pins_under[PinCount],
        pins_over[PinBqty], pins_under[PinBqty], pins_over[PinBcnt], pins_under[PinBcnt]);
    if (records == 0 || bbo_records == 0 || fault_records == 0 || double_faults == 0 ||
        level_changes == 0 ||
        rejects == 0 || loads == 0 || unloads == 0 || clears == 0 || ignored_ops == 0 ||
        pushes == 0 || beyond_adds == 0 || refills == 0 || crossed_records == 0 ||
        locked_records == 0 || dinc_records == 0 || stale_records == 0 || spacing_two == 0 ||
        same_cycle_pairs == 0 || best_emptied == 0 || cross_pub == 0 || cross_kept == 0 ||
        pins_over[PinQty] == 0 || pins_under[PinQty] == 0 || pins_over[PinCount] == 0 ||
        pins_over[PinBqty] == 0 || pins_over[PinBcnt] == 0 || pins_under[PinBqty] == 0 ||
        pins_under[PinBcnt] == 0 || fills_done == 0 || fills_none == 0 || fill_bbo == 0 ||
        reports == 0 || requests == 0 || inside_bound == 0) begin
      $display("FAIL tb_hot: a check class never ran");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL tb_hot: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_hot");
    $finish;
  end

endmodule
