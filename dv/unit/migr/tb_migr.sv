`include "ob_defs.vh"

module tb_migr;

  localparam int Engines = `OB_ENGINES;
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int BusyLimit = 100;  // cycles from hot_apply to bind_busy low
  localparam int CopyWritten = 7;  // a copy is written in B0+3, seven cycles after it issues
  localparam int ReadyHoldMax = 3;  // cycles the issue stage may hold a copy back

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
      .copy_req_ready(copy_req_ready)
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
  // Ready is random and never withheld for more than a few cycles in a row,
  // as the issue stage puts a copy ahead of every other candidate.
  int ready_pct = 60;
  int ready_held = 0;
  always @(negedge clk) begin
    if (ready_held >= ReadyHoldMax || ($urandom() % 100) < ready_pct) begin
      copy_req_ready <= 1'b1;
      ready_held = 0;
    end else begin
      copy_req_ready <= 1'b0;
      ready_held++;
    end
  end

  // REFERENCE MODEL
  // The binding table as the specification leaves it after each copy, and
  // the copies still owed by the last APPLY: unbinds as a set, then binds in
  // rising instrument order.
  bit model_valid[Engines];
  int model_inst[Engines];
  bit model_busy = 0;
  longint unsigned apply_cycle;
  longint unsigned last_fire_cycle;
  bit fired_any;
  bit owed_unbind[Engines];
  int owed_bind[$];
  int list_now[$];  // hot list of the APPLY

  int applies = 0;
  int unbinds = 0;
  int binds = 0;
  int resets = 0;
  int longest_busy = 0;

  function automatic int lowest_free();
    for (int e = 0; e < Engines; e++) if (!model_valid[e]) return e;
    return -1;
  endfunction

  function automatic bit in_list(int inst);
    foreach (list_now[k]) if (list_now[k] == inst) return 1;
    return 0;
  endfunction

  function automatic bit owed_any();
    foreach (owed_unbind[e]) if (owed_unbind[e]) return 1;
    return owed_bind.size() != 0;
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

  function automatic void take_apply();
    list_now.delete();
    for (int k = 0; k < Engines; k++)
    if (hot_valid[k]) list_now.push_back(int'(hot_inst[k*InstW+:InstW]));
    for (int e = 0; e < Engines; e++) owed_unbind[e] = model_valid[e] && !in_list(model_inst[e]);
    owed_bind.delete();
    foreach (list_now[k]) begin
      bit bound = 0;
      for (int e = 0; e < Engines; e++)
      if (model_valid[e] && model_inst[e] == list_now[k]) bound = 1;
      if (!bound) owed_bind.push_back(list_now[k]);
    end
    owed_bind.sort();
    model_busy  = 1;
    apply_cycle = cycles;
    fired_any   = 0;
    applies++;
  endfunction

  function automatic void take_copy();
    int typ = int'(copy_req_op[`OB_OP_TYPE]);
    int inst = int'(copy_req_op[`OB_OP_INST]);
    int engine = int'(copy_req_op[`OB_OP_PATH]) - 1;
    bit unbind_owed = 0;
    foreach (owed_unbind[e]) if (owed_unbind[e]) unbind_owed = 1;

    if (copy_req_op[`OB_OP_IS_MSG] || copy_req_op[`OB_OP_KIND] != `OB_K_COPY ||
        !copy_req_op[`OB_OP_USE_ROW] || copy_req_op[`OB_OP_USE_OTAB])
      fail("copy operation with wrong flags or kind");
    if (engine < 0 || engine >= Engines) begin
      fail($sformatf("copy to path %0d", engine + 1));
      return;
    end

    if (!model_busy) begin
      fail("copy issued outside an APPLY");
    end else if (unbind_owed) begin
      if (typ != int'(`OB_COPY_UNBIND)) fail($sformatf("bind of %0d before the unbinds", inst));
      else if (!owed_unbind[engine])
        fail($sformatf("unbind of engine %0d, which keeps its binding", engine));
      else if (inst != model_inst[engine])
        fail($sformatf(
             "unbind of %0d from engine %0d, which serves %0d", inst, engine, model_inst[engine]));
      else begin
        owed_unbind[engine] = 0;
        model_valid[engine] = 0;
        unbinds++;
      end
    end else if (owed_bind.size() != 0) begin
      int free_engine = lowest_free();
      if (typ != int'(`OB_COPY_BIND)) fail($sformatf("unbind of engine %0d not owed", engine));
      else if (inst != owed_bind[0])
        fail($sformatf("bind of %0d, expected %0d next", inst, owed_bind[0]));
      else if (engine != free_engine)
        fail($sformatf("bind of %0d to engine %0d, lowest free is %0d", inst, engine, free_engine));
      else begin
        void'(owed_bind.pop_front());
        model_valid[engine] = 1;
        model_inst[engine]  = inst;
        binds++;
      end
    end else begin
      fail($sformatf("copy of %0d to engine %0d with none owed", inst, engine));
    end
    last_fire_cycle = cycles;
    fired_any = 1;
  endfunction

  function automatic void take_busy_fall();
    int span = int'(cycles - apply_cycle);
    if (owed_any()) fail("bind_busy fell with copies still owed");
    if (fired_any && cycles - last_fire_cycle <= CopyWritten)
      fail($sformatf(
           "bind_busy fell %0d cycles after the last copy issued", cycles - last_fire_cycle));
    if (span > BusyLimit) fail($sformatf("bind_busy high for %0d cycles", span));
    if (span > longest_busy) longest_busy = span;
    for (int e = 0; e < Engines; e++)
    if (model_valid[e] && !in_list(model_inst[e]))
      fail($sformatf("engine %0d still serves %0d, which is not hot", e, model_inst[e]));
    foreach (list_now[k]) begin
      bit bound = 0;
      for (int e = 0; e < Engines; e++)
      if (model_valid[e] && model_inst[e] == list_now[k]) bound = 1;
      if (!bound) fail($sformatf("hot instrument %0d has no engine", list_now[k]));
    end
    model_busy = 0;
  endfunction

  always @(posedge clk) begin
    if (book_rst) begin
      for (int e = 0; e < Engines; e++) begin
        model_valid[e] = 0;
        owed_unbind[e] = 0;
      end
      owed_bind.delete();
      model_busy = 0;
    end else begin
      check_table();
      if (hot_apply) begin
        if (model_busy) fail("bench fault: APPLY while busy");
        take_apply();
      end
      if (model_busy && !bind_busy) take_busy_fall();
      else if (!model_busy && bind_busy) fail("bind_busy high with no APPLY");
      if (copy_req_valid && !model_busy) fail("copy request with no APPLY");
      if (copy_req_valid && copy_req_ready) take_copy();
    end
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

  initial begin
    int seed = 1;
    int rounds = 3000;
    int pool_size;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($urandom(seed));

    // A small pool of instruments, so that lists overlap from one APPLY to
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

    for (int round = 0; round < rounds; round++) begin
      // Idle gap, with the hot list moving while no APPLY runs
      repeat ($urandom_range(
          0, 6
      )) begin
        @(negedge clk);
        if ($urandom() % 3 == 0) draw_list();
      end
      // The directory takes no command while DIR_BUSY reads 1, so an APPLY
      // always follows at least one cycle with bind_busy low.
      while (bind_busy) @(negedge clk);
      @(negedge clk);

      draw_list();
      hot_apply = 1'b1;
      @(negedge clk);
      hot_apply = 1'b0;

      if ($urandom() % 40 == 0) begin
        repeat ($urandom_range(0, 30)) @(negedge clk);
        book_rst = 1'b1;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        book_rst = 1'b0;
      end else begin
        while (bind_busy) @(negedge clk);
      end
    end
    while (bind_busy) @(negedge clk);
    repeat (4) @(negedge clk);

    if (binds == 0 || unbinds == 0)
      fail($sformatf("only %0d binds and %0d unbinds ran", binds, unbinds));
    if (errors != 0) begin
      $display("FAIL tb_migr: %0d errors", errors);
      $fatal(1);
    end
    $display(
        "PASS tb_migr: %0d applies, %0d copies checked (%0d unbinds, %0d binds), %0d resets, longest busy %0d cycles",
        applies, unbinds + binds, unbinds, binds, resets, longest_busy);
    $finish;
  end

endmodule
