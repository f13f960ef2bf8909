`include "ob_defs.vh"

// Unit testbench of ob_rescan in the formal configuration. The bench stands
// in for the issue stage, the order table and both book paths. Its own
// reference keeps the order table and the books by the rules of the
// interface specification, and every fill the unit makes is checked against
// the live orders of the table at the fill's book stage.
module tb_rescan;

  localparam int Insts = `OB_INST;
  localparam int Levels = `OB_LEVELS;
  localparam int Pub = `OB_PUB;
  localparam int Ways = `OB_WAYS;
  localparam int CamEntries = `OB_CAM;
  localparam int BankRows = `OB_BANK_ROWS;
  localparam int SlotW = `OB_SLOT_W;
  localparam int InstW = `OB_INST_W;
  localparam int LevelW = `OB_LEVEL_W;
  localparam int BoundLimit = 20000;  // cycles from request to the end of its refill

  typedef logic [`OB_OP_W-1:0] op_t;
  typedef logic [`OB_DEC_W-1:0] info_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic book_rst = 1'b1;
  always #5 clk = ~clk;

  logic rpt_valid, rpt_side, rpt_acted, rpt_request, rpt_beyond, rpt_fill, rpt_fill_done;
  logic [InstW-1:0] rpt_inst;
  logic [LevelW:0] rpt_kept;
  logic [31:0] rpt_bound;
  logic hrpt_valid, hrpt_side, hrpt_acted, hrpt_request, hrpt_beyond, hrpt_fill, hrpt_fill_done;
  logic [InstW-1:0] hrpt_inst;
  logic [LevelW:0] hrpt_kept;
  logic [31:0] hrpt_bound;
  logic dec_valid;
  op_t dec_op;
  info_t dec_info;
  logic [`OB_CAM_W-1:0] dec_cam_index;
  logic [Ways*SlotW-1:0] dec_image;
  logic bk_valid;
  op_t bk_op;
  logic [15:0] migr_inst;
  logic [7:0] cam_rd_row;
  logic [Ways*SlotW-1:0] cam_rd_image;
  logic [1:0] walk_req_ready;
  logic [1:0] scan_walk;
  logic walk_hold;
  logic [`OB_ENGINES-1:0] bind_valid;
  logic [`OB_ENGINES*InstW-1:0] bind_inst;
  logic migr_busy;
  logic [15:0] epoch_cur;
  logic fill_req_valid;
  op_t fill_req_op;
  logic fill_req_ready;
  logic fill_append, fill_end;
  logic [31:0] fill_price, fill_qty;
  logic [15:0] fill_cnt;
  logic fill_over;
  logic rescan_busy;
  logic [InstW+1:0] rescan_waiting;
  logic [31:0] rescan_count, rescan_abort;

  ob_rescan u_dut (.*);

  bind ob_rescan ob_rescan_chk u_rescan_chk (.*);
  bind ob_rescan_array ob_refill_chk u_refill_chk (.*);
  bind ob_rescan_collect ob_collect_chk u_collect_chk (.*);

  // RANDOM SOURCE
  logic [63:0] rng = 64'h2545_F491_4F6C_DD1D;
  function automatic int unsigned rnd(int unsigned n);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (n == 0) ? 0 : int'(rng[62:31] % n);
  endfunction

  int errors = 0;
  longint cyc = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  // ORDER TABLE
  typedef struct {
    bit valid;
    logic [2:0] inc;
    int inst;
    bit side;
    logic [31:0] price;
    logic [31:0] qty;
    longint id;
  } slot_t;

  typedef struct {
    bit in_cam;
    int bank;
    int row;
    int way;  // way, or CAM entry
  } loc_t;

  slot_t bucket[2][BankRows][Ways];
  slot_t cam[CamEntries];
  logic [2:0] inc_check[Insts];  // incarnation at the check stage
  logic [2:0] inc_table[Insts];  // incarnation made live at T3

  function automatic slot_t slot_at(loc_t l);
    return l.in_cam ? cam[l.way] : bucket[l.bank][l.row][l.way];
  endfunction

  task automatic slot_put(loc_t l, slot_t s);
    if (l.in_cam) cam[l.way] = s;
    else bucket[l.bank][l.row][l.way] = s;
  endtask

  function automatic bit slot_live(slot_t s);
    return s.valid && (s.inc == inc_table[s.inst]);
  endfunction

  function automatic bit find_live(int inst, longint id, output loc_t l);
    for (int e = 0; e < CamEntries; e++)
    if (slot_live(cam[e]) && cam[e].inst == inst && cam[e].id == id) begin
      l = '{1, 0, 0, e};
      return 1;
    end
    for (int b = 0; b < 2; b++)
    for (int r = 0; r < BankRows; r++)
    for (int w = 0; w < Ways; w++)
    if (slot_live(bucket[b][r][w]) && bucket[b][r][w].inst == inst && bucket[b][r][w].id == id)
    begin
      l = '{0, b, r, w};
      return 1;
    end
    return 0;
  endfunction

  function automatic logic [SlotW-1:0] slot_bits(slot_t s);
    logic [SlotW-1:0] v = '0;
    v[`OB_SLOT_VALID] = s.valid;
    v[`OB_SLOT_INC] = s.inc;
    v[`OB_SLOT_ID] = s.id[63:0];
    v[`OB_SLOT_INST] = 11'(s.inst);
    v[`OB_SLOT_SIDE] = s.side;
    v[`OB_SLOT_PRICE] = s.price;
    v[`OB_SLOT_QTY] = s.qty;
    return v;
  endfunction

  // BOOKS
  typedef struct {
    logic [31:0] price[Levels];
    longint qty[Levels];
    int cnt[Levels];
    int kept;
    int bcnt;
    longint bqty;
    logic [31:0] bound;
    bit flag;
    bit fault;  // a fill appended a level pinned at a field limit
    longint asked;  // cycle of the request, -1 when none
  } book_t;

  book_t book[Insts][2];

  function automatic bit better(bit side, logic [31:0] a, logic [31:0] b);
    return side ? (a < b) : (a > b);
  endfunction

  function automatic int kept_index(int i, bit s, logic [31:0] p);
    for (int k = 0; k < book[i][s].kept; k++) if (book[i][s].price[k] == p) return k;
    return -1;
  endfunction

  task automatic level_insert(int i, bit s, logic [31:0] p, longint q, int c);
    int pos = 0;
    book_t b = book[i][s];
    while (pos < b.kept && better(s, b.price[pos], p)) pos++;
    if (b.kept == Levels) begin
      b.bcnt += b.cnt[Levels-1];
      b.bqty += b.qty[Levels-1];
      b.kept--;
    end
    for (int k = b.kept; k > pos; k--) begin
      b.price[k] = b.price[k-1];
      b.qty[k] = b.qty[k-1];
      b.cnt[k] = b.cnt[k-1];
    end
    b.price[pos] = p;
    b.qty[pos] = q;
    b.cnt[pos] = c;
    b.kept++;
    if (b.kept == Levels) b.bound = b.price[Levels-1];
    book[i][s] = b;
  endtask

  task automatic level_delete(int i, bit s, int k);
    for (int j = k; j + 1 < book[i][s].kept; j++) begin
      book[i][s].price[j] = book[i][s].price[j+1];
      book[i][s].qty[j] = book[i][s].qty[j+1];
      book[i][s].cnt[j] = book[i][s].cnt[j+1];
    end
    book[i][s].kept--;
  endtask

  task automatic book_sub(int i, bit s, logic [31:0] p, longint q, int c);
    int k = kept_index(i, s, p);
    if (k >= 0) begin
      book[i][s].qty[k] -= q;
      book[i][s].cnt[k] -= c;
      if (book[i][s].cnt[k] == 0) level_delete(i, s, k);
    end else begin
      if (book[i][s].bcnt < c || book[i][s].bqty < q) fail("reference beyond counter short");
      book[i][s].bcnt -= c;
      book[i][s].bqty -= q;
    end
  endtask

  task automatic book_add(int i, bit s, logic [31:0] p, longint q);
    int k = kept_index(i, s, p);
    bit to_kept;
    if (k >= 0) begin
      book[i][s].qty[k] += q;
      book[i][s].cnt[k] += 1;
      return;
    end
    if (book[i][s].bcnt > 0) to_kept = !better(s, book[i][s].bound, p);
    else
      to_kept = (book[i][s].kept < Levels) ||
          better(s, p, book[i][s].price[Levels-1]);
    if (to_kept) begin
      level_insert(i, s, p, q, 1);
    end else begin
      if (book[i][s].bcnt == 0) book[i][s].bound = book[i][s].price[book[i][s].kept-1];
      book[i][s].bcnt += 1;
      book[i][s].bqty += q;
    end
  endtask

  // The request test after an operation's own effect
  function automatic bit book_request(int i, bit s);
    if (book[i][s].kept < Pub && book[i][s].bcnt > 0 && !book[i][s].flag) begin
      book[i][s].flag  = 1;
      book[i][s].asked = cyc;
      return 1;
    end
    return 0;
  endfunction

  // Live orders of a side against its book
  task automatic check_book(int i, bit s);
    longint lq[logic [31:0]];
    int lc[logic [31:0]];
    int ocnt = 0;
    longint oqty = 0;
    logic [31:0] best = 0;
    if (book[i][s].fault) return;
    for (int e = 0; e < CamEntries; e++)
    if (slot_live(cam[e]) && cam[e].inst == i && cam[e].side == s) begin
      lq[cam[e].price] = (lq.exists(cam[e].price) ? lq[cam[e].price] : 0) + cam[e].qty;
      lc[cam[e].price] = (lc.exists(cam[e].price) ? lc[cam[e].price] : 0) + 1;
    end
    for (int b = 0; b < 2; b++)
    for (int r = 0; r < BankRows; r++)
    for (int w = 0; w < Ways; w++) begin
      slot_t x = bucket[b][r][w];
      if (slot_live(x) && x.inst == i && x.side == s) begin
        lq[x.price] = (lq.exists(x.price) ? lq[x.price] : 0) + x.qty;
        lc[x.price] = (lc.exists(x.price) ? lc[x.price] : 0) + 1;
      end
    end
    for (int k = 0; k < book[i][s].kept; k++) begin
      if (!lc.exists(book[i][s].price[k]) || lc[book[i][s].price[k]] != book[i][s].cnt[k] ||
          lq[book[i][s].price[k]] != book[i][s].qty[k])
        fail($sformatf("inst %0d side %0d level %0d (price %0d) differs from its orders", i, s,
                       k, book[i][s].price[k]));
      if (k > 0 && !better(s, book[i][s].price[k-1], book[i][s].price[k]))
        fail($sformatf("inst %0d side %0d levels out of order", i, s));
    end
    foreach (lc[p]) begin
      if (kept_index(i, s, p) < 0) begin
        ocnt += lc[p];
        oqty += lq[p];
        if (book[i][s].bcnt > 0 && !better(s, book[i][s].bound, p))
          fail($sformatf("inst %0d side %0d beyond order at %0d not worse than P %0d", i, s, p,
                         book[i][s].bound));
      end
    end
    if (ocnt != book[i][s].bcnt || oqty != book[i][s].bqty)
      fail($sformatf("inst %0d side %0d beyond counters %0d/%0d, orders %0d/%0d", i, s,
                     book[i][s].bcnt, book[i][s].bqty, ocnt, oqty));
  endtask

  // Best beyond level of a side from the table
  task automatic best_beyond(int i, bit s, output bit any, output logic [31:0] price,
                             output longint qty, output int cnt);
    any = 0;
    price = 0;
    qty = 0;
    cnt = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int e = 0; e < CamEntries + 2 * BankRows * Ways; e++) begin
        slot_t x;
        if (e < CamEntries) x = cam[e];
        else begin
          int n = e - CamEntries;
          x = bucket[n/(BankRows*Ways)][(n/Ways)%BankRows][n%Ways];
        end
        if (!slot_live(x) || x.inst != i || x.side != s || kept_index(i, s, x.price) >= 0) continue;
        if (pass == 0) begin
          if (!any || better(s, x.price, price)) price = x.price;
          any = 1;
        end else if (x.price == price) begin
          qty += x.qty;
          cnt += 1;
        end
      end
    end
  endtask

  // PIPELINE
  typedef struct {
    int kind;  // 0 message, 1 walk, 2 fill
    logic [3:0] mtype;
    int inst;
    bit side;
    longint id;
    logic [31:0] price;
    logic [31:0] qty;
    logic [2:0] inc;
    bit late;
    int bank;
    int row;
    longint f;
    op_t op;
    info_t info;
    int cam_index;
  } op_rec_t;

  op_rec_t flight[$];
  longint last_f[Insts];
  bit last_late;
  int cursor[2];
  int walk_turn;

  typedef struct {
    longint due;
    bit hot;
    int inst;
    bit side;
    bit acted;
    bit request;
    bit fill;
    bit appended;
  } report_t;

  report_t reports[$];

  // message source
  typedef struct {
    logic [3:0] mtype;
    int inst;
    bit side;
    longint id;
    logic [31:0] price;
    logic [31:0] qty;
  } msg_t;

  msg_t msgq[$];

  // statistics
  int rejects[16];
  int fills_made = 0;
  int fills_empty = 0;
  int fills_pinned = 0;
  int msgs_done = 0;
  int inert_done = 0;  // EPOCH and SNAP_END
  int visits_done = 0;
  int cam_orders = 0;
  int between_fills = 0;  // messages of the rescan side between two fills of one scan
  bit fill_seen_in_scan = 0;
  int migr_fill_err = 0;

  function automatic op_t make_op(op_rec_t r);
    op_t o = '0;
    if (r.kind == 0) begin
      o[`OB_OP_IS_MSG] = 1;
      o[`OB_OP_TYPE] = r.mtype;
      o[`OB_OP_SIDE] = r.side;
      o[`OB_OP_INC] = r.inc;
      o[31:16] = 16'(r.inst);
      o[`OB_OP_BUCKET] = 16'((r.row << 1) | r.bank);
      o[`OB_OP_ID] = r.id[63:0];
      o[`OB_OP_PRICE] = r.price;
      o[`OB_OP_QTY] = r.qty;
      o[`OB_OP_USE_OTAB] = (r.mtype != `OB_T_CLEAR && r.mtype != `OB_T_SNAP_BEGIN);
    end else if (r.kind == 1) begin
      o[`OB_OP_KIND] = `OB_K_WALK;
      o[`OB_OP_USE_OTAB] = 1;
      o[`OB_OP_BUCKET] = 16'((r.row << 1) | r.bank);
    end
    return o;
  endfunction

  // T3: decision and table write
  task automatic do_t3(int n);
    op_rec_t r = flight[n];
    info_t d = '0;
    loc_t l;
    slot_t x;
    r.cam_index = 0;
    if (r.kind == 1) begin
      logic [Ways*SlotW-1:0] img = '0;
      for (int w = 0; w < Ways; w++) begin
        x = bucket[r.bank][r.row][w];
        if (x.valid && x.inc != inc_table[x.inst]) x.valid = 0;
        bucket[r.bank][r.row][w] = x;
        img[w*SlotW+:SlotW] = slot_bits(x);
      end
      dec_image = img;
      visits_done++;
    end else if (r.kind == 0) begin
      d[`OB_DEC_SIDE] = r.side;
      case (r.mtype)
        `OB_T_ADD: begin
          if (find_live(r.inst, r.id, l)) d[`OB_DEC_REJ] = `OB_R_DUP_ORDER;
          else begin
            bit found = 0;
            for (int w = 0; w < Ways && !found; w++)
            if (!slot_live(bucket[r.bank][r.row][w])) begin
              l = '{0, r.bank, r.row, w};
              found = 1;
            end
            for (int e = 0; e < CamEntries && !found; e++)
            if (!slot_live(cam[e])) begin
              l = '{1, 0, 0, e};
              found = 1;
            end
            if (!found) d[`OB_DEC_REJ] = `OB_R_TABLE_FULL;
            else begin
              x = '{1, r.inc, r.inst, r.side, r.price, r.qty, r.id};
              slot_put(l, x);
              if (l.in_cam) cam_orders++;
              d[`OB_DEC_ADD_V] = 1;
              d[`OB_DEC_ADD_CNT] = 1;
              d[`OB_DEC_ADD_PRICE] = r.price;
              d[`OB_DEC_ADD_QTY] = r.qty;
              d[`OB_DEC_IN_CAM] = l.in_cam;
              r.cam_index = l.in_cam ? l.way : 0;
            end
          end
        end
        `OB_T_MODIFY, `OB_T_EXECUTE, `OB_T_DELETE: begin
          if (!find_live(r.inst, r.id, l)) d[`OB_DEC_REJ] = `OB_R_UNKNOWN;
          else begin
            x = slot_at(l);
            d[`OB_DEC_SIDE] = x.side;
            d[`OB_DEC_IN_CAM] = l.in_cam;
            r.cam_index = l.in_cam ? l.way : 0;
            r.side = x.side;
            d[`OB_DEC_SUB_V] = 1;
            d[`OB_DEC_SUB_PRICE] = x.price;
            if (r.mtype == `OB_T_MODIFY) begin
              d[`OB_DEC_SUB_CNT] = 1;
              d[`OB_DEC_SUB_QTY] = x.qty;
              d[`OB_DEC_ADD_V] = 1;
              d[`OB_DEC_ADD_CNT] = 1;
              d[`OB_DEC_ADD_PRICE] = r.price;
              d[`OB_DEC_ADD_QTY] = r.qty;
              x.price = r.price;
              x.qty = r.qty;
            end else if (r.mtype == `OB_T_EXECUTE && r.qty < x.qty) begin
              d[`OB_DEC_SUB_QTY] = r.qty;
              x.qty -= r.qty;
            end else begin
              d[`OB_DEC_SUB_CNT] = 1;
              d[`OB_DEC_SUB_QTY] = x.qty;
              x.valid = 0;
            end
            slot_put(l, x);
          end
        end
        `OB_T_EPOCH, `OB_T_SNAP_END: begin
        end
        default: begin
          // CLEAR and SNAP_BEGIN make the old incarnation dead here. The
          // bench frees its slots at once, standing in for the purge table
          // and the walk, so no incarnation comes back after a wrap.
          inc_table[r.inst] = r.inc;
          for (int e = 0; e < CamEntries; e++) if (cam[e].inst == r.inst) cam[e].valid = 0;
          foreach (bucket[b, w, v]) if (bucket[b][w][v].inst == r.inst) bucket[b][w][v].valid = 0;
        end
      endcase
    end
    r.info = d;
    flight[n] = r;
    dec_valid = 1;
    dec_op = r.op;
    dec_info = d;
    dec_cam_index = `OB_CAM_W'(r.cam_index);
  endtask

  // B0: book stage
  bit trace = 0;

  task automatic do_b0(op_rec_t r);
    bit req = 0;
    int i = r.inst;
    bit s;
    bk_valid = 1;
    bk_op = r.op;
    if (trace && r.kind != 1)
      $display("%0d B0 kind %0d type %0d inst %0d id %0d rej %0d side %0d sub %0d %0d x %0d add %0d %0d x %0d kept %0d beyond %0d/%0d P %0d",
               cyc, r.kind, r.mtype, i, r.id, r.info[`OB_DEC_REJ], r.info[`OB_DEC_SIDE],
               r.info[`OB_DEC_SUB_V], r.info[`OB_DEC_SUB_PRICE], r.info[`OB_DEC_SUB_QTY],
               r.info[`OB_DEC_ADD_V], r.info[`OB_DEC_ADD_PRICE], r.info[`OB_DEC_ADD_QTY],
               book[i][r.info[`OB_DEC_SIDE]].kept, book[i][r.info[`OB_DEC_SIDE]].bcnt,
               book[i][r.info[`OB_DEC_SIDE]].bqty, book[i][r.info[`OB_DEC_SIDE]].bound);
    if (r.kind == 1) return;
    if (r.kind == 2) begin
      bit any;
      bit appended = 0;
      bit over;
      logic [31:0] bp;
      longint bq;
      int bc;
      s = r.op[`OB_OP_SIDE];
      #1;
      if (migr_busy && migr_inst == 16'(i)) migr_fill_err++;
      if (fill_append && book[i][s].kept < Levels) begin
        best_beyond(i, s, any, bp, bq, bc);
        // A total past a level field is appended at the limit and faults the side
        over = (bq > longint'(32'hFFFF_FFFF)) || (bc > 65535);
        if (bq > longint'(32'hFFFF_FFFF)) bq = longint'(32'hFFFF_FFFF);
        if (bc > 65535) bc = 65535;
        if (!any) fail($sformatf("fill of inst %0d side %0d with no beyond order", i, s));
        else if (fill_price != bp || fill_qty != 32'(bq) || fill_cnt != 16'(bc) ||
                 fill_over != over)
          fail($sformatf("fill of inst %0d side %0d gave %0d x %0d (%0d) over %0b, best beyond is %0d x %0d (%0d) over %0b",
                         i, s, fill_price, fill_qty, fill_cnt, fill_over, bp, bq, bc, over));
        if (over) begin
          book[i][s].fault = 1;
          fills_pinned++;
        end
        if (book[i][s].bcnt < fill_cnt || book[i][s].bqty < fill_qty)
          fail("fill takes more than the beyond counters hold");
        book[i][s].price[book[i][s].kept] = fill_price;
        book[i][s].qty[book[i][s].kept] = fill_qty;
        book[i][s].cnt[book[i][s].kept] = fill_cnt;
        book[i][s].kept++;
        book[i][s].bcnt -= fill_cnt;
        book[i][s].bqty -= fill_qty;
        book[i][s].bound = fill_price;
        fills_made++;
        fill_seen_in_scan = 1;
        appended = 1;
      end else begin
        fills_empty++;
      end
      if (fill_end) begin
        book[i][s].flag = 0;
        if (book[i][s].asked >= 0 && cyc - book[i][s].asked > BoundLimit)
          fail($sformatf("refill of inst %0d side %0d took %0d cycles", i, s,
                         cyc - book[i][s].asked));
        book[i][s].asked = -1;
        fill_seen_in_scan = 0;
      end
      req = book_request(i, s);
      check_book(i, s);
      reports.push_back('{cyc + (i == 1 ? 2 : 3), i == 1, i, s, 1, req, 1, appended});
      return;
    end
    // A message that does not act on a side reports its header alone
    if (r.info[`OB_DEC_REJ] != `OB_R_NONE) begin
      rejects[r.info[`OB_DEC_REJ]]++;
      reports.push_back('{cyc + (i == 1 ? 2 : 3), i == 1, i, r.info[`OB_DEC_SIDE], 0, 0, 0, 0});
      return;
    end
    msgs_done++;
    if (r.mtype == `OB_T_EPOCH || r.mtype == `OB_T_SNAP_END) begin
      inert_done++;
      reports.push_back('{cyc + (i == 1 ? 2 : 3), i == 1, i, r.info[`OB_DEC_SIDE], 0, 0, 0, 0});
      return;
    end
    if (r.mtype == `OB_T_CLEAR || r.mtype == `OB_T_SNAP_BEGIN) begin
      for (int k = 0; k < 2; k++) begin
        book[i][k].kept = 0;
        book[i][k].bcnt = 0;
        book[i][k].bqty = 0;
        book[i][k].flag = 0;
        book[i][k].fault = 0;
        book[i][k].asked = -1;
      end
      reports.push_back('{cyc + (i == 1 ? 2 : 3), i == 1, i, 0, 0, 0, 0, 0});
      return;
    end
    s = r.info[`OB_DEC_SIDE];
    if (fill_seen_in_scan && u_dut.rescan_busy && u_dut.inst_reg == InstW'(i) &&
        u_dut.side_reg == s)
      between_fills++;
    if (r.info[`OB_DEC_SUB_V] && r.info[`OB_DEC_ADD_V] &&
        r.info[`OB_DEC_SUB_PRICE] == r.info[`OB_DEC_ADD_PRICE]) begin
      int k = kept_index(i, s, r.info[`OB_DEC_SUB_PRICE]);
      if (k >= 0) book[i][s].qty[k] += r.info[`OB_DEC_ADD_QTY] - r.info[`OB_DEC_SUB_QTY];
      else book[i][s].bqty += r.info[`OB_DEC_ADD_QTY] - r.info[`OB_DEC_SUB_QTY];
    end else begin
      if (r.info[`OB_DEC_SUB_V])
        book_sub(i, s, r.info[`OB_DEC_SUB_PRICE], r.info[`OB_DEC_SUB_QTY],
                 int'(r.info[`OB_DEC_SUB_CNT]));
      if (r.info[`OB_DEC_ADD_V]) book_add(i, s, r.info[`OB_DEC_ADD_PRICE], r.info[`OB_DEC_ADD_QTY]);
    end
    req = book_request(i, s);
    check_book(i, s);
    reports.push_back('{cyc + (i == 1 ? 2 : 3), i == 1, i, s, 1, req, 0, 0});
  endtask

  task automatic drive_report(report_t p);
    int i = p.inst;
    bit s = p.side;
    if (p.hot) begin
      hrpt_valid = 1;
      hrpt_inst = InstW'(i);
      hrpt_side = s;
      hrpt_acted = p.acted;
      hrpt_request = p.request;
      hrpt_kept = p.acted ? (LevelW + 1)'(book[i][s].kept) : '0;
      hrpt_beyond = p.acted && book[i][s].bcnt > 0;
      hrpt_bound = p.acted ? book[i][s].bound : '0;
      hrpt_fill = p.fill;
      hrpt_fill_done = p.appended;
    end else begin
      rpt_valid = 1;
      rpt_inst = InstW'(i);
      rpt_side = s;
      rpt_acted = p.acted;
      rpt_request = p.request;
      rpt_kept = p.acted ? (LevelW + 1)'(book[i][s].kept) : '0;
      rpt_beyond = p.acted && book[i][s].bcnt > 0;
      rpt_bound = p.acted ? book[i][s].bound : '0;
      rpt_fill = p.fill;
      rpt_fill_done = p.appended;
    end
  endtask

  // CAM read port: the entries before this cycle's write
  task automatic drive_cam_image();
    logic [Ways*SlotW-1:0] img = '0;
    for (int w = 0; w < Ways; w++) begin
      int e = int'(cam_rd_row) * Ways + w;
      if (e < CamEntries) img[w*SlotW+:SlotW] = slot_bits(cam[e]);
    end
    cam_rd_image = img;
  endtask

  // ISSUE
  bit msg_priority = 1;
  int msg_rate = 50;

  task automatic issue();
    op_rec_t r;
    longint f = cyc + 1;
    bit take = 0;
    walk_req_ready = 2'b00;
    fill_req_ready = 0;
    r = '{default: 0};
    r.f = f;
    // the message at the head, then a fill, then a walk visit
    if (msgq.size() > 0 && f >= last_f[msgq[0].inst] + 2 &&
        (msg_priority || rnd(100) < msg_rate)) begin
      msg_t m = msgq.pop_front();
      r.kind = 0;
      r.mtype = m.mtype;
      r.inst = m.inst;
      r.side = m.side;
      r.id = m.id;
      r.price = m.price;
      r.qty = m.qty;
      if (m.mtype == `OB_T_CLEAR || m.mtype == `OB_T_SNAP_BEGIN) inc_check[m.inst]++;
      r.inc = inc_check[m.inst];
      r.bank = int'(m.id % 2);
      r.row = int'((m.id / 2) % BankRows);
      r.late = last_late ? 1 : bit'(rnd(2));
      take = 1;
    end else if (fill_req_valid && f >= last_f[fill_req_op[16+:InstW]] + 2) begin
      fill_req_ready = 1;
      r.kind = 2;
      r.inst = int'(fill_req_op[16+:InstW]);
      r.side = fill_req_op[`OB_OP_SIDE];
      r.late = last_late;
      take = 1;
    end else if (scan_walk != 2'b00 && !walk_hold && rnd(4) != 0) begin
      int b = scan_walk[walk_turn] ? walk_turn : 1 - walk_turn;
      walk_turn = 1 - walk_turn;
      walk_req_ready[b] = 1;
      r.kind = 1;
      r.bank = b;
      r.row = cursor[b];
      cursor[b] = (cursor[b] + 1) % BankRows;
      r.late = last_late ? 1 : bit'(rnd(2));
      take = 1;
    end
    if (!take) begin
      last_late = 0;
      return;
    end
    r.op = (r.kind == 2) ? fill_req_op : make_op(r);
    if (r.kind != 1) last_f[r.inst] = f;
    last_late = r.late;
    flight.push_back(r);
  endtask

  // CYCLE
  // One process does the work of every cycle at the falling edge, so the
  // tests below only wait for clock edges.
  always @(negedge clk) cycle_work();

  task automatic step();
    @(posedge clk);
  endtask

  task automatic cycle_work();
    cyc++;
    dec_valid = 0;
    bk_valid = 0;
    rpt_valid = 0;
    rpt_acted = 0;
    rpt_request = 0;
    rpt_fill = 0;
    rpt_fill_done = 0;
    hrpt_valid = 0;
    hrpt_acted = 0;
    hrpt_request = 0;
    hrpt_fill = 0;
    hrpt_fill_done = 0;
    drive_cam_image();
    // reports first: they carry the book as it stood at their own stage
    for (int n = 0; n < reports.size(); n++)
    if (reports[n].due == cyc) begin
      drive_report(reports[n]);
    end
    while (reports.size() > 0 && reports[0].due <= cyc) void'(reports.pop_front());
    for (int n = 0; n < flight.size(); n++) begin
      if (flight[n].f + 3 + flight[n].late == cyc && flight[n].kind != 2) do_t3(n);
      else if (flight[n].f + 3 + flight[n].late == cyc) begin
        dec_valid = 1;
        dec_op = flight[n].op;
        dec_info = '0;
      end
    end
    for (int n = 0; n < flight.size(); n++) if (flight[n].f + 4 == cyc) do_b0(flight[n]);
    while (flight.size() > 0 && flight[0].f + 4 <= cyc) void'(flight.pop_front());
    #2;
    issue();
    scan_expect();
  endtask

  // SCAN SUMS
  // Beyond levels of the scanned side above the cutoff, best first, from the
  // bench's table, for ob_scan_sum_chk. A message of the instrument at T3 in
  // this cycle has already written the table but not yet reached the array,
  // so the check skips that cycle.
  logic expect_valid[Levels];
  logic [31:0] expect_key[Levels];
  longint expect_qty[Levels];
  logic expect_over;
  logic scan_quiet;

  task automatic scan_expect();
    longint sum[logic [31:0]];
    logic [31:0] key;
    int i = int'(u_dut.inst_reg);
    bit s = u_dut.side_reg;
    logic [31:0] bound = u_dut.bound_key_reg;
    bit cut = u_dut.u_collect.u_array.cut_valid_reg;
    logic [31:0] cut_key = u_dut.u_collect.u_array.cut_key_reg;
    int n = 0;
    for (int e = 0; e < CamEntries + 2 * BankRows * Ways; e++) begin
      slot_t x;
      if (e < CamEntries) x = cam[e];
      else begin
        int m = e - CamEntries;
        x = bucket[m/(BankRows*Ways)][(m/Ways)%BankRows][m%Ways];
      end
      if (!slot_live(x) || x.inst != i || x.side != s) continue;
      key = s ? ~x.price : x.price;
      if (key >= bound || (cut && key <= cut_key)) continue;
      sum[key] = (sum.exists(key) ? sum[key] : 0) + longint'(x.qty);
    end
    for (int k = 0; k < Levels; k++) begin
      expect_valid[k] = 0;
      expect_key[k] = '0;
      expect_qty[k] = 0;
    end
    expect_over = 0;
    if (sum.last(key) == 1) begin
      do begin
        if (n < Levels) begin
          expect_valid[n] = 1;
          expect_key[n] = key;
          expect_qty[n] = sum[key];
        end else expect_over = 1;
        n++;
      end while (sum.prev(key) == 1);
    end
    scan_quiet = !(dec_valid && dec_op[`OB_OP_IS_MSG] && dec_op[16+:InstW] == InstW'(i));
  endtask

  ob_scan_sum_chk u_scan_sum_chk (
      .clk         (clk),
      .book_rst    (book_rst),
      .state_reg   (u_dut.state_reg),
      .collect_idle(u_dut.collect_idle),
      .fill_pop    (u_dut.fill_pop),
      .quiet       (scan_quiet),
      .valid_reg   (u_dut.u_collect.u_array.valid_reg),
      .key_reg     (u_dut.u_collect.u_array.key_reg),
      .qty_reg     (u_dut.u_collect.u_array.qty_reg),
      .expect_valid(expect_valid),
      .expect_key  (expect_key),
      .expect_qty  (expect_qty),
      .expect_over (expect_over)
  );

  // Updates of a full array whose sub acts on the worst entry that the same
  // update drops
  int worst_drops = 0;
  always @(posedge clk)
    if (!book_rst && !u_dut.u_collect.u_array.pop && u_dut.u_collect.u_array.drop &&
        !u_dut.u_collect.u_array.add_worst && u_dut.u_collect.u_array.sub_match[Levels-1] &&
        !u_dut.u_collect.u_array.sub_short)
      worst_drops++;

  task automatic array_is(string when, logic [31:0] cut, logic [31:0] keys[Levels],
                          longint qtys[Levels], int cnts[Levels]);
    if (u_dut.u_collect.u_array.valid_reg != '1 || !u_dut.u_collect.u_array.cut_valid_reg ||
        u_dut.u_collect.u_array.cut_key_reg != cut)
      fail($sformatf("%s: array valid %b, cutoff %0b at %0d, expected full with cutoff %0d", when,
                     u_dut.u_collect.u_array.valid_reg, u_dut.u_collect.u_array.cut_valid_reg,
                     u_dut.u_collect.u_array.cut_key_reg, cut));
    for (int k = 0; k < Levels; k++)
    if (u_dut.u_collect.u_array.key_reg[k] != keys[k] ||
        longint'(u_dut.u_collect.u_array.qty_reg[k]) != qtys[k] ||
        int'(u_dut.u_collect.u_array.cnt_reg[k]) != cnts[k])
      fail($sformatf("%s: entry %0d holds %0d x %0d (%0d), expected %0d x %0d (%0d)", when, k,
                     u_dut.u_collect.u_array.key_reg[k], u_dut.u_collect.u_array.qty_reg[k],
                     u_dut.u_collect.u_array.cnt_reg[k], keys[k], qtys[k], cnts[k]));
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  // Idle means nothing queued, in flight or reported for ten cycles in a row.
  task automatic drain(int limit);
    int n = 0;
    int quiet = 0;
    while (quiet < 10 && n < limit) begin
      step();
      n++;
      if (msgq.size() > 0 || rescan_busy || rescan_waiting != 0 || flight.size() > 0 ||
          reports.size() > 0)
        quiet = 0;
      else quiet++;
    end
    if (n >= limit) fail("unit did not go idle");
  endtask

  // STIMULUS HELPERS
  function automatic int count_live();
    int n = 0;
    foreach (cam[e]) if (slot_live(cam[e])) n++;
    foreach (bucket[b, r, w]) if (slot_live(bucket[b][r][w])) n++;
    return n;
  endfunction

  // A live order of the table, or an unknown ID when there is none
  task automatic pick_live(output int inst, output longint id);
    slot_t all[$];
    foreach (cam[e]) if (slot_live(cam[e])) all.push_back(cam[e]);
    foreach (bucket[b, r, w]) if (slot_live(bucket[b][r][w])) all.push_back(bucket[b][r][w]);
    if (all.size() == 0) begin
      inst = 0;
      id = 0;
    end else begin
      int k;
      k = rnd(all.size());
      inst = all[k].inst;
      id = all[k].id;
    end
  endtask

  longint next_id = 1;

  int id_inst[longint];

  function automatic longint add(int inst, bit side, int price, int qty = 1);
    longint id = next_id++;
    id_inst[id] = inst;
    msgq.push_back('{`OB_T_ADD, inst, side, id, 32'(price), 32'(qty)});
    return id;
  endfunction

  task automatic msg(logic [3:0] t, int inst, longint id, int price = 0, int qty = 0);
    msgq.push_back('{t, inst, 0, id, 32'(price), 32'(qty)});
  endtask

  task automatic wait_state(logic [3:0] st, int limit);
    int n = 0;
    while (u_dut.state_reg != st && n < limit) begin
      step();
      n++;
    end
    if (n >= limit) fail($sformatf("unit never reached state %0d", st));
  endtask

  task automatic wait_fill(int limit);
    int n = 0;
    int start_fills = fills_made;
    while (fills_made == start_fills && n < limit) begin
      step();
      n++;
    end
    if (n >= limit) fail("no fill");
  endtask

  task automatic reset_all();
    book_rst = 1;
    for (int i = 0; i < Insts; i++) begin
      inc_check[i] = 0;
      inc_table[i] = 0;
      last_f[i] = -10;
      for (int s = 0; s < 2; s++) begin
        book[i][s].kept = 0;
        book[i][s].bcnt = 0;
        book[i][s].bqty = 0;
        book[i][s].flag = 0;
        book[i][s].fault = 0;
        book[i][s].bound = 0;
        book[i][s].asked = -1;
      end
    end
    foreach (cam[e]) cam[e].valid = 0;
    foreach (bucket[b, r, w]) bucket[b][r][w].valid = 0;
    flight.delete();
    reports.delete();
    msgq.delete();
    cursor[0] = 0;
    cursor[1] = 0;
    repeat (4) step();
    book_rst = 0;
  endtask

  // Bid levels 100..97 kept and 96, 95 beyond, then three kept levels go
  task automatic build_short(int inst, bit side, output longint ids[6]);
    for (int k = 0; k < 6; k++) ids[k] = add(inst, side, side ? 95 + k : 100 - k, k + 1);
    run(40);
    for (int k = 0; k < 3; k++) msg(`OB_T_DELETE, inst, ids[k]);
  endtask

  // TESTS
  string test;
  int seed;

  initial begin
    longint ids[6];
    int start_count;
    int start_abort;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng ^= 64'(seed) * 64'h9E37_79B9_7F4A_7C15;
    void'(rnd(2));
    migr_busy = 0;
    migr_inst = 0;
    bind_valid = '0;
    bind_inst = '0;
    epoch_cur = 16'd3;
    fill_req_ready = 0;
    walk_req_ready = 0;
    reset_all();
    start_count = 0;
    start_abort = 0;

    case (test)
      // two fills after a side falls to one kept level
      "basic": begin
        build_short(0, 0, ids);
        drain(5000);
        if (fills_made != 2) fail($sformatf("basic made %0d fills, expected 2", fills_made));
        if (rescan_count != 1 || rescan_abort != 0)
          fail($sformatf("basic counted %0d scans and %0d aborts", rescan_count, rescan_abort));
      end

      // a scan after a CLEAR takes the new incarnation of its instrument,
      // while the operations around its probe belong to the other one, and
      // counts the orders added during its walk
      "inc_after_clear": begin
        for (int round = 1; round <= 8; round++) begin
          msg(`OB_T_CLEAR, 0, 0);
          run(20);
          build_short(0, 0, ids);
          for (int k = 0; k < 8; k++) begin
            longint other;
            other = add(1, 1, 95 + k % 4);
            msg(`OB_T_DELETE, 1, other);
          end
          wait_state(4'd5, 5000);
          void'(add(0, 0, 91, 2));
          void'(add(0, 0, 90, 3));
          drain(5000);
        end
        if (rescan_count != 8 || rescan_abort != 0)
          fail($sformatf("inc_after_clear closed %0d scans and %0d aborts", rescan_count,
                         rescan_abort));
      end

      // the same on the ask side of the instrument with engine reports
      "hot": begin
        build_short(1, 1, ids);
        drain(5000);
        if (fills_made != 2) fail($sformatf("hot made %0d fills, expected 2", fills_made));
      end

      // review case 2: a change to a filled level while the next fill is due
      "fill_race": begin
        ids[0] = add(0, 0, 80);
        ids[1] = add(0, 0, 75);
        ids[2] = add(0, 0, 72);
        ids[3] = add(0, 0, 70);
        ids[4] = add(0, 0, 60, 2);
        ids[5] = add(0, 0, 60, 3);
        void'(add(0, 0, 59, 4));
        run(40);
        for (int k = 0; k < 3; k++) msg(`OB_T_DELETE, 0, ids[k]);
        wait_fill(5000);
        msg(`OB_T_DELETE, 0, ids[4]);
        msg(`OB_T_MODIFY, 0, next_id - 1, 60, 4);
        drain(5000);
        if (between_fills == 0) fail("no change met the fill phase");
      end

      // The array fills with 90, 88, 86 and 84 (two orders) and drops 82.
      // A MODIFY then moves one order of 84 to 91, so in one update the sub
      // acts on the worst entry, 91 goes in and the full array drops 84 with
      // the order left. Fills are held back until the array has been read.
      "worst_drop": begin
        logic [31:0] keys[Levels];
        longint qtys[Levels];
        int cnts[Levels];
        for (int k = 0; k < 4; k++) ids[k] = add(0, 0, 100 - k);
        void'(add(0, 0, 90, 1));
        void'(add(0, 0, 88, 2));
        void'(add(0, 0, 86, 3));
        ids[4] = add(0, 0, 84, 3);
        ids[5] = add(0, 0, 84, 5);
        void'(add(0, 0, 82, 6));
        run(40);
        for (int k = 0; k < 3; k++) msg(`OB_T_DELETE, 0, ids[k]);
        wait_state(4'd6, 5000);
        migr_busy = 1;
        migr_inst = 0;
        wait_state(4'd7, 5000);
        run(10);
        keys = '{90, 88, 86, 84};
        qtys = '{1, 2, 3, 8};
        cnts = '{1, 1, 1, 2};
        array_is("after the walk", 82, keys, qtys, cnts);
        msg(`OB_T_MODIFY, 0, ids[4], 91, 4);
        run(20);
        keys = '{91, 90, 88, 86};
        qtys = '{4, 1, 2, 3};
        cnts = '{1, 1, 1, 1};
        array_is("after the MODIFY", 84, keys, qtys, cnts);
        if (worst_drops != 1)
          fail($sformatf("worst_drop made %0d drops of a worst entry with its sub, expected 1",
                         worst_drops));
        migr_busy = 0;
        drain(5000);
        if (fills_made != 3) fail($sformatf("worst_drop made %0d fills, expected 3", fills_made));
        if (book[0][0].kept != 4 || book[0][0].price[1] != 91 || book[0][0].qty[1] != 4 ||
            book[0][0].price[2] != 90 || book[0][0].qty[2] != 1 ||
            book[0][0].price[3] != 88 || book[0][0].qty[3] != 2 ||
            book[0][0].bcnt != 3 || book[0][0].bqty != 14)
          fail($sformatf("worst_drop keeps %0d levels, %0d x %0d, %0d x %0d, %0d x %0d, beyond %0d/%0d",
                         book[0][0].kept, book[0][0].price[1], book[0][0].qty[1],
                         book[0][0].price[2], book[0][0].qty[2], book[0][0].price[3],
                         book[0][0].qty[3], book[0][0].bcnt, book[0][0].bqty));
      end

      // Two collected orders of 0x8000_0000 at 59 pin their entry at the
      // quantity field. On instrument 0 one of them is deleted after the
      // fill at 60, so the fill at 59 appends the one left with no fault.
      // On instrument 1 nothing changes, and the fill appends the level
      // pinned at 2^32-1 with the fault.
      "pin_sub": begin
        for (int i = 0; i < 2; i++) begin
          ids[0] = add(i, 0, 80);
          ids[1] = add(i, 0, 75);
          ids[2] = add(i, 0, 72);
          ids[3] = add(i, 0, 70);
          void'(add(i, 0, 60));
          ids[4] = add(i, 0, 59, 32'h8000_0000);
          ids[5] = add(i, 0, 59, 32'h8000_0000);
          run(40);
          for (int k = 0; k < 3; k++) msg(`OB_T_DELETE, i, ids[k]);
          wait_fill(5000);
          if (i == 0) msg(`OB_T_DELETE, i, ids[4]);
          drain(5000);
          if (book[i][0].kept != 3 || book[i][0].price[2] != 59)
            fail($sformatf("pin_sub inst %0d keeps %0d levels, the last at %0d", i,
                           book[i][0].kept, book[i][0].price[2]));
          else if (book[i][0].cnt[2] != ((i == 0) ? 1 : 2) ||
                   book[i][0].qty[2] != ((i == 0) ? 64'h8000_0000 : 64'hFFFF_FFFF))
            fail($sformatf("pin_sub inst %0d appended %0d x %0d at 59", i, book[i][0].qty[2],
                           book[i][0].cnt[2]));
        end
        if (between_fills == 0) fail("the DELETE did not meet the fill phase");
        if (fills_pinned != 1) fail($sformatf("pin_sub made %0d pinned fills, expected 1", fills_pinned));
      end

      // R7: P emptied and an ADD at P while the scan runs
      "empty_p": begin
        build_short(0, 0, ids);
        wait_state(4'd5, 5000);
        msg(`OB_T_DELETE, 0, ids[3]);
        void'(add(0, 0, 97, 7));
        drain(5000);
        if (fills_made != 2) fail($sformatf("empty_p made %0d fills, expected 2", fills_made));
      end

      // R7: a collected order deleted before its fill
      "delete_collected": begin
        build_short(0, 0, ids);
        wait_state(4'd6, 5000);
        msg(`OB_T_DELETE, 0, ids[4]);
        drain(5000);
        if (fills_made != 1) fail($sformatf("delete_collected made %0d fills, expected 1", fills_made));
      end

      // the sub of a MODIFY empties the array while its new price is worse than P
      "modify_emptied": begin
        ids[0] = add(0, 0, 6);
        ids[1] = add(0, 0, 5);
        ids[2] = add(0, 0, 4);
        ids[3] = add(0, 0, 3);
        ids[4] = add(0, 0, 1);
        run(40);
        for (int k = 0; k < 3; k++) msg(`OB_T_DELETE, 0, ids[k]);
        // hold the fill back with the migration window so that the MODIFY
        // reaches the book just ahead of it
        wait_state(4'd5, 5000);
        migr_busy = 1;
        migr_inst = 0;
        wait_state(4'd7, 5000);
        msg(`OB_T_MODIFY, 0, ids[4], 2, 1);
        run(1);
        migr_busy = 0;
        drain(5000);
        if (fills_made != 0) fail("modify_emptied appended a level");
        if (rescan_count != 0 || rescan_abort != 1)
          fail($sformatf("modify_emptied counted %0d scans and %0d aborts, expected one abort",
                         rescan_count, rescan_abort));
      end

      // CLEAR during the walk, SNAP_BEGIN in the fill phase
      "abort_clear", "abort_snap": begin
        build_short(0, 0, ids);
        wait_state((test == "abort_clear") ? 4'd5 : 4'd7, 5000);
        msg((test == "abort_clear") ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN, 0, 0);
        drain(5000);
        if (test == "abort_clear" && rescan_abort != 1) fail("CLEAR did not abort the scan");
      end

      // messages of the instrument that act on no side, in the walk and
      // in the fill phase, leave the scan open
      "inert": begin
        build_short(0, 0, ids);
        wait_state(4'd5, 5000);
        msg(`OB_T_DELETE, 0, 999_999);
        msg(`OB_T_EPOCH, 0, 0);
        msg(`OB_T_SNAP_END, 0, 0);
        wait_state(4'd7, 5000);
        msg(`OB_T_EXECUTE, 0, 999_998, 0, 1);
        msg(`OB_T_SNAP_END, 0, 0);
        drain(5000);
        if (fills_made != 2) fail($sformatf("inert made %0d fills, expected 2", fills_made));
        if (rescan_count != 1 || rescan_abort != 0)
          fail($sformatf("inert counted %0d scans and %0d aborts, expected one scan", rescan_count,
                         rescan_abort));
      end

      // the side comes back to a full book during the walk
      "full_side": begin
        build_short(0, 0, ids);
        wait_state(4'd5, 5000);
        for (int k = 0; k < 3; k++) void'(add(0, 0, 110 + k));
        drain(5000);
        if (fills_made != 0) fail("full_side appended a level");
        if (rescan_count != 0 || rescan_abort != 1)
          fail($sformatf("full_side counted %0d scans and %0d aborts, expected one abort",
                         rescan_count, rescan_abort));
      end

      // no fill while the instrument migrates
      "migrate": begin
        build_short(0, 0, ids);
        wait_state(4'd6, 5000);
        migr_busy = 1;
        migr_inst = 0;
        run(300);
        if (fills_made != 0) fail("fill during the migration window");
        migr_busy = 0;
        drain(5000);
        if (fills_made != 2) fail($sformatf("migrate made %0d fills, expected 2", fills_made));
      end

      // random traffic on both instruments, mostly bids, in waves that fill
      // the table and empty it again, with IDs crowded into one bucket now
      // and then so that the CAM fills
      default: begin
        int ops = 0;
        int n_ops;
        int live_n;
        bit grow = 1;
        if (!$value$plusargs("ops=%d", n_ops)) n_ops = 20000;
        msg_priority = 0;
        while (ops < n_ops) begin
          if (msgq.size() < 2) begin
            int kind;
            int pick_inst;
            longint pick_id;
            live_n = count_live();
            if (live_n >= 14) grow = 0;
            if (live_n <= 3) grow = 1;
            kind = rnd(100);
            if (kind < 2) begin
              msg((rnd(2) != 0) ? `OB_T_CLEAR : `OB_T_SNAP_BEGIN, rnd(Insts), 0);
            end else if (kind < 5) begin
              msg((rnd(2) != 0) ? `OB_T_EPOCH : `OB_T_SNAP_END, rnd(Insts), 0);
            end else if (live_n == 0 || (grow ? kind < 70 : kind < 20)) begin
              if (rnd(3) == 0) next_id = (next_id + 3) & ~longint'(3);
              void'(add(rnd(Insts), bit'(rnd(5) == 0), 20 + rnd(8), 1 + rnd(3)));
            end else begin
              pick_live(pick_inst, pick_id);
              kind = rnd(100);
              if (kind < 45) msg(`OB_T_DELETE, pick_inst, pick_id);
              else if (kind < 65) msg(`OB_T_EXECUTE, pick_inst, pick_id, 0, 1);
              else msg(`OB_T_MODIFY, pick_inst, pick_id, 20 + rnd(8), 1 + rnd(3));
            end
            ops++;
          end
          step();
        end
        drain(20000);
      end
    endcase

    check_book(0, 0);
    check_book(0, 1);
    check_book(1, 0);
    check_book(1, 1);
    if (migr_fill_err != 0) fail("a fill reached the book during a migration");
    $display("tb_rescan %s seed %0d: fills %0d, empty fills %0d, messages %0d, visits %0d, CAM orders %0d, scans %0d, aborts %0d, changes between fills %0d, worst-entry drops after a sub %0d",
             test, seed, fills_made, fills_empty, msgs_done, visits_done, cam_orders, rescan_count,
             rescan_abort, between_fills, worst_drops);
    $display("rejects by reason: dup %0d, unknown %0d, full %0d, EPOCH and SNAP_END %0d",
             rejects[`OB_R_DUP_ORDER], rejects[`OB_R_UNKNOWN], rejects[`OB_R_TABLE_FULL],
             inert_done);
    if (errors == 0) $display("tb_rescan: PASS %s", test);
    else $display("tb_rescan: FAIL %s (%0d errors)", test, errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    #50_000_000;
    $display("tb_rescan: FAIL watchdog");
    $finish;
  end

endmodule
