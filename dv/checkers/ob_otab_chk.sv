// Phase, spacing, latency and CAM checker of ob_otab.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_otab_chk (
    input logic                       clk,
    input logic                       book_rst,
    input logic                       phase,
    input logic                       iss_valid,
    input logic [       `OB_OP_W-1:0] iss_op,
    input logic                       iss_next_valid,
    input logic [       `OB_OP_W-1:0] iss_next_op,
    input logic                       dec_valid,
    input logic [       `OB_OP_W-1:0] dec_op,
    input logic [      `OB_DEC_W-1:0] dec_info,
    input logic                       bk_valid,
    input logic [       `OB_OP_W-1:0] bk_op,
    input logic [      `OB_DEC_W-1:0] bk_info,
    input logic [         `OB_CAM_W:0] cam_used,
    input logic                       init_done,
    // internal state
    input logic                       late_valid,
    input logic                       iss_late,
    input logic                       read_valid,
    input logic                       read_touch,
    input logic                       read_bank,
    input logic                       bk_from_t2,
    input logic                       dec_late,
    input logic                       forward,
    input logic                       lookup_late,
    input logic                       write_valid,
    input logic                       write_bank,
    input logic                       lookup_valid,
    input logic [       `OB_WAYS-1:0] way_hit,
    input logic [       `OB_WAYS-1:0] way_dead,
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
    input logic [      `OB_SLOT_INST] commit_inst,
    // bucket RAM ports
    input logic                       init_busy,
    input logic [`OB_BANK_ROW_W-1:0] init_row,
    input logic [`OB_BANK_ROW_W-1:0] read_row,
    input logic [`OB_BANK_ROW_W-1:0] write_row,
    input logic [                1:0] port_en,
    input logic [                1:0] port_we,
    input logic [`OB_BANK_ROW_W-1:0] port_addr0,
    input logic [`OB_BANK_ROW_W-1:0] port_addr1
);

  // Checks start once a reset has been seen, because book_rst is itself a
  // register that holds an arbitrary value before the first clock edge.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire checks_off = book_rst || !reset_seen;

  // Lookup to decision and frame to book bus, in cycles
  localparam int Latency = 3;
  localparam int FrameToBook = 4;

  // The operation that takes the lookup is the held late one, else the one
  // on the issue bus.
  logic [`OB_OP_W-1:0] late_op_model;
  always_ff @(posedge clk) if (iss_late) late_op_model <= iss_op;

  // PHASE MODEL
  // The phase is rebuilt here from book_rst, as ob_hzd defines it.
  logic phase_model;
  logic [Latency-1:0] valid_pipe;
  logic [`OB_OP_W-1:0] op_pipe[Latency];
  logic [FrameToBook-1:0] frame_pipe;
  logic [`OB_OP_W-1:0] frame_op_pipe[FrameToBook];
  logic last_table;  // previous cycle read the table
  logic last_bank;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      phase_model <= 1'b0;
      valid_pipe <= '0;
      frame_pipe <= '0;
      last_table <= 1'b0;
    end else begin
      phase_model <= !phase_model;
      valid_pipe <= {valid_pipe[Latency-2:0], read_valid};
      frame_pipe <= {frame_pipe[FrameToBook-2:0], iss_valid};
      last_table <= read_touch;
    end
    last_bank <= read_bank;
    op_pipe[0] <= late_valid ? late_op_model : iss_op;
    for (int stage = 1; stage < Latency; stage++) op_pipe[stage] <= op_pipe[stage-1];
    frame_op_pipe[0] <= iss_op;
    for (int stage = 1; stage < FrameToBook; stage++) frame_op_pipe[stage] <= frame_op_pipe[stage-1];
  end

  wire table_op = iss_valid && iss_op[`OB_OP_USE_OTAB];
  wire decide_order = decide_touch && decide_op[`OB_OP_IS_MSG] &&
      (decide_op[`OB_OP_REJ] == `OB_R_NONE);
  wire dec_order = dec_valid && dec_op[`OB_OP_USE_OTAB] && dec_op[`OB_OP_IS_MSG] &&
      (dec_op[`OB_OP_REJ] == `OB_R_NONE);

  // ISSUE FRAMES
  a_phase :
  assert property (@(posedge clk) disable iff (checks_off) phase == phase_model)
  else $error("ob_otab_chk a_phase: phase input differs from the phase after book_rst");

  a_one_lookup :
  assert property (@(posedge clk) disable iff (checks_off)
      late_valid |-> !(iss_valid && !iss_late))
  else $error("ob_otab_chk a_one_lookup: two operations take the lookup of one cycle");

  a_late_rule :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_valid |-> iss_late == (iss_op[`OB_OP_USE_OTAB] ? iss_op[`OB_OP_BANK] != phase : late_valid))
  else $error("ob_otab_chk a_late_rule: operation read in the wrong cycle of its frame");

  a_read_phase :
  assert property (@(posedge clk) disable iff (checks_off) read_touch |-> read_bank == phase)
  else $error("ob_otab_chk a_read_phase: bank %0d read in phase %0d", read_bank, phase);

  a_bank_spacing :
  assert property (@(posedge clk) disable iff (checks_off)
      read_touch && last_table |-> read_bank != last_bank)
  else $error("ob_otab_chk a_bank_spacing: bank %0d read in consecutive cycles", last_bank);

  a_after_init :
  assert property (@(posedge clk) disable iff (checks_off) table_op |-> init_done)
  else $error("ob_otab_chk a_after_init: table operation before init_done");

  a_no_collision :
  assert property (@(posedge clk) disable iff (checks_off)
      read_touch && write_valid |-> read_bank != write_bank)
  else $error("ob_otab_chk a_no_collision: read and write of bank %0d in one cycle", write_bank);

  a_write_phase :
  assert property (@(posedge clk) disable iff (checks_off) write_valid |-> write_bank != phase)
  else $error("ob_otab_chk a_write_phase: bank %0d written in its read phase", write_bank);

  a_init_hold :
  assert property (@(posedge clk) disable iff (checks_off) init_done |=> init_done)
  else $error("ob_otab_chk a_init_hold: init_done fell without book_rst");

  // ISSUE REGISTER INPUTS
  // The bucket RAM controls are formed from the issue register inputs of
  // ob_hzd, so the issue bus must be exactly those inputs one cycle later.
  logic next_valid_last;
  logic [`OB_OP_W-1:0] next_op_last;
  always_ff @(posedge clk) begin
    next_valid_last <= iss_next_valid;
    if (iss_next_valid) next_op_last <= iss_next_op;
  end

  a_iss_next :
  assert property (@(posedge clk) disable iff (checks_off)
      iss_valid == next_valid_last && (!iss_valid || iss_op == next_op_last))
  else $error("ob_otab_chk a_iss_next: issue bus differs from the issue register inputs");

  // BUCKET RAM PORTS
  // The port registers hold what the lookup, the T3 write and the init walk
  // of this cycle ask of each bank.
  logic [1:0] want_en;
  logic [1:0] want_we;
  logic [`OB_BANK_ROW_W-1:0] want_addr[2];
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      want_en[bank] = init_busy || (read_touch && read_bank == 1'(bank)) ||
          (write_valid && write_bank == 1'(bank));
      want_we[bank] = init_busy || (write_valid && write_bank == 1'(bank));
      want_addr[bank] = init_busy ? init_row :
          ((write_valid && write_bank == 1'(bank)) ? write_row : read_row);
    end
  end

  a_ram_ports :
  assert property (@(posedge clk) disable iff (checks_off)
      port_en == want_en && (port_en & (port_we ^ want_we)) == 2'b00 &&
      (!port_en[0] || port_addr0 == want_addr[0]) && (!port_en[1] || port_addr1 == want_addr[1]))
  else $error("ob_otab_chk a_ram_ports: bucket RAM port registers differ from the requests");

  // RAW DECISION
  a_latency :
  assert property (@(posedge clk) disable iff (checks_off) dec_valid == valid_pipe[Latency-1])
  else $error("ob_otab_chk a_latency: dec_valid %0d, looked up %0d", dec_valid,
              valid_pipe[Latency-1]);

  a_op_kept :
  assert property (@(posedge clk) disable iff (checks_off) dec_valid |-> dec_op == op_pipe[Latency-1])
  else $error("ob_otab_chk a_op_kept: dec_op differs from the looked-up operation");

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

  // The order-table bench places a key in a way and in the CAM through a
  // backdoor write to show the fault, and sets this while the copy is there.
  bit double_placed = 1'b0;

  a_no_double_key :
  assert property (@(posedge clk) disable iff (checks_off || double_placed)
      dec_valid |-> !dec_info[`OB_DEC_FAULT])
  else $error("ob_otab_chk a_no_double_key: key held in a way and in the CAM");

  // BOOK BUS
  a_bk_one :
  assert property (@(posedge clk) disable iff (checks_off)
      !(bk_from_t2 && dec_valid && !dec_late))
  else $error("ob_otab_chk a_bk_one: two operations for the book bus in one cycle");

  a_bk_timing :
  assert property (@(posedge clk) disable iff (checks_off) bk_valid == frame_pipe[FrameToBook-1])
  else $error("ob_otab_chk a_bk_timing: bk_valid %0d, issued four cycles before %0d", bk_valid,
              frame_pipe[FrameToBook-1]);

  a_bk_op :
  assert property (@(posedge clk) disable iff (checks_off)
      bk_valid |-> bk_op == frame_op_pipe[FrameToBook-1])
  else $error("ob_otab_chk a_bk_op: book bus carries another operation");

  // The book bus repeats the raw decision of the same operation.
  logic [`OB_DEC_W-1:0] dec_info_last;
  logic dec_early_last;
  always_ff @(posedge clk) begin
    dec_info_last  <= dec_info;
    dec_early_last <= !book_rst && dec_valid && !dec_late;
  end

  a_bk_info :
  assert property (@(posedge clk) disable iff (checks_off)
      bk_valid |-> bk_info == (dec_early_last ? dec_info_last : dec_info))
  else $error("ob_otab_chk a_bk_info: book bus decision differs from the raw decision");

  // TABLE INVARIANTS
  a_way_hit_onehot :
  assert property (@(posedge clk) disable iff (checks_off) lookup_valid |-> $onehot0(way_hit))
  else $error("ob_otab_chk a_way_hit_onehot: key live in several ways");

  // A dead way is never the live hit of the operation, so a purge mask or the
  // own-incarnation rule can never free a slot that the operation still finds.
  a_dead_no_hit :
  assert property (@(posedge clk) disable iff (checks_off) lookup_valid |-> (way_hit & way_dead) == '0)
  else $error("ob_otab_chk a_dead_no_hit: ways %b hit and dead", way_hit & way_dead);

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
  c_forward_frames :
  cover property (@(posedge clk) disable iff (checks_off) table_op ##2 table_op && $past(
      iss_op[`OB_OP_BUCKET], 2
  ) == iss_op[`OB_OP_BUCKET]);

  c_forward_late :
  cover property (@(posedge clk) disable iff (checks_off) forward && lookup_late);

  c_cam_full :
  cover property (@(posedge clk) disable iff (checks_off) cam_used == `OB_CAM);

  c_table_full :
  cover property (@(posedge clk) disable iff (checks_off)
      dec_valid && dec_info[`OB_DEC_REJ] == `OB_R_TABLE_FULL);

endmodule
