// Bus, binding and book checker of one hot engine, bound into every ob_hot_engine.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_hot_chk (
    input logic                    clk,
    input logic [`OB_ENGINE_W-1:0] engine_id,
    input logic                    book_rst,
    input logic                    bk_valid,
    input logic [    `OB_OP_W-1:0] bk_op,
    input logic [   `OB_DEC_W-1:0] bk_info,
    input logic                    fill_append,
    input logic [            31:0] fill_price,
    input logic [            15:0] fill_cnt,
    input logic                    load_valid,
    input logic [`OB_ENGINE_W-1:0] load_engine,
    input logic [   `OB_ROW_W-1:0] load_bid_row,
    input logic [   `OB_ROW_W-1:0] load_ask_row,
    input logic [  `OB_SIDE_W-1:0] load_bid_state,
    input logic [  `OB_SIDE_W-1:0] load_ask_state,
    input logic [   `OB_ROW_W-1:0] bid_row,
    input logic [   `OB_ROW_W-1:0] ask_row,
    input logic [  `OB_SIDE_W-1:0] bid_state,
    input logic [  `OB_SIDE_W-1:0] ask_state,
    input logic                    unload_valid,
    input logic [   `OB_ROW_W-1:0] unload_bid_row,
    input logic                    res_valid,
    input logic                    res_none,
    input logic [  `OB_DREC_W-1:0] res_depth,
    input logic                    res_bbo_valid,
    input logic [  `OB_BREC_W-1:0] res_bbo,
    input logic                    fault_valid,
    input logic [            15:0] fault_inst,
    input logic                    rpt_valid,
    input logic                    rpt_side,
    input logic [            31:0] rpt_bound,
    input logic                    rpt_request,
    input logic [   `OB_LEVEL_W:0] rpt_kept,
    input logic                    rpt_beyond,
    input logic                    rpt_fill,
    // side datapath report and fill outcome inside the engine in A2
    input logic                    side_acted,
    input logic [  `OB_SRPT_W-1:0] side_report,
    input logic                    filled
);

  // The engine sees no rst_n, so its rules wait for the first book_rst. This
  // keeps the random state of the first cycle out of the checks.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire off = book_rst || !reset_seen;

  // OPERATIONS OF THIS engine_id
  wire mine = bk_valid && (bk_op[`OB_OP_PATH] == (4'(engine_id) + 4'd1));
  wire op_msg = mine && bk_op[`OB_OP_IS_MSG];
  wire op_copy = mine && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_COPY);
  wire op_fill = mine && !bk_op[`OB_OP_IS_MSG] && (bk_op[`OB_OP_KIND] == `OB_K_FILL);
  wire op_bind = op_copy && (bk_op[`OB_OP_TYPE] == `OB_COPY_BIND);
  wire op_unbind = op_copy && (bk_op[`OB_OP_TYPE] == `OB_COPY_UNBIND);
  wire op_any = op_msg || op_copy || op_fill;
  wire load_here = load_valid && (load_engine == engine_id);

  wire [3:0] op_type = bk_op[`OB_OP_TYPE];
  wire op_accept = op_msg && (bk_info[`OB_DEC_REJ] == `OB_R_NONE);
  wire op_clear = op_accept && (op_type == `OB_T_CLEAR || op_type == `OB_T_SNAP_BEGIN);
  wire op_act = op_accept && !op_clear && (op_type != `OB_T_SNAP_END) && (op_type != `OB_T_EPOCH);

  // HISTORY
  logic any_last;
  logic bind_last;
  logic unbind_last;
  logic [1:0] msg_pipe;
  logic [1:0] fill_pipe;
  logic [1:0] modify_pipe;
  logic bound;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      any_last <= 1'b0;
      bind_last <= 1'b0;
      unbind_last <= 1'b0;
      msg_pipe <= '0;
      fill_pipe <= '0;
      modify_pipe <= '0;
      bound <= 1'b0;
    end else begin
      any_last <= op_any;
      bind_last <= op_bind;
      unbind_last <= op_unbind;
      msg_pipe <= {msg_pipe[0], op_msg};
      fill_pipe <= {fill_pipe[0], op_fill};
      modify_pipe <= {modify_pipe[0], op_accept && op_type == `OB_T_MODIFY};
      if (load_here) bound <= 1'b1;
      else if (op_unbind) bound <= 1'b0;
    end
  end

  // SIDE SHAPE
  function automatic int shape_fault(input logic [`OB_ROW_W-1:0] row, input bit ask);
    logic [`OB_LVL_W-1:0] a;
    logic [`OB_LVL_W-1:0] b;
    for (int i = 0; i < `OB_LEVELS; i++) begin
      a = row[i*`OB_LVL_W+:`OB_LVL_W];
      if (a[`OB_LVL_COUNT] == '0 && a != '0) return i;
      if (i + 1 < `OB_LEVELS) begin
        b = row[(i+1)*`OB_LVL_W+:`OB_LVL_W];
        if (a[`OB_LVL_COUNT] == '0 && b[`OB_LVL_COUNT] != '0) return i;
        if (a[`OB_LVL_COUNT] != '0 && b[`OB_LVL_COUNT] != '0) begin
          if (ask ? (a[`OB_LVL_PRICE] >= b[`OB_LVL_PRICE]) : (a[`OB_LVL_PRICE] <= b[`OB_LVL_PRICE]))
            return i;
        end
      end
    end
    return -1;
  endfunction

  function automatic logic [63:0] total_orders(input logic [`OB_ROW_W-1:0] row,
                                               input logic [`OB_SIDE_W-1:0] state);
    logic [63:0] sum = 64'(state[`OB_SIDE_BCNT]);
    for (int i = 0; i < `OB_LEVELS; i++) sum += 64'(row[i*`OB_LVL_W+64+:16]);
    return sum;
  endfunction

  function automatic logic [63:0] total_qty(input logic [`OB_ROW_W-1:0] row,
                                            input logic [`OB_SIDE_W-1:0] state);
    logic [63:0] sum = 64'(state[`OB_SIDE_BQTY]);
    for (int i = 0; i < `OB_LEVELS; i++) sum += 64'(row[i*`OB_LVL_W+32+:32]);
    return sum;
  endfunction

  int bid_shape;
  int ask_shape;
  always_comb begin
    bid_shape = shape_fault(bid_row, 1'b0);
    ask_shape = shape_fault(ask_row, 1'b1);
  end

  // RUNNING ORDER TOTALS
  // The engine's own count of orders and quantity per side, from the loads
  // and the decisions it acted on, applied when the engine writes.
  logic [63:0] run_orders[2];
  logic [63:0] run_qty[2];
  logic delta_valid;
  logic delta_clear;
  logic delta_side;
  logic signed [63:0] delta_orders;
  logic signed [63:0] delta_qty;

  wire signed [63:0] op_orders = 64'(bk_info[`OB_DEC_ADD_V] && bk_info[`OB_DEC_ADD_CNT]) -
      64'(bk_info[`OB_DEC_SUB_V] && bk_info[`OB_DEC_SUB_CNT]);
  wire signed [63:0] op_qty = (bk_info[`OB_DEC_ADD_V] ? 64'(bk_info[`OB_DEC_ADD_QTY]) : 64'd0) -
      (bk_info[`OB_DEC_SUB_V] ? 64'(bk_info[`OB_DEC_SUB_QTY]) : 64'd0);

  always_ff @(posedge clk) begin
    if (book_rst) begin
      delta_valid <= 1'b0;
      delta_clear <= 1'b0;
    end else begin
      delta_valid <= op_act;
      delta_clear <= op_clear;
    end
    delta_side   <= bk_info[`OB_DEC_SIDE];
    delta_orders <= op_orders;
    delta_qty    <= op_qty;
    if (load_here) begin
      run_orders[0] <= total_orders(load_bid_row, load_bid_state);
      run_orders[1] <= total_orders(load_ask_row, load_ask_state);
      run_qty[0] <= total_qty(load_bid_row, load_bid_state);
      run_qty[1] <= total_qty(load_ask_row, load_ask_state);
    end else if (delta_clear) begin
      run_orders[0] <= '0;
      run_orders[1] <= '0;
      run_qty[0] <= '0;
      run_qty[1] <= '0;
    end else if (delta_valid) begin
      run_orders[delta_side] <= run_orders[delta_side] + delta_orders;
      run_qty[delta_side] <= run_qty[delta_side] + delta_qty;
    end
  end

  wire bid_counted = !bid_state[`OB_SIDE_FAULT];
  wire ask_counted = !ask_state[`OB_SIDE_FAULT];

  // BUS RULES
  a_hot_spacing :
  assert property (@(posedge clk) disable iff (off) op_any |-> !any_last)
  else $error("ob_hot_chk a_hot_spacing: engine %0d operations one cycle apart", engine_id);

  a_hot_load_alone :
  assert property (@(posedge clk) disable iff (off) load_here |-> bind_last && !op_any)
  else
    $error(
        "ob_hot_chk a_hot_load_alone: engine %0d load without a bind in the cycle before, or beside an operation",
        engine_id
    );

  a_hot_bind_free :
  assert property (@(posedge clk) disable iff (off) op_bind |-> !bound)
  else $error("ob_hot_chk a_hot_bind_free: bind of engine %0d while bound", engine_id);

  a_hot_op_bound :
  assert property (@(posedge clk) disable iff (off) op_msg || op_fill || op_unbind |-> bound)
  else $error("ob_hot_chk a_hot_op_bound: operation on free engine %0d", engine_id);

  // COPY DATA
  // A load fills both rows and side states in one cycle, and an unbind
  // drives out the row the engine holds.
  a_hot_load_data :
  assert property (@(posedge clk) disable iff (off)
      load_here |=> {bid_row, ask_row, bid_state, ask_state} ==
          $past({load_bid_row, load_ask_row, load_bid_state, load_ask_state}))
  else $error("ob_hot_chk a_hot_load_data: engine %0d does not hold the book it was loaded with",
              engine_id);

  a_hot_unload_row :
  assert property (@(posedge clk) disable iff (off) unload_valid |-> unload_bid_row == bid_row)
  else $error("ob_hot_chk a_hot_unload_row: engine %0d unloads another bid row than it holds",
              engine_id);

  // RESULT TIMING AND IDLE OUTPUTS
  // A message gives a record, and a fill a record or none.
  a_hot_res_timing :
  assert property (@(posedge clk) disable iff (off)
      (res_valid || res_none) == (msg_pipe[1] || fill_pipe[1]) && !(res_valid && res_none) &&
      (!res_none || fill_pipe[1]))
  else
    $error(
        "ob_hot_chk a_hot_res_timing: engine %0d res_valid %0b res_none %0b", engine_id, res_valid,
        res_none
    );

  a_hot_fill_kind :
  assert property (@(posedge clk) disable iff (off)
      res_valid |-> (res_depth[`OB_DREC_KIND] == `OB_KIND_FILL) == fill_pipe[1])
  else $error("ob_hot_chk a_hot_fill_kind: engine %0d FILL kind and fill disagree", engine_id);

  a_hot_unload_timing :
  assert property (@(posedge clk) disable iff (off) unload_valid == unbind_last)
  else $error("ob_hot_chk a_hot_unload_timing: engine %0d unload_valid %0b", engine_id, unload_valid);

  a_hot_fault_record :
  assert property (@(posedge clk) disable iff (off) fault_valid |-> res_valid)
  else $error("ob_hot_chk a_hot_fault_record: engine %0d fault without a record", engine_id);

  a_hot_bbo_record :
  assert property (@(posedge clk) disable iff (off) res_bbo_valid |-> res_valid)
  else $error("ob_hot_chk a_hot_bbo_record: engine %0d m_bbo without a record", engine_id);

  // The array ORs its engines, so an engine without a record drives zero.
  a_hot_idle_zero :
  assert property (@(posedge clk) disable iff (off)
      !res_valid |-> res_depth == '0 && res_bbo == '0 && fault_inst == '0)
  else $error("ob_hot_chk a_hot_idle_zero: engine %0d drives a record while idle", engine_id);

  a_hot_unload_zero :
  assert property (@(posedge clk) disable iff (off) !unload_valid |-> unload_bid_row == '0)
  else
    $error("ob_hot_chk a_hot_unload_zero: engine %0d drives its row while not unloading", engine_id);

  // BOUNDARY
  // Kept levels of a side with beyond orders lie at or better than its
  // boundary, and every reported beyond change lies worse.
  function automatic bit behind_bound(input logic [`OB_ROW_W-1:0] row,
                                      input logic [`OB_SIDE_W-1:0] state, input bit ask);
    logic [31:0] p = state[`OB_SIDE_BOUND];
    logic [`OB_LVL_W-1:0] a;
    if (state[`OB_SIDE_BCNT] == '0 || state[`OB_SIDE_FAULT]) return 1'b0;
    for (int i = 0; i < `OB_LEVELS; i++) begin
      a = row[i*`OB_LVL_W+:`OB_LVL_W];
      if (a[`OB_LVL_COUNT] != '0 && (ask ? a[`OB_LVL_PRICE] > p : a[`OB_LVL_PRICE] < p))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit worse(logic side, logic [31:0] price, logic [31:0] limit);
    return side ? price > limit : price < limit;
  endfunction

  // A sub is compared with the boundary before the operation, because an
  // append that empties the beyond counters can move the boundary past the
  // order it took. The engine flops still hold the state before in B0+1.
  // The beyond changes and the fill outcome are registered here beside the
  // report, which carries only what the rescan reads.
  logic side_b1;
  logic report_faulted;
  logic [31:0] bound_before;
  logic [`OB_SRPT_W-1:0] report_b2;
  logic report_filled;
  always_ff @(posedge clk) begin
    report_b2 <= side_acted ? side_report : '0;
    report_filled <= filled && side_acted;
    side_b1 <= bk_info[`OB_DEC_SIDE];
    report_faulted <= side_b1 ? ask_state[`OB_SIDE_FAULT] : bid_state[`OB_SIDE_FAULT];
    bound_before <= side_b1 ? ask_state[`OB_SIDE_BOUND] : bid_state[`OB_SIDE_BOUND];
  end

  wire report_sub_v = report_b2[`OB_SRPT_SUB_V];
  wire [31:0] report_sub_price = report_b2[`OB_SRPT_SUB_PRICE];
  wire report_add_v = report_b2[`OB_SRPT_ADD_V];
  wire [31:0] report_add_price = report_b2[`OB_SRPT_ADD_PRICE];
  wire report_push_v = report_b2[`OB_SRPT_PUSH_V];
  wire [31:0] report_push_price = report_b2[`OB_SRPT_PUSH_PRICE];

  a_hot_bound_kept :
  assert property (@(posedge clk) disable iff (off)
      bound |-> !behind_bound(bid_row, bid_state, 1'b0) && !behind_bound(ask_row, ask_state, 1'b1))
  else $error("ob_hot_chk a_hot_bound_kept: engine %0d keeps a level worse than its boundary",
              engine_id);

  a_hot_rpt_timing :
  assert property (@(posedge clk) disable iff (off)
      rpt_valid == (msg_pipe[1] || fill_pipe[1]) && (rpt_fill == fill_pipe[1]) &&
      (!report_filled || res_valid) && (!rpt_fill || report_filled || res_none))
  else $error("ob_hot_chk a_hot_rpt_timing: engine %0d report out of step with its result",
              engine_id);

  a_hot_rpt_request :
  assert property (@(posedge clk) disable iff (off)
      rpt_request |-> rpt_valid && rpt_beyond && rpt_kept < `OB_PUB)
  else $error("ob_hot_chk a_hot_rpt_request: engine %0d request for a side of %0d levels",
              engine_id, rpt_kept);

  a_hot_rpt_beyond_worse :
  assert property (@(posedge clk) disable iff (off)
      rpt_valid && !report_faulted |->
      (!report_sub_v || worse(rpt_side, report_sub_price, bound_before)) &&
      (!report_add_v || worse(rpt_side, report_add_price, rpt_bound)) &&
      (!report_push_v || worse(rpt_side, report_push_price, rpt_bound)))
  else
    $error(
        "ob_hot_chk a_hot_rpt_beyond_worse: engine %0d beyond change at or better than the boundary %0d",
        engine_id,
        rpt_bound
    );

  // FILL INPUT
  // An appending fill into a side with a free level brings at least one
  // order at a price behind every kept level, the input rule of the proof of
  // the engine.
  function automatic bit fill_behind(input logic [`OB_ROW_W-1:0] row, input bit ask,
                                     input logic [31:0] price);
    logic [`OB_LVL_W-1:0] a;
    for (int i = 0; i < `OB_LEVELS; i++) begin
      a = row[i*`OB_LVL_W+:`OB_LVL_W];
      if (a[`OB_LVL_COUNT] != '0 && (ask ? price <= a[`OB_LVL_PRICE] : price >= a[`OB_LVL_PRICE]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  wire fill_ask = bk_info[`OB_DEC_SIDE];
  wire [`OB_ROW_W-1:0] fill_row = fill_ask ? ask_row : bid_row;
  wire fill_full = fill_row[(`OB_LEVELS-1)*`OB_LVL_W+64+:16] != '0;

  a_hot_fill_behind :
  assert property (@(posedge clk) disable iff (off)
      op_fill && fill_append && !fill_full |->
      fill_cnt != '0 && fill_behind(fill_row, fill_ask, fill_price))
  else
    $error(
        "ob_hot_chk a_hot_fill_behind: engine %0d fill at %0d with %0d orders not behind the kept levels",
        engine_id,
        fill_price,
        fill_cnt
    );

  // BOOK INVARIANTS
  a_hot_bid_sorted :
  assert property (@(posedge clk) disable iff (off) bound |-> bid_shape < 0)
  else
    $error(
        "ob_hot_chk a_hot_bid_sorted: engine %0d bid side unsorted, gapped or dirty at level %0d",
        engine_id,
        bid_shape
    );

  a_hot_ask_sorted :
  assert property (@(posedge clk) disable iff (off) bound |-> ask_shape < 0)
  else
    $error(
        "ob_hot_chk a_hot_ask_sorted: engine %0d ask side unsorted, gapped or dirty at level %0d",
        engine_id,
        ask_shape
    );

  a_hot_bid_orders :
  assert property (@(posedge clk) disable iff (off) bound && bid_counted |-> total_orders(
      bid_row, bid_state
  ) == run_orders[0] && total_qty(
      bid_row, bid_state
  ) == run_qty[0])
  else
    $error(
        "ob_hot_chk a_hot_bid_orders: engine %0d bid side holds %0d orders and %0d quantity, expected %0d and %0d",
        engine_id,
        total_orders(
            bid_row, bid_state
        ),
        total_qty(
            bid_row, bid_state
        ),
        run_orders[0],
        run_qty[0]
    );

  a_hot_ask_orders :
  assert property (@(posedge clk) disable iff (off) bound && ask_counted |-> total_orders(
      ask_row, ask_state
  ) == run_orders[1] && total_qty(
      ask_row, ask_state
  ) == run_qty[1])
  else
    $error(
        "ob_hot_chk a_hot_ask_orders: engine %0d ask side holds %0d orders and %0d quantity, expected %0d and %0d",
        engine_id,
        total_orders(
            ask_row, ask_state
        ),
        total_qty(
            ask_row, ask_state
        ),
        run_orders[1],
        run_qty[1]
    );

  // COVERAGE
  c_hot_full :
  cover property (@(posedge clk) disable iff (off)
      bound && bid_row[(`OB_LEVELS-1)*`OB_LVL_W+64+:16] != '0);
  c_hot_back_to_back :
  cover property (@(posedge clk) disable iff (off) op_msg && msg_pipe[1]);
  c_hot_load :
  cover property (@(posedge clk) disable iff (off) load_here);
  c_hot_fill :
  cover property (@(posedge clk) disable iff (off) report_filled);
  c_hot_fill_none :
  cover property (@(posedge clk) disable iff (off) rpt_fill && !report_filled);

  // A MODIFY on the engine that moves one order between the kept levels and
  // the beyond counters, with the side ending one level either side of level
  // 32, or of level 64 (a push counts there too), as on the cold path
  wire modify_out = rpt_valid && modify_pipe[1];
  wire modify_moves = report_sub_v != report_add_v;
  localparam int Half = `OB_LEVELS / 2;

  p_hot_modify_across_32 :
  cover property (@(posedge clk) disable iff (off)
      modify_out && modify_moves && (rpt_kept == Half - 1 || rpt_kept == Half));
  p_hot_modify_across_64 :
  cover property (@(posedge clk) disable iff (off)
      modify_out && ((modify_moves && rpt_kept >= `OB_LEVELS - 1) || report_push_v));

endmodule

/* verilator lint_on UNUSEDSIGNAL */
