`include "ob_defs.vh"

module tb_side;

  localparam int Levels = `OB_LEVELS;
  localparam int Pub = `OB_PUB;
  localparam int RowW = `OB_ROW_W;
  localparam int SideW = `OB_SIDE_W;
  localparam int ChgW = `OB_CHG_W;
  localparam longint unsigned QtyMax = 64'hFFFF_FFFF;
  localparam longint unsigned CountMax = 64'hFFFF;
  localparam longint unsigned BcntMax = (64'd1 << `OB_BCNT_W) - 1;
  localparam longint unsigned BqtyMax = (64'd1 << `OB_BQTY_W) - 1;
`ifdef OB_CFG_FORMAL
  localparam int RandomOps = 40000;
  localparam int BackToBackOps = 40000;
  localparam int PriceSpan = 10;
`else
  localparam int RandomOps = 8000;
  localparam int BackToBackOps = 8000;
  localparam int PriceSpan = 120;
`endif
  localparam int WatchdogCycles = 4 * (2 * RandomOps + BackToBackOps) + 100000;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic book_rst;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_side: watchdog expired after %0d cycles", cycle);
  end

  // DUT
  logic                 in_valid;
  logic                 in_side;
  logic                 in_clear;
  logic [     RowW-1:0] in_row;
  logic [    SideW-1:0] in_state;
  logic                 in_sub_v;
  logic [         31:0] in_sub_price;
  logic [         31:0] in_sub_qty;
  logic                 in_sub_cnt;
  logic                 in_add_v;
  logic [         31:0] in_add_price;
  logic [         31:0] in_add_qty;
  logic                 in_add_cnt;
  logic                 out_valid;
  logic [     RowW-1:0] out_row;
  logic [    SideW-1:0] out_state;
  logic [     ChgW-1:0] out_chg0;
  logic [     ChgW-1:0] out_chg1;
  logic [     ChgW-1:0] out_chg2;
  logic [`OB_LEVEL_W:0] out_kept;
  logic                 out_fault;

  ob_side u_dut (
      .clk         (clk),
      .book_rst    (book_rst),
      .in_valid    (in_valid),
      .in_side     (in_side),
      .in_clear    (in_clear),
      .in_row      (in_row),
      .in_state    (in_state),
      .in_sub_v    (in_sub_v),
      .in_sub_price(in_sub_price),
      .in_sub_qty  (in_sub_qty),
      .in_sub_cnt  (in_sub_cnt),
      .in_add_v    (in_add_v),
      .in_add_price(in_add_price),
      .in_add_qty  (in_add_qty),
      .in_add_cnt  (in_add_cnt),
      .out_valid   (out_valid),
      .out_row     (out_row),
      .out_state   (out_state),
      .out_chg0    (out_chg0),
      .out_chg1    (out_chg1),
      .out_chg2    (out_chg2),
      .out_kept    (out_kept),
      .out_fault   (out_fault)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // OPERATIONS AND LEVELS
  typedef struct {
    bit [31:0] price;
    bit [31:0] qty;
    bit [15:0] count;
  } level_t;

  typedef struct {
    bit        clear;
    bit        sub_v;
    bit [31:0] sub_price;
    bit [31:0] sub_qty;
    bit        sub_cnt;
    bit        add_v;
    bit [31:0] add_price;
    bit [31:0] add_qty;
    bit        add_cnt;
  } op_t;

  function automatic op_t no_op();
    op_t op;
    op.clear = 0;
    op.sub_v = 0;
    op.sub_price = 0;
    op.sub_qty = 0;
    op.sub_cnt = 0;
    op.add_v = 0;
    op.add_price = 0;
    op.add_qty = 0;
    op.add_cnt = 0;
    return op;
  endfunction

  function automatic logic [ChgW-1:0] make_chg(logic [1:0] op, int index, level_t level);
    logic [ChgW-1:0] chg = '0;
    if (op == `OB_CHG_NONE) return chg;
    chg[`OB_CHG_OP] = op;
    chg[`OB_CHG_INDEX] = index[7:0];
    chg[`OB_CHG_PRICE] = level.price;
    chg[`OB_CHG_QTY] = level.qty;
    chg[`OB_CHG_COUNT] = level.count;
    return chg;
  endfunction

  // Published list of a consumer
  class Listing;
    level_t items[$];
  endclass

  // SIDE MODEL
  // One side as a sorted queue of levels and two beyond counters, applying
  // the sub and then the add with pinned arithmetic.
  class SideModel;
    bit side;
    level_t levels[$];
    longint unsigned bcnt;
    longint unsigned bqty;
    bit faulted;
    logic [SideW-1:0] other;  // state bits outside the counters and fault
    Listing shown = new();  // published list before the operation

    // Results of the last apply
    bit op_fault;
    logic [ChgW-1:0] chg[3];
    bit pushed;
    bit pushed_sub;
    bit appended;
    bit deleted;
    int deleted_at;
    bit entered;

    function automatic SideModel copy();
      SideModel m = new();
      m.side = side;
      m.levels = levels;
      m.bcnt = bcnt;
      m.bqty = bqty;
      m.faulted = faulted;
      m.other = other;
      return m;
    endfunction

    function automatic bit better(bit [31:0] a, bit [31:0] b);
      return side ? (a < b) : (a > b);
    endfunction

    function automatic int find(bit [31:0] price);
      foreach (levels[i]) if (levels[i].price == price) return i;
      return -1;
    endfunction

    function automatic longint unsigned minus(longint unsigned a, longint unsigned b);
      if (b > a) begin
        op_fault = 1;
        return 0;
      end
      return a - b;
    endfunction

    function automatic longint unsigned plus(longint unsigned a, longint unsigned b,
                                             longint unsigned limit);
      if (a + b > limit) begin
        op_fault = 1;
        return limit;
      end
      return a + b;
    endfunction

    function automatic logic [RowW-1:0] row();
      logic [RowW-1:0] bits = '0;
      logic [`OB_LVL_W-1:0] level;
      foreach (levels[i]) begin
        level = '0;
        level[`OB_LVL_PRICE] = levels[i].price;
        level[`OB_LVL_QTY] = levels[i].qty;
        level[`OB_LVL_COUNT] = levels[i].count;
        bits[i*`OB_LVL_W+:`OB_LVL_W] = level;
      end
      return bits;
    endfunction

    function automatic logic [SideW-1:0] state();
      logic [SideW-1:0] bits = other;
      bits[`OB_SIDE_BCNT]  = bcnt[`OB_BCNT_W-1:0];
      bits[`OB_SIDE_BQTY]  = bqty[`OB_BQTY_W-1:0];
      bits[`OB_SIDE_FAULT] = faulted;
      return bits;
    endfunction

    function automatic void take_sub(op_t op);
      int k = find(op.sub_price);
      level_t level;
      if (k < 0) begin
        bqty = minus(bqty, op.sub_qty);
        bcnt = minus(bcnt, op.sub_cnt);
        return;
      end
      level = levels[k];
      level.qty = 32'(minus(level.qty, op.sub_qty));
      level.count = 16'(minus(level.count, op.sub_cnt));
      if (level.count == 0) begin
        deleted = 1;
        deleted_at = k;
        levels.delete(k);
        if (k < Pub) chg[0] = make_chg(`OB_CHG_DELETE, k, '{op.sub_price, 0, 0});
      end else begin
        levels[k] = level;
        if (k < Pub) chg[0] = make_chg(`OB_CHG_UPDATE, k, level);
      end
    endfunction

    function automatic void take_add(op_t op);
      int k = find(op.add_price);
      int place;
      level_t level;
      if (k >= 0) begin
        level = levels[k];
        level.qty = 32'(plus(level.qty, op.add_qty, QtyMax));
        level.count = 16'(plus(level.count, op.add_cnt, CountMax));
        levels[k] = level;
        // A level that moves up into the published range enters as an insert
        entered = deleted && deleted_at <= k && k + 1 == Pub;
        if (k < Pub) chg[1] = make_chg(entered ? `OB_CHG_INSERT : `OB_CHG_UPDATE, k, level);
        return;
      end
      level = '{op.add_price, op.add_qty, 16'(op.add_cnt)};
      place = levels.size();
      foreach (levels[i]) begin
        if (better(op.add_price, levels[i].price)) begin
          place = i;
          break;
        end
      end
      // A new level needs an order to count, so a countless add stays beyond.
      if (op.add_cnt && place < levels.size()) begin
        levels.insert(place, level);
        if (levels.size() > Levels) begin
          level_t worst = levels.pop_back();
          pushed = 1;
          bcnt   = plus(bcnt, worst.count, BcntMax);
          bqty   = plus(bqty, worst.qty, BqtyMax);
        end
        if (place < Pub) chg[1] = make_chg(`OB_CHG_INSERT, place, level);
      end else if (op.add_cnt && levels.size() < Levels && bcnt == 0) begin
        appended = 1;
        levels.push_back(level);
        if (place < Pub) chg[1] = make_chg(`OB_CHG_INSERT, place, level);
      end else begin
        bcnt = plus(bcnt, op.add_cnt, BcntMax);
        bqty = plus(bqty, op.add_qty, BqtyMax);
      end
    endfunction

    function automatic void apply(op_t op);
      int listed = (levels.size() < Pub) ? levels.size() : Pub;
      op_fault = 0;
      pushed = 0;
      pushed_sub = 0;
      appended = 0;
      deleted = 0;
      entered = 0;
      chg[0] = '0;
      chg[1] = '0;
      chg[2] = '0;

      if (op.clear) begin
        levels.delete();
        bcnt = 0;
        bqty = 0;
        faulted = 0;
        return;
      end

      if (op.sub_v && op.add_v && op.sub_price == op.add_price) begin
        int k = find(op.sub_price);
        if (k >= 0) begin
          level_t level = levels[k];
          level.qty   = 32'(plus(minus(level.qty, op.sub_qty), op.add_qty, QtyMax));
          level.count = 16'(plus(minus(level.count, op.sub_cnt), op.add_cnt, CountMax));
          if (level.count == 0) begin
            deleted = 1;
            levels.delete(k);
            if (k < Pub) chg[0] = make_chg(`OB_CHG_DELETE, k, '{op.sub_price, 0, 0});
          end else begin
            levels[k] = level;
            if (k < Pub) chg[0] = make_chg(`OB_CHG_UPDATE, k, level);
          end
        end else begin
          bqty = plus(minus(bqty, op.sub_qty), op.add_qty, BqtyMax);
          bcnt = plus(minus(bcnt, op.sub_cnt), op.add_cnt, BcntMax);
        end
      end else begin
        if (op.sub_v) take_sub(op);
        if (op.sub_v && op.add_v && levels.size() == Levels && find(op.sub_price) == Levels - 1)
          pushed_sub = 1;
        if (op.add_v) take_add(op);
        pushed_sub = pushed_sub & pushed;
      end

      // Change 2 from the consumer list length
      if (chg[0][`OB_CHG_OP] == `OB_CHG_DELETE) listed--;
      if (chg[1][`OB_CHG_OP] == `OB_CHG_INSERT && listed < Pub) listed++;
      if (listed == Pub - 1 && levels.size() >= Pub)
        chg[2] = make_chg(`OB_CHG_INSERT, Pub - 1, levels[Pub-1]);

      faulted |= op_fault;
    endfunction
  endclass

  // CONSUMER OF THE CHANGES
  int errors = 0;
  int checks = 0;
  int seen_enter = 0;

  function automatic void consume(Listing listing, logic [ChgW-1:0] chg);
    int index = int'(chg[`OB_CHG_INDEX]);
    level_t level = '{chg[`OB_CHG_PRICE], chg[`OB_CHG_QTY], chg[`OB_CHG_COUNT]};
    level_t list[$] = listing.items;
    case (chg[`OB_CHG_OP])
      `OB_CHG_INSERT: begin
        if (index > list.size()) begin
          errors++;
          $display("ERROR tb_side: insert at %0d past the list of %0d", index, list.size());
          return;
        end
        list.insert(index, level);
        if (list.size() > Pub) void'(list.pop_back());
      end
      `OB_CHG_UPDATE: begin
        if (index >= list.size()) begin
          errors++;
          $display("ERROR tb_side: update at %0d past the list of %0d", index, list.size());
          return;
        end
        list[index].qty   = level.qty;
        list[index].count = level.count;
      end
      `OB_CHG_DELETE: begin
        if (index >= list.size()) begin
          errors++;
          $display("ERROR tb_side: delete at %0d past the list of %0d", index, list.size());
          return;
        end
        list.delete(index);
      end
      default: ;
    endcase
    listing.items = list;
  endfunction

  function automatic void published(SideModel m, Listing listing);
    listing.items.delete();
    foreach (m.levels[i]) if (i < Pub) listing.items.push_back(m.levels[i]);
  endfunction

  // EVENT COUNTS
  int seen_push = 0;
  int seen_push_sub = 0;
  int seen_append = 0;
  int seen_delete = 0;
  int seen_chg2 = 0;
  int seen_fault = 0;
  int seen_beyond_only = 0;
  int seen_full = 0;

  function automatic void count_events(SideModel m);
    if (m.pushed) seen_push++;
    if (m.pushed_sub) seen_push_sub++;
    if (m.appended) seen_append++;
    if (m.deleted) seen_delete++;
    if (m.entered) seen_enter++;
    if (m.chg[2] != '0) seen_chg2++;
    if (m.op_fault) seen_fault++;
    if (m.chg[0] == '0 && m.chg[1] == '0 && m.chg[2] == '0) seen_beyond_only++;
    if (m.levels.size() == Levels) seen_full++;
  endfunction

  // RESULT CHECK
  function automatic void check(string label, SideModel m, Listing listing);
    Listing expect_list = new();
    checks++;
    if (!out_valid) begin
      errors++;
      $display("ERROR tb_side %s: out_valid low", label);
    end
    if (out_row !== m.row()) begin
      errors++;
      $display("ERROR tb_side %s: row mismatch", label);
      for (int i = 0; i < Levels; i++) begin
        if (out_row[i*`OB_LVL_W+:`OB_LVL_W] !== m.row() [i*`OB_LVL_W+:`OB_LVL_W])
          $display(
              "  level %0d dut %h model %h",
              i,
              out_row[i*`OB_LVL_W+:`OB_LVL_W],
              m.row() [i*`OB_LVL_W+:`OB_LVL_W]
          );
      end
    end
    if (out_state !== m.state()) begin
      errors++;
      $display("ERROR tb_side %s: state dut bcnt %0d bqty %0d fault %0b, model %0d %0d %0b", label,
               out_state[`OB_SIDE_BCNT], out_state[`OB_SIDE_BQTY], out_state[`OB_SIDE_FAULT],
               m.bcnt, m.bqty, m.faulted);
    end
    if (out_kept !== (`OB_LEVEL_W + 1)'(m.levels.size())) begin
      errors++;
      $display("ERROR tb_side %s: kept %0d, model %0d", label, out_kept, m.levels.size());
    end
    if (out_fault !== m.op_fault) begin
      errors++;
      $display("ERROR tb_side %s: fault %0b, model %0b", label, out_fault, m.op_fault);
    end
    if (out_chg0 !== m.chg[0] || out_chg1 !== m.chg[1] || out_chg2 !== m.chg[2]) begin
      errors++;
      $display("ERROR tb_side %s: changes\n  dut   %h %h %h\n  model %h %h %h", label, out_chg0,
               out_chg1, out_chg2, m.chg[0], m.chg[1], m.chg[2]);
    end
    consume(listing, out_chg0);
    consume(listing, out_chg1);
    consume(listing, out_chg2);
    published(m, expect_list);
    if (listing.items != expect_list.items) begin
      errors++;
      $display("ERROR tb_side %s: published list of %0d entries differs from the model's %0d",
               label, listing.items.size(), expect_list.items.size());
    end
    if (errors > 20) $fatal(1, "tb_side: too many errors");
  endfunction

  // DRIVE
  task automatic drive(bit side, op_t op, logic [RowW-1:0] row, logic [SideW-1:0] state);
    in_valid = 1;
    in_side = side;
    in_clear = op.clear;
    in_row = row;
    in_state = state;
    in_sub_v = op.sub_v;
    in_sub_price = op.sub_price;
    in_sub_qty = op.sub_qty;
    in_sub_cnt = op.sub_cnt;
    in_add_v = op.add_v;
    in_add_price = op.add_price;
    in_add_qty = op.add_qty;
    in_add_cnt = op.add_cnt;
  endtask

  task automatic idle();
    in_valid = 0;
    in_clear = 0;
    in_sub_v = 0;
    in_add_v = 0;
    in_row   = '0;
    in_state = '0;
  endtask

  // FEEDBACK STREAM
  // The output row and state go back in as the next input, one operation
  // every two cycles, with the consumer list kept across operations.
  SideModel book;
  Listing consumer = new();
  logic [RowW-1:0] loop_row;
  logic [SideW-1:0] loop_state;

  task automatic start(SideModel m);
    book = m;
    loop_row = m.row();
    loop_state = m.state();
    published(m, consumer);
  endtask

  // One runner process drives and checks every step, so the check is
  // elaborated once however many steps the directed cases call.
  op_t step_op;
  string step_label;
  bit step_go = 0;

  task automatic step(string label, op_t op);
    step_label = label;
    step_op = op;
    step_go = 1;
    wait (!step_go);
  endtask

  initial begin : runner
    forever begin
      wait (step_go);
      drive(book.side, step_op, loop_row, loop_state);
      book.apply(step_op);
      count_events(book);
      @(negedge clk);
      idle();
      @(negedge clk);
      if (step_op.clear) consumer.items.delete();
      check(step_label, book, consumer);
      loop_row = out_row;
      loop_state = out_state;
      step_go = 0;
    end
  end

  // ORDER STREAM
  typedef struct {
    bit [31:0] price;
    bit [31:0] qty;
  } order_t;

  order_t orders[$];

  function automatic bit [31:0] pick_price(bit side);
    int offset = int'(below(PriceSpan));
    return side ? 32'(1000 + offset) : 32'(1000 + PriceSpan - offset);
  endfunction

  function automatic bit [31:0] pick_qty();
    if (chance(2)) return 32'h8000_0000 + 32'(below(1000));
    return 32'(1 + below(500));
  endfunction

  function automatic op_t order_op(bit side);
    op_t op = no_op();
    int unsigned roll = below(100);
    int k;
    if (orders.size() == 0 || roll < 34) begin
      order_t order = '{pick_price(side), pick_qty()};
      orders.push_back(order);
      op.add_v = 1;
      op.add_price = order.price;
      op.add_qty = order.qty;
      op.add_cnt = 1;
      return op;
    end
    k = int'(below(orders.size()));
    if (roll < 50) begin
      // partial execute or cancel
      if (orders[k].qty < 2) return order_op(side);
      op.sub_v = 1;
      op.sub_price = orders[k].price;
      op.sub_qty = 1 + below(orders[k].qty - 1);
      orders[k].qty -= op.sub_qty;
    end else if (roll < 68) begin
      op.sub_v = 1;
      op.sub_price = orders[k].price;
      op.sub_qty = orders[k].qty;
      op.sub_cnt = 1;
      orders.delete(k);
    end else if (roll < 80) begin
      // same-price modify, sometimes with the counts left out
      op.sub_v = 1;
      op.add_v = 1;
      op.sub_price = orders[k].price;
      op.add_price = orders[k].price;
      op.sub_qty = orders[k].qty;
      op.add_qty = pick_qty();
      op.sub_cnt = chance(50);
      op.add_cnt = op.sub_cnt;
      orders[k].qty = op.add_qty;
    end else if (roll < 97) begin
      op.sub_v = 1;
      op.add_v = 1;
      op.sub_price = orders[k].price;
      op.sub_qty = orders[k].qty;
      op.sub_cnt = 1;
      op.add_price = pick_price(side);
      op.add_qty = pick_qty();
      op.add_cnt = 1;
      orders[k] = '{op.add_price, op.add_qty};
    end else if (roll < 99) begin
      // integrity fault: more than the order holds
      op.sub_v = 1;
      op.sub_price = orders[k].price;
      op.sub_qty = orders[k].qty + 32'(1 + below(1000));
      op.sub_cnt = 1;
      orders.delete(k);
    end else begin
      op.clear = 1;
      orders.delete();
    end
    return op;
  endfunction

  task automatic random_stream(bit side, int count);
    SideModel m = new();
    m.side = side;
    m.other = '0;
    m.other[SideW-1:`OB_SIDE_FAULT+1] = (SideW - `OB_SIDE_FAULT - 1)'(rand64());
    start(m);
    orders.delete();
    for (int i = 0; i < count; i++) begin
      op_t op = order_op(side);
      step($sformatf("stream side %0d op %0d", side, i), op);
    end
  endtask

  // BACK-TO-BACK ROWS
  // Every cycle carries an independent row and state, so each operation is
  // checked against a fresh model two cycles later.
  function automatic SideModel random_side();
    SideModel m = new();
    int depth;
    int unsigned roll = below(8);
    bit [31:0] price;
    m.side = chance(50);
    case (roll)
      0: depth = 0;
      1: depth = Pub - 1;
      2: depth = Pub;
      3: depth = Pub + 1;
      4: depth = Levels - 1;
      5, 6: depth = Levels;
      default: depth = int'(below(Levels + 1));
    endcase
    price = m.side ? 32'(100 + below(8)) : 32'(100000 - below(8));
    for (int i = 0; i < depth; i++) begin
      level_t level;
      level.price = price;
      level.qty   = chance(5) ? 32'hFFFF_FFFF - 32'(below(4)) : 32'(1 + below(1000));
      level.count = chance(5) ? 16'hFFFF - 16'(below(2)) : 16'(1 + below(4));
      if (level.qty < level.count) level.qty = level.count;
      m.levels.push_back(level);
      price = m.side ? price + 32'(1 + below(3)) : price - 32'(1 + below(3));
    end
    if (chance(40)) begin
      m.bcnt = 0;
      m.bqty = 0;
    end else if (chance(10)) begin
      m.bcnt = BcntMax - below(2);
      m.bqty = BqtyMax - below(2);
    end else begin
      m.bcnt = 1 + below(3);
      m.bqty = m.bcnt + below(1000);
    end
    m.faulted = chance(10);
    m.other = '0;
    m.other[SideW-1:`OB_SIDE_FAULT+1] = (SideW - `OB_SIDE_FAULT - 1)'(rand64());
    return m;
  endfunction

  function automatic bit [31:0] side_price(SideModel m);
    int unsigned roll = below(10);
    int depth = m.levels.size();
    if (depth > 0 && roll < 6) begin
      int k;
      case (below(
          5
      ))
        0: k = 0;
        1: k = Pub - 1;
        2: k = Pub;
        3: k = depth - 1;
        default: k = int'(below(depth));
      endcase
      if (k >= depth) k = depth - 1;
      return m.levels[k].price;
    end
    if (depth > 0 && roll < 8) begin
      int k = int'(below(depth));
      return m.side ? m.levels[k].price + 1 : m.levels[k].price - 1;
    end
    return m.side ? 32'(80 + below(400)) : 32'(100020 - below(400));
  endfunction

  function automatic op_t random_op(SideModel m);
    op_t op = no_op();
    int k;
    int unsigned roll = below(100);
    if (roll < 3) begin
      op.clear = 1;
      return op;
    end
    op.sub_v = roll < 70;
    op.add_v = roll >= 40;
    op.sub_price = side_price(m);
    op.add_price = (roll >= 40 && roll < 55) ? op.sub_price : side_price(m);
    k = m.find(op.sub_price);
    if (k >= 0) begin
      case (below(
          4
      ))
        0: begin
          op.sub_qty = m.levels[k].qty;
          op.sub_cnt = 1;
          if (m.levels[k].count > 1) op.sub_qty = op.sub_qty - 1;
        end
        1: begin
          op.sub_qty = m.levels[k].qty + 32'(1 + below(3));
          op.sub_cnt = 1;
          if (m.levels[k].qty > 32'hFFFF_0000) begin
            op.sub_qty = m.levels[k].qty;
            if (m.levels[k].count > 1) op.sub_qty = op.sub_qty - 1;
          end
        end
        default: begin
          op.sub_qty = 32'(below(m.levels[k].qty));
          op.sub_cnt = chance(50);
          // the last order of a level carries its whole quantity
          if (op.sub_cnt && m.levels[k].count == 1) op.sub_qty = m.levels[k].qty;
        end
      endcase
    end else begin
      op.sub_qty = 32'(below(2000));
      op.sub_cnt = chance(70);
    end
    op.add_qty = chance(5) ? 32'hFFFF_FFFF - 32'(below(4)) : 32'(1 + below(1000));
    op.add_cnt = (op.sub_v && op.add_price == op.sub_price) ? op.sub_cnt : !chance(3);
    return op;
  endfunction

  task automatic back_to_back(int count);
    SideModel expect_queue[$];
    for (int i = 0; i < count + 2; i++) begin
      @(negedge clk);
      if (expect_queue.size() == 2) begin
        SideModel m = expect_queue.pop_front();
        if (m != null) check($sformatf("back-to-back op %0d", i - 2), m, m.shown);
        else if (out_valid) begin
          errors++;
          $display("ERROR tb_side: out_valid after an idle cycle");
        end
      end
      if (i < count && !chance(5)) begin
        SideModel m = random_side();
        op_t op = random_op(m);
        drive(m.side, op, m.row(), m.state());
        published(m, m.shown);
        if (op.clear) m.shown.items.delete();
        m.apply(op);
        count_events(m);
        expect_queue.push_back(m);
      end else begin
        idle();
        expect_queue.push_back(null);
      end
    end
    idle();
  endtask

  // DIRECTED CASES
  function automatic SideModel ladder(bit side, int depth, longint unsigned bcnt);
    SideModel m = new();
    m.side = side;
    if (depth > Levels) depth = Levels;
    for (int i = 0; i < depth; i++) begin
      level_t level;
      level.price = side ? 32'(2000 + 10 * i) : 32'(9000 - 10 * i);
      level.qty   = 32'(100 + i);
      level.count = 16'd2;
      m.levels.push_back(level);
    end
    m.bcnt = bcnt;
    m.bqty = 1000 * bcnt;
    m.faulted = 0;
    m.other = '0;
    return m;
  endfunction

  function automatic bit [31:0] rung(bit side, int i);
    return side ? 32'(2000 + 10 * i) : 32'(9000 - 10 * i);
  endfunction

  function automatic bit [31:0] between(bit side, int i);
    return side ? 32'(2005 + 10 * i) : 32'(8995 - 10 * i);
  endfunction

  function automatic op_t move(bit [31:0] from, bit [31:0] to, bit [31:0] qty, bit full);
    op_t op = no_op();
    op.sub_v = 1;
    op.sub_price = from;
    op.sub_qty = qty;
    op.sub_cnt = full;
    op.add_v = 1;
    op.add_price = to;
    op.add_qty = qty;
    op.add_cnt = 1;
    return op;
  endfunction

  function automatic op_t add(bit [31:0] price, bit [31:0] qty);
    op_t op = no_op();
    op.add_v = 1;
    op.add_price = price;
    op.add_qty = qty;
    op.add_cnt = 1;
    return op;
  endfunction

  function automatic op_t sub(bit [31:0] price, bit [31:0] qty, bit full);
    op_t op = no_op();
    op.sub_v = 1;
    op.sub_price = price;
    op.sub_qty = qty;
    op.sub_cnt = full;
    return op;
  endfunction

  task automatic expect_that(string label, bit condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR tb_side directed %s: expected event did not happen", label);
    end
  endtask

  task automatic directed(bit side);
    SideModel m;
    op_t op;

    // modify across the published depth, both directions
    start(ladder(side, Pub + 3, 0));
    op = move(rung(side, 0), rung(side, Pub), 100, 1);
    op.sub_qty = 50;
    step("level 0 to level Pub, partial", op);
    expect_that("update at Pub", book.chg[0][`OB_CHG_OP] == `OB_CHG_UPDATE);
    step("level 0 rest to level Pub", move(rung(side, 0), rung(side, Pub), 50, 1));
    expect_that("level Pub enters as an insert",
                book.chg[1][`OB_CHG_OP] == `OB_CHG_INSERT && book.chg[2] == '0);
    step("level Pub part to a new best", move(rung(side, Pub), between(side, -1), 30, 0));
    expect_that("insert at 0", book.chg[1][`OB_CHG_OP] == `OB_CHG_INSERT);
    step("level past Pub to level 1", move(rung(side, Pub + 1), rung(side, 1), 5, 0));

    // modify across the kept depth, both directions
    start(ladder(side, Levels, 3));
    step("level 0 part to beyond", move(rung(side, 0), between(side, Levels + 2), 40, 0));
    step("level 0 order to beyond", move(rung(side, 0), between(side, Levels + 2), 30, 1));
    step("level 0 deleted, add beyond", move(rung(side, 0), between(side, Levels + 2), 30, 1));
    expect_that("beyond kept", book.levels.size() == Levels - 1 && book.bcnt == 6);
    step("beyond to new best", move(between(side, Levels + 2), between(side, -1), 7, 1));
    expect_that("no push after delete", !book.pushed && book.levels.size() == Levels);
    step("beyond to best pushes", move(between(side, Levels + 2), between(side, -2), 7, 0));
    expect_that("push", book.pushed);
    step("worst level part to best", move(book.levels[Levels-1].price, between(side, -3), 3, 0));
    expect_that("push of the reduced level", book.pushed_sub);
    step("worst level order to best", move(book.levels[Levels-1].price, between(side, -4), 100, 1));

    // insert into a full side, then delete level 0 right after its insert
    start(ladder(side, Levels, 0));
    step("insert new best into full side", add(between(side, -1), 40));
    expect_that("push into empty beyond", book.pushed && book.bcnt == 2);
    step("delete the new best", sub(between(side, -1), 40, 1));
    expect_that("delete at 0", book.chg[0][`OB_CHG_OP] == `OB_CHG_DELETE);
    step("add at old worst stays beyond", add(rung(side, Levels), 5));
    expect_that("beyond add", book.bcnt == 3);

    // beyond-only changes
    start(ladder(side, Pub + 1, 2));
    step("beyond partial", sub(between(side, Pub + 5), 10, 0));
    step("beyond full", sub(between(side, Pub + 5), 10, 1));
    step("beyond same price", move(between(side, Pub + 5), between(side, Pub + 5), 10, 0));
    step("beyond add", add(between(side, Pub + 6), 10));
    expect_that("beyond only", book.chg[0] == '0 && book.chg[1] == '0 && book.chg[2] == '0);
    step("append blocked by beyond", add(between(side, Pub + 7), 10));
    expect_that("no append", book.levels.size() == Pub + 1);
    step("level past Pub update", sub(rung(side, Pub), 1, 0));
    expect_that("not published", book.chg[0] == '0);

    // overflow and underflow
    m = ladder(side, 3, 0);
    m.levels[1].qty = 32'hFFFF_FFF0;
    m.levels[2].count = 16'hFFFF;
    start(m);
    step("qty overflow", add(rung(side, 1), 32'h20));
    expect_that("qty pinned", book.op_fault && book.levels[1].qty == 32'hFFFF_FFFF);
    step("count overflow", add(rung(side, 2), 1));
    expect_that("count pinned", book.op_fault && book.levels[2].count == 16'hFFFF);
    step("level underflow", sub(rung(side, 0), 1000, 0));
    expect_that("qty at zero", book.op_fault && book.levels[0].qty == 0);
    step("beyond underflow", sub(between(side, 9), 10, 1));
    expect_that("beyond at zero", book.op_fault && book.bcnt == 0 && book.bqty == 0);
    step("fault stays", add(between(side, 0), 10));
    expect_that("sticky", book.faulted && !book.op_fault);
    m = ladder(side, Levels, 0);
    m.bcnt = BcntMax;
    m.bqty = BqtyMax - 5;
    m.faulted = 0;
    start(m);
    step("beyond overflow on push", add(between(side, -1), 1));
    expect_that("beyond pinned", book.op_fault && book.bcnt == BcntMax && book.bqty == BqtyMax);
    step("clear", '{1, 0, 0, 0, 0, 0, 0, 0, 0});
    expect_that("cleared", !book.faulted && book.levels.size() == 0);
    step("first add after clear", add(rung(side, 0), 1));
  endtask

  // MAIN
  initial begin
    longint unsigned seed = 64'h5EED_0B0B_0000_0001;
    void'($value$plusargs("seed=%d", seed));
    rng_state = seed | 1;
    idle();
    in_side  = 0;
    book_rst = 1;
    repeat (4) @(negedge clk);
    book_rst = 0;
    @(negedge clk);

    directed(`OB_SIDE_BID);
    directed(`OB_SIDE_ASK);
    random_stream(`OB_SIDE_BID, RandomOps);
    random_stream(`OB_SIDE_ASK, RandomOps);
    back_to_back(BackToBackOps);

    $display("tb_side: %0d checks, %0d errors, entering levels %0d", checks, errors, seen_enter);
    $display("tb_side: push %0d, push of reduced worst %0d, append %0d, delete %0d", seen_push,
             seen_push_sub, seen_append, seen_delete);
    $display("tb_side: change 2 %0d, fault %0d, beyond only %0d, full side %0d", seen_chg2,
             seen_fault, seen_beyond_only, seen_full);
    if (seen_push == 0 || seen_push_sub == 0 || seen_append == 0 || seen_delete == 0 ||
        seen_chg2 == 0 || seen_fault == 0 || seen_beyond_only == 0 || seen_full == 0 ||
        seen_enter == 0)
      $fatal(1, "tb_side: an event class was never exercised");
    if (errors != 0) $fatal(1, "tb_side: FAIL with %0d errors", errors);
    $display("tb_side: PASS");
    $finish;
  end

endmodule

bind ob_side ob_book_chk u_book_chk (.*);
