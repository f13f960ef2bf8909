`include "ob_defs.vh"

module tb_cold;

  localparam int Levels = `OB_LEVELS;
  localparam int Pub = `OB_PUB;
  localparam int Insts = `OB_INST;
  localparam int Sides = 2 * `OB_INST;
  localparam int Chg1 = `OB_DREC_CHG0 + `OB_CHG_W;
  localparam int Chg2 = `OB_DREC_CHG0 + 2 * `OB_CHG_W;
  localparam longint QtyMax = 64'hFFFF_FFFF;
  localparam longint CountMax = 65535;
  localparam longint BcntMax = (64'd1 << `OB_BCNT_W) - 1;
  localparam longint BqtyMax = (64'd1 << `OB_BQTY_W) - 1;
  localparam int IssueToBook = 4;
  localparam int IssueToCopy = 5;
  localparam int IssueToResult = 7;
  localparam int CopyWindow = 9;  // frames between a copy and its instrument's operations

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 3_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("FAIL tb_cold: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // DUT
  logic                  book_rst = 1'b1;
  logic                  phase = 1'b0;
  logic                  iss_valid = 1'b0;
  logic [  `OB_OP_W-1:0] iss_op = '0;
  logic                  bk_valid = 1'b0;
  logic [  `OB_OP_W-1:0] bk_op = '0;
  logic [ `OB_DEC_W-1:0] bk_info = '0;
  logic                  fill_append = 1'b0;
  logic [          31:0] fill_price = '0;
  logic [          31:0] fill_qty = '0;
  logic [          15:0] fill_cnt = '0;
  logic                  fill_end = 1'b0;
  wire                   res_valid;
  wire                   res_none;
  wire  [`OB_DREC_W-1:0] res_depth;
  wire                   res_bbo_valid;
  wire  [`OB_BREC_W-1:0] res_bbo;
  wire                   fault_valid;
  wire  [          15:0] fault_inst;
  wire                   load_valid;
  wire  [`OB_ENGINE_W-1:0] load_engine;
  wire  [ `OB_ROW_W-1:0] load_bid_row;
  wire  [ `OB_ROW_W-1:0] load_ask_row;
  wire  [`OB_SIDE_W-1:0] load_bid_state;
  wire  [`OB_SIDE_W-1:0] load_ask_state;
  logic                  unload_valid = 1'b0;
  logic [ `OB_ROW_W-1:0] unload_bid_row = '0;
  logic [ `OB_ROW_W-1:0] unload_ask_row = '0;
  logic [`OB_SIDE_W-1:0] unload_bid_state = '0;
  logic [`OB_SIDE_W-1:0] unload_ask_state = '0;
  wire                   init_done;
  wire                   rpt_valid;
  wire  [`OB_INST_W-1:0] rpt_inst;
  wire                   rpt_side;
  wire                   rpt_request;
  wire  [ `OB_LEVEL_W:0] rpt_kept;
  wire                   rpt_beyond;
  wire  [          31:0] rpt_bound;
  wire                   rpt_fill;

  ob_cold u_dut (
      .clk          (clk),
      .book_rst     (book_rst),
      .phase        (phase),
      .iss_valid    (iss_valid),
      .iss_op       (iss_op),
      .bk_valid        (bk_valid),
      .bk_op           (bk_op),
      .bk_info         (bk_info),
      .fill_append     (fill_append),
      .fill_price      (fill_price),
      .fill_qty        (fill_qty),
      .fill_cnt        (fill_cnt),
      .fill_over       (1'b0),
      .fill_end        (fill_end),
      .res_valid       (res_valid),
      .res_none        (res_none),
      .res_depth       (res_depth),
      .res_bbo_valid   (res_bbo_valid),
      .res_bbo         (res_bbo),
      .fault_valid     (fault_valid),
      .fault_inst      (fault_inst),
      .rpt_valid       (rpt_valid),
      .rpt_inst        (rpt_inst),
      .rpt_side        (rpt_side),
      .rpt_request     (rpt_request),
      .rpt_kept        (rpt_kept),
      .rpt_beyond      (rpt_beyond),
      .rpt_bound       (rpt_bound),
      .rpt_fill        (rpt_fill),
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
      .init_done       (init_done)
  );

  // The side datapath's beyond changes, clear and fill outcome, registered
  // beside the report as the bound checker takes them.
  logic                  rpt_clear = 1'b0;
  logic                  rpt_sub_v = 1'b0;
  logic [          31:0] rpt_sub_price = '0;
  logic [          31:0] rpt_sub_qty = '0;
  logic                  rpt_sub_cnt = 1'b0;
  logic                  rpt_add_v = 1'b0;
  logic [          31:0] rpt_add_price = '0;
  logic [          31:0] rpt_add_qty = '0;
  logic                  rpt_add_cnt = 1'b0;
  logic                  rpt_push_v = 1'b0;
  logic [          31:0] rpt_push_price = '0;
  logic [          31:0] rpt_push_qty = '0;
  logic [          15:0] rpt_push_cnt = '0;
  logic                  rpt_fill_done = 1'b0;

  always @(posedge clk) begin
    logic [`OB_SRPT_W-1:0] r;
    r = u_dut.side_out_valid ? u_dut.side_out_report : '0;
    rpt_clear      <= u_dut.b2_clr_reg;
    rpt_sub_v      <= r[`OB_SRPT_SUB_V];
    rpt_sub_price  <= r[`OB_SRPT_SUB_PRICE];
    rpt_sub_qty    <= r[`OB_SRPT_SUB_QTY];
    rpt_sub_cnt    <= r[`OB_SRPT_SUB_CNT];
    rpt_add_v      <= r[`OB_SRPT_ADD_V];
    rpt_add_price  <= r[`OB_SRPT_ADD_PRICE];
    rpt_add_qty    <= r[`OB_SRPT_ADD_QTY];
    rpt_add_cnt    <= r[`OB_SRPT_ADD_CNT];
    rpt_push_v     <= r[`OB_SRPT_PUSH_V];
    rpt_push_price <= r[`OB_SRPT_PUSH_PRICE];
    rpt_push_qty   <= r[`OB_SRPT_PUSH_QTY];
    rpt_push_cnt   <= r[`OB_SRPT_PUSH_CNT];
    rpt_fill_done  <= u_dut.b2_fill_reg && r[`OB_SRPT_FILLED];
  end

  // MESSAGE AND EXPECTED RECORD
  typedef struct {
    int unsigned typ;
    int unsigned inst;
    bit side;
    longint unsigned id;
    int unsigned price;
    int unsigned qty;
    int unsigned rej;       // check-stage reject
    int unsigned force_rej; // order-table reject the bench injects (TABLE_FULL)
    bit dec_fault;
    bit is_msg;
    int unsigned hot;       // engine path e+1 of a message on an engine, 0 for the cold path
    int unsigned copy;      // 0 none, 1 bind, 2 unbind
    int unsigned engine;    // engine of a copy
    bit fill;               // a fill of the side, with its data taken from the model
    bit fill_append;
    bit fill_end;
  } msg_t;

  // Both sides of an instrument as the copy ports carry them
  typedef struct {
    logic [`OB_ROW_W-1:0]  bid_row;
    logic [`OB_ROW_W-1:0]  ask_row;
    logic [`OB_SIDE_W-1:0] bid_state;
    logic [`OB_SIDE_W-1:0] ask_state;
  } image_t;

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

  class expect_c;
    longint unsigned cycle;
    bit is_msg;
    bit none;  // a fill without a record
    logic [`OB_DREC_W-1:0] depth;
    bit bbo_valid;
    logic [`OB_BREC_W-1:0] bbo;
    bit fault;
    int unsigned inst;
    int side_index;         // side whose published list changed, -1 for none
    bit clear;
    int unsigned pub_n;
    int unsigned pub_price[Pub];
    int unsigned pub_qty[Pub];
    int unsigned pub_count[Pub];
  endclass

  expect_c expect_q[$];

  // BOOK MODEL
  // Levels per side, index inst*2+side, kept levels from 0 with the best first.
  int unsigned lvl_price[Sides][Levels];
  longint lvl_qty[Sides][Levels];
  longint lvl_count[Sides][Levels];
  int kept[Sides];
  int unsigned bound[Sides];
  bit rescan[Sides];
  longint beyond_count[Sides];
  longint beyond_qty[Sides];
  bit side_fault[Sides];
  bit inst_stale[Insts];
  logic [`OB_BREC_W-1:0] last_pub[Insts];  // last published BBO state fields only

  // ORDER MODEL (what the order table decides)
  typedef struct {
    bit side;
    int unsigned price;
    int unsigned qty;
  } order_t;
  order_t orders[longint unsigned];
  longint unsigned live_ids[Insts][$];
  longint unsigned next_id = 1;
  int unsigned epoch_now = 0;
  int unsigned seq_now[16];

  // Per-operation scratch of the model
  bit op_fault;
  int sub_deleted;  // index the sub unit deleted, -1 for none
  logic [`OB_CHG_W-1:0] chg[3];

  int errors = 0;
  longint unsigned checks = 0;
  longint unsigned bbo_records = 0;
  longint unsigned fault_records = 0;
  longint unsigned double_faults = 0;
  longint unsigned level_changes = 0;
  longint unsigned forward_cases[7];
  longint unsigned push_outs = 0;
  longint unsigned beyond_ops = 0;
  longint unsigned refills = 0;
  longint unsigned crossed_records = 0;
  longint unsigned locked_records = 0;
  longint unsigned dinc_records = 0;
  longint unsigned fills_done = 0;
  longint unsigned fills_none = 0;
  longint unsigned fill_bbo = 0;
  longint unsigned requests = 0;
  longint unsigned inside_bound = 0;
  longint unsigned reports = 0;

  function automatic longint unsigned key(int unsigned inst, longint unsigned id);
    return {inst[15:0], id[47:0]};
  endfunction

  function automatic bit better(bit side, int unsigned a, int unsigned b);
    return side ? (a < b) : (a > b);
  endfunction

  function automatic logic [`OB_CHG_W-1:0] change(int op, int index, int unsigned price,
                                                  longint qty, longint count);
    logic [`OB_CHG_W-1:0] c;
    c = '0;
    c[`OB_CHG_OP] = op[1:0];
    c[`OB_CHG_INDEX] = index[7:0];
    c[`OB_CHG_PRICE] = price;
    c[`OB_CHG_QTY] = qty[31:0];
    c[`OB_CHG_COUNT] = count[15:0];
    return c;
  endfunction

  function automatic longint pin(longint value, longint limit);
    if (value < 0) begin
      op_fault = 1'b1;
      return 0;
    end
    if (value > limit) begin
      op_fault = 1'b1;
      return limit;
    end
    return value;
  endfunction

  function automatic int find_level(int si, int unsigned price);
    for (int i = 0; i < kept[si]; i++) if (lvl_price[si][i] == price) return i;
    return -1;
  endfunction

  function automatic void remove_level(int si, int index);
    for (int i = index; i < kept[si] - 1; i++) begin
      lvl_price[si][i] = lvl_price[si][i+1];
      lvl_qty[si][i]   = lvl_qty[si][i+1];
      lvl_count[si][i] = lvl_count[si][i+1];
    end
    kept[si]--;
  endfunction

  function automatic void clear_side(int si);
    kept[si] = 0;
    bound[si] = 0;
    rescan[si] = 1'b0;
    beyond_count[si] = 0;
    beyond_qty[si] = 0;
    side_fault[si] = 1'b0;
  endfunction

  // Book rules: reduce an order at a price, then place an order at a price.
  function automatic void book_sub(int si, int unsigned price, longint qty, longint count);
    int index = find_level(si, price);
    if (index >= 0) begin
      lvl_qty[si][index]   = pin(lvl_qty[si][index] - qty, QtyMax);
      lvl_count[si][index] = pin(lvl_count[si][index] - count, CountMax);
      if (lvl_count[si][index] == 0) begin
        if (index < Pub) chg[0] = change(`OB_CHG_DELETE, index, price, 0, 0);
        sub_deleted = index;
        remove_level(si, index);
      end else if (index < Pub) begin
        chg[0] = change(`OB_CHG_UPDATE, index, price, lvl_qty[si][index], lvl_count[si][index]);
      end
    end else begin
      rep.sub_v = 1'b1;
      rep.sub_price = price;
      rep.sub_qty = qty[31:0];
      rep.sub_cnt = count[0];
      beyond_qty[si]   = pin(beyond_qty[si] - qty, BqtyMax);
      beyond_count[si] = pin(beyond_count[si] - count, BcntMax);
    end
  endfunction

  function automatic void book_add(int si, bit side, int unsigned price, longint qty,
                                   longint count);
    int index = find_level(si, price);
    int place;
    if (index >= 0) begin
      // A level that moves up into the published list is new to the consumer.
      int old_index = (sub_deleted >= 0 && sub_deleted <= index) ? index + 1 : index;
      lvl_qty[si][index]   = pin(lvl_qty[si][index] + qty, QtyMax);
      lvl_count[si][index] = pin(lvl_count[si][index] + count, CountMax);
      if (index < Pub)
        chg[1] = change((old_index < Pub) ? `OB_CHG_UPDATE : `OB_CHG_INSERT, index, price,
                        lvl_qty[si][index], lvl_count[si][index]);
      return;
    end
    place = kept[si];
    for (int i = 0; i < kept[si]; i++) begin
      if (better(side, price, lvl_price[si][i])) begin
        place = i;
        break;
      end
    end
    // Behind the worst kept level a new level needs a free cell, and while
    // orders lie beyond it must be at or better than the boundary.
    if (place < kept[si] || (kept[si] < Levels && (beyond_count[si] == 0 ||
                                                   !better(side, bound[si], price)))) begin
      if (place == kept[si] && beyond_count[si] != 0) inside_bound++;
      if (kept[si] == Levels) begin
        push_outs++;
        rep.push_v = 1'b1;
        rep.push_price = lvl_price[si][Levels-1];
        rep.push_qty = lvl_qty[si][Levels-1][31:0];
        rep.push_cnt = lvl_count[si][Levels-1][15:0];
        beyond_count[si] = pin(beyond_count[si] + lvl_count[si][Levels-1], BcntMax);
        beyond_qty[si]   = pin(beyond_qty[si] + lvl_qty[si][Levels-1], BqtyMax);
        kept[si]--;
      end
      for (int i = kept[si]; i > place; i--) begin
        lvl_price[si][i] = lvl_price[si][i-1];
        lvl_qty[si][i]   = lvl_qty[si][i-1];
        lvl_count[si][i] = lvl_count[si][i-1];
      end
      lvl_price[si][place] = price;
      lvl_qty[si][place] = qty;
      lvl_count[si][place] = count;
      kept[si]++;
      if (kept[si] == Levels) bound[si] = lvl_price[si][Levels-1];
      if (place < Pub) chg[1] = change(`OB_CHG_INSERT, place, price, qty, count);
    end else begin
      beyond_ops++;
      rep.add_v = 1'b1;
      rep.add_price = price;
      rep.add_qty = qty[31:0];
      rep.add_cnt = count[0];
      beyond_qty[si]   = pin(beyond_qty[si] + qty, BqtyMax);
      beyond_count[si] = pin(beyond_count[si] + count, BcntMax);
    end
  endfunction

  // Same price: the quantity changes in place and the order keeps its region.
  function automatic void book_requote(int si, int unsigned price, longint old_qty,
                                       longint new_qty);
    int index = find_level(si, price);
    if (index >= 0) begin
      lvl_qty[si][index] = pin(lvl_qty[si][index] - old_qty + new_qty, QtyMax);
      if (index < Pub)
        chg[0] = change(`OB_CHG_UPDATE, index, price, lvl_qty[si][index], lvl_count[si][index]);
    end else begin
      rep.sub_v = 1'b1;
      rep.sub_price = price;
      rep.sub_qty = old_qty[31:0];
      rep.sub_cnt = 1'b1;
      rep.add_v = 1'b1;
      rep.add_price = price;
      rep.add_qty = new_qty[31:0];
      rep.add_cnt = 1'b1;
      beyond_qty[si] = pin(pin(beyond_qty[si] - old_qty, BqtyMax) + new_qty, BqtyMax);
    end
  endfunction

  // A fill appends behind the worst kept level and takes its orders out of
  // the beyond counters.
  function automatic void book_fill(int si, bit append, int unsigned price, longint qty,
                                    longint count);
    if (!append || kept[si] >= Levels) return;
    rep.fill_done = 1'b1;
    lvl_price[si][kept[si]] = price;
    lvl_qty[si][kept[si]] = qty;
    lvl_count[si][kept[si]] = count;
    if (kept[si] < Pub) chg[1] = change(`OB_CHG_INSERT, kept[si], price, qty, count);
    kept[si]++;
    bound[si] = price;
    beyond_qty[si] = pin(beyond_qty[si] - qty, BqtyMax);
    beyond_count[si] = pin(beyond_count[si] - count, BcntMax);
  endfunction

  // A fill that ends a refill drops the flag first, so a short side asks again.
  function automatic void book_request(int si, bit ending);
    if (ending) rescan[si] = 1'b0;
    if (!rescan[si] && kept[si] < Pub && beyond_count[si] > 0) begin
      rescan[si] = 1'b1;
      rep.request = 1'b1;
      requests++;
    end
    rep.kept = kept[si];
    rep.beyond = beyond_count[si] > 0;
    rep.bound = bound[si];
  endfunction

  function automatic void book_refill(int si, int published_before);
    int listed = published_before;
    if (chg[0][`OB_CHG_OP] == `OB_CHG_DELETE) listed--;
    if (chg[1][`OB_CHG_OP] == `OB_CHG_INSERT) listed = (listed + 1 > Pub) ? Pub : listed + 1;
    if (listed == Pub - 1 && kept[si] >= Pub) refills++;
    if (listed == Pub - 1 && kept[si] >= Pub)
      chg[2] = change(`OB_CHG_INSERT, Pub - 1, lvl_price[si][Pub-1], lvl_qty[si][Pub-1],
                      lvl_count[si][Pub-1]);
  endfunction

  function automatic logic [`OB_BREC_W-1:0] bbo_state(int unsigned inst, bit stale);
    logic [`OB_BREC_W-1:0] b;
    int bid = 2 * inst;
    int ask = 2 * inst + 1;
    bit dinc;
    b = '0;
    dinc = (kept[bid] < Pub && beyond_count[bid] > 0) || (kept[ask] < Pub && beyond_count[ask] > 0);
    b[`OB_BREC_STALE] = stale || side_fault[bid] || side_fault[ask];
    b[`OB_BREC_DINC] = dinc;
    if (kept[bid] > 0) begin
      b[`OB_BREC_BID_V] = 1'b1;
      b[`OB_BREC_BID_PRICE] = lvl_price[bid][0];
      b[`OB_BREC_BID_QTY] = lvl_qty[bid][0][31:0];
    end
    if (kept[ask] > 0) begin
      b[`OB_BREC_ASK_V] = 1'b1;
      b[`OB_BREC_ASK_PRICE] = lvl_price[ask][0];
      b[`OB_BREC_ASK_QTY] = lvl_qty[ask][0][31:0];
    end
    if (kept[bid] > 0 && kept[ask] > 0) begin
      b[`OB_BREC_CROSSED] = lvl_price[bid][0] > lvl_price[ask][0];
      b[`OB_BREC_LOCKED]  = lvl_price[bid][0] == lvl_price[ask][0];
    end
    return b;
  endfunction

  function automatic void drop_live(int unsigned inst, longint unsigned id);
    foreach (live_ids[inst][i]) begin
      if (live_ids[inst][i] == id) begin
        live_ids[inst].delete(i);
        break;
      end
    end
  endfunction

  function automatic bit row_type(int unsigned typ);
    return typ inside {`OB_T_ADD, `OB_T_MODIFY, `OB_T_EXECUTE, `OB_T_CANCEL, `OB_T_DELETE,
                       `OB_T_CLEAR, `OB_T_SNAP_BEGIN, `OB_T_SNAP_LEVEL, `OB_T_SNAP_END};
  endfunction

  function automatic void reset_model();
    for (int si = 0; si < Sides; si++) clear_side(si);
    for (int i = 0; i < Insts; i++) begin
      inst_stale[i] = 1'b0;
      last_pub[i] = '0;
      live_ids[i].delete();
    end
    orders.delete();
    expect_q.delete();
  endfunction

  // DRIVER
  // Operations wait in a small ring for their book-bus cycle, and copies for
  // their engine cycle.
  logic [`OB_OP_W-1:0] bk_op_ring[8];
  logic [`OB_DEC_W-1:0] bk_info_ring[8];
  bit bk_valid_ring[8];
  bit fill_append_ring[8];
  logic [31:0] fill_price_ring[8];
  logic [31:0] fill_qty_ring[8];
  logic [15:0] fill_cnt_ring[8];
  bit fill_end_ring[8];
  bit load_due_ring[8];
  int unsigned load_engine_ring[8];
  image_t load_want_ring[8];
  bit unload_due_ring[8];
  image_t unload_ring[8];
  image_t loaded[Insts];  // last image each instrument sent to an engine
  image_t unload_next;  // what the engine returns for the next unbind
  longint unsigned copies_checked = 0;
  longint unsigned hot_ignored = 0;
  longint unsigned now = 0;
  longint unsigned first_cycle = 0;
  bit last_row_use = 1'b0;
  bit last_row_bank = 1'b0;
  longint unsigned last_issue = 0;

  // CONSUMER LISTS
  int unsigned cons_price[Sides][Pub];
  int unsigned cons_qty[Sides][Pub];
  int unsigned cons_count[Sides][Pub];
  int cons_n[Sides];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", now, what);
  endtask

  function automatic bit consumer_apply(int si, logic [`OB_CHG_W-1:0] c);
    int op = c[`OB_CHG_OP];
    int k = c[`OB_CHG_INDEX];
    if (op == `OB_CHG_INSERT && k > cons_n[si]) return 1'b0;
    if ((op == `OB_CHG_UPDATE || op == `OB_CHG_DELETE) && k >= cons_n[si]) return 1'b0;
    if (op == `OB_CHG_INSERT) begin
      for (int i = Pub - 1; i > k; i--) begin
        cons_price[si][i] = cons_price[si][i-1];
        cons_qty[si][i]   = cons_qty[si][i-1];
        cons_count[si][i] = cons_count[si][i-1];
      end
      cons_price[si][k] = c[`OB_CHG_PRICE];
      cons_qty[si][k] = c[`OB_CHG_QTY];
      cons_count[si][k] = c[`OB_CHG_COUNT];
      cons_n[si] = (cons_n[si] + 1 > Pub) ? Pub : cons_n[si] + 1;
    end else if (op == `OB_CHG_UPDATE) begin
      cons_qty[si][k]   = c[`OB_CHG_QTY];
      cons_count[si][k] = c[`OB_CHG_COUNT];
    end else if (op == `OB_CHG_DELETE) begin
      for (int i = k; i < Pub - 1; i++) begin
        cons_price[si][i] = cons_price[si][i+1];
        cons_qty[si][i]   = cons_qty[si][i+1];
        cons_count[si][i] = cons_count[si][i+1];
      end
      cons_n[si]--;
    end
    return 1'b1;
  endfunction

  bit checking = 1'b0;

  // The rows carry the kept levels from index 0, and a level past the kept
  // depth only needs a zero count.
  function automatic bit row_matches(int si, logic [`OB_ROW_W-1:0] row);
    logic [`OB_LVL_W-1:0] level;
    for (int i = 0; i < Levels; i++) begin
      level = row[i*`OB_LVL_W+:`OB_LVL_W];
      if (i < kept[si]) begin
        if (level[`OB_LVL_PRICE] != lvl_price[si][i] || level[`OB_LVL_QTY] != lvl_qty[si][i][31:0] ||
            level[`OB_LVL_COUNT] != lvl_count[si][i][15:0])
          return 1'b0;
      end else if (level[`OB_LVL_COUNT] != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [`OB_SIDE_W-1:0] side_state(int unsigned inst, bit side);
    logic [`OB_SIDE_W-1:0] st;
    int si = 2 * inst + (side ? 1 : 0);
    st = '0;
    st[`OB_SIDE_BCNT] = beyond_count[si][`OB_BCNT_W-1:0];
    st[`OB_SIDE_BQTY] = beyond_qty[si][`OB_BQTY_W-1:0];
    st[`OB_SIDE_FAULT] = side_fault[si];
    st[`OB_SIDE_RESCAN] = rescan[si];
    st[`OB_SIDE_BOUND] = bound[si];
    if (!side) st[`OB_SIDE_PSTALE] = last_pub[inst][`OB_BREC_STALE];
    return st;
  endfunction

  int unsigned load_inst_ring[8];

  task automatic check_load();
    int slot = int'(now % 8);
    int unsigned inst;
    if (!load_due_ring[slot]) begin
      if (load_valid !== 1'b0) fail("load_valid without a bind copy");
      return;
    end
    load_due_ring[slot] = 1'b0;
    inst = load_inst_ring[slot];
    copies_checked++;
    if (load_valid !== 1'b1) begin
      fail("bind copy made no load");
      return;
    end
    if (load_engine !== load_engine_ring[slot][`OB_ENGINE_W-1:0])
      fail($sformatf("load_engine %0d, expected %0d", load_engine, load_engine_ring[slot]));
    if (!row_matches(2 * inst, load_bid_row) || !row_matches(2 * inst + 1, load_ask_row))
      fail($sformatf("loaded rows of instrument %0d differ from the book", inst));
    if (load_bid_state !== load_want_ring[slot].bid_state ||
        load_ask_state !== load_want_ring[slot].ask_state)
      fail($sformatf("loaded side states of instrument %0d: %h %h, expected %h %h", inst,
                     load_bid_state, load_ask_state, load_want_ring[slot].bid_state,
                     load_want_ring[slot].ask_state));
    loaded[inst] = '{load_bid_row, load_ask_row, load_bid_state, load_ask_state};
  endtask

  task automatic check_report();
    report_t r;
    bit bad;
    if (report_q.size() == 0 || report_q[0].cycle != now) begin
      if (rpt_valid !== 1'b0) fail("rpt_valid without a cold message or fill");
      return;
    end
    r = report_q.pop_front();
    reports++;
    bad = rpt_valid !== 1'b1 || rpt_inst !== r.inst[`OB_INST_W-1:0] || rpt_side !== r.side ||
        rpt_clear !== r.clear || rpt_request !== r.request ||
        rpt_kept !== r.kept[`OB_LEVEL_W:0] || rpt_beyond !== r.beyond ||
        rpt_bound !== r.bound || rpt_sub_v !== r.sub_v || rpt_add_v !== r.add_v ||
        rpt_push_v !== r.push_v || rpt_fill !== r.fill || rpt_fill_done !== r.fill_done;
    if (r.sub_v && (rpt_sub_price !== r.sub_price || rpt_sub_qty !== r.sub_qty ||
                    rpt_sub_cnt !== r.sub_cnt))
      bad = 1'b1;
    if (r.add_v && (rpt_add_price !== r.add_price || rpt_add_qty !== r.add_qty ||
                    rpt_add_cnt !== r.add_cnt))
      bad = 1'b1;
    if (r.push_v && (rpt_push_price !== r.push_price || rpt_push_qty !== r.push_qty ||
                     rpt_push_cnt !== r.push_cnt[15:0]))
      bad = 1'b1;
    if (bad)
      fail($sformatf(
           "report of instrument %0d: valid %0b side %0b clear %0b request %0b kept %0d beyond %0b bound %0d sub %0b add %0b push %0b fill %0b/%0b, expected side %0b clear %0b request %0b kept %0d beyond %0b bound %0d sub %0b add %0b push %0b fill %0b/%0b",
           r.inst, rpt_valid, rpt_side, rpt_clear, rpt_request, rpt_kept, rpt_beyond, rpt_bound,
           rpt_sub_v, rpt_add_v, rpt_push_v, rpt_fill, rpt_fill_done, r.side, r.clear, r.request,
           r.kept, r.beyond, r.bound, r.sub_v, r.add_v, r.push_v, r.fill, r.fill_done));
  endtask

  task automatic check_outputs();
    expect_c e;
    bit want = 1'b0;
    bit want_none = 1'b0;
    bit want_fault = 1'b0;
    int unsigned want_fault_inst = 0;
    if (!checking) return;
    check_load();
    if (expect_q.size() > 0 && expect_q[0].cycle == now) begin
      e = expect_q.pop_front();
      want_fault = e.fault;
      want_fault_inst = e.inst;
      want = e.is_msg;
      want_none = e.none;
    end
    check_report();
    if (res_none !== want_none) fail($sformatf("res_none %0b, expected %0b", res_none, want_none));
    if (fault_valid !== want_fault) fail($sformatf("fault_valid %0b, expected %0b", fault_valid,
                                                   want_fault));
    else if (want_fault && fault_inst !== want_fault_inst[15:0])
      fail($sformatf("fault_inst %0d, expected %0d", fault_inst, want_fault_inst));
    if (want_fault) fault_records++;
    if (res_valid !== want) begin
      fail($sformatf("res_valid %0b, expected %0b", res_valid, want));
      return;
    end
    if (!want) begin
      if (res_bbo_valid !== 1'b0) fail("res_bbo_valid without a message");
      return;
    end
    checks++;
    if (res_depth !== e.depth) begin
      fail($sformatf("m_depth record\n  got      %h\n  expected %h", res_depth, e.depth));
    end
    if (res_bbo_valid !== e.bbo_valid) begin
      fail($sformatf("res_bbo_valid %0b, expected %0b (inst %0d type %0d)", res_bbo_valid,
                     e.bbo_valid, e.inst, e.depth[`OB_DREC_TYPE]));
    end else if (e.bbo_valid) begin
      bbo_records++;
      if (res_bbo !== e.bbo)
        fail($sformatf("m_bbo record\n  got      %h\n  expected %h", res_bbo, e.bbo));
    end
    // The published list rebuilt from the records must equal the model.
    if (e.clear) begin
      cons_n[2*e.inst] = 0;
      cons_n[2*e.inst+1] = 0;
    end
    if (e.side_index >= 0) begin
      if (!consumer_apply(e.side_index, res_depth[`OB_DREC_CHG0+:`OB_CHG_W]) ||
          !consumer_apply(e.side_index, res_depth[Chg1+:`OB_CHG_W]) ||
          !consumer_apply(e.side_index, res_depth[Chg2+:`OB_CHG_W]))
        fail($sformatf("change index outside the published list of side %0d", e.side_index));
      if (cons_n[e.side_index] != e.pub_n) begin
        fail($sformatf("consumer list of side %0d has %0d levels, expected %0d", e.side_index,
                       cons_n[e.side_index], e.pub_n));
      end else begin
        for (int i = 0; i < e.pub_n; i++) begin
          if (cons_price[e.side_index][i] != e.pub_price[i] ||
              cons_qty[e.side_index][i] != e.pub_qty[i] ||
              cons_count[e.side_index][i] != e.pub_count[i])
            fail($sformatf("consumer level %0d of side %0d differs", i, e.side_index));
        end
      end
    end
  endtask

  task automatic cycle_begin();
    @(negedge clk);
    now++;
    check_outputs();
    phase = book_rst ? 1'b0 : 1'((now - first_cycle) & 1);
    iss_valid = 1'b0;
    iss_op = '0;
    bk_valid = bk_valid_ring[now%8];
    bk_op = bk_op_ring[now%8];
    bk_info = bk_info_ring[now%8];
    bk_valid_ring[now%8] = 1'b0;
    // Fill data outside a fill's book stage is noise the path must ignore.
    fill_append = fill_append_ring[now%8];
    fill_price = fill_price_ring[now%8];
    fill_qty = fill_qty_ring[now%8];
    fill_cnt = fill_cnt_ring[now%8];
    fill_end = fill_end_ring[now%8];
    fill_append_ring[now%8] = $urandom_range(1);
    fill_price_ring[now%8] = $urandom;
    fill_qty_ring[now%8] = $urandom;
    fill_cnt_ring[now%8] = $urandom;
    fill_end_ring[now%8] = $urandom_range(1);
    // The engine answers an unbind in B0+1 with registered data.
    unload_valid = unload_due_ring[now%8];
    unload_bid_row = unload_due_ring[now%8] ? unload_ring[now%8].bid_row : {`OB_ROW_W{1'bx}};
    unload_ask_row = unload_due_ring[now%8] ? unload_ring[now%8].ask_row : {`OB_ROW_W{1'bx}};
    unload_bid_state = unload_due_ring[now%8] ? unload_ring[now%8].bid_state : {`OB_SIDE_W{1'bx}};
    unload_ask_state = unload_due_ring[now%8] ? unload_ring[now%8].ask_state : {`OB_SIDE_W{1'bx}};
    unload_due_ring[now%8] = 1'b0;
  endtask

  task automatic idle(int n);
    for (int i = 0; i < n; i++) cycle_begin();
  endtask

  // Forwarding distance to the previous row operation of the same instrument.
  longint unsigned last_row_cycle[Insts];

  // Decide, apply to the models and issue one operation in the current cycle.
  task automatic issue_now(msg_t m);
    logic [`OB_OP_W-1:0] op;
    logic [`OB_DEC_W-1:0] info;
    expect_c e = new;
    bit use_row;
    int unsigned rej;
    int si;
    int published_before;
    bit stale;
    bit accepted;
    order_t o;
    longint unsigned k;
    int unsigned chan;

    if (m.copy != 0) begin
      issue_copy(m);
      return;
    end
    if (m.hot != 0) begin
      issue_hot(m);
      return;
    end
    if (m.fill) begin
      issue_fill(m);
      return;
    end
    rep = '{default: 0};
    use_row = m.is_msg && (m.rej == 0) && row_type(m.typ);
    if (use_row && m.inst >= Insts) $fatal(1, "bench drove a row operation on instrument %0d",
                                           m.inst);
    chan = m.inst % 16;
    seq_now[chan]++;

    // order table decision
    info = '0;
    rej = m.rej;
    si = 2 * m.inst + (m.side ? 1 : 0);
    op_fault = 1'b0;
    sub_deleted = -1;
    chg[0] = '0;
    chg[1] = '0;
    chg[2] = '0;
    k = key(m.inst, m.id);
    if (m.is_msg && rej == 0) begin
      case (m.typ)
        `OB_T_ADD, `OB_T_SNAP_LEVEL: begin
          if (orders.exists(k)) rej = `OB_R_DUP_ORDER;
          else if (m.force_rej != 0) rej = m.force_rej;
          else begin
            orders[k] = '{side: m.side, price: m.price, qty: m.qty};
            live_ids[m.inst].push_back(m.id);
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = m.price;
            info[`OB_DEC_ADD_QTY] = m.qty;
            info[`OB_DEC_SIDE] = m.side;
          end
        end
        `OB_T_MODIFY: begin
          if (!orders.exists(k)) rej = `OB_R_UNKNOWN;
          else begin
            o = orders[k];
            si = 2 * m.inst + (o.side ? 1 : 0);
            info[`OB_DEC_SIDE] = o.side;
            info[`OB_DEC_SUB_V] = 1'b1;
            info[`OB_DEC_SUB_CNT] = 1'b1;
            info[`OB_DEC_SUB_PRICE] = o.price;
            info[`OB_DEC_SUB_QTY] = o.qty;
            info[`OB_DEC_ADD_V] = 1'b1;
            info[`OB_DEC_ADD_CNT] = 1'b1;
            info[`OB_DEC_ADD_PRICE] = m.price;
            info[`OB_DEC_ADD_QTY] = m.qty;
            orders[k] = '{side: o.side, price: m.price, qty: m.qty};
          end
        end
        `OB_T_EXECUTE, `OB_T_CANCEL, `OB_T_DELETE: begin
          if (!orders.exists(k)) rej = `OB_R_UNKNOWN;
          else begin
            o = orders[k];
            si = 2 * m.inst + (o.side ? 1 : 0);
            if (m.typ != `OB_T_DELETE && m.qty > o.qty) rej = `OB_R_BAD_QTY;
            else begin
              info[`OB_DEC_SIDE] = o.side;
              info[`OB_DEC_SUB_V] = 1'b1;
              info[`OB_DEC_SUB_PRICE] = o.price;
              if (m.typ == `OB_T_DELETE || m.qty == o.qty) begin
                info[`OB_DEC_SUB_CNT] = 1'b1;
                info[`OB_DEC_SUB_QTY] = o.qty;
                orders.delete(k);
                drop_live(m.inst, m.id);
              end else begin
                info[`OB_DEC_SUB_QTY] = m.qty;
                orders[k] = '{side: o.side, price: o.price, qty: o.qty - m.qty};
              end
            end
          end
        end
        `OB_T_CLEAR, `OB_T_SNAP_BEGIN: begin
          foreach (live_ids[m.inst][i]) orders.delete(key(m.inst, live_ids[m.inst][i]));
          live_ids[m.inst].delete();
        end
        default: ;
      endcase
    end
    info[`OB_DEC_REJ] = rej[3:0];
    info[`OB_DEC_FAULT] = m.dec_fault;
    accepted = m.is_msg && (rej == 0);

    // book model
    stale = inst_stale[m.inst%Insts];
    published_before = 0;
    e.side_index = -1;
    e.clear = 1'b0;
    if (accepted && use_row) begin
      published_before = (kept[si] < Pub) ? kept[si] : Pub;
      case (m.typ)
        `OB_T_CLEAR, `OB_T_SNAP_BEGIN: begin
          clear_side(2 * m.inst);
          clear_side(2 * m.inst + 1);
          e.clear = 1'b1;
          rep.clear = 1'b1;
        end
        `OB_T_SNAP_END: ;
        default: begin
          if (info[`OB_DEC_SUB_V] && info[`OB_DEC_ADD_V] &&
              info[`OB_DEC_SUB_PRICE] == info[`OB_DEC_ADD_PRICE]) begin
            book_requote(si, info[`OB_DEC_SUB_PRICE], info[`OB_DEC_SUB_QTY],
                         info[`OB_DEC_ADD_QTY]);
          end else begin
            if (info[`OB_DEC_SUB_V])
              book_sub(si, info[`OB_DEC_SUB_PRICE], info[`OB_DEC_SUB_QTY],
                       info[`OB_DEC_SUB_CNT]);
            if (info[`OB_DEC_ADD_V])
              book_add(si, info[`OB_DEC_SIDE], info[`OB_DEC_ADD_PRICE], info[`OB_DEC_ADD_QTY],
                       info[`OB_DEC_ADD_CNT]);
          end
          book_refill(si, published_before);
          book_request(si, 1'b0);
          if (op_fault) side_fault[si] = 1'b1;
          e.side_index = si;
        end
      endcase
    end

    // A key found twice faults the side of the decision, rejected ADD included
    if (use_row && info[`OB_DEC_FAULT] &&
        !(accepted && (m.typ == `OB_T_CLEAR || m.typ == `OB_T_SNAP_BEGIN))) begin
      side_fault[2*m.inst+(info[`OB_DEC_SIDE] ? 1 : 0)] = 1'b1;
      double_faults++;
    end

    // operation bus
    op = '0;
    op[`OB_OP_TYPE] = m.typ[3:0];
    op[`OB_OP_REJ] = m.rej[3:0];
    op[`OB_OP_IS_MSG] = m.is_msg;
    op[`OB_OP_KIND] = m.is_msg ? 2'd0 : `OB_K_WALK;
    op[`OB_OP_STALE] = m.is_msg && stale;
    op[`OB_OP_SIDE] = m.side;
    op[`OB_OP_INC] = $urandom;
    rep.cycle = now + IssueToResult;
    rep.inst = m.inst % (1 << `OB_INST_W);
    rep.side = info[`OB_DEC_SIDE];
    if (m.is_msg) report_q.push_back(rep);
    op[`OB_OP_INST] = m.is_msg ? m.inst[15:0] : 16'd0;
    op[`OB_OP_BUCKET] = $urandom;
    op[`OB_OP_CHAN] = chan[3:0];
    op[`OB_OP_USE_OTAB] = !m.is_msg || (m.rej == 0 && row_type(m.typ) &&
                                        !(m.typ inside {`OB_T_CLEAR, `OB_T_SNAP_BEGIN,
                                                        `OB_T_SNAP_END}));
    op[`OB_OP_USE_ROW] = use_row;
    op[`OB_OP_EPOCH] = epoch_now[15:0];
    op[`OB_OP_SEQ] = seq_now[chan];
    op[`OB_OP_ID] = m.id;
    op[`OB_OP_PRICE] = m.price;
    op[`OB_OP_QTY] = m.qty;
    if (!m.is_msg) begin
      op[`OB_OP_TYPE] = 4'd0;
      op[`OB_OP_SEQ] = 32'd0;
      op[`OB_OP_EPOCH] = 16'd0;
    end

    // expected records
    e.cycle = now + IssueToResult;
    e.is_msg = m.is_msg;
    e.inst = m.is_msg ? m.inst : 0;
    e.fault = m.dec_fault || op_fault;
    e.depth = '0;
    e.depth[`OB_DREC_TYPE] = op[`OB_OP_TYPE];
    e.depth[`OB_DREC_CHAN] = op[`OB_OP_CHAN];
    e.depth[`OB_DREC_INST] = op[`OB_OP_INST];
    e.depth[`OB_DREC_EPOCH] = op[`OB_OP_EPOCH];
    e.depth[`OB_DREC_SEQ] = op[`OB_OP_SEQ];
    if (rej != 0) begin
      e.depth[`OB_DREC_KIND]   = `OB_KIND_REJECT;
      e.depth[`OB_DREC_REASON] = rej[3:0];
    end else if (m.typ == `OB_T_CLEAR || m.typ == `OB_T_SNAP_BEGIN) begin
      e.depth[`OB_DREC_KIND] = `OB_KIND_CLEAR;
    end else if (m.typ == `OB_T_EPOCH || m.typ == `OB_T_SNAP_END) begin
      e.depth[`OB_DREC_KIND] = `OB_KIND_INFO;
    end else begin
      e.depth[`OB_DREC_KIND] = `OB_KIND_LEVEL;
      e.depth[`OB_DREC_SIDE] = si[0];
      e.depth[`OB_DREC_CHG0+:`OB_CHG_W] = chg[0];
      e.depth[Chg1+:`OB_CHG_W] = chg[1];
      e.depth[Chg2+:`OB_CHG_W] = chg[2];
      for (int c = 0; c < 3; c++) if (chg[c][`OB_CHG_OP] != `OB_CHG_NONE) level_changes++;
    end
    if (e.side_index >= 0) begin
      e.pub_n = (kept[si] < Pub) ? kept[si] : Pub;
      for (int i = 0; i < e.pub_n; i++) begin
        e.pub_price[i] = lvl_price[si][i];
        e.pub_qty[i]   = lvl_qty[si][i][31:0];
        e.pub_count[i] = lvl_count[si][i][31:0];
      end
    end
    e.bbo_valid = 1'b0;
    e.bbo = '0;
    if (accepted && use_row) begin
      logic [`OB_BREC_W-1:0] state;
      state = bbo_state(m.inst, stale);
      if (state != last_pub[m.inst]) begin
        e.bbo_valid = 1'b1;
        last_pub[m.inst] = state;
        e.bbo = state;
        if (state[`OB_BREC_CROSSED]) crossed_records++;
        if (state[`OB_BREC_LOCKED]) locked_records++;
        if (state[`OB_BREC_DINC]) dinc_records++;
        e.bbo[`OB_BREC_INST] = op[`OB_OP_INST];
        e.bbo[`OB_BREC_EPOCH] = op[`OB_OP_EPOCH];
        e.bbo[`OB_BREC_CHAN] = op[`OB_OP_CHAN];
        e.bbo[`OB_BREC_SEQ] = op[`OB_OP_SEQ];
      end
    end
    if (m.is_msg || e.fault) expect_q.push_back(e);

    // forwarding distance coverage
    if (use_row) begin
      longint unsigned gap = now - last_row_cycle[m.inst];
      if (gap >= 2 && gap <= 6) forward_cases[gap]++;
      last_row_cycle[m.inst] = now;
    end

    drive_op(op, info, use_row, m.inst);
  endtask

  // A fill of the best beyond price with the exact total of its live orders,
  // as the rescan collects it, presented at its book stage.
  task automatic issue_fill(msg_t m);
    logic [`OB_OP_W-1:0] op;
    logic [`OB_DEC_W-1:0] info;
    logic [`OB_BREC_W-1:0] state;
    expect_c e = new;
    int si = 2 * m.inst + (m.side ? 1 : 0);
    int slot = int'((now + IssueToBook) % 8);
    bit found = 1'b0;
    bit append;
    int unsigned best = 0;
    longint qty = 0;
    longint count = 0;
    order_t o;
    foreach (live_ids[m.inst][i]) begin
      o = orders[key(m.inst, live_ids[m.inst][i])];
      if (o.side != m.side || find_level(si, o.price) >= 0) continue;
      if (!found || better(m.side, o.price, best)) best = o.price;
      found = 1'b1;
    end
    foreach (live_ids[m.inst][i]) begin
      o = orders[key(m.inst, live_ids[m.inst][i])];
      if (found && o.side == m.side && o.price == best) begin
        qty += o.qty;
        count++;
      end
    end
    // A faulted side may have lost a level whose orders are still live, so
    // the bench fills only sides whose books add up.
    append = m.fill_append && found && qty <= QtyMax && count <= CountMax && !side_fault[si];
    if (!append) begin
      best  = $urandom;
      qty   = $urandom;
      count = $urandom_range(65535);
    end

    op_fault = 1'b0;
    chg[0] = '0;
    chg[1] = '0;
    chg[2] = '0;
    rep = '{default: 0};
    book_fill(si, append, best, qty, count);
    book_request(si, m.fill_end);
    if (op_fault) side_fault[si] = 1'b1;

    op = '0;
    for (int w = 0; w < `OB_OP_W; w += 32) op[w+:32] = $urandom;
    op[`OB_OP_IS_MSG] = 1'b0;
    op[`OB_OP_KIND] = `OB_K_FILL;
    op[`OB_OP_REJ] = `OB_R_NONE;
    op[`OB_OP_INST] = 16'(m.inst);
    op[`OB_OP_SIDE] = m.side;
    op[`OB_OP_PATH] = `OB_PATH_COLD;
    op[`OB_OP_EPOCH] = epoch_now[15:0];
    op[`OB_OP_USE_OTAB] = 1'b0;
    op[`OB_OP_USE_ROW] = 1'b1;
    info = '0;
    info[`OB_DEC_SIDE] = m.side;

    rep.cycle = now + IssueToResult;
    rep.inst = m.inst;
    rep.side = m.side;
    rep.fill = 1'b1;
    report_q.push_back(rep);

    e.cycle = now + IssueToResult;
    e.inst = m.inst;
    e.fault = op_fault;
    e.clear = 1'b0;
    e.side_index = -1;
    e.bbo_valid = 1'b0;
    e.depth = '0;
    e.bbo = '0;
    if (rep.fill_done) begin
      fills_done++;
      e.is_msg = 1'b1;
      e.depth[`OB_DREC_KIND] = `OB_KIND_FILL;
      e.depth[`OB_DREC_SIDE] = m.side;
      e.depth[`OB_DREC_INST] = 16'(m.inst);
      e.depth[`OB_DREC_EPOCH] = epoch_now[15:0];
      e.depth[Chg1+:`OB_CHG_W] = chg[1];
      e.side_index = si;
      e.pub_n = (kept[si] < Pub) ? kept[si] : Pub;
      for (int i = 0; i < e.pub_n; i++) begin
        e.pub_price[i] = lvl_price[si][i];
        e.pub_qty[i]   = lvl_qty[si][i][31:0];
        e.pub_count[i] = lvl_count[si][i][31:0];
      end
      // A fill keeps the stale bit of the last m_bbo state unless it faults a side.
      state = bbo_state(m.inst, last_pub[m.inst][`OB_BREC_STALE]);
      if (state != last_pub[m.inst]) begin
        fill_bbo++;
        e.bbo_valid = 1'b1;
        last_pub[m.inst] = state;
        e.bbo = state;
        e.bbo[`OB_BREC_INST] = 16'(m.inst);
        e.bbo[`OB_BREC_EPOCH] = epoch_now[15:0];
        if (state[`OB_BREC_DINC]) dinc_records++;
      end
    end else begin
      fills_none++;
      e.is_msg = 1'b0;
      e.none = 1'b1;
    end
    expect_q.push_back(e);

    fill_append_ring[slot] = append;
    fill_price_ring[slot] = best;
    fill_qty_ring[slot] = qty[31:0];
    fill_cnt_ring[slot] = count[15:0];
    fill_end_ring[slot] = m.fill_end;
    drive_op(op, info, 1'b1, m.inst);
  endtask

  task automatic drive_op(logic [`OB_OP_W-1:0] op, logic [`OB_DEC_W-1:0] info, bit use_row,
                          int unsigned inst);
    iss_valid = 1'b1;
    iss_op = op;
    bk_valid_ring[(now+IssueToBook)%8] = 1'b1;
    bk_op_ring[(now+IssueToBook)%8] = op;
    bk_info_ring[(now+IssueToBook)%8] = info;
    last_row_use = use_row;
    last_row_bank = inst[0];
    last_issue = now;
  endtask

  // A message on an engine passes the cold path as it is, whatever its
  // fields, and leaves no record here.
  task automatic issue_hot(msg_t m);
    logic [`OB_OP_W-1:0] op;
    logic [`OB_DEC_W-1:0] info;
    for (int w = 0; w < `OB_OP_W; w += 32) op[w+:32] = $urandom;
    for (int w = 0; w < `OB_DEC_W; w += 32) info[w+:32] = $urandom;
    op[`OB_OP_IS_MSG] = 1'b1;
    op[`OB_OP_KIND] = 2'd0;
    op[`OB_OP_INST] = 16'(m.inst);
    op[`OB_OP_PATH] = 4'(m.hot);
    op[`OB_OP_TYPE] = m.typ[3:0];
    op[`OB_OP_REJ] = `OB_R_NONE;
    info[`OB_DEC_REJ] = `OB_R_NONE;
    hot_ignored++;
    drive_op(op, info, 1'b0, m.inst);
  endtask

  // Copies between the rows and an engine. The instrument has nothing in
  // flight, so the model book is what the rows hold.
  task automatic issue_copy(msg_t m);
    logic [`OB_OP_W-1:0] op;
    int slot = int'((now + IssueToCopy) % 8);
    op = '0;
    op[`OB_OP_IS_MSG] = 1'b0;
    op[`OB_OP_KIND] = `OB_K_COPY;
    op[`OB_OP_TYPE] = (m.copy == 1) ? `OB_COPY_BIND : `OB_COPY_UNBIND;
    op[`OB_OP_PATH] = 4'(m.engine + 1);
    op[`OB_OP_INST] = 16'(m.inst);
    op[`OB_OP_USE_ROW] = 1'b1;
    op[`OB_OP_BUCKET] = $urandom;
    if (m.copy == 1) begin
      load_due_ring[slot] = 1'b1;
      load_engine_ring[slot] = m.engine;
      load_inst_ring[slot] = m.inst;
      load_want_ring[slot].bid_state = side_state(m.inst, 1'b0);
      load_want_ring[slot].ask_state = side_state(m.inst, 1'b1);
    end else begin
      unload_due_ring[slot] = 1'b1;
      unload_ring[slot] = unload_next;
    end
    drive_op(op, '0, 1'b1, m.inst);
  endtask

  // Issue in the next cycle that the issue rules allow.
  task automatic send(msg_t m);
    bit use_row = (m.copy != 0) || m.fill ||
        (m.hot == 0 && m.is_msg && (m.rej == 0) && row_type(m.typ));
    cycle_begin();
    while (use_row && last_issue == now - 1 && last_row_use && last_row_bank == m.inst[0]) begin
      cycle_begin();
    end
    issue_now(m);
  endtask

  // Wait until the next cycle has the given phase.
  task automatic align_phase(bit want);
    while (1'((now + 1 - first_cycle) & 1) != want) cycle_begin();
  endtask

  task automatic do_reset();
    checking = 1'b0;
    book_rst = 1'b1;
    reset_model();
    report_q.delete();
    idle(4);
    for (int si = 0; si < Sides; si++) cons_n[si] = 0;
    for (int i = 0; i < Insts; i++) last_row_cycle[i] = 0;
    @(negedge clk);
    now++;
    book_rst = 1'b0;
    first_cycle = now;
    phase = 1'b0;
    iss_valid = 1'b0;
    bk_valid = 1'b0;
    for (int i = 0; i < 8; i++) begin
      bk_valid_ring[i] = 1'b0;
      load_due_ring[i] = 1'b0;
      unload_due_ring[i] = 1'b0;
    end
    checking = 1'b1;
    while (!init_done) begin
      cycle_begin();
      if (now - first_cycle > `OB_ROW_DEPTH + 4) begin
        fail("init_done did not rise after the init walk");
        break;
      end
    end
  endtask

  // MESSAGE BUILDERS
  int unsigned mid_price = 10_000;
  int unsigned price_span = 2 * `OB_LEVELS + 8;

  function automatic msg_t blank(int unsigned typ, int unsigned inst);
    msg_t m;
    m.typ = typ;
    m.inst = inst;
    m.side = 1'b0;
    m.id = 0;
    m.price = 0;
    m.qty = 0;
    m.rej = 0;
    m.force_rej = 0;
    m.dec_fault = 1'b0;
    m.is_msg = 1'b1;
    m.hot = 0;
    m.copy = 0;
    m.engine = 0;
    m.fill = 0;
    m.fill_append = 0;
    m.fill_end = 0;
    return m;
  endfunction

  function automatic msg_t make_fill(int unsigned inst, bit side, bit append, bit ending);
    msg_t m = blank(4'd0, inst);
    m.is_msg = 1'b0;
    m.side = side;
    m.fill = 1'b1;
    m.fill_append = append;
    m.fill_end = ending;
    return m;
  endfunction

  function automatic int unsigned pick_price(bit side);
    int unsigned offset = $urandom_range(price_span);
    // A few prices cross the mid so crossed and locked books occur.
    if (side) return mid_price - 3 + offset;
    return mid_price + 3 - offset;
  endfunction

  function automatic msg_t make_add(int unsigned inst);
    msg_t m = blank(`OB_T_ADD, inst);
    m.side = $urandom_range(1);
    m.id = next_id++;
    m.price = pick_price(m.side);
    m.qty = $urandom_range(1000, 1);
    return m;
  endfunction

  function automatic longint unsigned pick_live(int unsigned inst);
    if (live_ids[inst].size() == 0) return next_id + 1000;  // unknown order
    return live_ids[inst][$urandom_range(live_ids[inst].size() - 1)];
  endfunction

  function automatic msg_t make_random(int unsigned inst);
    msg_t m;
    int unsigned dice = $urandom_range(99);
    longint unsigned id = pick_live(inst);
    bit have = orders.exists(key(inst, id));
    order_t o;
    if (have) o = orders[key(inst, id)];
    if (dice < 34 || !have) begin
      m = make_add(inst);
      if ($urandom_range(99) < 15) m.typ = `OB_T_SNAP_LEVEL;
      if ($urandom_range(99) < 3 && have) m.id = id;  // duplicate
    end else if (dice < 50) begin
      m = blank(`OB_T_MODIFY, inst);
      m.id = id;
      m.price = ($urandom_range(2) == 0) ? o.price : pick_price(o.side);
      m.qty = $urandom_range(1000, 1);
    end else if (dice < 65) begin
      m = blank(($urandom_range(1) == 0) ? `OB_T_EXECUTE : `OB_T_CANCEL, inst);
      m.id = id;
      m.qty = ($urandom_range(3) == 0) ? o.qty : $urandom_range(o.qty + 2, 1);
    end else if (dice < 80) begin
      m = blank(`OB_T_DELETE, inst);
      m.id = ($urandom_range(19) == 0) ? next_id + 5000 : id;
    end else if (dice < 83) begin
      m = blank(($urandom_range(1) == 0) ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN, inst);
    end else if (dice < 86) begin
      m = blank(`OB_T_SNAP_END, inst);
    end else if (dice < 89) begin
      m = blank(`OB_T_EPOCH, inst);
      epoch_now++;
    end else if (dice < 94) begin
      // rejected at the check stage, so it skips the rows
      m = make_add(inst);
      m.rej = $urandom_range(7, 1);
      if (m.rej == `OB_R_BAD_INST) m.inst = $urandom_range(65535, Insts);
    end else if (dice < 96) begin
      m = make_add(inst);
      m.force_rej = `OB_R_TABLE_FULL;
    end else begin
      m = blank(`OB_T_DELETE, inst);
      m.id = next_id + 7000;
    end
    if ($urandom_range(199) == 0) m.dec_fault = 1'b1;
    return m;
  endfunction

  function automatic msg_t make_walk();
    msg_t m = blank(4'd0, 0);
    m.is_msg = 1'b0;
    return m;
  endfunction

  function automatic void flip_stale(int unsigned inst);
    if ($urandom_range(30) == 0) inst_stale[inst] = !inst_stale[inst];
  endfunction

  // SCENARIOS
  // Row instruments for each row bank
  int unsigned even_a;
  int unsigned even_b;
  int unsigned odd_a;

  task automatic fill_book(int unsigned inst, int n);
    for (int i = 0; i < n; i++) begin
      send(make_add(inst));
      idle(1);
    end
  endtask

  task automatic burst(int unsigned inst, int spacing, int n, bit with_rejects);
    msg_t m;
    for (int i = 0; i < n; i++) begin
      m = make_random(inst);
      if (with_rejects && (i % 3 == 1)) begin
        case ($urandom_range(3))
          0: begin
            m = blank(`OB_T_DELETE, inst);
            m.id = next_id + 9000;
          end
          1: begin
            m = make_add(inst);
            if (live_ids[inst].size() > 0) m.id = live_ids[inst][0];
            else m.force_rej = `OB_R_TABLE_FULL;
          end
          2: begin
            m = make_add(inst);
            m.rej = `OB_R_PRICE_BAND;
          end
          default: begin
            m = blank(`OB_T_EXECUTE, inst);
            m.id = pick_live(inst);
            m.qty = 32'hFFFF_FFFF;
          end
        endcase
      end
      flip_stale(inst);
      send(m);
      idle(spacing - 1);
    end
  endtask

  task automatic test_spacing();
    int unsigned list[2];
    list[0] = even_a;
    list[1] = odd_a;
    for (int spacing = 2; spacing <= 6; spacing++) begin
      for (int ph = 0; ph < 2; ph++) begin
        foreach (list[j]) begin
          align_phase(ph[0]);
          burst(list[j], spacing, 12, 1'b0);
        end
      end
    end
  endtask

  task automatic test_interleave();
    msg_t m;
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 40; i++) begin
        m = make_random((i % 2 == 0) ? even_a : even_b);
        send(m);
        idle(round);
      end
    end
    // alternate banks every cycle, so each instrument runs at spacing 2
    for (int i = 0; i < 40; i++) begin
      send(make_random((i % 2 == 0) ? even_a : odd_a));
    end
  endtask

  task automatic test_clear_then_add();
    msg_t m;
    for (int spacing = 2; spacing <= 4; spacing++) begin
      for (int ph = 0; ph < 2; ph++) begin
        fill_book(even_a, 6);
        align_phase(ph[0]);
        m = blank(($urandom_range(1) == 0) ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN, even_a);
        send(m);
        idle(spacing - 1);
        send(make_add(even_a));
        idle(spacing - 1);
        send(make_add(even_a));
        idle(spacing - 1);
        send(make_random(even_a));
      end
    end
    // add, then a clear two cycles later, then an add two cycles later
    for (int ph = 0; ph < 2; ph++) begin
      align_phase(ph[0]);
      send(make_add(odd_a));
      idle(1);
      send(blank(`OB_T_CLEAR, odd_a));
      idle(1);
      send(make_add(odd_a));
      idle(1);
      send(blank(`OB_T_SNAP_END, odd_a));
    end
  endtask

  task automatic test_rejects();
    for (int spacing = 2; spacing <= 3; spacing++) begin
      fill_book(odd_a, 5);
      burst(odd_a, spacing, 24, 1'b1);
      fill_book(even_a, 5);
      burst(even_a, spacing, 24, 1'b1);
    end
  endtask

  task automatic test_overflow();
    msg_t m;
    for (int ph = 0; ph < 2; ph++) begin
      align_phase(ph[0]);
      m = make_add(even_a);
      m.side = 1'b0;
      m.price = mid_price + 1000;  // best bid
      m.qty = 32'hC000_0000;
      send(m);
      idle(1);
      m.id = next_id++;
      send(m);  // level quantity pins and the side faults
      idle(1);
      m = make_add(even_a);
      send(m);
      idle(2);
      m = blank(`OB_T_SNAP_BEGIN, even_a);
      send(m);
      idle(1);
      send(make_add(even_a));
      idle(3);
    end
    m = blank(`OB_T_EPOCH, even_a);
    m.dec_fault = 1'b1;
    send(m);
  endtask

  // A key found twice: a rejected ADD and an accepted EXECUTE each fault the
  // side of their decision, and SNAP_BEGIN clears both.
  task automatic test_double_key();
    msg_t m;
    msg_t again;
    for (int ph = 0; ph < 2; ph++) begin
      align_phase(ph[0]);
      m = make_add(even_a);
      m.side = 1'b1;
      send(m);
      idle(1);
      again = m;
      again.dec_fault = 1'b1;
      send(again);  // DUP_ORDER
      idle(1);
      send(make_add(even_a));
      idle(1);
      again = blank(`OB_T_EXECUTE, even_a);
      again.id = m.id;
      again.qty = 1;
      again.dec_fault = 1'b1;
      send(again);
      idle(1);
      send(make_add(even_a));
      idle(2);
      send(blank(`OB_T_SNAP_BEGIN, even_a));
      idle(1);
      send(make_add(even_a));
      idle(3);
    end
  endtask

  // Fill both sides past the kept depth, then thin them out at full rate.
  task automatic test_deep_book(int unsigned inst);
    msg_t m;
    int unsigned offset[Levels+8];
    int unsigned pick;
    int unsigned swap;
    for (int side = 0; side < 2; side++) begin
      foreach (offset[i]) offset[i] = i;
      foreach (offset[i]) begin
        pick = $urandom_range(Levels + 7);
        swap = offset[i];
        offset[i] = offset[pick];
        offset[pick] = swap;
      end
      foreach (offset[i]) begin
        m = make_add(inst);
        m.side = side[0];
        m.price = side ? mid_price + 5 + offset[i] : mid_price - 5 - offset[i];
        send(m);
        idle(1);
      end
    end
    for (int i = 0; i < 6 * Levels; i++) begin
      if ($urandom_range(9) < 6) begin
        m = blank(`OB_T_DELETE, inst);
        m.id = pick_live(inst);
      end else begin
        m = make_add(inst);
        m.price = m.side ? mid_price + 5 + $urandom_range(Levels + 7) :
            mid_price - 5 - $urandom_range(Levels + 7);
      end
      send(m);
      idle($urandom_range(1));
    end
    send(blank(`OB_T_CLEAR, inst));
  endtask

  task automatic send_delete(int unsigned inst, longint unsigned id);
    msg_t m = blank(`OB_T_DELETE, inst);
    m.id = id;
    send(m);
    idle(1);
  endtask

  task automatic send_fill(int unsigned inst, bit side, bit append, bit ending);
    send(make_fill(inst, side, append, ending));
    idle(1);
  endtask

  // A side with orders beyond level 64, thinned so that fills append past the
  // published levels, into them and into an empty side, and then full again.
  task automatic test_fills(int unsigned inst);
    msg_t m;
    longint unsigned ids[Levels+8];
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < Levels + 8; i++) begin
        m = make_add(inst);
        m.side = side[0];
        m.price = side ? mid_price + 5 + i : mid_price - 5 - i;
        ids[i] = m.id;
        send(m);
        idle(1);
      end
      // the worst kept level goes, and an order at the boundary it leaves is kept
      send_delete(inst, ids[Levels-1]);
      m = make_add(inst);
      m.side = side[0];
      m.price = side ? mid_price + 5 + Levels - 1 : mid_price - 5 - (Levels - 1);
      ids[Levels-1] = m.id;
      send(m);
      idle(1);
      for (int i = Levels - 1; i > Pub; i--) send_delete(inst, ids[i]);
      send_fill(inst, side[0], 1'b1, 1'b0);
      for (int i = Pub; i > 0; i--) send_delete(inst, ids[i]);
      send_fill(inst, side[0], 1'b1, 1'b0);
      send_delete(inst, ids[0]);
      send_delete(inst, ids[Levels]);
      send_delete(inst, ids[Levels+1]);
      send_fill(inst, side[0], 1'b1, 1'b1);
      send_fill(inst, side[0], 1'b1, 1'b0);
      for (int i = 0; i < Levels; i++) begin
        m = make_add(inst);
        m.side = side[0];
        m.price = side ? mid_price + 4 - i : mid_price - 4 + i;
        send(m);
        idle(1);
      end
      send_fill(inst, side[0], 1'b1, 1'b0);
      send_fill(inst, side[0], 1'b0, 1'b1);
    end
    send(blank(`OB_T_CLEAR, inst));
    idle(1);
  endtask

  // Exchange the books of two instruments in the model, as the unbinds of
  // test_copy do in the rows.
  function automatic void swap_books(int unsigned a, int unsigned b);
    order_t moved_a[longint unsigned];
    order_t moved_b[longint unsigned];
    longint unsigned ids[$];
    logic [`OB_BREC_W-1:0] pub;
    for (int side = 0; side < 2; side++) begin
      int sa = 2 * a + side;
      int sb = 2 * b + side;
      for (int i = 0; i < Levels; i++) begin
        {lvl_price[sa][i], lvl_price[sb][i]} = {lvl_price[sb][i], lvl_price[sa][i]};
        {lvl_qty[sa][i], lvl_qty[sb][i]} = {lvl_qty[sb][i], lvl_qty[sa][i]};
        {lvl_count[sa][i], lvl_count[sb][i]} = {lvl_count[sb][i], lvl_count[sa][i]};
      end
      for (int i = 0; i < Pub; i++) begin
        {cons_price[sa][i], cons_price[sb][i]} = {cons_price[sb][i], cons_price[sa][i]};
        {cons_qty[sa][i], cons_qty[sb][i]} = {cons_qty[sb][i], cons_qty[sa][i]};
        {cons_count[sa][i], cons_count[sb][i]} = {cons_count[sb][i], cons_count[sa][i]};
      end
      {kept[sa], kept[sb]} = {kept[sb], kept[sa]};
      {bound[sa], bound[sb]} = {bound[sb], bound[sa]};
      {rescan[sa], rescan[sb]} = {rescan[sb], rescan[sa]};
      {cons_n[sa], cons_n[sb]} = {cons_n[sb], cons_n[sa]};
      {beyond_count[sa], beyond_count[sb]} = {beyond_count[sb], beyond_count[sa]};
      {beyond_qty[sa], beyond_qty[sb]} = {beyond_qty[sb], beyond_qty[sa]};
      {side_fault[sa], side_fault[sb]} = {side_fault[sb], side_fault[sa]};
    end
    pub = last_pub[a];
    last_pub[a] = last_pub[b];
    last_pub[b] = pub;
    foreach (live_ids[a][i]) begin
      moved_a[live_ids[a][i]] = orders[key(a, live_ids[a][i])];
      orders.delete(key(a, live_ids[a][i]));
    end
    foreach (live_ids[b][i]) begin
      moved_b[live_ids[b][i]] = orders[key(b, live_ids[b][i])];
      orders.delete(key(b, live_ids[b][i]));
    end
    foreach (moved_a[id]) orders[key(b, id)] = moved_a[id];
    foreach (moved_b[id]) orders[key(a, id)] = moved_b[id];
    ids = live_ids[a];
    live_ids[a] = live_ids[b];
    live_ids[b] = ids;
  endfunction

  function automatic msg_t make_copy(int unsigned inst, int unsigned kind, int unsigned engine);
    msg_t m = blank(4'd0, inst);
    m.is_msg = 1'b0;
    m.copy = kind;
    m.engine = engine;
    return m;
  endfunction

  function automatic msg_t make_hot(int unsigned inst);
    msg_t m = make_random(inst);
    m.hot = 1 + $urandom_range(`OB_ENGINES - 1);
    return m;
  endfunction

  // Bind two instruments, serve them on engines for a while, and unbind each
  // with the image of the other, then run both on the cold path again.
  task automatic test_copy();
    int unsigned a = even_a;
    int unsigned b = odd_a;
    int unsigned other = even_b;
    for (int round = 0; round < 3; round++) begin
      fill_book(a, 10 + 8 * round);
      fill_book(b, 12);
      burst(a, 2, 12, 1'b0);
      burst(b, 3, 12, 1'b0);
      idle(CopyWindow - 1);
      send(make_copy(a, 1, 0));
      // messages of a on its engine, cold traffic on an instrument of its row bank
      for (int i = 0; i < 6; i++) begin
        if (other != a) send(make_random(other));
        send(make_hot(a));
      end
      idle(CopyWindow - 1);
      send(make_copy(b, 1, 1));
      idle(CopyWindow - 1);
      if (round == 0) begin
        // the same image comes back
        unload_next = loaded[a];
        send(make_copy(a, 2, 0));
        idle(CopyWindow - 1);
        unload_next = loaded[b];
        send(make_copy(b, 2, 1));
      end else begin
        unload_next = loaded[b];
        send(make_copy(a, 2, 0));
        idle(CopyWindow - 1);
        unload_next = loaded[a];
        send(make_copy(b, 2, 1));
        swap_books(a, b);
      end
      idle(CopyWindow - 1);
      burst(a, 2, 16, 1'b0);
      burst(b, 2, 16, 1'b1);
      for (int i = 0; i < 20; i++) send(make_random((i % 2 == 0) ? a : b));
      drain();
    end
  endtask

  task automatic test_random(int n, int max_idle, int walk_percent);
    msg_t m;
    int unsigned inst;
    for (int i = 0; i < n; i++) begin
      if ($urandom_range(99) < walk_percent) begin
        send(make_walk());
      end else if ($urandom_range(99) < 3) begin
        send(make_hot($urandom_range(Insts - 1)));
      end else if ($urandom_range(99) < 6) begin
        send(make_fill($urandom_range(Insts - 1), $urandom_range(1), $urandom_range(9) != 0,
                       $urandom_range(2) == 0));
      end else begin
        inst = (Insts <= 4) ? $urandom_range(Insts - 1) :
            (($urandom_range(3) == 0) ? $urandom_range(Insts - 1) : $urandom_range(5));
        flip_stale(inst);
        // keep books from growing without bound
        if (live_ids[inst].size() > 3 * `OB_LEVELS && $urandom_range(9) == 0)
          m = blank(`OB_T_CLEAR, inst);
        else m = make_random(inst);
        send(m);
      end
      idle($urandom_range(max_idle));
    end
  endtask

  task automatic test_reset_under_traffic();
    test_random(200, 1, 5);
    // book reset drops everything in flight
    do_reset();
    test_random(400, 2, 5);
  endtask

  task automatic drain();
    idle(IssueToResult + 4);
    if (expect_q.size() != 0) fail($sformatf("%0d records never arrived", expect_q.size()));
  endtask

  int unsigned seed = 1;
  int unsigned random_ops = 20000;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", random_ops));
    void'($urandom(seed));
    even_a = 0;
    odd_a = 1;
    even_b = (Insts > 2) ? 2 : 0;
    for (int i = 0; i < 7; i++) forward_cases[i] = 0;
    for (int i = 0; i < 16; i++) seq_now[i] = 0;
    $display("tb_cold: %0d instruments, %0d levels, %0d published, seed %0d", Insts, Levels, Pub,
             seed);

    do_reset();
    test_spacing();
    drain();
    test_interleave();
    drain();
    test_clear_then_add();
    drain();
    test_rejects();
    drain();
    test_overflow();
    drain();
    test_double_key();
    drain();
    test_deep_book(even_a);
    test_deep_book(odd_a);
    drain();
    test_fills(even_a);
    test_fills(odd_a);
    drain();
    test_copy();
    drain();
    do_reset();
    test_random(random_ops, 2, 8);
    drain();
    test_random(random_ops / 2, 0, 0);
    drain();
    test_reset_under_traffic();
    drain();

    $display("tb_cold: %0d records checked, %0d m_bbo, %0d faults (%0d keys found twice), %0d level changes",
             checks, bbo_records, fault_records, double_faults, level_changes);
    $display("tb_cold: same-instrument spacing 2..6: %0d %0d %0d %0d %0d", forward_cases[2],
             forward_cases[3], forward_cases[4], forward_cases[5], forward_cases[6]);
    $display("tb_cold: %0d push-outs, %0d beyond adds, %0d refills", push_outs, beyond_ops,
             refills);
    $display("tb_cold: m_bbo crossed %0d, locked %0d, depth-incomplete %0d", crossed_records,
             locked_records, dinc_records);
    $display("tb_cold: %0d bind loads checked, %0d engine messages passed", copies_checked,
             hot_ignored);
    $display("tb_cold: fills %0d appended (%0d with m_bbo), %0d without a record",
             fills_done, fill_bbo, fills_none);
    $display("tb_cold: %0d reports, %0d refill requests, %0d new levels inside the boundary",
             reports, requests, inside_bound);
    if (checks == 0 || copies_checked == 0 || hot_ignored == 0 || bbo_records == 0 || fault_records == 0 || double_faults == 0 || level_changes == 0 ||
        push_outs == 0 || beyond_ops == 0 || refills == 0 || crossed_records == 0 ||
        locked_records == 0 || dinc_records == 0 || fills_done == 0 || fill_bbo == 0 ||
        fills_none == 0 || requests == 0 || inside_bound == 0 || reports == 0) begin
      $display("FAIL tb_cold: a check class never ran");
      $fatal(1);
    end
    for (int g = 2; g <= 6; g++) begin
      if (forward_cases[g] == 0) begin
        $display("FAIL tb_cold: no operations at spacing %0d", g);
        $fatal(1);
      end
    end
    if (errors != 0) begin
      $display("FAIL tb_cold: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_cold");
    $finish;
  end

  bind ob_cold ob_cold_chk u_cold_chk (.*);

endmodule
