`include "ob_defs.vh"

module tb_pub;

  localparam int Insts = `OB_INST;
  localparam int HotDelay = 6;  // issue to the hot result bus, F+4 to B0+2
  localparam int ColdDelay = 7;  // issue to the cold result bus and the merge, F+4 to B0+3
  localparam int Credits = `OB_OUTQ;
  localparam int HotInsts = 8;  // instruments below this are on engines
  localparam int DrecW = `OB_DREC_W;
  localparam int BrecW = `OB_BREC_W;

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 2_000_000) begin
      $display("FAIL tb_pub: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // DUT
  logic             reset_hold = 1'b1;
  logic             book_hold = 1'b1;
  logic             book_rst = 1'b1;
  logic             res_valid = 1'b0;
  logic             res_none = 1'b0;
  logic [DrecW-1:0] res_depth = '0;
  logic             res_bbo_valid = 1'b0;
  logic [BrecW-1:0] res_bbo = '0;
  logic             hres_valid = 1'b0;
  logic             hres_none = 1'b0;
  logic [DrecW-1:0] hres_depth = '0;
  logic             hres_bbo_valid = 1'b0;
  logic [BrecW-1:0] hres_bbo = '0;
  wire              m_depth_tvalid;
  logic             m_depth_tready = 1'b0;
  wire  [DrecW-1:0] m_depth_tdata;
  wire              m_depth_tlast;
  wire              m_bbo_tvalid;
  logic             m_bbo_tready = 1'b0;
  wire  [BrecW-1:0] m_bbo_tdata;
  wire              m_bbo_tlast;
  logic             s_bbo_rd_valid = 1'b0;
  logic [     15:0] s_bbo_rd_instrument = '0;
  wire              m_bbo_rd_valid;
  wire  [BrecW-1:0] m_bbo_rd_data;
  wire              rec_valid;
  wire  [      2:0] rec_kind;
  wire  [      3:0] rec_reason;
  wire  [      1:0] credit_depth_ret;
  wire  [      1:0] credit_bbo_ret;
  wire              init_done;

  ob_pub u_dut (
      .clk                (clk),
      .book_rst           (book_rst),
      .reset_hold         (reset_hold),
      .book_hold          (book_hold),
      .res_valid          (res_valid),
      .res_none           (res_none),
      .res_depth          (res_depth),
      .res_bbo_valid      (res_bbo_valid),
      .res_bbo            (res_bbo),
      .hres_valid         (hres_valid),
      .hres_none          (hres_none),
      .hres_depth         (hres_depth),
      .hres_bbo_valid     (hres_bbo_valid),
      .hres_bbo           (hres_bbo),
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
      .live_stale         ('0),
      .rec_valid          (rec_valid),
      .rec_kind           (rec_kind),
      .rec_reason         (rec_reason),
      .credit_depth_ret   (credit_depth_ret),
      .credit_bbo_ret     (credit_bbo_ret),
      .init_done          (init_done)
  );

  // ERRORS
  int errors = 0;
  function automatic void fail(string text);
    errors++;
    $display("ERROR tb_pub cycle %0d: %s", cycles, text);
    if (errors > 20) begin
      $display("FAIL tb_pub: too many errors");
      $fatal(1);
    end
  endfunction

  // RECORDS
  // Every field of a record follows from its instrument and a per-instrument
  // count, so a record taken at the output can be rebuilt and compared.
  function automatic logic [DrecW-1:0] make_depth(int inst, int count);
    logic [DrecW-1:0] rec;
    for (int w = 0; w < DrecW / 32; w++)
    rec[w*32+:32] = 32'(inst * 32'h9E37_79B9 + count * 7 + w * 13);
    rec[`OB_DREC_INST] = 16'(inst);
    rec[`OB_DREC_SEQ] = 32'(count);
    rec[`OB_DREC_KIND] = (count % 5 == 0) ? `OB_KIND_REJECT : `OB_KIND_LEVEL;
    rec[`OB_DREC_REASON] = 4'(count % 11 + 1);
    return rec;
  endfunction

  function automatic logic [BrecW-1:0] make_bbo(int inst, int count);
    logic [BrecW-1:0] rec;
    for (int w = 0; w < BrecW / 32; w++)
    rec[w*32+:32] = 32'(inst * 32'h85EB_CA6B + count * 3 + w * 29);
    rec[`OB_BREC_INST] = 16'(inst);
    rec[`OB_BREC_SEQ]  = 32'(count);
    return rec;
  endfunction

  // A result with none set is a fill that appended nothing, which has no
  // record and gives both its credits back.
  typedef struct {
    bit valid;
    bit none;
    int inst;
    int count;
    bit bbo;
  } result_t;

  // ISSUE MODEL
  // Credits as the issue stage keeps them, and the two fixed latencies as
  // delay lines. An instrument stays on one path, so a hot and a cold result
  // that meet are always for different instruments.
  int issue_pct = 70;
  bit issue_on = 0;
  int credit_depth = Credits;
  int credit_bbo = Credits;
  result_t hot_line[HotDelay];
  result_t cold_line[ColdDelay];
  int next_count[int];
  int depth_expect[int][$];
  int bbo_expect[int][$];
  int depth_waiting = 0;  // m_depth records merged and not taken
  int bbo_waiting = 0;  // m_bbo records merged and not taken
  result_t hot_prev;  // hot bus of the last cycle, at the merge now

  int issued = 0;
  int depth_taken = 0;
  int bbo_taken = 0;
  int hot_fast_checked = 0;
  int cold_fast_checked = 0;
  int cold_after_hot = 0;
  int rd_checked = 0;
  int rd_forwarded = 0;
  int rejects_seen = 0;
  int rejects_expected = 0;
  int nones = 0;

  function automatic void clear_model();
    for (int k = 0; k < HotDelay; k++) hot_line[k].valid = 0;
    for (int k = 0; k < ColdDelay; k++) cold_line[k].valid = 0;
    depth_expect.delete();
    bbo_expect.delete();
    credit_depth = Credits;
    credit_bbo = Credits;
    depth_waiting = 0;
    bbo_waiting = 0;
    hot_prev.valid = 0;
    last_bbo.delete();
    merged_at.delete();
    rejects_seen = 0;
    rejects_expected = 0;
  endfunction

  // READ PORT MODEL
  // The last m_bbo record of each instrument as it entered the queue, with
  // the cycle it did, and the answers owed for the last two requests.
  logic [BrecW-1:0] last_bbo[int];
  longint unsigned merged_at[int];
  typedef struct {
    bit check;
    int inst;
    logic [BrecW-1:0] rec;
    bit walk;  // asked before init_done
    bit recent;  // its record entered the queue one or two cycles before
  } answer_t;
  answer_t rd_owed[2];

  function automatic logic [BrecW-1:0] empty_bbo(int inst);
    logic [BrecW-1:0] rec = '0;
    rec[`OB_BREC_INST] = 16'(inst);
    return rec;
  endfunction

  // READY MODES
  int bp_mode = 0;
  function automatic bit ready_draw();
    case (bp_mode)
      0: return 1;
      1: return ($urandom() % 100) < 70;
      2: return ($urandom() % 100) < 30;
      default: return ($urandom() % 100) < 5;
    endcase
  endfunction

  // READ PORT TIMING
  bit [1:0] rd_expect = '0;

  always @(posedge clk) begin
    result_t hot_arrival;
    result_t cold_arrival;
    result_t merged;
    result_t fresh;
    answer_t ask;
    int inst;
    bit hot;
    logic [BrecW-1:0] rec;

    // Answers of the read port, two cycles after a request made out of reset
    if (cycles > 4 && m_bbo_rd_valid !== rd_expect[1])
      fail($sformatf("m_bbo_rd_valid %0b, expected %0b", m_bbo_rd_valid, rd_expect[1]));
    rd_expect <= {rd_expect[0], s_bbo_rd_valid && !reset_hold};
    if (rd_owed[1].check && m_bbo_rd_valid) begin
      rec = m_bbo_rd_data;
      if (rd_owed[1].inst >= Insts) begin
        if (rec !== '0) fail($sformatf("read of instrument %0d is not zero", rd_owed[1].inst));
      end else if (rd_owed[1].walk) begin
        // Before init_done only the instrument and the stale bit may be set.
        rec[`OB_BREC_STALE] = 1'b0;
        if (rec !== empty_bbo(rd_owed[1].inst))
          fail($sformatf("read of %0d during the init walk gives %h", rd_owed[1].inst,
                         m_bbo_rd_data));
      end else if (m_bbo_rd_data !== rd_owed[1].rec) begin
        fail($sformatf("read of %0d gives %h, expected %h", rd_owed[1].inst, m_bbo_rd_data,
                       rd_owed[1].rec));
      end else begin
        rd_checked++;
        if (rd_owed[1].recent) rd_forwarded++;
      end
    end
    rd_owed[1] = rd_owed[0];
    ask.check = s_bbo_rd_valid && !reset_hold && !book_rst;
    ask.inst = int'(s_bbo_rd_instrument);
    ask.walk = !init_done;
    ask.rec = last_bbo.exists(ask.inst) ? last_bbo[ask.inst] : empty_bbo(ask.inst);
    ask.recent = merged_at.exists(ask.inst) && cycles - merged_at[ask.inst] <= 2;
    rd_owed[0] = ask;

    // Next request, often for an instrument whose record is near the merge
    s_bbo_rd_valid <= ($urandom() % 3) != 0;
    case ($urandom() % 4)
      0: s_bbo_rd_instrument <= 16'($urandom() % (Insts + 4));
      1: s_bbo_rd_instrument <= 16'(cold_line[0].inst);
      2: s_bbo_rd_instrument <= 16'(hot_line[0].inst);
      default: s_bbo_rd_instrument <= 16'(hot_prev.inst);
    endcase

    // The hold cycle ahead of book_rst drops what is queued and what arrives.
    if (book_hold && (m_depth_tvalid || m_bbo_tvalid))
      fail("record presented while the book reset is held");
    if (book_rst || book_hold) begin
      clear_model();
    end else begin
      // Results at the merge this cycle: the cold bus and the hot bus of the
      // last cycle. On an empty stream a record is presented at once.
      hot_arrival = hot_line[0];
      cold_arrival = cold_line[0];
      if (hot_prev.valid && cold_arrival.valid) fail("hot and cold results meet at the merge");
      if (hot_prev.valid && !hot_prev.none && cold_line[1].valid && !cold_line[1].none)
        cold_after_hot++;
      merged = hot_prev.valid ? hot_prev : cold_arrival;
      if (merged.valid && !merged.none) begin
        if (depth_waiting == 0 &&
            (!m_depth_tvalid || m_depth_tdata !== make_depth(merged.inst, merged.count)))
          fail("m_depth record not presented in its merge cycle on an empty stream");
        depth_waiting++;
        if (merged.bbo) begin
          rec = make_bbo(merged.inst, merged.count);
          if (bbo_waiting == 0) begin
            if (!m_bbo_tvalid || m_bbo_tdata !== rec)
              fail("m_bbo record not presented in its merge cycle on an empty stream");
            else if (hot_prev.valid) hot_fast_checked++;
            else cold_fast_checked++;
          end
          bbo_waiting++;
          last_bbo[merged.inst] = rec;
          merged_at[merged.inst] = cycles;
        end
      end
      hot_prev = hot_arrival;

      // Outputs taken this cycle
      if (m_depth_tvalid && m_depth_tready) begin
        inst = int'(m_depth_tdata[`OB_DREC_INST]);
        depth_taken++;
        depth_waiting--;
        if (!depth_expect.exists(inst) || depth_expect[inst].size() == 0)
          fail($sformatf("m_depth record of %0d with none owed", inst));
        else if (m_depth_tdata !== make_depth(inst, depth_expect[inst][0]))
          fail($sformatf("m_depth record of %0d is not record %0d", inst, depth_expect[inst][0]));
        else void'(depth_expect[inst].pop_front());
      end
      if (m_bbo_tvalid && m_bbo_tready) begin
        inst = int'(m_bbo_tdata[`OB_BREC_INST]);
        bbo_taken++;
        bbo_waiting--;
        if (!bbo_expect.exists(inst) || bbo_expect[inst].size() == 0)
          fail($sformatf("m_bbo record of %0d with none owed", inst));
        else if (m_bbo_tdata !== make_bbo(inst, bbo_expect[inst][0]))
          fail($sformatf("m_bbo record of %0d is not record %0d", inst, bbo_expect[inst][0]));
        else void'(bbo_expect[inst].pop_front());
      end
      if (rec_valid && rec_kind == `OB_KIND_REJECT) rejects_seen++;

      // Credits returned
      credit_depth += int'(credit_depth_ret);
      credit_bbo += int'(credit_bbo_ret);
      if (credit_depth > Credits || credit_bbo > Credits)
        fail($sformatf("credits above %0d: depth %0d, BBO %0d", Credits, credit_depth, credit_bbo));

      for (int k = 0; k < HotDelay - 1; k++) hot_line[k] = hot_line[k+1];
      for (int k = 0; k < ColdDelay - 1; k++) cold_line[k] = cold_line[k+1];
      hot_line[HotDelay-1].valid = 0;
      cold_line[ColdDelay-1].valid = 0;

      // New issue
      fresh.valid = 0;
      if (issue_on && init_done && credit_depth > 0 && credit_bbo > 0 &&
          ($urandom() % 100) < issue_pct) begin
        hot = ($urandom() % 2) == 0;
        fresh.valid = 1;
        fresh.none = ($urandom() % 8) == 0;
        fresh.inst = hot ? $urandom() % HotInsts : HotInsts + $urandom() % (Insts - HotInsts);
        if (fresh.none) begin
          nones++;
          fresh.count = 0;
          fresh.bbo = 0;
        end else begin
          if (!next_count.exists(fresh.inst)) next_count[fresh.inst] = 0;
          fresh.count = next_count[fresh.inst];
          next_count[fresh.inst]++;
          fresh.bbo = ($urandom() % 3) != 0 && (fresh.count % 5 != 0);
          depth_expect[fresh.inst].push_back(fresh.count);
          if (fresh.bbo) bbo_expect[fresh.inst].push_back(fresh.count);
          if (fresh.count % 5 == 0) rejects_expected++;
        end
        credit_depth--;
        credit_bbo--;
        issued++;
        if (hot) hot_line[HotDelay-1] = fresh;
        else cold_line[ColdDelay-1] = fresh;
      end

      // Buses of the next cycle
      hres_valid <= hot_line[0].valid && !hot_line[0].none;
      hres_none <= hot_line[0].valid && hot_line[0].none;
      hres_depth <= hot_line[0].valid ? make_depth(hot_line[0].inst, hot_line[0].count) : '0;
      hres_bbo_valid <= hot_line[0].valid && hot_line[0].bbo;
      hres_bbo <= hot_line[0].valid ? make_bbo(hot_line[0].inst, hot_line[0].count) : '0;
      res_valid <= cold_line[0].valid && !cold_line[0].none;
      res_none <= cold_line[0].valid && cold_line[0].none;
      res_depth <= cold_line[0].valid ? make_depth(cold_line[0].inst, cold_line[0].count) : '0;
      res_bbo_valid <= cold_line[0].valid && cold_line[0].bbo;
      res_bbo <= cold_line[0].valid ? make_bbo(cold_line[0].inst, cold_line[0].count) : '0;
    end

    if (book_rst || book_hold) begin
      hres_valid <= 1'b0;
      res_valid <= 1'b0;
      hres_none <= 1'b0;
      res_none <= 1'b0;
      hres_bbo_valid <= 1'b0;
      res_bbo_valid <= 1'b0;
    end
    m_depth_tready <= ready_draw();
    m_bbo_tready   <= ready_draw();
  end

  // RESET AS THE REGISTER FILE DRIVES IT
  logic reset_request = 1'b1;
  always @(posedge clk) begin
    reset_hold <= reset_request;
    book_hold  <= reset_request;
    book_rst   <= reset_hold;
  end

  function automatic int owed();
    int total = 0;
    foreach (depth_expect[inst]) total += depth_expect[inst].size();
    foreach (bbo_expect[inst]) total += bbo_expect[inst].size();
    return total;
  endfunction

  task automatic drain();
    issue_on = 0;
    bp_mode  = 0;
    repeat (200) @(negedge clk);
    if (owed() != 0) fail($sformatf("%0d records never left the queues", owed()));
    if (credit_depth != Credits || credit_bbo != Credits)
      fail($sformatf("credits not returned: depth %0d, BBO %0d", credit_depth, credit_bbo));
  endtask

  initial begin
    int seed = 1;
    int phase_cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", phase_cycles));
    void'($urandom(seed));

    repeat (3) @(negedge clk);
    reset_request = 1'b0;
    wait (init_done);

    for (int pass = 0; pass < 2; pass++) begin
      for (int mode = 0; mode < 4; mode++) begin
        bp_mode   = mode;
        issue_on  = 1;
        issue_pct = (mode == 0) ? 100 : 70;
        repeat (phase_cycles / 4) @(negedge clk);
        if (mode == 2 && pass == 0) begin
          // Book reset under traffic drops everything in flight
          reset_request = 1'b1;
          repeat ($urandom_range(1, 4)) @(negedge clk);
          reset_request = 1'b0;
          @(negedge clk);
          wait (init_done);
        end
      end
      drain();
    end
    if (rejects_seen != rejects_expected)
      fail($sformatf("%0d REJECT records handed over, %0d expected", rejects_seen, rejects_expected
           ));
    if (hot_fast_checked == 0 || cold_fast_checked == 0 || cold_after_hot == 0 || nones == 0 ||
        rd_forwarded == 0)
      fail("a pass-through of either path, a cold result right after a hot one, a fill without a record or a forwarded read was never exercised");

    if (errors != 0) begin
      $display("FAIL tb_pub: %0d errors", errors);
      $fatal(1);
    end
    $display(
        "PASS tb_pub: %0d results issued, %0d m_depth and %0d m_bbo records checked, %0d hot and %0d cold records presented in their merge cycle, %0d cold results right after a hot one, %0d fills without a record, %0d read answers checked, %0d of them within two cycles of their record",
        issued, depth_taken, bbo_taken, hot_fast_checked, cold_fast_checked, cold_after_hot,
        nones, rd_checked, rd_forwarded);
    $finish;
  end

endmodule
