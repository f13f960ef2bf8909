// Dead-incarnation, purge-table and walk checker of ob_rebuild.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_rebuild_chk (
    input logic                            clk,
    input logic                            book_rst,
    input logic                            dir_rd_valid,
    input logic [          `OB_INST_W-1:0] dir_rd_inst,
    input logic [           `OB_INC_W-1:0] st_base,
    input logic                            dec_valid,
    input logic [            `OB_OP_W-1:0] dec_op,
    input logic [           `OB_DEC_W-1:0] dec_info,
    input logic [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    input logic [    `OB_PURGE_MASK_W-1:0] purge_mask,
    input logic [                     1:0] walk_req_valid,
    input logic [      `OB_BANK_ROW_W-1:0] walk_req_row0,
    input logic [      `OB_BANK_ROW_W-1:0] walk_req_row1,
    input logic [                     1:0] walk_req_ready,
    input logic [                     1:0] scan_walk,
    input logic                            walk_hold,
    input logic [           `OB_PURGE_W:0] purge_used,
    // internal state
    input logic [           `OB_PURGE-1:0] entry_valid,
    input logic [           `OB_PURGE-1:0] retire,
    input logic [            `OB_INST-1:0] pend,
    input logic [  `OB_INST*`OB_INC_W-1:0] base
);

  localparam int Entries = `OB_PURGE;
  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int IncVals = `OB_INC_VALS;
  localparam int Rows = `OB_BANK_ROWS;

  // Nothing is checked before the first book_rst, because the state is
  // random until then.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire idle = book_rst || !reset_seen;

  // DECODE
  wire [15:0] dec_inst_field = dec_op[`OB_OP_INST];
  wire [InstW-1:0] dec_inst = dec_inst_field[InstW-1:0];
  wire [IncW-1:0] dec_inc = dec_op[`OB_OP_INC];
  wire dec_clear = dec_op[`OB_OP_TYPE] == `OB_T_CLEAR || dec_op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN;
  wire commit_now = dec_valid && dec_op[`OB_OP_IS_MSG] && dec_clear &&
      dec_info[`OB_DEC_REJ] == `OB_R_NONE;
  wire visit_now = dec_valid && !dec_op[`OB_OP_IS_MSG] && dec_op[`OB_OP_KIND] == `OB_K_WALK;
  wire visit_bank = dec_op[`OB_OP_BANK];

  logic [InstW-1:0] inst[Entries];
  logic [IncVals-1:0] mask[Entries];
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      inst[entry] = purge_inst[entry*InstW+:InstW];
      mask[entry] = purge_mask[entry*IncVals+:IncVals];
    end
  end

  // The base is held as bit planes, bit b of instrument i at b*Insts+i.
  function automatic logic [IncW-1:0] base_of(input logic [InstW-1:0] i);
    for (int b = 0; b < IncW; b++) base_of[b] = base[b*Insts+i];
  endfunction

  // REFERENCE OF EVERY INSTRUMENT
  // m_live follows the commits at the table. m_base moves only at a
  // retirement that this checker has found legal.
  logic [IncW-1:0] m_live[Insts];
  logic [IncW-1:0] m_base[Insts];

  // Dead incarnations of an instrument: from its base up to its live one
  function automatic logic [IncVals-1:0] dead_set(int i);
    logic [IncVals-1:0] set = '0;
    for (int v = 0; v < IncVals; v++) begin
      logic [IncW-1:0] offset = IncW'(v) - m_base[i];
      set[v] = offset < IncW'(m_live[i] - m_base[i]);
    end
    return set;
  endfunction

  // ENTRY REFERENCE
  logic [Entries-1:0] valid_last;
  longint rise_cycle[Entries];
  logic [IncW-1:0] cover_inc[Entries];
  int lap[Entries][2];
  int done_wait[Entries];
  longint cycle;

  always_ff @(posedge clk) begin
    if (book_rst) begin
      cycle <= 0;
      valid_last <= '0;
      for (int i = 0; i < Insts; i++) begin
        m_live[i] <= '0;
        m_base[i] <= '0;
      end
      for (int entry = 0; entry < Entries; entry++) begin
        lap[entry][0] <= 0;
        lap[entry][1] <= 0;
        done_wait[entry] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      valid_last <= entry_valid;
      if (commit_now) m_live[dec_inst] <= dec_inc;
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_valid[entry] && !valid_last[entry]) begin
          rise_cycle[entry] <= cycle;
          cover_inc[entry] <= m_live[inst[entry]];
          lap[entry][0] <= 0;
          lap[entry][1] <= 0;
        end else if (visit_now && cycle >= rise_cycle[entry] + 2) begin
          lap[entry][visit_bank] <= lap[entry][visit_bank] + 1;
        end
        if (retire[entry]) m_base[inst[entry]] <= cover_inc[entry];
        done_wait[entry] <= (entry_valid[entry] && lap[entry][0] >= Rows &&
                             lap[entry][1] >= Rows) ? done_wait[entry] + 1 : 0;
      end
    end
  end

  // COMMITS
  a_commit_step :
  assert property (@(posedge clk) disable iff (idle)
      commit_now |-> dec_inc == IncW'(m_live[dec_inst] + 1'b1))
  else
    $error(
        "ob_rebuild_chk a_commit_step: instrument %0d committed %0d after %0d",
        dec_inst,
        dec_inc,
        m_live[dec_inst]
    );

  a_no_wrap :
  assert property (@(posedge clk) disable iff (idle) commit_now |-> dec_inc != m_base[dec_inst])
  else
    $error(
        "ob_rebuild_chk a_no_wrap: instrument %0d wrapped onto its base %0d",
        dec_inst,
        m_base[dec_inst]
    );

  // TABLE
  int dup_pairs;
  always_comb begin
    dup_pairs = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int other = 0; other < entry; other++) begin
        if (entry_valid[entry] && entry_valid[other] && inst[entry] == inst[other]) dup_pairs++;
      end
    end
  end

  a_unique :
  assert property (@(posedge clk) disable iff (idle) dup_pairs == 0)
  else $error("ob_rebuild_chk a_unique: two entries hold one instrument");

  generate
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      // The mask never holds the live incarnation. Values past it have no
      // slots until they are committed, and then they are live.
      a_mask_live :
      assert property (@(posedge clk) disable iff (idle)
          entry_valid[entry] |-> !mask[entry][m_live[inst[entry]]])
      else
        $error(
            "ob_rebuild_chk a_mask_live: entry %0d of instrument %0d masks live %0d (%b)",
            entry,
            inst[entry],
            m_live[inst[entry]],
            mask[entry]
        );

      a_mask_idle :
      assert property (@(posedge clk) disable iff (idle) !entry_valid[entry] |-> mask[entry] == '0)
      else $error("ob_rebuild_chk a_mask_idle: free entry %0d masks %b", entry, mask[entry]);

      // A new entry covers every dead incarnation of its instrument.
      a_mask_alloc :
      assert property (@(posedge clk) disable iff (idle)
          entry_valid[entry] && !valid_last[entry] |->
          (dead_set(
          int'(inst[entry])
      ) & ~mask[entry]) == '0 && dead_set(
          int'(inst[entry])
      ) != '0)
      else
        $error(
            "ob_rebuild_chk a_mask_alloc: entry %0d of instrument %0d allocated with mask %b, dead %b",
            entry,
            inst[entry],
            mask[entry],
            dead_set(
                int'(inst[entry])
            )
        );

      a_retire_lap :
      assert property (@(posedge clk) disable iff (idle)
          retire[entry] |-> entry_valid[entry] && lap[entry][0] >= Rows && lap[entry][1] >= Rows)
      else
        $error(
            "ob_rebuild_chk a_retire_lap: entry %0d retired after %0d and %0d visits",
            entry,
            lap[entry][0],
            lap[entry][1]
        );

      a_retire_due :
      assert property (@(posedge clk) disable iff (idle) done_wait[entry] <= Entries)
      else $error("ob_rebuild_chk a_retire_due: entry %0d not retired after its lap", entry);
    end
  endgenerate

  // EVERY INSTRUMENT, ONE PER CYCLE
  int   probe;
  logic probe_in_table;
  always_comb begin
    probe = int'(cycle % longint'(Insts));
    probe_in_table = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(inst[entry]) == probe) probe_in_table = 1'b1;
    end
  end

  a_covered :
  assert property (@(posedge clk) disable iff (idle)
      m_live[probe] != m_base[probe] |-> pend[probe] || probe_in_table)
  else $error("ob_rebuild_chk a_covered: instrument %0d has dead incarnations in no place", probe);

  a_pend_table :
  assert property (@(posedge clk) disable iff (idle) !(pend[probe] && probe_in_table))
  else $error("ob_rebuild_chk a_pend_table: instrument %0d pending and in the table", probe);

  a_base :
  assert property (@(posedge clk) disable iff (idle) base_of(InstW'(probe)) == m_base[probe])
  else
    $error(
        "ob_rebuild_chk a_base: base of instrument %0d is %0d, expected %0d",
        probe,
        base_of(InstW'(probe)),
        m_base[probe]
    );

  // CHECK-STAGE READ
  logic read_seen;
  logic [InstW-1:0] read_inst;
  always_ff @(posedge clk) begin
    if (book_rst) read_seen <= 1'b0;
    else if (dir_rd_valid) read_seen <= 1'b1;
    if (dir_rd_valid) read_inst <= dir_rd_inst;
  end

  a_st_base :
  assert property (@(posedge clk) disable iff (idle) read_seen |-> st_base == m_base[read_inst])
  else
    $error(
        "ob_rebuild_chk a_st_base: st_base %0d for instrument %0d, expected %0d",
        st_base,
        read_inst,
        m_base[read_inst]
    );

  // WALK
  logic [1:0] need;
  logic [1:0] need_last;
  logic [1:0] scan_last;
  logic [1:0] ready_last;
  logic [`OB_BANK_ROW_W-1:0] row_last[2];
  logic [Entries-1:0] valid_used_last;

  always_comb begin
    need = 2'b00;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (entry_valid[entry] && (valid_last[entry] ? lap[entry][bank] < Rows : 1'b1))
          need[bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    need_last <= book_rst ? 2'b00 : need;
    scan_last <= book_rst ? 2'b00 : scan_walk;
    ready_last <= book_rst ? 2'b00 : walk_req_ready;
    row_last[0] <= walk_req_row0;
    row_last[1] <= walk_req_row1;
    valid_used_last <= book_rst ? '0 : entry_valid;
  end

  // A rescan asks for visits of its own (scan_walk) and holds them back
  // while its collect queue is busy (walk_hold).
  a_walk_valid :
  assert property (@(posedge clk) disable iff (idle)
      walk_req_valid == ((need_last | scan_last) & ~{2{walk_hold}}))
  else
    $error(
        "ob_rebuild_chk a_walk_valid: walk_req_valid %b, expected %b", walk_req_valid,
        (need_last | scan_last) & ~{2{walk_hold}}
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
      valid_used_last
  ))
  else $error("ob_rebuild_chk a_used: purge_used %0d", purge_used);

  // COVERAGE
  c_table_full :
  cover property (@(posedge clk) disable iff (idle) &entry_valid && pend != '0);

  c_rearm :
  cover property (@(posedge clk) disable iff (idle) |retire && |(pend & ~$past(pend)));

endmodule

bind ob_rebuild ob_rebuild_chk u_rebuild_chk (
    .clk           (clk),
    .book_rst      (book_rst),
    .dir_rd_valid  (dir_rd_valid),
    .dir_rd_inst   (dir_rd_inst),
    .st_base       (st_base),
    .dec_valid     (dec_valid),
    .dec_op        (dec_op),
    .dec_info      (dec_info),
    .purge_inst    (purge_inst),
    .purge_mask    (purge_mask),
    .walk_req_valid(walk_req_valid),
    .walk_req_row0 (walk_req_row0),
    .walk_req_row1 (walk_req_row1),
    .walk_req_ready(walk_req_ready),
    .scan_walk     (scan_walk),
    .walk_hold     (walk_hold),
    .purge_used    (purge_used),
    .entry_valid   (valid_reg),
    .retire        (retire),
    .pend          (pend_reg),
    .base          (base_reg)
);
