// Migration safety at the issue bus: every message issued once, in order, on the path of its book.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_move_chk (
    input logic                            clk,
    input logic                            book_rst,
    input logic [                    15:0] cfg_inst_count,
    input logic                            chk_valid,
    input logic [            `OB_OP_W-1:0] chk_op,
    input logic                            chk_ready,
    input logic                            iss_valid,
    input logic [            `OB_OP_W-1:0] iss_op,
    input logic [                     3:0] queue_count,
    input logic [$clog2(`OB_REPLAY+1)-1:0] replay_count
);

  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int Engines = `OB_ENGINES;
  localparam int Gap = 9;  // least bus cycles between a copy and an operation of its instrument

  typedef logic [`OB_OP_W-1:0] op_t;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // PENDING MESSAGES
  // A message belongs to an instrument by the rule of the check stage
  // (a_chk_park of ob_ingress_chk). Those of each instrument wait in stream
  // order, the others in one list, each as the whole operation that left C2.
  op_t owned_q[Insts][$];
  op_t other_q[$];
  int pending;

  wire [15:0] chk_inst = chk_op[`OB_OP_INST];
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  wire [InstW-1:0] chk_index = chk_inst[InstW-1:0];
  wire [InstW-1:0] iss_index = iss_inst[InstW-1:0];
  wire chk_in_range = (chk_inst >> InstW) == '0;
  wire iss_in_range = (iss_inst >> InstW) == '0;
  wire chk_owned = chk_op[`OB_OP_TYPE] != `OB_T_EPOCH && chk_inst < cfg_inst_count && chk_in_range &&
      32'(chk_inst) < Insts;
  wire handed = chk_valid && chk_ready;
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  wire iss_copy = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_COPY;
  wire iss_fill = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_FILL;
  wire [3:0] iss_path = iss_op[`OB_OP_PATH];

  logic iss_owned;  // the issued message is the oldest pending one of its instrument
  int other_at;  // place of the issued message among the others
  always_comb begin
    iss_owned = 1'b0;
    other_at  = -1;
    if (iss_msg && iss_op[`OB_OP_TYPE] != `OB_T_EPOCH && iss_in_range &&
        owned_q[iss_index].size() != 0 && owned_q[iss_index][0] == iss_op)
      iss_owned = 1'b1;
    if (iss_msg && !iss_owned) begin
      for (int k = 0; k < other_q.size(); k++) begin
        if (other_at < 0 && other_q[k] == iss_op) other_at = k;
      end
    end
  end

  // BOOK LOCATION
  // A bind copy on the issue bus moves the book to its engine and an unbind
  // copy back to the cold rows.
  logic [3:0] location[Insts];
  longint cycle;
  longint last_owner[Insts];  // bus cycle of the last operation of the instrument
  longint last_copy[Insts];

  wire copy_bind = iss_op[`OB_OP_TYPE] == `OB_COPY_BIND;
  wire iss_owner = iss_owned || (iss_fill && iss_in_range);

  logic engine_free;
  always_comb begin
    engine_free = 1'b1;
    for (int inst = 0; inst < Insts; inst++) if (location[inst] == iss_path) engine_free = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (book_rst) begin
      for (int inst = 0; inst < Insts; inst++) begin
        owned_q[inst].delete();
        location[inst]   <= `OB_PATH_COLD;
        last_owner[inst] <= -longint'(Gap);
        last_copy[inst]  <= -longint'(Gap);
      end
      other_q.delete();
      pending <= 0;
      cycle   <= 0;
    end else begin
      cycle <= cycle + 1;
      if (iss_owned) void'(owned_q[iss_index].pop_front());
      else if (other_at >= 0) other_q.delete(other_at);
      if (handed && chk_owned) owned_q[chk_index].push_back(chk_op);
      else if (handed) other_q.push_back(chk_op);
      pending <= pending + (handed ? 1 : 0) - ((iss_owned || other_at >= 0) ? 1 : 0);
      if (iss_copy && iss_in_range) begin
        location[iss_index]  <= copy_bind ? iss_path : `OB_PATH_COLD;
        last_copy[iss_index] <= cycle;
      end
      if (iss_owner) last_owner[iss_index] <= cycle;
    end
  end

  // EXACTLY ONCE AND IN ORDER
  // A message on the bus is the oldest pending one of its instrument or a
  // pending one of no instrument. Every pending message is held in the issue
  // queue, in the replay queue or on the bus, so none is lost or doubled.
  a_move_once :
  assert property (@(posedge clk) disable iff (checks_off) iss_msg |-> iss_owned || other_at >= 0)
  else
    $error(
        "ob_move_chk a_move_once: message of %0d issued twice, out of its order or never sent",
        iss_inst
    );

  a_move_held :
  assert property (@(posedge clk) disable iff (checks_off)
      pending == int'(queue_count) + int'(replay_count) + (iss_msg ? 1 : 0))
  else
    $error(
        "ob_move_chk a_move_held: %0d messages pending, %0d held",
        pending,
        int'(queue_count) + int'(replay_count) + (iss_msg ? 1 : 0)
    );

  // PATH OF THE BOOK
  a_move_path :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_owned |-> iss_path == location[iss_index])
  else
    $error(
        "ob_move_chk a_move_path: message of %0d on path %0d, its book is on %0d",
        iss_inst,
        iss_path,
        location[iss_index]
    );

  a_move_copy_source :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_copy |-> iss_in_range && iss_path != `OB_PATH_COLD && iss_path <= 4'(Engines) &&
      (copy_bind ? location[iss_index] == `OB_PATH_COLD && engine_free :
                   location[iss_index] == iss_path))
  else $error("ob_move_chk a_move_copy_source: copy of %0d on path %0d", iss_inst, iss_path);

  // The old path has drained the instrument when its copy issues, and the
  // new path sees nothing of it until the copy has written.
  a_move_drained :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_copy && iss_in_range |-> cycle - last_owner[iss_index] >= Gap)
  else $error("ob_move_chk a_move_drained: copy of %0d behind its own operation", iss_inst);

  a_move_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_owner |-> cycle - last_copy[iss_index] >= Gap)
  else $error("ob_move_chk a_move_clear: operation of %0d behind its own copy", iss_inst);

  cover property (@(posedge clk) disable iff (checks_off) iss_copy && copy_bind);
  cover property (@(posedge clk) disable iff (checks_off) iss_copy && !copy_bind);
  cover property (@(posedge clk) disable iff (checks_off) iss_owned && iss_path != `OB_PATH_COLD);

endmodule

bind ob_top ob_move_chk u_move_chk (
    .clk           (clk),
    .book_rst      (u_hzd.book_rst),
    .cfg_inst_count(cfg_inst_count),
    .chk_valid     (chk_valid),
    .chk_op        (chk_op),
    .chk_ready     (chk_ready),
    .iss_valid     (iss_valid),
    .iss_op        (iss_op),
    .queue_count   (u_hzd.count_reg),
    .replay_count  (u_hzd.replay_count_reg)
);
