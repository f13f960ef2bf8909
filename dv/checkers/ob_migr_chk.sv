// Binding rules: unique bindings, copy handshake and fields, and the APPLY bound.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_migr_chk (
    input logic                              clk,
    input logic                              book_rst,
    input logic [           `OB_ENGINES-1:0] hot_valid,
    input logic [`OB_ENGINES*`OB_INST_W-1:0] hot_inst,
    input logic                              hot_apply,
    input logic [           `OB_ENGINES-1:0] bind_valid,
    input logic [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    input logic                              bind_busy,
    input logic                              copy_req_valid,
    input logic [              `OB_OP_W-1:0] copy_req_op,
    input logic                              copy_req_ready,
    input logic [                       1:0] state_reg,
    input logic [           `OB_ENGINES-1:0] unbind_mask_reg,
    input logic [           `OB_ENGINES-1:0] need_mask_reg
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  localparam int Engines = `OB_ENGINES;
  localparam int InstW = `OB_INST_W;
  localparam int BusyLimit = 100;  // cycles from hot_apply to bind_busy low
  localparam int CopyWritten = 7;  // cycles from a copy's issue to its row or engine write
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateRun = 2'd2;

  wire copy_fire = copy_req_valid && copy_req_ready;
  wire [3:0] copy_path = copy_req_op[`OB_OP_PATH];
  wire [3:0] copy_type = copy_req_op[`OB_OP_TYPE];
  wire [15:0] copy_inst = copy_req_op[`OB_OP_INST];
  wire copy_is_bind = copy_type == `OB_COPY_BIND;
  wire [`OB_ENGINE_W-1:0] copy_engine = copy_path[`OB_ENGINE_W-1:0] - 1'b1;

  function automatic logic [InstW-1:0] inst_of(input logic [Engines*InstW-1:0] list, input int k);
    return list[k*InstW+:InstW];
  endfunction

  // UNIQUE BINDINGS
  logic inst_twice;
  always_comb begin
    inst_twice = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      for (int f = e + 1; f < Engines; f++) begin
        if (bind_valid[e] && bind_valid[f] && inst_of(bind_inst, e) == inst_of(bind_inst, f))
          inst_twice = 1'b1;
      end
    end
  end

  a_inst_once :
  assert property (@(posedge clk) disable iff (checks_off) !inst_twice)
  else $error("ob_migr_chk a_inst_once: one instrument bound to two engines");

  // A bind takes a free engine and an unbind releases the instrument that
  // the engine serves, so no engine ever serves two instruments.
  a_bind_free_engine :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_fire && copy_is_bind |-> !bind_valid[copy_engine])
  else
    $error("ob_migr_chk a_bind_free_engine: bind copy to engine %0d, which is bound", copy_engine);

  a_unbind_own_inst :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_fire && !copy_is_bind |->
      bind_valid[copy_engine] && inst_of(
      bind_inst, int'(copy_engine)
  ) == copy_inst[InstW-1:0])
  else
    $error(
        "ob_migr_chk a_unbind_own_inst: unbind copy of %0d from engine %0d", copy_inst, copy_engine
    );

  a_table_at_copy :
  assert property (@(posedge clk) disable iff (checks_off) !copy_fire |=> $stable(
      bind_valid
  ) && $stable(
      bind_inst
  ))
  else $error("ob_migr_chk a_table_at_copy: binding table changed without a copy");

  // COPY PORT
  a_copy_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_req_valid && !copy_req_ready |=> copy_req_valid && $stable(
      copy_req_op
  ))
  else $error("ob_migr_chk a_copy_hold: copy request dropped or changed before it issued");

  a_copy_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      copy_req_valid |-> !copy_req_op[`OB_OP_IS_MSG] && copy_req_op[`OB_OP_KIND] == `OB_K_COPY &&
      (copy_type == `OB_COPY_BIND || copy_type == `OB_COPY_UNBIND) &&
      copy_req_op[`OB_OP_USE_ROW] && !copy_req_op[`OB_OP_USE_OTAB] &&
      copy_path >= 4'd1 && copy_path <= 4'(Engines) && copy_inst < `OB_INST)
  else $error("ob_migr_chk a_copy_fields: malformed copy operation");

  a_copy_in_busy :
  assert property (@(posedge clk) disable iff (checks_off) copy_req_valid |-> bind_busy)
  else $error("ob_migr_chk a_copy_in_busy: copy request while the binding is idle");

  // No idle cycle while copies remain, so the bound depends only on ready.
  a_copy_progress :
  assert property (@(posedge clk) disable iff (checks_off)
      state_reg == StateRun && (unbind_mask_reg != 0 || need_mask_reg != 0) |=> copy_req_valid)
  else $error("ob_migr_chk a_copy_progress: copies remain and none is offered");

  // APPLY
  a_apply_idle :
  assert property (@(posedge clk) disable iff (checks_off) hot_apply |-> state_reg == StateIdle)
  else $error("ob_migr_chk a_apply_idle: hot_apply while a binding change runs");

  a_apply_busy :
  assert property (@(posedge clk) disable iff (checks_off) hot_apply |-> bind_busy)
  else $error("ob_migr_chk a_apply_busy: bind_busy low in the cycle of hot_apply");

  logic hot_dup;
  always_comb begin
    hot_dup = 1'b0;
    for (int k = 0; k < Engines; k++) begin
      for (int j = k + 1; j < Engines; j++) begin
        if (hot_valid[k] && hot_valid[j] && inst_of(hot_inst, k) == inst_of(hot_inst, j))
          hot_dup = 1'b1;
      end
    end
  end

  a_hot_list_distinct :
  assert property (@(posedge clk) disable iff (checks_off) hot_apply |-> !hot_dup)
  else $error("ob_migr_chk a_hot_list_distinct: an instrument is twice in the hot list");

  // The hot list of the APPLY, held here, must be the binding when busy falls.
  logic [Engines-1:0] list_valid;
  logic [Engines*InstW-1:0] list_inst;
  int busy_cycles;
  int since_copy;

  always_ff @(posedge clk) begin
    if (checks_off) begin
      list_valid  <= '0;
      busy_cycles <= 0;
      since_copy  <= CopyWritten + 1;
    end else begin
      if (hot_apply) begin
        list_valid <= hot_valid;
        list_inst  <= hot_inst;
      end
      busy_cycles <= bind_busy ? busy_cycles + 1 : 0;
      since_copy  <= copy_fire ? 1 : (since_copy > CopyWritten ? since_copy : since_copy + 1);
    end
  end

  logic table_matches;
  always_comb begin
    logic found;
    found = 1'b0;
    table_matches = 1'b1;
    for (int e = 0; e < Engines; e++) begin
      if (bind_valid[e]) begin
        found = 1'b0;
        for (int k = 0; k < Engines; k++)
        if (list_valid[k] && inst_of(list_inst, k) == inst_of(bind_inst, e)) found = 1'b1;
        if (!found) table_matches = 1'b0;
      end
    end
    for (int k = 0; k < Engines; k++) begin
      if (list_valid[k]) begin
        found = 1'b0;
        for (int e = 0; e < Engines; e++)
        if (bind_valid[e] && inst_of(list_inst, k) == inst_of(bind_inst, e)) found = 1'b1;
        if (!found) table_matches = 1'b0;
      end
    end
  end

  a_match_at_end :
  assert property (@(posedge clk) disable iff (checks_off) $fell(bind_busy) |-> table_matches)
  else $error("ob_migr_chk a_match_at_end: binding differs from the hot list when busy fell");

  a_busy_bound :
  assert property (@(posedge clk) disable iff (checks_off) busy_cycles <= BusyLimit)
  else $error("ob_migr_chk a_busy_bound: bind_busy high for more than %0d cycles", BusyLimit);

  a_busy_until_written :
  assert property (@(posedge clk) disable iff (checks_off) since_copy <= CopyWritten |-> bind_busy)
  else
    $error(
        "ob_migr_chk a_busy_until_written: bind_busy low %0d cycles after a copy issued", since_copy
    );

  c_unbind :
  cover property (@(posedge clk) disable iff (checks_off) copy_fire && !copy_is_bind);
  c_bind :
  cover property (@(posedge clk) disable iff (checks_off) copy_fire && copy_is_bind);
  c_copy_wait :
  cover property (@(posedge clk) disable iff (checks_off) copy_req_valid && !copy_req_ready);

endmodule

bind ob_migr ob_migr_chk u_migr_chk (.*);
