// Purge-table and walk checker of ob_rebuild.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_rebuild_chk (
    input logic                            clk,
    input logic                            book_rst,
    input logic                            clr_req_valid,
    input logic [          `OB_INST_W-1:0] clr_req_inst,
    input logic [           `OB_INC_W-1:0] clr_req_inc,
    input logic                            clr_req_ready,
    input logic                            dec_valid,
    input logic [            `OB_OP_W-1:0] dec_op,
    input logic [           `OB_DEC_W-1:0] dec_info,
    input logic [           `OB_PURGE-1:0] purge_valid,
    input logic [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    input logic [ `OB_PURGE*`OB_INC_W-1:0] purge_base,
    input logic [ `OB_PURGE*`OB_INC_W-1:0] purge_dead,
    input logic [                     1:0] walk_req_valid,
    input logic [      `OB_BANK_ROW_W-1:0] walk_req_row0,
    input logic [      `OB_BANK_ROW_W-1:0] walk_req_row1,
    input logic [                     1:0] walk_req_ready,
    input logic [           `OB_PURGE_W:0] purge_used
);

  localparam int Entries = `OB_PURGE;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int Rows = `OB_BANK_ROWS;
  localparam int ReserveMax = (1 << `OB_INC_W) - 1;

  // Nothing is checked before the first book_rst, because the state is
  // random until then.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire idle = book_rst || !reset_seen;

  // FIELDS OF THE TABLE
  logic [InstW-1:0] inst[Entries];
  int base[Entries];
  int dead[Entries];

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      inst[entry] = purge_inst[entry*InstW+:InstW];
      base[entry] = int'(purge_base[entry*IncW+:IncW]);
      dead[entry] = int'(purge_dead[entry*IncW+:IncW]);
    end
  end

  wire [15:0] dec_inst_field = dec_op[`OB_OP_INST];
  wire [InstW-1:0] dec_inst = dec_inst_field[InstW-1:0];
  wire dec_clear = dec_op[`OB_OP_TYPE] == `OB_T_CLEAR || dec_op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN;
  wire commit_now = dec_valid && dec_op[`OB_OP_IS_MSG] && dec_clear &&
      dec_info[`OB_DEC_REJ] == `OB_R_NONE;
  wire visit_now = dec_valid && !dec_op[`OB_OP_IS_MSG] && dec_op[`OB_OP_KIND] == `OB_K_WALK;
  wire visit_bank = dec_op[`OB_OP_BANK];
  wire clr_take = clr_req_valid && clr_req_ready;

  // MODEL OF THE RESERVED COUNTS AND LAPS
  int reserved[Entries];
  int lap[Entries][2];
  logic [Entries-1:0] commit_last;

  logic [Entries-1:0] req_match;
  logic [Entries-1:0] dec_match;
  int hit_entry;
  int free_entry;
  logic expect_ready;
  int dup_pairs;
  logic [Entries-1:0] need[2];
  logic [Entries-1:0] retire_due;
  logic [Entries-1:0] retire_ok;

  always_comb begin
    hit_entry  = -1;
    free_entry = -1;
    dup_pairs  = 0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      req_match[entry] = purge_valid[entry] && inst[entry] == clr_req_inst;
      dec_match[entry] = purge_valid[entry] && inst[entry] == dec_inst;
      if (req_match[entry]) hit_entry = entry;
      if (!purge_valid[entry]) free_entry = entry;
      for (int other = 0; other < entry; other++) begin
        if (purge_valid[entry] && purge_valid[other] && inst[entry] == inst[other]) begin
          dup_pairs++;
        end
      end
      retire_ok[entry] = purge_valid[entry] && dead[entry] == reserved[entry] &&
          lap[entry][0] >= Rows && lap[entry][1] >= Rows;
      retire_due[entry] = retire_ok[entry] && !(clr_take && req_match[entry]) &&
          !(commit_now && dec_match[entry]);
      for (int bank = 0; bank < 2; bank++) begin
        need[bank][entry] = purge_valid[entry] && dead[entry] != 0 && lap[entry][bank] < Rows;
      end
    end
    expect_ready = (hit_entry >= 0) ? reserved[hit_entry] < ReserveMax : free_entry >= 0;
  end

  always_ff @(posedge clk) begin
    if (book_rst) begin
      for (int entry = 0; entry < Entries; entry++) begin
        reserved[entry] <= 0;
        lap[entry][0]   <= 0;
        lap[entry][1]   <= 0;
      end
      commit_last <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        commit_last[entry] <= commit_now && dec_match[entry];
        if (clr_take && hit_entry < 0 && entry == free_entry) begin
          reserved[entry] <= 1;
          lap[entry][0]   <= 0;
          lap[entry][1]   <= 0;
        end else begin
          if (clr_take && req_match[entry]) reserved[entry] <= reserved[entry] + 1;
          if (commit_now && dec_match[entry]) begin
            lap[entry][0] <= 0;
            lap[entry][1] <= 0;
          end else if (visit_now && !commit_last[entry]) begin
            lap[entry][visit_bank] <= lap[entry][visit_bank] + 1;
          end
        end
      end
    end
  end

  // PREVIOUS CYCLE
  logic valid_last[Entries];
  int dead_last[Entries];
  int base_last[Entries];
  logic [InstW-1:0] inst_last[Entries];
  logic [Entries-1:0] retire_ok_last;
  logic [Entries-1:0] retire_due_last;
  logic alloc_last;
  int alloc_entry;
  logic [InstW-1:0] alloc_inst;
  int alloc_inc;
  logic [1:0] need_last;
  logic [1:0] ready_last;
  logic [`OB_BANK_ROW_W-1:0] row_last[2];
  logic [Entries-1:0] purge_valid_last;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      valid_last[entry] <= purge_valid[entry] && !book_rst;
      dead_last[entry]  <= dead[entry];
      base_last[entry]  <= base[entry];
      inst_last[entry]  <= inst[entry];
    end
    retire_ok_last <= retire_ok;
    retire_due_last <= book_rst ? '0 : retire_due;
    alloc_last <= !book_rst && clr_take && hit_entry < 0;
    alloc_entry <= free_entry;
    alloc_inst <= clr_req_inst;
    alloc_inc <= int'(clr_req_inc);
    need_last <= book_rst ? 2'b00 : {|need[1], |need[0]};
    ready_last <= book_rst ? 2'b00 : walk_req_ready;
    row_last[0] <= walk_req_row0;
    row_last[1] <= walk_req_row1;
    purge_valid_last <= book_rst ? '0 : purge_valid;
  end

  // RESERVATION
  a_unique :
  assert property (@(posedge clk) disable iff (idle) dup_pairs == 0)
  else $error("ob_rebuild_chk a_unique: two entries hold one instrument");

  a_ready :
  assert property (@(posedge clk) disable iff (idle) clr_req_ready == expect_ready)
  else
    $error(
        "ob_rebuild_chk a_ready: clr_req_ready %0d for instrument %0d", clr_req_ready, clr_req_inst
    );

  logic wait_last;  // a request waited in the previous cycle
  logic [InstW+IncW-1:0] wait_key;

  always_ff @(posedge clk) begin
    wait_last <= !book_rst && clr_req_valid && !clr_req_ready;
    wait_key  <= {clr_req_inst, clr_req_inc};
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (idle)
      wait_last |-> clr_req_valid && {clr_req_inst, clr_req_inc} == wait_key)
  else $error("ob_rebuild_chk a_req_hold: request dropped or changed while waiting");

  a_req_inc :
  assert property (@(posedge clk) disable iff (idle)
      clr_take && hit_entry >= 0 |->
      int'(clr_req_inc) == (base[hit_entry] + reserved[hit_entry]) % (ReserveMax + 1))
  else $error("ob_rebuild_chk a_req_inc: incarnation %0d does not follow the entry", clr_req_inc);

  a_alloc :
  assert property (@(posedge clk) disable iff (idle)
      alloc_last |-> !valid_last[alloc_entry] && purge_valid[alloc_entry] &&
      inst[alloc_entry] == alloc_inst && base[alloc_entry] == alloc_inc && dead[alloc_entry] == 0)
  else $error("ob_rebuild_chk a_alloc: entry %0d not allocated as requested", alloc_entry);

  // COUNTS
  generate
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      a_counts :
      assert property (@(posedge clk) disable iff (idle)
          purge_valid[entry] |->
          reserved[entry] >= 1 && reserved[entry] <= ReserveMax && dead[entry] <= reserved[entry])
      else
        $error(
            "ob_rebuild_chk a_counts: entry %0d reserved %0d dead %0d",
            entry,
            reserved[entry],
            dead[entry]
        );

      a_dead_step :
      assert property (@(posedge clk) disable iff (idle)
          valid_last[entry] && purge_valid[entry] |->
          dead[entry] == dead_last[entry] + int'(commit_last[entry]))
      else
        $error(
            "ob_rebuild_chk a_dead_step: entry %0d dead %0d after %0d",
            entry,
            dead[entry],
            dead_last[entry]
        );

      a_fields_stable :
      assert property (@(posedge clk) disable iff (idle)
          valid_last[entry] && purge_valid[entry] |->
          base[entry] == base_last[entry] && inst[entry] == inst_last[entry])
      else $error("ob_rebuild_chk a_fields_stable: entry %0d changed its key", entry);

      a_retire_ok :
      assert property (@(posedge clk) disable iff (idle)
          valid_last[entry] && !purge_valid[entry] |-> retire_ok_last[entry])
      else $error("ob_rebuild_chk a_retire_ok: entry %0d retired early", entry);

      a_retire_due :
      assert property (@(posedge clk) disable iff (idle)
          retire_due_last[entry] |-> !purge_valid[entry])
      else $error("ob_rebuild_chk a_retire_due: entry %0d not retired", entry);
    end
  endgenerate

  // COMMIT
  a_commit_entry :
  assert property (@(posedge clk) disable iff (idle) commit_now |-> dec_match != '0)
  else $error("ob_rebuild_chk a_commit_entry: commit of instrument %0d without an entry", dec_inst);

  int commit_entry;
  always_comb begin
    commit_entry = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (dec_match[entry]) commit_entry = entry;
    end
  end

  a_commit_reserved :
  assert property (@(posedge clk) disable iff (idle)
      commit_now && dec_match != '0 |-> dead[commit_entry] < reserved[commit_entry])
  else $error("ob_rebuild_chk a_commit_reserved: commit beyond the reservations");

  // WALK
  a_walk_valid :
  assert property (@(posedge clk) disable iff (idle) walk_req_valid == need_last)
  else
    $error(
        "ob_rebuild_chk a_walk_valid: walk_req_valid %b, expected %b", walk_req_valid, need_last
    );

  a_cursor0 :
  assert property (@(posedge clk) disable iff (idle) !$past(
      book_rst
  ) |-> walk_req_row0 == row_last[0] + ready_last[0])
  else $error("ob_rebuild_chk a_cursor0: bank 0 cursor moved wrongly");

  a_cursor1 :
  assert property (@(posedge clk) disable iff (idle) !$past(
      book_rst
  ) |-> walk_req_row1 == row_last[1] + ready_last[1])
  else $error("ob_rebuild_chk a_cursor1: bank 1 cursor moved wrongly");

  // OCCUPANCY
  a_used :
  assert property (@(posedge clk) disable iff (idle) !$past(
      book_rst
  ) |-> int'(purge_used) == $countones(
      purge_valid_last
  ))
  else $error("ob_rebuild_chk a_used: purge_used %0d", purge_used);

endmodule

bind ob_rebuild ob_rebuild_chk u_rebuild_chk (
    .clk           (clk),
    .book_rst      (book_rst),
    .clr_req_valid (clr_req_valid),
    .clr_req_inst  (clr_req_inst),
    .clr_req_inc   (clr_req_inc),
    .clr_req_ready (clr_req_ready),
    .dec_valid     (dec_valid),
    .dec_op        (dec_op),
    .dec_info      (dec_info),
    .purge_valid   (purge_valid),
    .purge_inst    (purge_inst),
    .purge_base    (purge_base),
    .purge_dead    (purge_dead),
    .walk_req_valid(walk_req_valid),
    .walk_req_row0 (walk_req_row0),
    .walk_req_row1 (walk_req_row1),
    .walk_req_ready(walk_req_ready),
    .purge_used    (purge_used)
);
