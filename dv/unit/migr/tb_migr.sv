`include "ob_defs.vh"

module tb_migr;

  localparam int Engines = `OB_ENGINES;
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int Replay = `OB_REPLAY;
  localparam int ReadyHoldMax = 3;  // cycles the issue stage may hold a copy back
  localparam int CopyWritten = 9;  // cycles from taking a copy to the end of its write
  localparam int StartDelay = 4;  // cycles from a stable hot list to parking
  localparam int ApplyLimit = 200;  // cycles from hot_apply to bind_busy low

  // CLOCK AND WATCHDOG
  logic clk = 1'b0;
  always #1 clk = !clk;

  longint unsigned cycles = 0;
  longint unsigned watchdog_limit = 5_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("FAIL tb_migr: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // DUT
  logic                     book_rst = 1'b1;
  logic [      Engines-1:0] hot_valid = '0;
  logic [Engines*InstW-1:0] hot_inst = '0;
  logic                     hot_apply = 1'b0;
  wire  [      Engines-1:0] bind_valid;
  wire  [Engines*InstW-1:0] bind_inst;
  wire                      bind_busy;
  wire                      copy_req_valid;
  wire  [     `OB_OP_W-1:0] copy_req_op;
  logic                     copy_req_ready = 1'b0;
  wire                      park_valid;
  wire  [        InstW-1:0] park_inst;
  wire  [              3:0] park_path;
  wire                      park_release;
  wire                      park_hold;
  logic                     park_push = 1'b0;
  logic                     park_stall = 1'b0;
  wire                      replay_idle;
  logic                     chk_wait_valid = 1'b0;
  logic [        InstW-1:0] chk_wait_inst = '0;
  logic                     iss_valid = 1'b0;
  logic [     `OB_OP_W-1:0] iss_op = '0;
  logic                     credit_ok = 1'b1;
  wire                      migr_busy;
  wire  [             15:0] migr_inst;
  wire                      migr_pending;
  wire                      migr_done;
  wire  [             15:0] migr_length;
  wire  [             15:0] migr_stall;

  ob_migr u_dut (
      .clk           (clk),
      .book_rst      (book_rst),
      .hot_valid     (hot_valid),
      .hot_inst      (hot_inst),
      .hot_apply     (hot_apply),
      .bind_valid    (bind_valid),
      .bind_inst     (bind_inst),
      .bind_busy     (bind_busy),
      .copy_req_valid(copy_req_valid),
      .copy_req_op   (copy_req_op),
      .copy_req_ready(copy_req_ready),
      .park_valid    (park_valid),
      .park_inst     (park_inst),
      .park_path     (park_path),
      .park_release  (park_release),
      .park_hold     (park_hold),
      .replay_idle   (replay_idle),
      .park_stall    (park_stall),
      .chk_wait_valid(chk_wait_valid),
      .chk_wait_inst (chk_wait_inst),
      .iss_valid     (iss_valid),
      .iss_op        (iss_op),
      .credit_ok     (credit_ok),
      .migr_busy     (migr_busy),
      .migr_inst     (migr_inst),
      .migr_pending  (migr_pending),
      .migr_done     (migr_done),
      .migr_length   (migr_length),
      .migr_stall    (migr_stall)
  );

  // ERRORS
  int errors = 0;
  function automatic void fail(string text);
    errors++;
    $display("ERROR tb_migr cycle %0d: %s", cycles, text);
    if (errors > 20) begin
      $display("FAIL tb_migr: too many errors");
      $fatal(1);
    end
  endfunction

  // ISSUE-STAGE MODEL
  // The copy is taken within a few cycles. Parked operations arrive while
  // the instrument parks, up to a budget per migration that keeps the stall
  // within its bound as a FIFO backlog would, stall on a full queue and
  // during the drain hold, and leave one every two cycles once replays are
  // released.
  int ready_pct = 60;
  int park_pct = 40;
  int park_budget = 40;
  int parks_left = 0;
  int ready_held = 0;
  int replay_count = 0;
  int replay_gap = 0;

  assign replay_idle = (replay_count == 0) && !park_push;

  always @(negedge clk) begin
    if (ready_held >= ReadyHoldMax || ($urandom() % 100) < ready_pct) begin
      copy_req_ready <= 1'b1;
      ready_held = 0;
    end else begin
      copy_req_ready <= 1'b0;
      ready_held++;
    end
    if (!park_valid) parks_left = park_budget;
    // The FIFO head is held while bind_busy is high, so an APPLY parks nothing.
    if (park_valid && !book_rst && !bind_busy && parks_left > 0 &&
        ($urandom() % 100) < park_pct) begin
      park_push  <= (replay_count < Replay) && !park_hold;
      park_stall <= (replay_count >= Replay) || park_hold;
      if (replay_count < Replay && !park_hold) parks_left--;
    end else begin
      park_push  <= 1'b0;
      park_stall <= 1'b0;
    end
  end

  // CHECK-STAGE HOLD
  // C2 now and then holds an operation of a listed, bound or parked
  // instrument for a few cycles, which must keep that instrument's next
  // migration from starting.
  int wait_pct = 3;
  int wait_left = 0;
  int wait_starts_held = 0;

  always @(negedge clk) begin
    if (wait_left > 0) begin
      wait_left--;
    end else if (($urandom() % 100) < wait_pct) begin
      int pick = int'($urandom() % (2 * Engines + 1));
      wait_left = int'(1 + $urandom() % 6);
      if (pick < Engines) chk_wait_inst <= hot_inst[pick*InstW+:InstW];
      else if (pick < 2 * Engines) chk_wait_inst <= bind_inst[(pick-Engines)*InstW+:InstW];
      else chk_wait_inst <= park_inst;
    end
    chk_wait_valid <= (wait_left > 0) && !book_rst;
  end

  always @(posedge clk) begin
    if (!book_rst && chk_wait_valid && u_dut.may_start && u_dut.settled && u_dut.work &&
        u_dut.next_waits)
      wait_starts_held++;
  end

  // ISSUE BUS
  // A replay is a message of the parked instrument on the bus. Messages of
  // another instrument come now and then, and a cycle without output credit
  // now and then, neither of which the budget may count as a replay.
  int credit_pct = 90;
  int other_pct = 30;
  bit replay_now = 0;

  always @(negedge clk) begin
    replay_now = !book_rst && park_release && replay_count > 0 && replay_gap == 0;
    iss_op = '0;
    iss_op[`OB_OP_IS_MSG] = 1'b1;
    if (replay_now) begin
      iss_valid <= 1'b1;
      iss_op[`OB_OP_INST] = 16'(park_inst);
    end else if (($urandom() % 100) < other_pct) begin
      iss_valid <= 1'b1;
      iss_op[`OB_OP_INST] = 16'(park_inst) + 16'd1;
    end else begin
      iss_valid <= 1'b0;
    end
    credit_ok <= ($urandom() % 100) < credit_pct;
  end

  // BUDGET
  // Cycles from the start to the first replay or the marked point in which
  // the parked instrument held credit and issued neither then nor in the
  // cycle before.
  int budget = 0;
  bit budget_open = 0;
  bit prev_valid = 0;
  logic [15:0] prev_inst = '0;

  function automatic void budget_step();
    bit replayed;
    bit replayed_before;
    replayed = iss_valid && iss_op[`OB_OP_INST] == 16'(park_inst);
    replayed_before = prev_valid && prev_inst == 16'(park_inst);
    if (budget_open) begin
      if (!replayed && !replayed_before && credit_ok) budget++;
      if (replayed && park_release) budget_open = 0;
    end
  endfunction

  always @(posedge clk) begin
    prev_valid <= iss_valid;
    prev_inst  <= iss_op[`OB_OP_INST];
  end

  always @(posedge clk) begin
    int popped;
    popped = 0;
    if (book_rst) begin
      replay_count = 0;
      replay_gap   = 0;
    end else begin
      if (replay_now) popped = 1;
      replay_gap   = popped ? 1 : 0;
      replay_count = replay_count + (park_push ? 1 : 0) - popped;
      if (park_push && !park_valid) fail("operation parked with no migration");
    end
  end

  // REFERENCE MODEL
  // The binding table after every copy, the order of migrations against the
  // hot list, and the figures of each migration.
  bit model_valid[Engines];
  int model_inst[Engines];
  bit in_migr = 0;
  bit copy_taken = 0;
  bit copy_was_bind;
  int migr_of;
  longint unsigned fire_cycle;
  longint unsigned start_cycle;
  longint unsigned change_cycle;  // first hot-list change not yet followed
  bit change_open = 0;
  int stalls = 0;
  bit apply_open = 0;
  longint unsigned apply_cycle;
  bit copy_valid_q = 0;
  bit done_q = 0;

  // Owed moves, each with the cycle of the list change that made it owed: a
  // bind by instrument, an unbind by engine
  longint unsigned bind_since[int];
  longint unsigned unbind_since[int];
  longint unsigned last_change;
  longint unsigned migr_since;
  int migr_engine;

  int migrations = 0;
  int unbinds = 0;
  int binds = 0;
  int resets = 0;
  int applies = 0;
  int chained = 0;
  int most_stall = 0;
  int longest = 0;
  int measured_short = 0;  // migrations shorter than the span from the first unfollowed change
  int aged_starts = 0;  // starts that differ from the order without ageing
  bit start_bind_log[$];
  int start_inst_log[$];

  // The hot list ob_migr decides on is that of the cycle before a copy is
  // first offered.
  logic [Engines-1:0] list_valid;
  logic [Engines*InstW-1:0] list_inst;

  function automatic bit listed(int inst);
    for (int k = 0; k < Engines; k++)
    if (list_valid[k] && int'(list_inst[k*InstW+:InstW]) == inst) return 1;
    return 0;
  endfunction

  function automatic bit served(int inst);
    for (int e = 0; e < Engines; e++) if (model_valid[e] && model_inst[e] == inst) return 1;
    return 0;
  endfunction

  function automatic bit follows();
    for (int e = 0; e < Engines; e++) if (model_valid[e] && !listed(model_inst[e])) return 0;
    for (int k = 0; k < Engines; k++)
    if (list_valid[k] && !served(int'(list_inst[k*InstW+:InstW]))) return 0;
    return 1;
  endfunction

  // A bind is owed while a listed instrument has no engine or is being moved
  // off one, an unbind while an engine serves or is being given an
  // instrument off the list.
  function automatic void follow_owed();
    longint unsigned keep_bind[int];
    longint unsigned keep_unbind[int];
    for (int k = 0; k < Engines; k++) begin
      int inst = int'(list_inst[k*InstW+:InstW]);
      if (!list_valid[k]) continue;
      if (!served(inst) || (in_migr && !copy_was_bind && migr_of == inst))
        keep_bind[inst] = bind_since.exists(inst) ? bind_since[inst] : last_change;
    end
    for (int e = 0; e < Engines; e++) begin
      if ((model_valid[e] && !listed(model_inst[e])) ||
          (in_migr && copy_was_bind && migr_engine == e && !listed(migr_of)))
        keep_unbind[e] = unbind_since.exists(e) ? unbind_since[e] : last_change;
    end
    bind_since   = keep_bind;
    unbind_since = keep_unbind;
  endfunction

  function automatic void check_table();
    for (int e = 0; e < Engines; e++) begin
      if (bind_valid[e] !== model_valid[e])
        fail($sformatf("engine %0d bound %0b, expected %0b", e, bind_valid[e], model_valid[e]));
      else if (model_valid[e] && int'(bind_inst[e*InstW+:InstW]) != model_inst[e])
        fail($sformatf(
             "engine %0d serves %0d, expected %0d", e, bind_inst[e*InstW+:InstW], model_inst[e]));
    end
  endfunction

  // The copy first offered must be the next migration the rules give. The
  // older move goes first. Among moves of one change, unbinds go first,
  // lowest engine first, then the lowest instrument binds to the lowest free
  // engine. A bind with no free engine lets the oldest unbind go first.
  function automatic void take_start();
    int typ = int'(copy_req_op[`OB_OP_TYPE]);
    int inst = int'(copy_req_op[`OB_OP_INST]);
    int engine = int'(copy_req_op[`OB_OP_PATH]) - 1;
    int oldest_unbind = -1;
    int oldest_bind = -1;
    int free_engine = -1;
    bit expect_bind;
    bit same_as_unaged;
    int lowest_key;
    for (int e = 0; e < Engines; e++) if (!model_valid[e] && free_engine < 0) free_engine = e;
    foreach (unbind_since[e])
    if (oldest_unbind < 0 || unbind_since[e] < unbind_since[oldest_unbind]) oldest_unbind = e;
    foreach (bind_since[candidate])
    if (oldest_bind < 0 || bind_since[candidate] < bind_since[oldest_bind]) oldest_bind = candidate;
    expect_bind = oldest_bind >= 0 && free_engine >= 0 &&
        (oldest_unbind < 0 || bind_since[oldest_bind] < unbind_since[oldest_unbind]);
    if (expect_bind) begin
      if (typ != int'(`OB_COPY_BIND) || inst != oldest_bind || engine != free_engine)
        fail($sformatf("migration of %0d on engine %0d, expected the bind of %0d to engine %0d",
                       inst, engine, oldest_bind, free_engine));
      migr_since = bind_since[oldest_bind];
    end else if (oldest_unbind >= 0) begin
      if (typ != int'(`OB_COPY_UNBIND) || engine != oldest_unbind ||
          inst != model_inst[oldest_unbind])
        fail($sformatf("migration of %0d on engine %0d, expected the unbind of engine %0d", inst,
                       engine, oldest_unbind));
      migr_since = unbind_since[oldest_unbind];
    end else begin
      fail($sformatf("migration of %0d with no move owed", inst));
    end

    // Starts that the order without ageing would have made differently
    if (unbind_since.first(lowest_key)) same_as_unaged = !expect_bind && oldest_unbind == lowest_key;
    else if (bind_since.first(lowest_key)) same_as_unaged = expect_bind && oldest_bind == lowest_key;
    else same_as_unaged = 1;
    if (!same_as_unaged) aged_starts++;

    if (!park_valid || park_release || int'(park_inst) != inst)
      fail("copy offered without its instrument parking");
    if (!migr_busy || int'(migr_inst) != inst) fail("migr_busy or migr_inst wrong at the start");
    in_migr = 1;
    copy_taken = 0;
    migr_of = inst;
    migr_engine = engine;
    copy_was_bind = (typ == int'(`OB_COPY_BIND));
    start_cycle = cycles;
    stalls = 0;
    budget = 0;
    budget_open = 1;
    start_bind_log.push_back(copy_was_bind);
    start_inst_log.push_back(inst);
  endfunction

  function automatic void take_copy();
    int engine = int'(copy_req_op[`OB_OP_PATH]) - 1;
    if (copy_taken) fail("second copy in one migration");
    if (copy_was_bind) begin
      if (park_path != 4'(engine + 1)) fail("parked operations do not carry the engine");
      model_valid[engine] = 1;
      model_inst[engine]  = migr_of;
      binds++;
    end else begin
      if (park_path != `OB_PATH_COLD) fail("parked operations do not carry the cold path");
      model_valid[engine] = 0;
      unbinds++;
    end
    copy_taken = 1;
    fire_cycle = cycles;
  endfunction

  // The length runs from the cycle after the change that made the move owed
  // to the marked point, both counted.
  function automatic void take_done();
    longint unsigned length = cycles - migr_since + 1;
    if (length > 65535) length = 65535;
    if (!in_migr || !copy_taken) fail("marked point without a switch");
    if (cycles - fire_cycle < CopyWritten) fail("marked point before the copy was written");
    if (replay_count != 0 || park_push) fail("marked point with parked operations left");
    if (int'(migr_stall) != budget)
      fail($sformatf("migration cost its instrument %0d cycles, reported %0d", budget, migr_stall));
    budget_open = 0;
    if (longint'(migr_length) != length)
      fail($sformatf("migration of %0d reported %0d cycles, owed for %0d (started %0d after)",
                     migr_of, migr_length, length, start_cycle - migr_since));
    if (cycles - change_cycle + 1 > length) measured_short++;
    if (budget > most_stall) most_stall = budget;
    if (int'(migr_length) > longest) longest = int'(migr_length);
    in_migr = 0;
    migrations++;
  endfunction

  logic [Engines-1:0] hot_valid_q = '0;
  logic [Engines*InstW-1:0] hot_inst_q = '0;

  always @(posedge clk) begin
    if (book_rst) begin
      for (int e = 0; e < Engines; e++) model_valid[e] = 0;
      in_migr = 0;
      change_open = 0;
      apply_open = 0;
      copy_valid_q = 0;
      bind_since.delete();
      unbind_since.delete();
    end else begin
      check_table();
      if (hot_valid != hot_valid_q || hot_inst != hot_inst_q || hot_apply) begin
        if (!change_open) change_cycle = cycles;
        change_open = 1;
        last_change = cycles;
      end
      if (hot_apply) begin
        apply_open  = 1;
        apply_cycle = cycles;
        applies++;
      end
      if (park_stall) stalls++;
      budget_step();
      if (migr_done) take_done();
      if (copy_req_valid && !copy_valid_q) begin
        if (in_migr) fail("migration started before the marked point");
        if (done_q) chained++;
        list_valid = hot_valid_q;
        list_inst  = hot_inst_q;
        take_start();
        budget_step();
      end
      // bind_busy falls a cycle after ob_migr saw the list
      list_valid = hot_valid_q;
      list_inst  = hot_inst_q;
      if (apply_open && !bind_busy) begin
        if (!follows() || in_migr)
          fail($sformatf("bind_busy fell before the binding followed the list (migrating %0b)",
                         in_migr));
        if (cycles - apply_cycle > ApplyLimit)
          fail($sformatf("bind_busy high for %0d cycles", cycles - apply_cycle));
        apply_open = 0;
      end
      list_valid = hot_valid;
      list_inst  = hot_inst;
      if (copy_req_valid && copy_req_ready) take_copy();
      follow_owed();
      if (!park_valid && (in_migr || copy_req_valid)) fail("parking ended before the marked point");
      if (!apply_open && bind_busy && !hot_apply) fail("bind_busy high with no APPLY");
      if ((in_migr || !follows()) && !migr_pending) fail("migr_pending low with work owed");
      if (!in_migr && follows() && !migr_pending && !hot_apply) change_open = 0;
      if (!change_open && migr_pending) fail("migr_pending high with the binding following the list");
      copy_valid_q = copy_req_valid;
      done_q = migr_done;
    end
    hot_valid_q <= hot_valid;
    hot_inst_q  <= hot_inst;
  end

  // STIMULUS
  int pool[$];

  task automatic draw_list();
    int chosen[$];
    int slots [$];
    int count;
    hot_valid = '0;
    hot_inst  = '0;
    for (int k = 0; k < Engines; k++) begin
      hot_inst[k*InstW+:InstW] = InstW'($urandom() % Insts);
      slots.push_back(k);
    end
    chosen = pool;
    chosen.shuffle();
    slots.shuffle();
    count = $urandom_range(0, Engines);
    if ($urandom() % 4 == 0) count = Engines;
    if (count > chosen.size()) count = chosen.size();
    for (int k = 0; k < count; k++) begin
      hot_valid[slots[k]] = 1'b1;
      hot_inst[slots[k]*InstW+:InstW] = InstW'(chosen[k]);
    end
  endtask

  task automatic wait_quiet(int limit);
    int waited = 0;
    while ((migr_pending || bind_busy) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic wait_starts(int count);
    int waited = 0;
    while (start_inst_log.size() < count && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("migration %0d did not start", count));
  endtask

  // MARKERS IN QUICK SUCCESSION
  // Instrument a is bound and requested, and each marker toggles its
  // request while a migration of it runs. The bind of b is owed from the
  // second marker and the unbind of a from the third, so b binds before a
  // is unbound again, although the order without ageing takes every unbind
  // first and would keep b waiting for as long as the toggles come.
  int directed_runs = 0;

  task automatic directed_toggles(int offset);
    int a = (Insts > 100) ? 1 : 0;
    int b = (Insts > 100) ? 100 : 1;
    int first;
    hot_valid = '0;
    hot_inst  = '0;
    hot_valid[0] = 1'b1;
    hot_inst[0+:InstW] = InstW'(a);
    @(negedge clk);
    wait_quiet(20000);
    first = start_inst_log.size();

    hot_valid[0] = 1'b0;
    @(negedge clk);
    wait_starts(first + 1);
    repeat (offset) @(negedge clk);
    hot_valid[0] = 1'b1;
    hot_valid[1] = 1'b1;
    hot_inst[InstW+:InstW] = InstW'(b);
    @(negedge clk);
    wait_starts(first + 2);
    repeat (offset) @(negedge clk);
    if (!park_valid || int'(park_inst) != a || start_inst_log.size() != first + 2)
      fail($sformatf("offset %0d: the bind of %0d ended before the third marker", offset, a));
    hot_valid[0] = 1'b0;
    @(negedge clk);
    wait_quiet(20000);

    if (start_inst_log.size() != first + 4)
      fail($sformatf("offset %0d: %0d migrations after the first marker, expected 4", offset,
                     start_inst_log.size() - first));
    else if (start_bind_log[first] || start_inst_log[first] != a ||
             !start_bind_log[first+1] || start_inst_log[first+1] != a ||
             !start_bind_log[first+2] || start_inst_log[first+2] != b ||
             start_bind_log[first+3] || start_inst_log[first+3] != a)
      fail($sformatf("offset %0d: the bind of %0d did not start before the later unbind of %0d",
                     offset, b, a));
    directed_runs++;
  endtask

  initial begin
    int seed = 1;
    int rounds = 3000;
    int pool_size;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($urandom(seed));

    // A small pool of instruments, so that lists overlap from one marker to
    // the next and every mix of keep, unbind and bind comes up.
    pool_size = (2 * Engines + 2 < Insts) ? 2 * Engines + 2 : Insts;
    while (pool.size() < pool_size) begin
      int inst;
      bit seen;
      inst = $urandom() % Insts;
      seen = 0;
      foreach (pool[k]) if (pool[k] == inst) seen = 1;
      if (!seen) pool.push_back(inst);
    end

    repeat (4) @(negedge clk);
    book_rst = 1'b0;

    for (int offset = 0; offset < 8; offset++) directed_toggles(offset);

    for (int round = 0; round < rounds; round++) begin
      int kind;
      kind = $urandom() % 10;
      park_pct = (round % 3 == 0) ? 100 : 40;
      if (kind < 6) begin
        // A marker, sometimes with a second one before the migrations end
        draw_list();
        if ($urandom() % 3 == 0) begin
          repeat ($urandom_range(1, 40)) @(negedge clk);
          draw_list();
        end
        @(negedge clk);
        wait_quiet(20000);
      end else if (kind < 9) begin
        // An APPLY: the list changes at the flip and hot_apply follows
        wait_quiet(20000);
        draw_list();
        @(negedge clk);
        hot_apply = 1'b1;
        @(negedge clk);
        hot_apply = 1'b0;
        wait_quiet(20000);
      end else begin
        // Book reset in the middle of migrations
        draw_list();
        repeat ($urandom_range(0, 60)) @(negedge clk);
        book_rst = 1'b1;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        hot_valid = '0;
        book_rst  = 1'b0;
        @(negedge clk);
      end
      if (migr_pending || bind_busy) fail("migrations did not settle");
      else if (!follows()) fail("binding does not follow a stable hot list");
    end
    repeat (4) @(negedge clk);

    if (binds == 0 || unbinds == 0 || chained == 0 || most_stall == 0 || measured_short == 0 ||
        wait_starts_held == 0 || directed_runs != 8 || aged_starts < directed_runs)
      fail($sformatf(
           "only %0d binds, %0d unbinds, %0d chained starts, %0d stalls, %0d owed after a later change, %0d starts held by C2, %0d directed runs, %0d starts by age",
           binds, unbinds, chained, most_stall, measured_short, wait_starts_held, directed_runs,
           aged_starts));
    if (errors != 0) begin
      $display("FAIL tb_migr: %0d errors", errors);
      $fatal(1);
    end
    $display(
        "PASS tb_migr: %0d migrations (%0d unbinds, %0d binds, %0d chained, %0d owed from a later change than the first unfollowed one, %0d started ahead of a move the order without ageing takes first), %0d applies, %0d resets, longest %0d cycles, most stall %0d, %0d cycles of a start held by C2, %0d directed toggle runs",
        migrations, unbinds, binds, chained, measured_short, aged_starts, applies, resets,
        longest, most_stall, wait_starts_held, directed_runs);
    $finish;
  end

endmodule

// The bench drives no message stream, so the APPLY bound counts every busy cycle.
bind ob_migr ob_migr_chk u_migr_chk (
    .*,
    .s_msg_tvalid (1'b0),
    .s_msg_tready (1'b0),
    .s_msg_tdata  ('0),
    .fifo_rd_valid(1'b0),
    .fifo_rd_ready(1'b0)
);
