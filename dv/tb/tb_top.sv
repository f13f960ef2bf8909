`timescale 1ns / 1ps
module tb_top;
  import ob_tb_pkg::*;

  // CLOCK AND RESET
  bit clk = 0;
  always #1 clk = ~clk;
  logic                  rst_n = 0;

  // DUT PORTS
  logic                  s_msg_tvalid = 0;
  wire                   s_msg_tready;
  logic [ `OB_MSG_W-1:0] s_msg_tdata = '0;
  logic                  s_msg_tlast = 0;
  wire                   m_depth_tvalid;
  logic                  m_depth_tready = 0;
  wire  [`OB_DREC_W-1:0] m_depth_tdata;
  wire                   m_depth_tlast;
  wire                   m_bbo_tvalid;
  logic                  m_bbo_tready = 0;
  wire  [`OB_BREC_W-1:0] m_bbo_tdata;
  wire                   m_bbo_tlast;
  logic                  s_bbo_rd_valid = 0;
  logic [          15:0] s_bbo_rd_instrument = '0;
  wire                   m_bbo_rd_valid;
  wire  [`OB_BREC_W-1:0] m_bbo_rd_data;
  logic                  s_csr_awvalid = 0;
  wire                   s_csr_awready;
  logic [`OB_CSR_AW-1:0] s_csr_awaddr = '0;
  logic                  s_csr_wvalid = 0;
  wire                   s_csr_wready;
  logic [          31:0] s_csr_wdata = '0;
  logic [           3:0] s_csr_wstrb = '0;
  wire                   s_csr_bvalid;
  logic                  s_csr_bready = 0;
  wire  [           1:0] s_csr_bresp;
  logic                  s_csr_arvalid = 0;
  wire                   s_csr_arready;
  logic [`OB_CSR_AW-1:0] s_csr_araddr = '0;
  wire                   s_csr_rvalid;
  logic                  s_csr_rready = 0;
  wire  [          31:0] s_csr_rdata;
  wire  [           1:0] s_csr_rresp;
  wire                   irq;

  ob_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_msg_tvalid       (s_msg_tvalid),
      .s_msg_tready       (s_msg_tready),
      .s_msg_tdata        (s_msg_tdata),
      .s_msg_tlast        (s_msg_tlast),
      .m_depth_tvalid     (m_depth_tvalid),
      .m_depth_tready     (m_depth_tready),
      .m_depth_tdata      (m_depth_tdata),
      .m_depth_tlast      (m_depth_tlast),
      .m_bbo_tvalid       (m_bbo_tvalid),
      .m_bbo_tready       (m_bbo_tready),
      .m_bbo_tdata        (m_bbo_tdata),
      .m_bbo_tlast        (m_bbo_tlast),
      .s_bbo_rd_valid     (s_bbo_rd_valid),
      .s_bbo_rd_instrument(s_bbo_rd_instrument),
      .m_bbo_rd_valid     (m_bbo_rd_valid),
      .m_bbo_rd_data      (m_bbo_rd_data),
      .s_csr_awvalid      (s_csr_awvalid),
      .s_csr_awready      (s_csr_awready),
      .s_csr_awaddr       (s_csr_awaddr),
      .s_csr_wvalid       (s_csr_wvalid),
      .s_csr_wready       (s_csr_wready),
      .s_csr_wdata        (s_csr_wdata),
      .s_csr_wstrb        (s_csr_wstrb),
      .s_csr_bvalid       (s_csr_bvalid),
      .s_csr_bready       (s_csr_bready),
      .s_csr_bresp        (s_csr_bresp),
      .s_csr_arvalid      (s_csr_arvalid),
      .s_csr_arready      (s_csr_arready),
      .s_csr_araddr       (s_csr_araddr),
      .s_csr_rvalid       (s_csr_rvalid),
      .s_csr_rready       (s_csr_rready),
      .s_csr_rdata        (s_csr_rdata),
      .s_csr_rresp        (s_csr_rresp),
      .irq                (irq)
  );

  // TESTBENCH STATE
  ob_clk_if clock_if (.clk(clk));
  ob_model model;
  ob_stim stim;
  ob_csr_ctl ctl;
  ob_inst_track track[int];
  string test_name;
  int seed;
  longint cyc = 0;
  longint max_cycles;
  int errors = 0;
  int max_errors = 20;

  // Feed driver
  longint gen_left = 0;
  bit drv_pause = 0;
  int drv_period = 2;
  int drv_idle_pct = 0;
  int burst_len = 0;
  int burst_gap = 0;
  int burst_count = 0;
  longint hold_until = 0;
  longint last_hs = -10;
  longint msgs_taken = 0;

  // Risk gate
  int bp_depth_mode = 0;
  int bp_bbo_mode = 0;
  int bp_pct = 70;
  int bp_off_max = 40;
  int run_depth = 0;
  int run_bbo = 0;
  bit rd_on = 0;
  int rd_pct = 100;
  bit rd_in_reset = 0;
  int rd_sweep[$];
  bit rd_ring_v[8];
  bit [15:0] rd_ring_inst[8];
  bit [1:0] rd_ring_mode[8];
  longint rd_checked = 0;
  longint rd_stale_seen = 0;
  brec_t rd_seen[int];

  // What a read request may get back: checked contents, an answer of undefined contents, or none
  localparam bit [1:0] RD_CHECK = 0;
  localparam bit [1:0] RD_ANY = 1;
  localparam bit [1:0] RD_NONE = 2;
  localparam int RD_EDGE_SLACK = 4;
  bit init_seen = 0;
  bit book_rst_held = 0;  // book reset drops records not yet taken, so the hold rule is waived
  bit rst_seen = 0;
  longint rd_edge = 0;
  longint rd_none_rst = 0;
  longint rd_none_book = 0;
  longint rd_any_seen = 0;

  // Fills and the refill bound: one scan of the CAM rows, every bucket of both banks, the
  // probe and the fills, each waiting at most 136 cycles (Rebuild section of the
  // specification), for each side waiting and one more.
  localparam longint RESCAN_QUIET = (BUCKETS + `OB_CAM / `OB_WAYS + `OB_LEVELS + 2) * 136;
  longint fills_seen = 0;
  int fill_count[int];  // per instrument and side, 2 * inst + side
  ob_read_wait rd_wait[$];
  int watch_inst = -1;
  int watch_log[$];  // record order of watch_inst: message type, or 16 + side for a FILL
  longint watch_fill_cyc = -1;  // cycle of the first FILL record of watch_inst
  longint watch_fill_last = -1;

  // Instruments bound to engines in the _hot runs
  bit hot_mode = 0;
  int hot_list[$];

  // C2 and issue watch of the pick tests (pick_stage_watch), stamped with the monitors' cycle
  bit pick_stage_on = 0;

  // Monitors
  bit intake_ok = 0;
  bit quiet_outputs = 0;
  bit depth_hold = 0;
  drec_t depth_hold_data;
  bit bbo_hold = 0;
  brec_t bbo_hold_data;
  longint outstanding_depth = 0;
  bit depth_done[longint];
  longint depth_done_upto = 0;  // every message up to this stream position has left m_depth
  longint outstanding_bbo = 0;
  longint depth_taken = 0;
  longint bbo_taken = 0;
  bit watch_tready = 0;
  longint tready_low = 0;
  longint tready_run = 0;
  longint tready_run_max = 0;  // longest run of low cycles while watched
  longint input_stall = 0;
  longint epoch_hs = -1;  // handshake of the latest EPOCH
  longint epoch_out = -1;  // cycle the latest EPOCH record was taken from m_depth

  // Latency, handshake to the first cycle the record is presented on m_bbo, per path (0 cold, 1 hot)
  localparam int LAT_BINS = 1024;
  localparam int LAT_LIMIT_COLD = 24;
  localparam int LAT_LIMIT_HOT = 14;
  bit lat_on = 0;
  int lat_inst = -1;
  longint lat_hist[2][LAT_BINS];
  longint lat_n[2];
  longint lat_sum[2];
  longint lat_max[2];
  longint dlat_max = 0;

  // Latency across migrations (mlat_start). Records outside every hold window are held to the
  // limits of their path, and the others are given apart.
  localparam int MLAT_SHOW = 8;  // records over a limit printed in full
  bit mlat_on = 0;
  bit mlat_check = 0;  // clear to print the figures without failing on them
  bit mlat_want[2];
  bit [31:0] mlat_base = 0;  // MIGR_COUNT when the measurement began
  longint mlat_due = 0;  // marked points owed by the windows opened so far
  lat_rec_t mlat_recs[$];
  longint mlat_msg_hs[longint];  // every message taken while measuring, by stream position
  int mlat_msg_inst[longint];
  longint mlat_msg_depth[longint];  // its m_depth record
  bit mlat_msg_behind[longint];  // follows a held or behind message of its own instrument
  ob_mlat_window mlat_windows[$];
  longint mlat_prev_hs = -10;
  // Runs of handshakes less than two cycles apart, from the second of them to the first
  // FIFO_LEVEL answer of zero after the last (-1 while open)
  longint mlat_fast_from[$];
  longint mlat_fast_last[$];
  longint mlat_fast_to[$];

  // REPORTING
  function automatic void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, text);
    if (errors >= max_errors) begin
      $display("TEST FAIL %s: too many errors", test_name);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic ob_inst_track get_track(int key);
    if (!track.exists(key)) track[key] = new();
    return track[key];
  endfunction

  function automatic void flush_tracks();
    foreach (track[k]) track[k].flush();
    rd_wait.delete();
    depth_done.delete();
    depth_done_upto = model.pos;
    outstanding_depth = 0;
    outstanding_bbo = 0;
    depth_hold = 0;
    bbo_hold = 0;
  endfunction

  // CONSUMER
  // Rebuilds the published levels of every instrument from m_depth alone.
  function automatic void consumer_apply(drec_t r, exp_depth_t e);
    int inst = int'(r[`OB_DREC_INST]);
    int side = int'(r[`OB_DREC_SIDE]);
    bit [2:0] kind = r[`OB_DREC_KIND];
    ob_inst_track t;
    if (r[`OB_DREC_TYPE] == `OB_T_EPOCH || inst >= INSTS) return;
    t = get_track(inst);
    if (kind == `OB_KIND_CLEAR) begin
      t.pub[0].delete();
      t.pub[1].delete();
    end else if (kind == `OB_KIND_LEVEL || kind == `OB_KIND_FILL) begin
      for (int n = 0; n < 3; n++) begin
        chg_t c = r[`OB_DREC_CHG0+n*`OB_CHG_W+:`OB_CHG_W];
        int index = int'(c[`OB_CHG_INDEX]);
        level_t lv;
        lv.price = c[`OB_CHG_PRICE];
        lv.qty   = c[`OB_CHG_QTY];
        lv.count = c[`OB_CHG_COUNT];
        case (c[`OB_CHG_OP])
          `OB_CHG_INSERT: begin
            if (index > t.pub[side].size() || index >= PUB)
              error($sformatf(
                    "consumer: insert at %0d into %0d levels, inst %0d",
                    index,
                    t.pub[side].size(),
                    inst
                    ));
            else begin
              t.pub[side].insert(index, lv);
              if (t.pub[side].size() > PUB) void'(t.pub[side].pop_back());
            end
          end
          `OB_CHG_UPDATE: begin
            if (index < t.pub[side].size()) begin
              t.pub[side][index].qty   = lv.qty;
              t.pub[side][index].count = lv.count;
              if (t.pub[side][index].price != lv.price)
                error($sformatf(
                      "consumer: update price %0d at %0d holds %0d, inst %0d",
                      lv.price,
                      index,
                      t.pub[side][index].price,
                      inst
                      ));
            end else
              error(
                  $sformatf(
                  "consumer: update at %0d of %0d levels, inst %0d", index, t.pub[side].size(), inst
                  ));
          end
          `OB_CHG_DELETE: begin
            if (index >= t.pub[side].size())
              error(
                  $sformatf(
                  "consumer: delete at %0d of %0d levels, inst %0d", index, t.pub[side].size(), inst
                  ));
            else t.pub[side].delete(index);
          end
          default: ;
        endcase
      end
    end
    if (e.sig_v && (t.sig(0) != e.sig_bid || t.sig(1) != e.sig_ask))
      error(
          $sformatf(
          "consumer: published levels of inst %0d differ from the model after %s", inst, drec_str(r)
          ));
  endfunction

  // MONITORS
  function automatic void monitor_depth();
    if (depth_hold && !quiet_outputs && !book_rst_held) begin
      if (!m_depth_tvalid || m_depth_tdata != depth_hold_data)
        error("m_depth changed or dropped tvalid before the handshake");
    end
    if (m_depth_tvalid && !m_depth_tlast) error("m_depth_tlast low");
    if (m_depth_tvalid && m_depth_tready) begin
      drec_t r = m_depth_tdata;
      int key = (r[`OB_DREC_TYPE] == `OB_T_EPOCH) ? KEY_EPOCH : int'(r[`OB_DREC_INST]);
      ob_inst_track t = get_track(key);
      depth_taken++;
      count_taken(r);
      if (key == KEY_EPOCH) epoch_out = cyc;
      if (key == watch_inst) begin
        bit fill = r[`OB_DREC_KIND] == `OB_KIND_FILL;
        watch_log.push_back(fill ? 16 + int'(r[`OB_DREC_SIDE]) : int'(r[`OB_DREC_TYPE]));
        if (fill && watch_fill_cyc < 0) watch_fill_cyc = cyc;
        if (fill) watch_fill_last = cyc;
      end
      if (r[`OB_DREC_KIND] == `OB_KIND_FILL) take_fill(r, key, t);
      else if (t.dq.size() == 0) error($sformatf("unexpected m_depth record %s", drec_str(r)));
      else begin
        exp_depth_t e = t.dq.pop_front();
        outstanding_depth--;
        if (mlat_on) mlat_msg_depth[e.pos] = cyc;
        depth_done[e.pos] = 1;
        while (depth_done.exists(
            depth_done_upto + 1
        )) begin
          depth_done.delete(depth_done_upto + 1);
          depth_done_upto++;
        end
        if (cyc - e.hs > dlat_max) dlat_max = cyc - e.hs;
        if (r != e.drec)
          error($sformatf(
                "m_depth mismatch key %0d\n  expected %s\n  got      %s",
                key,
                drec_str(
                    e.drec
                ),
                drec_str(
                    r
                )
                ));
        consumer_apply(r, e);
        if (key >= 0 && key < INSTS) begin
          model.commit_msg(key);
          t.last_hs = e.hs;
          foreach (t.bq[k]) if (!t.bq[k].committed && t.bq[k].pos == e.pos) t.bq[k].committed = 1;
          bbo_match(t, key);
          settle_reads(key, e.hs);
        end
      end
    end
    depth_hold = m_depth_tvalid && !m_depth_tready;
    depth_hold_data = m_depth_tdata;
  endfunction

  // A FILL record is checked in its place: the model appends the level to the committed book
  // and replays the messages whose records are still due on top of it
  function automatic void take_fill(drec_t r, int key, ob_inst_track t);
    result_t f;
    result_t redo[$];
    exp_depth_t e;
    exp_bbo_t keep[$];
    string why;
    int inst = int'(r[`OB_DREC_INST]);
    fills_seen++;
    if (inst >= INSTS) begin
      error($sformatf("FILL record of inst %0d", inst));
      return;
    end
    if (!fill_count.exists(2 * inst + int'(r[`OB_DREC_SIDE])))
      fill_count[2*inst+int'(r[`OB_DREC_SIDE])] = 0;
    fill_count[2*inst+int'(r[`OB_DREC_SIDE])]++;
    why = model.commit_fill(inst, r, f, redo);
    if (why != "") begin
      error($sformatf("%s: %s", why, drec_str(r)));
      if (f.drec[`OB_DREC_KIND] != `OB_KIND_FILL || redo.size() != t.dq.size()) return;
    end
    if (r != f.drec)
      error($sformatf(
            "FILL mismatch inst %0d\n  expected %s\n  got      %s", inst, drec_str(f.drec),
            drec_str(r)));
    e.drec = f.drec;
    e.hs = t.last_hs;
    e.pos = -1;
    e.sig_v = f.sig_v;
    e.sig_bid = f.sig_bid;
    e.sig_ask = f.sig_ask;
    consumer_apply(r, e);

    // Records still due take their outcomes from the replay
    if (redo.size() != t.dq.size()) begin
      error($sformatf("model replayed %0d records of inst %0d, %0d due", redo.size(), inst,
                      t.dq.size()));
      return;
    end
    foreach (t.dq[k]) begin
      t.dq[k].drec = redo[k].drec;
      t.dq[k].sig_v = redo[k].sig_v;
      t.dq[k].sig_bid = redo[k].sig_bid;
      t.dq[k].sig_ask = redo[k].sig_ask;
    end
    foreach (t.bq[k]) begin
      if (t.bq[k].committed) keep.push_back(t.bq[k]);
      else outstanding_bbo--;
    end
    if (f.bbo_v) keep.push_back(expect_bbo(f.brec, t.last_hs, -1, inst, 1));
    foreach (redo[k]) if (redo[k].bbo_v) keep.push_back(expect_bbo(redo[k].brec, t.dq[k].hs, t.dq[k].pos, inst, 0));
    t.bq = keep;
    bbo_match(t, inst);
    retry_reads(inst);
  endfunction

  function automatic exp_bbo_t expect_bbo(brec_t brec, longint hs, longint pos, int inst, bit fill);
    exp_bbo_t b;
    b.brec = brec;
    b.hs = hs;
    b.pos = pos;
    b.present = -1;
    b.hot = model.engine_of(inst) >= 0;
    b.committed = fill;
    b.fill = fill;
    outstanding_bbo++;
    return b;
  endfunction

  // Presented m_bbo records are compared in order once no fill can come before their
  // expectation, that is once its m_depth record has been taken
  function automatic void bbo_match(ob_inst_track t, int inst);
    while (t.rq.size() > 0) begin
      got_bbo_t g;
      exp_bbo_t e;
      longint lat;
      if (t.bq.size() == 0) begin
        if (model.may_fill(inst)) break;
        g = t.rq.pop_front();
        error($sformatf("unexpected m_bbo record %s", brec_str(g.brec)));
        continue;
      end
      if (!t.bq[0].committed) break;
      g = t.rq.pop_front();
      e = t.bq.pop_front();
      outstanding_bbo--;
      e.present = g.present;
      lat = g.present - e.hs;
      if (g.brec != e.brec)
        error($sformatf(
              "m_bbo mismatch inst %0d\n  expected %s\n  got      %s",
              inst,
              brec_str(
                  e.brec
              ),
              brec_str(
                  g.brec
              )
              ));
      t.hist.push_back(e);
      while (t.hist.size() > 1 && t.hist[1].present < cyc - 8) void'(t.hist.pop_front());
      if (lat_on && !e.fill && (lat_inst < 0 || lat_inst == inst)) begin
        int path = e.hot ? 1 : 0;
        lat_hist[path][(lat>=LAT_BINS)?LAT_BINS-1 : lat]++;
        lat_n[path]++;
        lat_sum[path] += lat;
        if (lat > lat_max[path]) lat_max[path] = lat;
      end
      if (mlat_on && !e.fill)
        mlat_recs.push_back('{hs: e.hs, pos: e.pos, present: g.present, inst: inst, hot: e.hot});
    end
    if (t.rq.size() > 256) begin
      error($sformatf("%0d m_bbo records of inst %0d match nothing", t.rq.size(), inst));
      t.rq.delete();
    end
  endfunction

  function automatic void monitor_bbo();
    if (bbo_hold && !quiet_outputs && !book_rst_held) begin
      if (!m_bbo_tvalid || m_bbo_tdata != bbo_hold_data)
        error("m_bbo changed or dropped tvalid before the handshake");
    end
    if (m_bbo_tvalid && !m_bbo_tlast) error("m_bbo_tlast low");
    if (m_bbo_tvalid && !bbo_hold) begin
      brec_t b = m_bbo_tdata;
      int inst = int'(b[`OB_BREC_INST]);
      ob_inst_track t = get_track(inst);
      t.rq.push_back('{brec: b, present: cyc});
      bbo_match(t, inst);
    end
    if (m_bbo_tvalid && m_bbo_tready) bbo_taken++;
    bbo_hold = m_bbo_tvalid && !m_bbo_tready;
    bbo_hold_data = m_bbo_tdata;
  endfunction

  // Read-port answer for a request sampled at cycle t
  function automatic void check_read(longint t, bit [15:0] inst, brec_t ans);
    ob_inst_track tr;
    exp_bbo_t cand[$];
    int base = -1;
    int rbase = -1;
    rd_checked++;
    rd_seen[int'(inst)] = ans;
    if (ans[`OB_BREC_STALE]) rd_stale_seen++;
    if (inst >= INSTS) begin
      if (ans != '0) error($sformatf("read of inst %0d answered %s", inst, brec_str(ans)));
      return;
    end
    tr = get_track(int'(inst));

    // Presented records are the matched history followed by those still waiting for a match
    foreach (tr.hist[k]) if (tr.hist[k].present <= t - 1) base = k;
    foreach (tr.rq[k]) if (tr.rq[k].present <= t - 1) rbase = k;
    if (rbase < 0 && base < 0) begin
      exp_bbo_t z;
      z.brec = '0;
      z.brec[`OB_BREC_INST] = inst;
      z.pos = model.reset_pos;
      z.hs = 0;
      cand.push_back(z);
      foreach (tr.hist[k]) if (tr.hist[k].hs <= t - 1) cand.push_back(tr.hist[k]);
    end else if (rbase < 0) begin
      for (int k = base; k < tr.hist.size(); k++)
      if (k == base || tr.hist[k].hs <= t - 1) cand.push_back(tr.hist[k]);
    end
    foreach (tr.rq[k]) begin
      if (k < rbase || (k > rbase && tr.rq[k].present > t)) continue;
      begin
        exp_bbo_t c;
        c.brec = tr.rq[k].brec;
        c.pos = (k < tr.bq.size()) ? tr.bq[k].pos : depth_done_upto;
        c.hs = 0;
        cand.push_back(c);
      end
    end
    foreach (tr.bq[k]) if (tr.bq[k].hs <= t - 1) cand.push_back(tr.bq[k]);
    if (read_match(int'(inst), ans, cand)) return;

    // A fill not yet seen on m_depth may explain the answer
    if (model.may_fill(int'(inst))) begin
      ob_read_wait w = new();
      w.t = t;
      w.inst = int'(inst);
      w.ans = ans;
      w.cand = cand;
      rd_wait.push_back(w);
      return;
    end
    read_fail(t, int'(inst), ans, cand);
  endfunction

  function automatic bit read_match(int inst, brec_t ans, exp_bbo_t cand[$]);
    brec_t nostale = ~(brec_t'(1) << `OB_BREC_STALE);
    bit ok = 0;
    foreach (cand[k]) begin
      if ((cand[k].brec & nostale) == (ans & nostale)) begin
        if (cand[k].brec[`OB_BREC_STALE]) ok = ans[`OB_BREC_STALE];
        else begin
          // Every message whose record has left m_depth has been checked, so the live state
          // in t+1 lies between the later of that point and the record, and the last message taken
          bit can0;
          bit can1;
          longint from = (cand[k].pos > depth_done_upto) ? cand[k].pos : depth_done_upto;
          model.live_range(inst, from, model.pos, can0, can1);
          ok = ans[`OB_BREC_STALE] ? can1 : can0;
        end
        if (ok) return 1;
      end
    end
    return 0;
  endfunction

  function automatic void read_fail(longint t, int inst, brec_t ans, exp_bbo_t cand[$]);
    error($sformatf(
          "read port inst %0d at %0d answered %s, %0d candidates", inst, t, brec_str(ans),
          cand.size()));
    foreach (cand[k]) $display("  candidate %s", brec_str(cand[k].brec));
  endfunction

  // Adds the fills of the instrument and its expected records queued before the read
  function automatic bit read_again(ob_read_wait w);
    ob_inst_track tr = get_track(w.inst);
    foreach (tr.hist[k]) if (tr.hist[k].fill) w.cand.push_back(tr.hist[k]);
    foreach (tr.bq[k]) if (tr.bq[k].fill || tr.bq[k].hs <= w.t - 1) w.cand.push_back(tr.bq[k]);
    return read_match(w.inst, w.ans, w.cand);
  endfunction

  // After a fill the waiting reads of its instrument also accept the records it changed
  function automatic void retry_reads(int inst);
    ob_read_wait left[$];
    foreach (rd_wait[n]) if (rd_wait[n].inst != inst || !read_again(rd_wait[n])) left.push_back(rd_wait[n]);
    rd_wait = left;
  endfunction

  // A waiting read is decided once a message of its instrument taken after the read has its
  // record checked, because any fill queued before the read comes ahead of that record. With
  // all set, every waiting read is decided.
  function automatic void settle_reads(int inst, longint hs, bit all = 0);
    ob_read_wait left[$];
    foreach (rd_wait[n]) begin
      ob_read_wait w = rd_wait[n];
      if (all || (w.inst == inst && hs >= w.t)) begin
        if (!read_again(w)) read_fail(w.t, w.inst, w.ans, w.cand);
      end else left.push_back(w);
    end
    rd_wait = left;
  endfunction

  // A test can have the model take the next message of one instrument after the message that
  // follows it. This is the order of the order table when that message is held by a migration
  // and the later one, of another instrument on another channel, passes it.
  int defer_inst = -1;
  bit defer_full = 0;
  beat_t defer_data;
  bit defer_last;
  longint defer_hs;
  int defer_done = 0;

  function automatic void take_message();
    if (defer_inst >= 0 && !defer_full && s_msg_tdata[`OB_MSG_TYPE] != `OB_T_EPOCH &&
        int'(s_msg_tdata[`OB_MSG_INST]) == defer_inst) begin
      defer_data = s_msg_tdata;
      defer_last = s_msg_tlast;
      defer_hs   = cyc;
      defer_full = 1;
      msgs_taken++;
      last_hs = cyc;
      return;
    end
    model_take(s_msg_tdata, s_msg_tlast, cyc);
    msgs_taken++;
    last_hs = cyc;
    if (defer_full) begin
      defer_full = 0;
      defer_inst = -1;
      defer_done++;
      model_take(defer_data, defer_last, defer_hs);
    end
  endfunction

  function automatic void model_take(beat_t data, bit tlast, longint hs);
    result_t res;
    ob_inst_track t;
    exp_depth_t e;
    bit was_v[ENGINES] = model.bind_v;
    bit [15:0] was_i[ENGINES] = model.bind_i;
    res = model.apply(data, tlast);
    if (mlat_on) mlat_take(data, res, hs, was_v, was_i);
    if (data[`OB_MSG_TYPE] == `OB_T_EPOCH) epoch_hs = hs;
    t = get_track(res.key);
    e.drec = res.drec;
    e.hs = hs;
    e.pos = res.pos;
    e.sig_v = res.sig_v && (res.key >= 0) && (res.key < INSTS);
    e.sig_bid = res.sig_bid;
    e.sig_ask = res.sig_ask;
    t.dq.push_back(e);
    outstanding_depth++;
    if (res.bbo_v)
      get_track(int'(res.inst)).bq.push_back(expect_bbo(res.brec, hs, res.pos, int'(res.inst), 0));
  endfunction

  // DRIVERS
  function automatic bit ready_draw(int mode, ref int run);
    case (mode)
      0: return 1;
      1: return ($urandom() % 100) < bp_pct;
      2: begin
        if (run == 0)
          run = ($urandom() % 2) ? int'(1 + $urandom() % 40) : -int'(1 + $urandom() % bp_off_max);
        if (run > 0) begin
          run--;
          return 1;
        end
        run++;
        return 0;
      end
      default: return 0;
    endcase
  endfunction

  function automatic void drive_message();
    bit busy = s_msg_tvalid && !s_msg_tready;
    if (busy) return;
    if (!drv_pause && cyc >= last_hs + drv_period - 1 && cyc >= hold_until &&
        (stim.inj_data.size() > 0 || gen_left > 0) && (($urandom() % 100) >= drv_idle_pct)) begin
      beat_t d;
      bit last;
      if (stim.inj_data.size() > 0) begin
        d = stim.inj_data.pop_front();
        last = stim.inj_last.pop_front();
      end else begin
        stim.next(d, last);
        gen_left--;
      end
      s_msg_tvalid <= 1;
      s_msg_tdata  <= d;
      s_msg_tlast  <= last;
      if (burst_len > 0 && ++burst_count >= burst_len) begin
        burst_count = 0;
        hold_until  = cyc + 1 + $urandom() % (burst_gap + 1);
      end
    end else begin
      s_msg_tvalid <= 0;
    end
  endfunction

  function automatic void drive_read();
    bit [15:0] inst;
    if (rd_sweep.size() > 0) begin
      s_bbo_rd_valid <= 1;
      s_bbo_rd_instrument <= 16'(rd_sweep.pop_front());
      return;
    end
    if (!rd_on || ($urandom() % 100) >= rd_pct) begin
      s_bbo_rd_valid <= 0;
      s_bbo_rd_instrument <= 16'($urandom());
      return;
    end
    case ($urandom() % 20)
      0: inst = 16'(INSTS + $urandom() % 4000);
      1, 2: inst = 16'($urandom() % INSTS);
      3, 4, 5, 6: inst = s_msg_tdata[`OB_MSG_INST];
      default: inst = (stim.insts.size() > 0) ? 16'(stim.insts[$urandom()%stim.insts.size()]) : 0;
    endcase
    s_bbo_rd_valid <= 1;
    s_bbo_rd_instrument <= inst;
  endfunction

  // Read port, checked two cycles after each request by the class the request had when made
  function automatic void read_port();
    longint t = cyc - 2;
    int old = int'(t % 8);
    bit [1:0] mode;
    if (rst_n !== rst_seen) begin
      rst_seen = rst_n;
      rd_edge  = cyc;
    end
    if (t >= 0 && rd_edge < t - RD_EDGE_SLACK) begin
      if (!rd_ring_v[old]) begin
        if (m_bbo_rd_valid) error("m_bbo_rd_valid high without a request");
      end else begin
        case (rd_ring_mode[old])
          RD_NONE: begin
            if (m_bbo_rd_valid)
              error($sformatf("read of inst %0d made in reset was answered", rd_ring_inst[old]));
            else if (book_rst_held) rd_none_book++;
            else rd_none_rst++;
          end
          RD_ANY: begin
            if (!m_bbo_rd_valid) error("m_bbo_rd_valid low two cycles after a request during init");
            else rd_any_seen++;
          end
          default: begin
            if (!m_bbo_rd_valid) error("m_bbo_rd_valid low two cycles after a request");
            else check_read(t, rd_ring_inst[old], m_bbo_rd_data);
          end
        endcase
      end
    end
    if (!rst_n || book_rst_held) mode = RD_NONE;
    else if (!init_seen) mode = RD_ANY;
    else mode = RD_CHECK;
    rd_ring_v[cyc%8] = s_bbo_rd_valid;
    rd_ring_inst[cyc%8] = s_bbo_rd_instrument;
    rd_ring_mode[cyc%8] = mode;
  endfunction

  always @(posedge clk) begin
    cyc++;
    if (ctl != null) begin
      ctl.cycle = cyc;
      while (ctl.errs.size() > 0) error(ctl.errs.pop_front());
    end
    read_port();
    if (!rst_n) begin
      s_msg_tvalid <= 0;
      depth_hold = 0;
      bbo_hold = 0;
      init_seen = 0;
      book_rst_held = 0;
      if (rd_in_reset) drive_read();
      else s_bbo_rd_valid <= 0;
    end else begin
      if (s_msg_tready && !intake_ok) error("s_msg_tready high before INIT_DONE and INTAKE_EN");
      if (quiet_outputs && (m_depth_tvalid || m_bbo_tvalid || s_msg_tready))
        error("stream valid or s_msg_tready high while the book is held in reset");
      if (watch_tready && !s_msg_tready) begin
        tready_low++;
        tready_run++;
        if (tready_run > tready_run_max) tready_run_max = tready_run;
      end else tready_run = 0;
      if (s_msg_tvalid && !s_msg_tready && intake_ok) input_stall++;

      monitor_depth();
      monitor_bbo();

      if (s_msg_tvalid && s_msg_tready) take_message();
      if (pick_stage_on) pick_stage_watch();
      drive_message();
      m_depth_tready <= ready_draw(bp_depth_mode, run_depth);
      m_bbo_tready   <= ready_draw(bp_bbo_mode, run_bbo);
      drive_read();
    end
  end

  // WATCHDOG
  initial begin
    forever begin
      @(posedge clk);
      if (cyc > max_cycles) begin
        $display("TEST FAIL %s: watchdog at %0d cycles", test_name, cyc);
        $fatal(1, "watchdog");
      end
    end
  end

  `include "tb_csr_master.svh"

  task automatic csr_write(input bit [11:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hf);
    ctl.write(addr, data, strb);
  endtask

  task automatic csr_read(input bit [11:0] addr, output bit [31:0] data);
    ctl.read(addr, data);
    if (mlat_on) mlat_read(addr, data);
  endtask

  task automatic csr_check(input bit [11:0] addr);
    ctl.check(addr);
  endtask

  // BRING-UP
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_init();
    ctl.wait_init();
    init_seen = 1;
  endtask

  task automatic wait_dir();
    ctl.wait_dir();
  endtask

  // APPLY with intake disabled, then BUSY must fall within the limit and the binding must match
  localparam int APPLY_LIMIT = 200;
  task automatic apply_dir();
    longint start;
    csr_write(`OB_A_DIR_CMD, 2);
    start = cyc;
    ctl.wait_dir(start, APPLY_LIMIT + 10);
    ctl.check_bind();
  endtask

  function automatic bit listed(int list[$], int value);
    foreach (list[k]) if (list[k] == value) return 1;
    return 0;
  endfunction

  // Instruments to bind in a _hot run, ignored in the cold run
  function automatic void use_hot(int insts[$]);
    if (hot_mode) hot_list = insts;
  endfunction

  function automatic dir_t entry(bit en, int chan, bit [31:0] lo, bit [31:0] hi, bit [31:0] tick);
    dir_t e;
    e.en   = en;
    e.hot  = 0;
    e.chan = 4'(chan);
    e.lo   = lo;
    e.hi   = hi;
    e.tick = tick;
    return e;
  endfunction

  function automatic bit [31:0] default_tick(int inst);
    case (inst % 8)
      2: return 2;
      3: return 5;
      4: return 10;
      5: return 25;
      6: return 100;
      default: return 1;
    endcase
  endfunction

  function automatic dir_t default_entry(int inst);
    return entry(1, inst % CHANNELS, 1000, 1000000, default_tick(inst));
  endfunction

  task automatic dir_commit(input int index, input dir_t e);
    ctl.commit(index, e);
  endtask

  // Programs instruments 0 to n-1 with the default entries, binds those of hot_list, applies
  // them and opens intake
  task automatic bringup(input int n);
    wait_init();
    if (hot_mode && hot_list.size() == 0) error("no instruments chosen for the hot path");
    foreach (hot_list[k])
      if (hot_list[k] >= n) error($sformatf("hot instrument %0d is not brought up", hot_list[k]));
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = c; i < n; i += CHANNELS) begin
        dir_t e = default_entry(i);
        e.hot = listed(hot_list, i);
        dir_commit(i, e);
      end
    end
    apply_dir();
    foreach (hot_list[k])
      if (model.engine_of(hot_list[k]) < 0)
        error($sformatf("model left hot instrument %0d unbound", hot_list[k]));
    stim.insts.delete();
    stim.disabled_insts.delete();
    for (int i = 0; i < n; i++) stim.insts.push_back(i);
    for (int i = n; i < n + 8 && i < INSTS; i++) stim.disabled_insts.push_back(i);
    open_intake();
  endtask

  task automatic open_intake();
    intake_ok = 1;
    csr_write(`OB_A_CONTROL, 1);
  endtask

  task automatic hard_reset(input int cycles);
    rst_n <= 0;
    stim.inj_data.delete();
    stim.inj_last.delete();
    wait_cycles(cycles);
    intake_ok = 0;
    model.hard_reset();
    flush_tracks();
    stim.reset_seq();
    rst_n <= 1;
    wait_cycles(2);
  endtask

  // Book reset with the hash key given, then init
  task automatic book_reset(input bit [127:0] key);
    csr_write(`OB_A_CONTROL, 2);
    wait_cycles(8);
    intake_ok = 0;
    quiet_outputs = 1;
    flush_tracks();
    stim.reset_seq();
    csr_write(`OB_A_HASH_KEY0, key[31:0]);
    csr_write(`OB_A_HASH_KEY1, key[63:32]);
    csr_write(`OB_A_HASH_KEY2, key[95:64]);
    csr_write(`OB_A_HASH_KEY3, key[127:96]);
    csr_check(`OB_A_HASH_KEY0);
    csr_check(`OB_A_HASH_KEY3);
    csr_check(`OB_A_CONTROL);
    wait_cycles(20);
    quiet_outputs = 0;
    csr_write(`OB_A_CONTROL, 0);
    wait_cycles(2);
  endtask

  // STREAM HELPERS
  function automatic int chan_of(int inst);
    return stim.chan_of(inst);
  endfunction

  function automatic bit [31:0] next_seq(int chan);
    return stim.take_seq(chan);
  endfunction

  function automatic void send(beat_t d, bit last = 1);
    stim.inject(d, last);
  endfunction

  function automatic void send_msg(bit [3:0] typ, int inst, bit side, bit [63:0] id,
                                   bit [31:0] price, bit [31:0] qty);
    stim.send_msg(typ, inst, side, id, price, qty);
  endfunction

  function automatic void send_add(int inst, bit side, bit [63:0] id, bit [31:0] price,
                                   bit [31:0] qty);
    stim.send_msg(`OB_T_ADD, inst, side, id, price, qty);
  endfunction

  function automatic void send_epoch(int chan, bit [15:0] number);
    stim.send_epoch(chan, number);
  endfunction

  task automatic wait_sent();
    int guard = 0;
    while (stim.inj_data.size() > 0 || gen_left > 0 || s_msg_tvalid) begin
      @(posedge clk);
      if (++guard > 5000000) begin
        error("feed never drained");
        return;
      end
    end
  endtask

  task automatic wait_records();
    int guard = 0;
    while (outstanding_depth > 0 || outstanding_bbo > 0) begin
      @(posedge clk);
      if (++guard > 200000) begin
        error($sformatf(
              "records missing: %0d m_depth, %0d m_bbo", outstanding_depth, outstanding_bbo));
        foreach (track[k]) begin
          if (track[k].dq.size() > 0)
            $display("  key %0d waits for %s", k, drec_str(track[k].dq[0].drec));
          if (track[k].bq.size() > 0)
            $display("  key %0d waits for %s", k, brec_str(track[k].bq[0].brec));
        end
        flush_tracks();
        return;
      end
    end
  endtask

  task automatic drain();
    wait_sent();
    wait_records();
    wait_cycles(40);
  endtask

  // Waits until every EPOCH queued so far has left m_depth
  function automatic bit epoch_queued();
    foreach (stim.inj_data[k]) if (stim.inj_data[k][`OB_MSG_TYPE] == `OB_T_EPOCH) return 1;
    return s_msg_tvalid && s_msg_tdata[`OB_MSG_TYPE] == `OB_T_EPOCH;
  endfunction

  task automatic wait_epochs();
    int guard = 0;
    while (get_track(
        KEY_EPOCH
    ).dq.size() > 0 || epoch_queued()) begin
      @(posedge clk);
      if (++guard > 100000) begin
        error("EPOCH record never left");
        return;
      end
    end
  endtask

  // FINAL CHECKS
  task automatic check_status();
    ctl.check_status();
    if (irq !== model.irq()) error($sformatf("irq %0d, expected %0d", irq, model.irq()));
  endtask

  task automatic check_books();
    foreach (track[k]) begin
      if (k < 0 || k >= INSTS) continue;
      for (int s = 0; s < 2; s++) begin
        int n = model.published_count(k, s);
        if (track[k].pub[s].size() != n)
          error($sformatf(
                "consumer: inst %0d side %0d has %0d levels, model %0d",
                k,
                s,
                track[k].pub[s].size(),
                n
                ));
        else
          for (int j = 0; j < n; j++)
          if (track[k].pub[s][j] != model.published(k, s, j))
            error($sformatf("consumer: inst %0d side %0d level %0d differs", k, s, j));
      end
    end
  endtask

  task automatic read_sweep();
    foreach (track[k]) if (k >= 0 && k < INSTS) rd_sweep.push_back(k);
    rd_sweep.push_back(INSTS);
    rd_sweep.push_back(16'hFFFF);
    while (rd_sweep.size() > 0) @(posedge clk);
    wait_cycles(4);
  endtask

  // Waits until no side keeps fewer than the published depth with beyond orders and no scan is
  // open or waiting, and fails when that takes longer than the refill bound. The bound counts
  // one scan for each side that is depth-incomplete or queued, whichever is more, one for the
  // open scan and one more.
  task automatic wait_refills(input longint scan_bound = RESCAN_QUIET);
    longint start = cyc;
    longint limit;
    longint sides;
    int inst;
    int side;
    int n;
    bit [31:0] v;
    csr_read(`OB_A_RESCAN_STATUS, v);
    sides = longint'(model.incomplete_sides(inst, side));
    if (longint'(v[27:16]) > sides) sides = longint'(v[27:16]);
    limit = scan_bound * (sides + longint'(v[0]) + 1);
    forever begin
      n = model.incomplete_sides(inst, side);
      v = 0;
      if (n == 0) begin
        csr_read(`OB_A_RESCAN_STATUS, v);
        if ((v & 32'h0FFF_0001) == 0) break;
      end
      if (cyc - start > limit) begin
        if (n != 0)
          error($sformatf(
                "%0d sides depth-incomplete %0d cycles after the last message, first inst %0d side %0d with %0d levels and %0d beyond orders",
                n, cyc - start, inst, side, model.book[inst][side].lv.size(),
                model.book[inst][side].bcnt));
        else error($sformatf("RESCAN_STATUS 0x%08x after %0d quiet cycles", v, cyc - start));
        break;
      end
      wait_cycles(256);
    end
    wait_records();
  endtask

  task automatic end_test();
    drain();
    bp_depth_mode = 0;
    bp_bbo_mode   = 0;
    wait_records();
    wait_refills();
    wait_cycles(100);
    foreach (track[k]) begin
      if (track[k].rq.size() > 0)
        error($sformatf("%0d m_bbo records of key %0d match nothing, first %s", track[k].rq.size(),
                        k, brec_str(track[k].rq[0].brec)));
    end
    settle_reads(0, 0, 1);
    check_status();
    check_books();
    read_sweep();
    report_latency();
    mlat_finish();
    report_bus();
    $display(
        "STATS msgs %0d accepted %0d rejected %0d depth %0d bbo %0d reads %0d pushouts %0d beyond %0d cam_high %0d stall %0d fills %0d",
        msgs_taken, model.accepted, model.rejected, depth_taken, bbo_taken, rd_checked,
        model.pushouts, model.beyond_adds, model.cam_high, input_stall, fills_seen);
    if (errors == 0) begin
      $display("TEST PASS %s seed %0d cycles %0d", test_name, seed, cyc);
      $finish;
    end else begin
      $display("TEST FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  endtask

  task automatic report_latency();
    string names[2] = '{"cold", "hot"};
    for (int path = 0; path < 2; path++) begin
      longint acc = 0;
      longint p50 = -1;
      longint p99 = -1;
      if (lat_n[path] == 0) continue;
      for (int k = 0; k < LAT_BINS; k++) begin
        acc += lat_hist[path][k];
        if (p50 < 0 && acc * 2 >= lat_n[path]) p50 = k;
        if (p99 < 0 && acc * 100 >= lat_n[path] * 99) p99 = k;
      end
      $display("LATENCY %s m_bbo records %0d mean %0.2f p50 %0d p99 %0d worst %0d", names[path],
               lat_n[path], real'(lat_sum[path]) / real'(lat_n[path]), p50, p99, lat_max[path]);
      for (int k = 0; k < LAT_BINS; k++)
      if (lat_hist[path][k] != 0)
        $display("LATENCY %s %0d cycles: %0d", names[path], k, lat_hist[path][k]);
    end
    $display("LATENCY m_depth worst %0d", dlat_max);
  endtask

  // MIGRATION LATENCY
  // The start and the marked point of a migration cannot be seen at the ports, so each marker
  // that moves instruments opens a window that is closed by register reads. The specification
  // frees from the latency limits the messages of the moving instrument taken between its start
  // and its marked point, and the messages held behind them (Migration). It does not say how
  // far behind, so the widest reading is taken:
  // - held: a record of a moving instrument presented after the marker's handshake whose
  //   message was taken up to the first MIGR_COUNT answer showing the window's last marked point
  //   (this also takes in messages that left the check stage before the start);
  // - behind: any other record presented after the handshake whose message comes later in the
  //   stream than the first message of a moving instrument still in flight at the marker or
  //   taken after it, and was taken up to the first FIFO_LEVEL answer of zero after that read,
  //   and any later message of an instrument taken while an earlier message of the instrument
  //   in one of these classes still had its m_depth record to come, because it follows that
  //   message through the issue queue (mlat_mark_behind).
  // A window with no message of a moving instrument holds nothing behind it, because no drain
  // hold or full replay queue then stops the check stage. The limits also assume the input at
  // no more than one message every two cycles, so a record whose message was taken from a
  // handshake one cycle after the previous one up to the next FIFO_LEVEL answer of zero is
  // given apart as above rate. Every other record is checked.
  task automatic mlat_start(bit want_cold, bit want_hot, bit [31:0] count, bit check = 1);
    mlat_on = 1;
    mlat_check = check;
    mlat_want = '{want_cold, want_hot};
    mlat_base = count;
    mlat_due = 0;
    mlat_recs.delete();
    mlat_msg_hs.delete();
    mlat_msg_inst.delete();
    mlat_msg_depth.delete();
    mlat_msg_behind.delete();
    mlat_windows.delete();
    mlat_fast_from.delete();
    mlat_fast_last.delete();
    mlat_fast_to.delete();
  endtask

  function automatic void mlat_take(beat_t data, result_t res, longint hs, bit was_v[ENGINES],
                                    bit [15:0] was_i[ENGINES]);
    int last = mlat_fast_to.size() - 1;
    if (hs - mlat_prev_hs < 2) begin
      if (last >= 0 && mlat_fast_to[last] < 0) mlat_fast_last[last] = hs;
      else begin
        mlat_fast_from.push_back(hs);
        mlat_fast_last.push_back(hs);
        mlat_fast_to.push_back(-1);
      end
    end
    mlat_prev_hs = hs;
    if (res.key >= 0 && res.key < INSTS) begin
      mlat_msg_hs[res.pos] = hs;
      mlat_msg_inst[res.pos] = res.key;
    end

    if (data[`OB_MSG_TYPE] == `OB_T_EPOCH) begin
      ob_mlat_window w = new();
      int moves = 0;
      for (int e = 0; e < ENGINES; e++) begin
        bit changed = was_v[e] != model.bind_v[e] || (was_v[e] && was_i[e] != model.bind_i[e]);
        if (!changed) continue;
        if (was_v[e]) begin
          w.moving[int'(was_i[e])] = 1;
          moves++;
        end
        if (model.bind_v[e]) begin
          w.moving[int'(model.bind_i[e])] = 1;
          moves++;
        end
      end
      if (moves == 0) return;
      mlat_due += moves;
      w.marker = hs;
      w.count  = mlat_due;
      foreach (w.moving[i]) begin
        ob_inst_track t = get_track(i);
        if (t.dq.size() > 0 && (w.first_pos < 0 || t.dq[0].pos < w.first_pos))
          w.first_pos = t.dq[0].pos;
      end
      mlat_windows.push_back(w);
      return;
    end

    // Windows end in marker order, so the open ones are at the back
    for (int k = mlat_windows.size() - 1; k >= 0 && mlat_windows[k].ended < 0; k--) begin
      if (mlat_windows[k].first_pos < 0 && mlat_windows[k].moving.exists(res.key))
        mlat_windows[k].first_pos = res.pos;
    end
  endfunction

  function automatic void mlat_read(bit [11:0] addr, bit [31:0] data);
    if (addr == `OB_A_MIGR_COUNT) begin
      longint done = longint'(data - mlat_base);
      foreach (mlat_windows[k])
      if (mlat_windows[k].ended < 0 && mlat_windows[k].count <= done) mlat_windows[k].ended = cyc;
    end
    if (addr == `OB_A_FIFO_LEVEL && data[9:0] == 0) begin
      foreach (mlat_windows[k])
      if (mlat_windows[k].ended >= 0 && mlat_windows[k].drained < 0) mlat_windows[k].drained = cyc;
      foreach (mlat_fast_to[k]) if (mlat_fast_to[k] < 0 && mlat_fast_last[k] < cyc) mlat_fast_to[k] = cyc;
    end
  endfunction

  // Reads FIFO_LEVEL until it shows the FIFO empty, which closes the windows that have ended.
  // Every other read waits one more cycle, because a read period that matches the two-cycle
  // message period can keep seeing the one message passing through. A FIFO never read empty
  // leaves its windows open, and their records stay in the behind class.
  localparam int MLAT_DRAIN_READS = 256;
  int mlat_drain_worst = 0;  // most reads before FIFO_LEVEL showed empty
  int mlat_drain_missed = 0;

  task automatic mlat_wait_drained();
    bit [31:0] v;
    int reads = 0;
    do begin
      if (reads % 2 == 1) @(posedge clk);
      csr_read(`OB_A_FIFO_LEVEL, v);
      reads++;
    end while (v[9:0] != 0 && reads < MLAT_DRAIN_READS);
    if (v[9:0] != 0) mlat_drain_missed++;
    else if (reads > mlat_drain_worst) mlat_drain_worst = reads;
  endtask

  // Marks every message that follows, through the issue queue, an earlier message of its own
  // instrument that is held or behind (as the records below) and whose m_depth record came after
  // its handshake. A message without an m_depth record yet counts as still due.
  function automatic void mlat_mark_behind();
    longint due[int];  // latest m_depth record of a held or behind message of an instrument
    int lo = 0;  // windows before this one have ended and drained before the messages to come
    foreach (mlat_msg_hs[p]) begin
      longint hs = mlat_msg_hs[p];
      int inst = mlat_msg_inst[p];
      longint depth = mlat_msg_depth.exists(p) ? mlat_msg_depth[p] : longint'(1) << 60;
      bit exempt = due.exists(inst) && due[inst] > hs;
      if (exempt) mlat_msg_behind[p] = 1;
      while (lo < mlat_windows.size() && mlat_windows[lo].ended >= 0 &&
             mlat_windows[lo].ended < hs && mlat_windows[lo].drained >= 0 &&
             mlat_windows[lo].drained < hs)
        lo++;
      for (int k = lo; k < mlat_windows.size(); k++) begin
        ob_mlat_window w = mlat_windows[k];
        if (w.marker >= depth) break;
        if (w.moving.exists(inst) && (w.ended < 0 || hs <= w.ended)) exempt = 1;
        else if (w.first_pos >= 0 && p > w.first_pos && (w.drained < 0 || hs <= w.drained))
          exempt = 1;
      end
      if (exempt && (!due.exists(inst) || due[inst] < depth)) due[inst] = depth;
    end
  endfunction

  // Sorts the records into the paths and the two hold classes, then prints and checks them
  function automatic void mlat_finish();
    string names[6] = '{"cold", "hot", "held", "behind cold", "behind hot", "above rate"};
    longint limit[2] = '{LAT_LIMIT_COLD, LAT_LIMIT_HOT};
    longint n[6] = '{0, 0, 0, 0, 0, 0};
    longint sum[6] = '{0, 0, 0, 0, 0, 0};
    longint worst[6] = '{0, 0, 0, 0, 0, 0};
    longint over[2] = '{0, 0};
    int open = 0;
    int undrained = 0;
    string line;
    if (!mlat_on) return;
    mlat_mark_behind();
    mlat_on = 0;
    foreach (mlat_windows[k]) begin
      if (mlat_windows[k].ended < 0) open++;
      else if (mlat_windows[k].drained < 0) undrained++;
    end
    foreach (mlat_recs[r]) begin
      lat_rec_t x = mlat_recs[r];
      longint lat = x.present - x.hs;
      bit held = 0;
      bit behind = 0;
      bit fast = 0;
      int cls;
      foreach (mlat_fast_from[k])
      if (x.hs >= mlat_fast_from[k] && (mlat_fast_to[k] < 0 || x.hs <= mlat_fast_to[k])) fast = 1;
      foreach (mlat_windows[k]) begin
        ob_mlat_window w = mlat_windows[k];
        if (w.marker >= x.present) break;
        if (w.moving.exists(x.inst) && (w.ended < 0 || x.hs <= w.ended)) held = 1;
        else if (w.first_pos >= 0 && x.pos > w.first_pos && (w.drained < 0 || x.hs <= w.drained))
          behind = 1;
      end
      if (mlat_msg_behind.exists(x.pos)) behind = 1;
      cls = held ? 2 : fast ? 5 : behind ? 3 + int'(x.hot) : int'(x.hot);
      n[cls]++;
      sum[cls] += lat;
      if (lat > worst[cls]) worst[cls] = lat;
      if (cls < 2 && lat > limit[cls]) begin
        if (over[0] + over[1] < MLAT_SHOW)
          $display("MLAT %s record of inst %0d over its limit: handshake %0d, presented %0d, %0d cycles, stream position %0d",
                   names[cls], x.inst, x.hs, x.present, lat, x.pos);
        over[cls]++;
      end
    end
    line = $sformatf("NOTE %s m_bbo latency:", test_name);
    for (int c = 0; c < 6; c++)
      line = {line, $sformatf(" %s worst %0d mean %0.2f over %0d records,", names[c], worst[c],
              n[c] ? real'(sum[c]) / real'(n[c]) : 0.0, n[c])};
    $display("%s %0d windows, %0d never read drained", line, mlat_windows.size(), undrained);
    if (mlat_drain_worst + mlat_drain_missed > 0)
      $display("NOTE %s FIFO_LEVEL polls: empty within %0d reads, %0d polls of %0d reads never saw it empty",
               test_name, mlat_drain_worst, mlat_drain_missed, MLAT_DRAIN_READS);
    if (!mlat_check) begin
      $display("NOTE %s: m_bbo latency not checked in this test", test_name);
      return;
    end
    for (int c = 0; c < 2; c++) begin
      if (mlat_want[c] && n[c] == 0)
        error($sformatf("no %s-path m_bbo record outside the migration holds", names[c]));
      if (over[c] > 0)
        error($sformatf("%0d %s-path m_bbo records outside the migration holds over %0d cycles, worst %0d",
                        over[c], names[c], limit[c], worst[c]));
    end
    if (open > 0) error($sformatf("%0d migration windows never read as ended", open));
    if (mlat_windows.size() == 0) error("no marker moved an instrument while latency was measured");
  endfunction

  // Fails each path whose worst case is over its limit, and a run that measured nothing
  task automatic check_latency(bit want_cold, bit want_hot);
    if (want_cold && lat_n[0] == 0) error("no cold-path m_bbo record was measured");
    if (want_hot && lat_n[1] == 0) error("no hot-path m_bbo record was measured");
    if (lat_max[0] > LAT_LIMIT_COLD)
      error($sformatf("cold-path latency %0d cycles, limit %0d", lat_max[0], LAT_LIMIT_COLD));
    if (lat_max[1] > LAT_LIMIT_HOT)
      error($sformatf("hot-path latency %0d cycles, limit %0d", lat_max[1], LAT_LIMIT_HOT));
  endtask

  // Input FIFO entries now and its high-water mark since the last write
  task automatic fifo_level(output int now, output int high);
    bit [31:0] v;
    csr_read(`OB_A_FIFO_LEVEL, v);
    now  = int'(v[9:0]);
    high = int'(v[25:16]);
    // The read-ahead stage of the FIFO holds up to 4 more than its 512 entries.
    if (now > `OB_FIFO + 4 || high > `OB_FIFO + 4 || high < now || v[15:10] != 0 ||
        v[31:26] != 0)
      error($sformatf("FIFO_LEVEL read 0x%08x", v));
  endtask

  // Includes the tests, one task per test
  `include "tb_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3000000;
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    void'($urandom(seed));
    model = new();
    stim  = new(model);
    ctl   = new(clock_if, model);
    for (int path = 0; path < 2; path++) begin
      for (int k = 0; k < LAT_BINS; k++) lat_hist[path][k] = 0;
      lat_n[path]   = 0;
      lat_sum[path] = 0;
      lat_max[path] = 0;
    end
    begin
      int hot_arg;
      if ($value$plusargs("HOT=%d", hot_arg)) hot_mode = (hot_arg != 0);
    end
    $display("TEST START %s seed %0d%s", test_name, seed, hot_mode ? " hot" : "");
    rst_n <= 0;
    wait_cycles(10);
    rst_n <= 1;
    wait_cycles(2);
    run_test(test_name);
  end

endmodule
