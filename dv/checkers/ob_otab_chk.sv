// Phase, spacing, latency and CAM checker of ob_otab.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_otab_chk (
    input logic                       clk,
    input logic                       book_rst,
    input logic                       iss_valid,
    input logic [       `OB_OP_W-1:0] iss_op,
    input logic                       dec_valid,
    input logic [       `OB_OP_W-1:0] dec_op,
    input logic [      `OB_DEC_W-1:0] dec_info,
    input logic [         `OB_CAM_W:0] cam_used,
    input logic                       init_done,
    // internal state
    input logic                       read_touch,
    input logic                       write_valid,
    input logic                       write_bank,
    input logic                       lookup_valid,
    input logic [       `OB_WAYS-1:0] way_hit,
    input logic [        `OB_CAM-1:0] cam_match,
    input logic                       decide_touch,
    input logic [       `OB_OP_W-1:0] decide_op,
    input logic                       decide_way_hit,
    input logic                       decide_cam_hit,
    input logic [      `OB_CAM_W-1:0] decide_cam_index,
    input logic [      `OB_SLOT_W-1:0] decide_slot,
    input logic                       cam_write,
    input logic [      `OB_CAM_W-1:0] cam_write_index,
    input logic                       commit,
    input logic [      `OB_SLOT_INST] commit_inst
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // Decision latency in cycles
  localparam int Latency = 3;

  // PHASE MODEL
  // The phase is rebuilt here from book_rst, as ob_hzd defines it.
  logic phase;
  logic [Latency-1:0] valid_pipe;
  logic [`OB_OP_W-1:0] op_pipe[Latency];
  logic last_table;  // previous cycle issued a table operation
  logic last_bank;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      phase <= 1'b0;
      valid_pipe <= '0;
      last_table <= 1'b0;
    end else begin
      phase <= !phase;
      valid_pipe <= {valid_pipe[Latency-2:0], iss_valid};
      last_table <= iss_valid && iss_op[`OB_OP_USE_OTAB];
    end
    last_bank <= iss_op[`OB_OP_BANK];
    op_pipe[0] <= iss_op;
    for (int stage = 1; stage < Latency; stage++) op_pipe[stage] <= op_pipe[stage-1];
  end

  wire table_op = iss_valid && iss_op[`OB_OP_USE_OTAB];
  wire decide_order = decide_touch && decide_op[`OB_OP_IS_MSG] &&
      (decide_op[`OB_OP_REJ] == `OB_R_NONE);
  wire dec_order = dec_valid && dec_op[`OB_OP_USE_OTAB] && dec_op[`OB_OP_IS_MSG] &&
      (dec_op[`OB_OP_REJ] == `OB_R_NONE);

  // ISSUE RULES
  a_read_phase :
  assert property (@(posedge clk) disable iff (checks_off)
      table_op |-> iss_op[`OB_OP_BANK] == phase)
  else $error("ob_otab_chk a_read_phase: bank %0d read in phase %0d", iss_op[`OB_OP_BANK], phase);

  a_bank_spacing :
  assert property (@(posedge clk) disable iff (checks_off)
      table_op && last_table |-> iss_op[`OB_OP_BANK] != last_bank)
  else $error("ob_otab_chk a_bank_spacing: bank %0d used in consecutive cycles", last_bank);

  a_after_init :
  assert property (@(posedge clk) disable iff (checks_off) table_op |-> init_done)
  else $error("ob_otab_chk a_after_init: table operation before init_done");

  a_no_collision :
  assert property (@(posedge clk) disable iff (checks_off)
      read_touch && write_valid |-> iss_op[`OB_OP_BANK] != write_bank)
  else $error("ob_otab_chk a_no_collision: read and write of bank %0d in one cycle", write_bank);

  a_write_phase :
  assert property (@(posedge clk) disable iff (checks_off) write_valid |-> write_bank != phase)
  else $error("ob_otab_chk a_write_phase: bank %0d written in its read phase", write_bank);

  a_init_hold :
  assert property (@(posedge clk) disable iff (checks_off) init_done |=> init_done)
  else $error("ob_otab_chk a_init_hold: init_done fell without book_rst");

  // DECISION BUS
  a_latency :
  assert property (@(posedge clk) disable iff (checks_off) dec_valid == valid_pipe[Latency-1])
  else $error("ob_otab_chk a_latency: dec_valid %0d, issued %0d", dec_valid, valid_pipe[Latency-1]);

  a_op_kept :
  assert property (@(posedge clk) disable iff (checks_off) dec_valid |-> dec_op == op_pipe[Latency-1])
  else $error("ob_otab_chk a_op_kept: dec_op differs from the issued operation");

  a_pass_through :
  assert property (@(posedge clk) disable iff (checks_off)
      dec_valid && !dec_order |->
      dec_info[`OB_DEC_REJ] == dec_op[`OB_OP_REJ] && !dec_info[`OB_DEC_SUB_V] &&
      !dec_info[`OB_DEC_ADD_V] && !dec_info[`OB_DEC_FAULT])
  else $error("ob_otab_chk a_pass_through: operation without a lookup changed its decision");

  a_reject_no_change :
  assert property (@(posedge clk) disable iff (checks_off)
      dec_valid && dec_info[`OB_DEC_REJ] != `OB_R_NONE |->
      !dec_info[`OB_DEC_SUB_V] && !dec_info[`OB_DEC_ADD_V])
  else $error("ob_otab_chk a_reject_no_change: rejected operation carries a level change");

  a_no_double_key :
  assert property (@(posedge clk) disable iff (checks_off) dec_valid |-> !dec_info[`OB_DEC_FAULT])
  else $error("ob_otab_chk a_no_double_key: key held in a way and in the CAM");

  // TABLE INVARIANTS
  a_way_hit_onehot :
  assert property (@(posedge clk) disable iff (checks_off) lookup_valid |-> $onehot0(way_hit))
  else $error("ob_otab_chk a_way_hit_onehot: key live in several ways");

  a_cam_hit_onehot :
  assert property (@(posedge clk) disable iff (checks_off) lookup_valid |-> $onehot0(cam_match))
  else $error("ob_otab_chk a_cam_hit_onehot: key live in several CAM entries");

  a_cam_used :
  assert property (@(posedge clk) disable iff (checks_off) cam_used <= `OB_CAM)
  else $error("ob_otab_chk a_cam_used: %0d entries used", cam_used);

  // The op in T2 takes its hit from the state before the write of the op in
  // T3. Keys map to one bucket, so that write can never concern the hit.
  a_cam_hit_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      decide_order && decide_cam_hit && !decide_way_hit && cam_write |->
      cam_write_index != decide_cam_index)
  else $error("ob_otab_chk a_cam_hit_kept: CAM entry %0d hit in T2 is written in T3",
              decide_cam_index);

  a_hit_not_cleared :
  assert property (@(posedge clk) disable iff (checks_off)
      decide_order && (decide_way_hit || decide_cam_hit) && commit |->
      decide_slot[`OB_SLOT_INST] != commit_inst)
  else $error("ob_otab_chk a_hit_not_cleared: T2 hit a slot of the instrument cleared in T3");

  // COVERAGE
  c_forward_order :
  cover property (@(posedge clk) disable iff (checks_off) table_op ##2 table_op && $past(
      iss_op[`OB_OP_BUCKET], 2
  ) == iss_op[`OB_OP_BUCKET]);

  c_cam_full :
  cover property (@(posedge clk) disable iff (checks_off) cam_used == `OB_CAM);

  c_table_full :
  cover property (@(posedge clk) disable iff (checks_off)
      dec_valid && dec_info[`OB_DEC_REJ] == `OB_R_TABLE_FULL);

endmodule
