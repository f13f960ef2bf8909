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
  logic                 in_fill;
  logic                 in_fill_append;
  logic                 in_fill_end;
  logic [         31:0] in_fill_price;
  logic [         31:0] in_fill_qty;
  logic [         15:0] in_fill_cnt;
  logic                 out_valid;
  logic [     RowW-1:0] out_row;
  logic [    SideW-1:0] out_state;
  logic [     ChgW-1:0] out_chg0;
  logic [     ChgW-1:0] out_chg1;
  logic [     ChgW-1:0] out_chg2;
  logic [`OB_LEVEL_W:0] out_kept;
  logic                 out_fault;
  logic [`OB_SRPT_W-1:0] out_report;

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
      .in_fill       (in_fill),
      .in_fill_append(in_fill_append),
      .in_fill_end   (in_fill_end),
      .in_fill_price (in_fill_price),
      .in_fill_qty   (in_fill_qty),
      .in_fill_cnt   (in_fill_cnt),
      .in_fill_over  (1'b0),
      .out_valid   (out_valid),
      .out_row     (out_row),
      .out_state   (out_state),
      .out_chg0    (out_chg0),
      .out_chg1    (out_chg1),
      .out_chg2    (out_chg2),
      .out_kept    (out_kept),
      .out_fault   (out_fault),
      .out_report  (out_report)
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
    bit        fill;
    bit        fill_append;
    bit        fill_end;
    bit [31:0] fill_price;
    bit [31:0] fill_qty;
    bit [15:0] fill_cnt;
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
    op.fill = 0;
    op.fill_append = 0;
    op.fill_end = 0;
    op.fill_price = 0;
    op.fill_qty = 0;
    op.fill_cnt = 0;
    return op;
  endfunction

  function automatic op_t fill_op(bit append, bit ending, bit [31:0] price, bit [31:0] qty,
                                  bit [15:0] count);
    op_t op = no_op();
    op.fill = 1;
    op.fill_append = append;
    op.fill_end = ending;
    op.fill_price = price;
    op.fill_qty = qty;
    op.fill_cnt = count;
    return op;
  endfunction

  function automatic op_t clear_op();
    op_t op = no_op();
    op.clear = 1;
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
    bit rescan;
    bit [31:0] bound;
    logic [SideW-1:0] other;  // state bits outside the counters, fault, rescan and bound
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
    bit inside_bound;  // a new level behind the worst kept level, allowed by the boundary
    bit filled;
    bit request;
    bit rep_sub;
    bit rep_add;
    level_t push_level;

    function automatic SideModel copy();
      SideModel m = new();
      m.side = side;
      m.levels = levels;
      m.bcnt = bcnt;
      m.bqty = bqty;
      m.faulted = faulted;
      m.rescan = rescan;
      m.bound = bound;
      m.other = other;
      return m;
    endfunction

    function automatic bit better(bit [31:0] a, bit [31:0] b);
      return side ? (a < b) : (a > b);
    endfunction

    function automatic bit at_or_better(bit [31:0] a, bit [31:0] b);
      return a == b || better(a, b);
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
      bits[`OB_SIDE_RESCAN] = rescan;
      bits[`OB_SIDE_BOUND] = bound;
      return bits;
    endfunction

    function automatic void take_sub(op_t op);
      int k = find(op.sub_price);
      level_t level;
      if (k < 0) begin
        rep_sub = 1;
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
      // Behind the worst kept level it needs a free cell, and while orders lie
      // beyond it must be at or better than the boundary.
      if (op.add_cnt && place < levels.size()) begin
        levels.insert(place, level);
        if (levels.size() > Levels) begin
          level_t worst = levels.pop_back();
          pushed = 1;
          push_level = worst;
          bcnt = plus(bcnt, worst.count, BcntMax);
          bqty = plus(bqty, worst.qty, BqtyMax);
        end
        if (place < Pub) chg[1] = make_chg(`OB_CHG_INSERT, place, level);
      end else if (op.add_cnt && levels.size() < Levels &&
                   (bcnt == 0 || at_or_better(op.add_price, bound))) begin
        appended = 1;
        inside_bound = bcnt != 0;
        levels.push_back(level);
        if (place < Pub) chg[1] = make_chg(`OB_CHG_INSERT, place, level);
      end else begin
        rep_add = 1;
        bcnt = plus(bcnt, op.add_cnt, BcntMax);
        bqty = plus(bqty, op.add_qty, BqtyMax);
        return;
      end
      if (levels.size() == Levels) bound = levels[Levels-1].price;
    endfunction

    // A fill appends behind the worst kept level and takes its orders out of
    // the beyond counters.
    function automatic void take_fill(op_t op);
      int place = levels.size();
      level_t level = '{op.fill_price, op.fill_qty, op.fill_cnt};
      if (!op.fill_append || place >= Levels) return;
      filled = 1;
      levels.push_back(level);
      bqty = minus(bqty, op.fill_qty);
      bcnt = minus(bcnt, op.fill_cnt);
      bound = op.fill_price;
      if (place < Pub) chg[1] = make_chg(`OB_CHG_INSERT, place, level);
    endfunction

    function automatic void apply(op_t op);
      int listed = (levels.size() < Pub) ? levels.size() : Pub;
      op_fault = 0;
      pushed = 0;
      pushed_sub = 0;
      appended = 0;
      deleted = 0;
      entered = 0;
      inside_bound = 0;
      filled = 0;
      request = 0;
      rep_sub = 0;
      rep_add = 0;
      push_level = '{0, 0, 0};
      chg[0] = '0;
      chg[1] = '0;
      chg[2] = '0;

      if (op.clear) begin
        levels.delete();
        bcnt = 0;
        bqty = 0;
        faulted = 0;
        rescan = 0;
        bound = 0;
        return;
      end

      if (op.fill) begin
        take_fill(op);
      end else if (op.sub_v && op.add_v && op.sub_price == op.add_price) begin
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
          rep_sub = 1;
          rep_add = 1;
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

      // A fill that ends a refill drops the flag first, so a short side asks again.
      if (op.fill && op.fill_end) rescan = 0;
      if (!rescan && levels.size() < Pub && bcnt != 0) begin
        request = 1;
        rescan  = 1;
      end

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
  int seen_inside = 0;
  int seen_fill = 0;
  int seen_request = 0;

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
    if (m.inside_bound) seen_inside++;
    if (m.filled) seen_fill++;
    if (m.request) seen_request++;
  endfunction

  // RESULT CHECK
  // Report fields are compared where their flag is set.
  function automatic void check_report(string label, SideModel m, op_t op);
    logic [`OB_SRPT_W-1:0] r = out_report;
    bit bad = 0;
    if (r[`OB_SRPT_REQUEST] !== m.request || r[`OB_SRPT_FILLED] !== m.filled ||
        r[`OB_SRPT_SUB_V] !== m.rep_sub || r[`OB_SRPT_ADD_V] !== m.rep_add ||
        r[`OB_SRPT_PUSH_V] !== m.pushed)
      bad = 1;
    if (m.rep_sub && (r[`OB_SRPT_SUB_PRICE] !== op.sub_price || r[`OB_SRPT_SUB_QTY] !== op.sub_qty ||
                      r[`OB_SRPT_SUB_CNT] !== op.sub_cnt))
      bad = 1;
    if (m.rep_add && (r[`OB_SRPT_ADD_PRICE] !== op.add_price || r[`OB_SRPT_ADD_QTY] !== op.add_qty ||
                      r[`OB_SRPT_ADD_CNT] !== op.add_cnt))
      bad = 1;
    if (m.pushed && (r[`OB_SRPT_PUSH_PRICE] !== m.push_level.price ||
                     r[`OB_SRPT_PUSH_QTY] !== m.push_level.qty ||
                     r[`OB_SRPT_PUSH_CNT] !== m.push_level.count))
      bad = 1;
    if (bad) begin
      errors++;
      $display("ERROR tb_side %s: report %h, model request %0b fill %0b sub %0b add %0b push %0b",
               label, r, m.request, m.filled, m.rep_sub, m.rep_add, m.pushed);
    end
  endfunction

  function automatic void check(string label, SideModel m, Listing listing, op_t op);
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
      $display(
          "ERROR tb_side %s: state dut bcnt %0d bqty %0d fault %0b rescan %0b bound %0d, model %0d %0d %0b %0b %0d",
          label, out_state[`OB_SIDE_BCNT], out_state[`OB_SIDE_BQTY], out_state[`OB_SIDE_FAULT],
          out_state[`OB_SIDE_RESCAN], out_state[`OB_SIDE_BOUND], m.bcnt, m.bqty, m.faulted,
          m.rescan, m.bound);
    end
    if (out_kept !== (`OB_LEVEL_W + 1)'(m.levels.size())) begin
      errors++;
      $display("ERROR tb_side %s: kept %0d, model %0d", label, out_kept, m.levels.size());
    end
    if (out_fault !== m.op_fault) begin
      errors++;
      $display("ERROR tb_side %s: fault %0b, model %0b", label, out_fault, m.op_fault);
    end
    check_report(label, m, op);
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
    in_fill = op.fill;
    in_fill_append = op.fill_append;
    in_fill_end = op.fill_end;
    in_fill_price = op.fill_price;
    in_fill_qty = op.fill_qty;
    in_fill_cnt = op.fill_cnt;
  endtask

  task automatic idle();
    in_valid = 0;
    in_clear = 0;
    in_sub_v = 0;
    in_add_v = 0;
    in_fill  = 0;
    in_fill_append = 0;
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
      check(step_label, book, consumer, step_op);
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

  // A fill of the best beyond price with the exact total of its orders, as
  // the rescan would collect it. Totals past the level fields are not filled.
  function automatic op_t beyond_fill(bit side);
    bit found = 0;
    bit [31:0] best = 0;
    longint unsigned qty = 0;
    longint unsigned count = 0;
    foreach (orders[i]) begin
      if (book.find(orders[i].price) >= 0) continue;
      if (!found || book.better(orders[i].price, best)) begin
        found = 1;
        best  = orders[i].price;
      end
    end
    foreach (orders[i]) begin
      if (found && orders[i].price == best) begin
        qty += orders[i].qty;
        count++;
      end
    end
    if (!found || qty > QtyMax || count > CountMax) return fill_op(0, chance(50), 0, 0, 0);
    return fill_op(!chance(5), chance(30), best, 32'(qty), 16'(count));
  endfunction

  function automatic op_t order_op(bit side);
    op_t op = no_op();
    int unsigned roll = below(100);
    int k;
    if (book.bcnt != 0 && !book.faulted && chance(book.levels.size() < Pub ? 30 : 4))
      return beyond_fill(side);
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
    m.other[`OB_SIDE_PSTALE] = chance(50);
    m.rescan = chance(50);
    // Kept levels lie at or better than the boundary, which is the worst
    // level of a full side.
    if (depth == Levels) m.bound = m.levels[depth-1].price;
    else if (depth > 0) m.bound = worse_by(m.side, m.levels[depth-1].price, below(3));
    else m.bound = m.side ? 32'(150 + below(50)) : 32'(99950 - below(50));
    return m;
  endfunction

  function automatic bit [31:0] worse_by(bit side, bit [31:0] price, int unsigned steps);
    return side ? price + 32'(steps) : price - 32'(steps);
  endfunction

  // A fill behind the worst kept level and the boundary, sometimes taking
  // more than the counters hold.
  function automatic op_t random_fill(SideModel m);
    bit [31:0] from = m.bound;
    bit [15:0] count = 16'(1 + below(3));
    if (m.levels.size() > 0 && m.better(m.levels[m.levels.size()-1].price, from) == 0)
      from = m.levels[m.levels.size()-1].price;
    return fill_op(!chance(10), chance(40), worse_by(m.side, from, 1 + below(3)),
                   32'(count) + 32'(below(1000)), count);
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
    if (chance(8)) return random_fill(m);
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
    op_t op_queue[$];
    for (int i = 0; i < count + 2; i++) begin
      @(negedge clk);
      if (expect_queue.size() == 2) begin
        SideModel m = expect_queue.pop_front();
        op_t queued_op = op_queue.pop_front();
        if (m != null) check($sformatf("back-to-back op %0d", i - 2), m, m.shown, queued_op);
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
        op_queue.push_back(op);
      end else begin
        idle();
        expect_queue.push_back(null);
        op_queue.push_back(no_op());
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
    m.rescan = 0;
    m.bound = depth > 0 ? m.levels[depth-1].price : 0;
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
    step("clear", clear_op());
    expect_that("cleared", !book.faulted && book.levels.size() == 0);
    step("first add after clear", add(rung(side, 0), 1));
  endtask

  // BOUNDARY, FILLS AND REFILL REQUESTS
  task automatic directed_bound(bit side);
    SideModel m;
    op_t op;

    // modify across level 64 with a beyond order
    start(ladder(side, Levels, 1));
    book.rescan = 1;
    start(book);
    step("worst level part to a new best", move(rung(side, Levels - 1), between(side, -1), 40, 0));
    expect_that("push of the reduced worst level",
                book.pushed_sub && book.bound == rung(side, Levels - 2));
    step("order behind the new worst stays beyond",
         add(between(side, Levels - 2), 7));
    expect_that("beyond behind the boundary", book.rep_add && book.levels.size() == Levels);
    step("beyond order to level 1", move(between(side, Levels - 2), rung(side, 1), 7, 1));
    expect_that("beyond sub reported", book.rep_sub && !book.pushed);

    // delete of the worst kept level, then an order between it and the boundary
    start(ladder(side, Levels, 2));
    book.rescan = 1;
    start(book);
    step("worst level first order", sub(rung(side, Levels - 1), 50, 1));
    step("worst level deleted", sub(rung(side, Levels - 1), book.levels[Levels-1].qty, 1));
    expect_that("boundary stays", book.levels.size() == Levels - 1 &&
                book.bound == rung(side, Levels - 1));
    step("order between the worst level and the boundary", add(between(side, Levels - 2), 9));
    expect_that("kept behind the worst level", book.inside_bound && book.levels.size() == Levels &&
                book.bound == between(side, Levels - 2));
    step("worst level deleted again", sub(between(side, Levels - 2), 9, 1));
    step("order at the boundary", add(between(side, Levels - 2), 4));
    expect_that("kept at the boundary", book.inside_bound);
    step("order at the old boundary", add(rung(side, Levels - 1), 4));
    expect_that("beyond past the boundary", book.rep_add);

    // fills into published and unpublished indices
    start(ladder(side, Pub - 2, 6));
    book.rescan = 1;
    start(book);
    step("fill at Pub-2", fill_op(1, 0, rung(side, Pub - 2), 300, 2));
    expect_that("published fill insert", book.filled &&
                book.chg[1][`OB_CHG_OP] == `OB_CHG_INSERT && book.bcnt == 4);
    step("fill at Pub-1", fill_op(1, 0, rung(side, Pub - 1), 200, 1));
    expect_that("last published fill", book.chg[1][`OB_CHG_OP] == `OB_CHG_INSERT &&
                book.chg[2] == '0 && book.bound == rung(side, Pub - 1));
    step("fill at Pub", fill_op(1, 1, rung(side, Pub), 300, 2));
    expect_that("unpublished fill", book.filled && book.chg[1] == '0 && !book.rescan);
    step("fill with no level", fill_op(0, 1, rung(side, Pub + 1), 100, 1));
    expect_that("no append", !book.filled && book.levels.size() == Pub + 1);

    // a fill into an empty side, then a short side asks for a refill
    start(ladder(side, 0, 3));
    step("fill into an empty side", fill_op(1, 0, rung(side, 5), 2000, 2));
    expect_that("level 0 from a fill", book.filled &&
                book.chg[1][`OB_CHG_OP] == `OB_CHG_INSERT && book.levels.size() == 1);
    expect_that("request with beyond orders left", book.request && book.rescan);
    step("beyond add while the refill is open", add(rung(side, 8), 10));
    expect_that("no second request", !book.request && book.rep_add);
    step("last fill of a scan", fill_op(1, 1, rung(side, 6), 1000, 1));
    expect_that("request again after the last fill while short",
                book.request == (book.levels.size() < Pub) && book.rescan == book.request);

    // a fill with the side full appends nothing
    start(ladder(side, Levels, 2));
    step("fill into a full side", fill_op(1, 1, rung(side, Levels), 2000, 2));
    expect_that("no append into a full side", !book.filled && book.bcnt == 2 &&
                book.chg[1] == '0);

    // a fill that takes more than the beyond counters hold
    start(ladder(side, 3, 1));
    step("short counters", fill_op(1, 0, rung(side, 3), 5000, 3));
    expect_that("counters pinned", book.op_fault && book.bcnt == 0 && book.bqty == 0);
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
    directed_bound(`OB_SIDE_BID);
    directed_bound(`OB_SIDE_ASK);
    random_stream(`OB_SIDE_BID, RandomOps);
    random_stream(`OB_SIDE_ASK, RandomOps);
    back_to_back(BackToBackOps);

    $display("tb_side: %0d checks, %0d errors, entering levels %0d", checks, errors, seen_enter);
    $display("tb_side: push %0d, push of reduced worst %0d, append %0d, delete %0d", seen_push,
             seen_push_sub, seen_append, seen_delete);
    $display("tb_side: change 2 %0d, fault %0d, beyond only %0d, full side %0d", seen_chg2,
             seen_fault, seen_beyond_only, seen_full);
    $display("tb_side: new level inside the boundary %0d, fill %0d, refill request %0d",
             seen_inside, seen_fill, seen_request);
    if (seen_push == 0 || seen_push_sub == 0 || seen_append == 0 || seen_delete == 0 ||
        seen_chg2 == 0 || seen_fault == 0 || seen_beyond_only == 0 || seen_full == 0 ||
        seen_enter == 0 || seen_inside == 0 || seen_fill == 0 || seen_request == 0)
      $fatal(1, "tb_side: an event class was never exercised");
    if (errors != 0) $fatal(1, "tb_side: FAIL with %0d errors", errors);
    $display("tb_side: PASS");
    $finish;
  end

endmodule

bind ob_side ob_book_chk u_book_chk (.*);
