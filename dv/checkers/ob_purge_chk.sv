// Dead-slot checker of the order table against the purge state, bound at the top level.
`include "ob_defs.vh"

// A checker watches whole buses and reads only the fields it checks.
/* verilator lint_off UNUSEDSIGNAL */

module ob_purge_chk (
    input logic                            clk,
    input logic                            book_rst,
    // lookup of ob_otab (T1)
    input logic                            t1_valid,
    input logic                            t1_touch,
    input logic [            `OB_OP_W-1:0] t1_op,
    input logic [ `OB_WAYS*`OB_SLOT_W-1:0] t1_bucket,
    input logic [            `OB_WAYS-1:0] t1_dead,
    input logic                            t1_clear,     // accepted CLEAR or SNAP_BEGIN in T1
    input logic [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    input logic [    `OB_PURGE_MASK_W-1:0] purge_mask,
    // bucket write of ob_otab (T3)
    input logic                            t3_we,
    input logic                            t3_bank,
    input logic [      `OB_BANK_ROW_W-1:0] t3_row,
    input logic [ `OB_WAYS*`OB_SLOT_W-1:0] t3_image,
    // check stage
    input logic                            chk_adv,
    input logic [          `OB_INST_W-1:0] chk_inst,
    // ob_rebuild
    input logic [  `OB_INST*`OB_INC_W-1:0] live,
    input logic [  `OB_INST*`OB_INC_W-1:0] base,
    input logic                            retire_go,
    input logic [          `OB_INST_W-1:0] retire_inst,
    input logic [           `OB_INC_W-1:0] retire_cover
);

  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int Ways = `OB_WAYS;
  localparam int WayW = `OB_WAY_W;
  localparam int SlotW = `OB_SLOT_W;
  localparam int RowW = `OB_BANK_ROW_W;
  localparam int RowLsb = `OB_OP_BANK + 1;
  localparam int SlotInstLsb = 68;  // low bit of OB_SLOT_INST

  typedef logic [SlotW-1:0] slot_t;

  // Each valid way as last written, with the number of CLEARs of its
  // instrument that had entered T1 ahead of the write. A way is old once a
  // later CLEAR of its instrument has entered T1.
  typedef struct {
    logic [InstW-1:0] inst;
    logic [IncW-1:0]  inc;
    logic [63:0]      id;
    longint           era;
  } record_t;

  // Nothing is checked before the first book_rst, because the state is
  // random until then.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (book_rst) reset_seen <= 1'b1;
  wire idle = book_rst || !reset_seen;

  function automatic logic [IncW-1:0] plane_of(input logic [Insts*IncW-1:0] planes, int i);
    for (int b = 0; b < IncW; b++) plane_of[b] = planes[b*Insts+i];
  endfunction

  function automatic logic [IncW-1:0] offset(input logic [IncW-1:0] value, int i);
    return value - plane_of(base, i);
  endfunction

  function automatic int location(input logic bank, input logic [RowW-1:0] row, int way);
    return ((int'(row) * 2 + int'(bank)) * Ways) + way;
  endfunction

  // MODEL STATE
  record_t             table_model   [int];
  longint              clears_seen   [Insts];  // CLEARs of the instrument that entered T1
  logic    [ IncW-1:0] pipe_inc      [Insts];  // incarnation after them
  logic    [ IncW-1:0] chk_inc       [Insts];  // incarnation after C1
  longint              era_t2;
  longint              era_t3;
  longint              cycle;

  // Results of the cycle, held for the assertions
  bit                  track_bad;
  bit                  hit_bad;
  bit                  kept_bad;
  bit                  free_bad;
  bit                  span_bad;
  bit                  slot_span_bad;
  bit                  retire_bad;
  bit                  wrap_bad;
  bit                  old_seen;
  bit                  old_dropped;
  int                  bad_way;
  logic    [InstW-1:0] bad_inst;
  logic    [ IncW-1:0] bad_inc;

  // A valid way that matches the record of its location
  function automatic bit known(input int loc, input slot_t slot);
    return table_model.exists(loc) && table_model[loc].inst == slot[SlotInstLsb+:InstW] &&
        table_model[loc].inc == slot[`OB_SLOT_INC] && table_model[loc].id == slot[`OB_SLOT_ID];
  endfunction

  // The purge table holds the instrument of the way with its incarnation.
  function automatic bit masked(input slot_t slot);
    masked = 1'b0;
    for (int entry = 0; entry < `OB_PURGE; entry++) begin
      if (purge_inst[entry*InstW+:InstW] == slot[SlotInstLsb+:InstW] &&
          purge_mask[entry*`OB_INC_VALS+int'(slot[`OB_SLOT_INC])])
        masked = 1'b1;
    end
  endfunction

  // verilator lint_off BLKSEQ
  // The model is procedural testbench code updated in clock order, so its
  // state is written with blocking assignments.
  always @(posedge clk) begin
    slot_t slot;
    int loc;
    int probe;
    logic bank;
    logic [RowW-1:0] row;
    logic [InstW-1:0] inst;
    logic old;
    logic own;
    logic hit_now;
    logic kept_now;
    logic span_now;
    logic free_now;
    logic [IncW-1:0] live_offset;
    logic [IncW-1:0] pipe_offset;
    logic [IncW-1:0] chk_offset;
    logic [IncW-1:0] cover_offset;
    record_t record;
    track_bad = 1'b0;
    hit_bad = 1'b0;
    kept_bad = 1'b0;
    free_bad = 1'b0;
    span_bad = 1'b0;
    slot_span_bad = 1'b0;
    retire_bad = 1'b0;
    wrap_bad = 1'b0;
    old_seen = 1'b0;
    old_dropped = 1'b0;
    if (book_rst) begin
      table_model.delete();
      for (int i = 0; i < Insts; i++) begin
        clears_seen[i] = 0;
        pipe_inc[i] = '0;
        chk_inc[i] = '0;
      end
      era_t2 = 0;
      era_t3 = 0;
      cycle  = 0;
    end else begin
      cycle++;

      // BUCKET WRITE
      // A way that keeps its order keeps its record. A new order takes the
      // count of its ADD, which was read in T1.
      if (t3_we) begin
        for (int way = 0; way < Ways; way++) begin
          slot = t3_image[way*SlotW+:SlotW];
          loc  = location(t3_bank, t3_row, way);
          inst = slot[SlotInstLsb+:InstW];
          if (!slot[`OB_SLOT_VALID]) begin
            if (table_model.exists(loc)) begin
              if (clears_seen[table_model[loc].inst] > table_model[loc].era) old_dropped = 1'b1;
              table_model.delete(loc);
            end
          end else if (!known(loc, slot)) begin
            table_model[loc] = '{
                inst: inst,
                inc: slot[`OB_SLOT_INC],
                id: slot[`OB_SLOT_ID],
                era: era_t3
            };
          end
        end
      end

      // RETIREMENT
      if (retire_go) begin
        cover_offset = offset(retire_cover, int'(retire_inst));
        foreach (table_model[index]) begin
          record = table_model[index];
          if (record.inst == retire_inst && clears_seen[retire_inst] > record.era && offset(
                  record.inc, int'(retire_inst)
              ) < cover_offset) begin
            retire_bad = 1'b1;
            bad_way = index;
            bad_inst = retire_inst;
            bad_inc = record.inc;
          end
        end
      end

      // LOOKUP
      // A way of another instrument is dead only by the purge table.
      if (t1_valid && t1_touch) begin
        bank = t1_op[`OB_OP_BANK];
        row  = t1_op[RowLsb+:RowW];
        for (int way = 0; way < Ways; way++) begin
          slot = t1_bucket[way*SlotW+:SlotW];
          loc  = location(bank, row, way);
          inst = slot[SlotInstLsb+:InstW];
          own  = t1_op[`OB_OP_IS_MSG] && t1_op[`OB_OP_INST] == 16'(inst);
          if (!slot[`OB_SLOT_VALID]) continue;
          if (!known(loc, slot)) begin
            track_bad = 1'b1;
            bad_way   = loc;
            continue;
          end
          old = clears_seen[inst] > table_model[loc].era;
          if (old) old_seen = 1'b1;
          hit_now = old && own && t1_op[`OB_OP_INC] == slot[`OB_SLOT_INC];
          kept_now = !old && t1_dead[way];
          span_now = old &&
              offset(slot[`OB_SLOT_INC], int'(inst)) >= offset(pipe_inc[inst], int'(inst));
          free_now = !own && t1_dead[way] && !masked(slot);
          if (hit_now || kept_now || span_now || free_now) begin
            bad_way  = loc;
            bad_inst = inst;
            bad_inc  = slot[`OB_SLOT_INC];
          end
          hit_bad = hit_bad || hit_now;
          kept_bad = kept_bad || kept_now;
          slot_span_bad = slot_span_bad || span_now;
          free_bad = free_bad || free_now;
        end
      end

      // SPAN OF ONE INSTRUMENT PER CYCLE
      probe = int'(cycle % longint'(Insts));
      live_offset = offset(plane_of(live, probe), probe);
      pipe_offset = offset(pipe_inc[probe], probe);
      chk_offset = offset(chk_inc[probe], probe);
      if (live_offset > pipe_offset || pipe_offset > chk_offset) begin
        span_bad = 1'b1;
        bad_inst = InstW'(probe);
      end

      // PIPELINE OF THE MODEL
      era_t3 = era_t2;
      inst   = t1_op[16+:InstW];
      era_t2 = clears_seen[inst];
      if (t1_clear) begin
        clears_seen[inst]++;
        pipe_inc[inst] = t1_op[`OB_OP_INC];
      end
      // A CLEAR leaves C1 only with an incarnation that is not the base.
      if (chk_adv) begin
        if (chk_inc[chk_inst] + 1'b1 == plane_of(base, int'(chk_inst))) begin
          wrap_bad = 1'b1;
          bad_inst = chk_inst;
        end
        chk_inc[chk_inst] = chk_inc[chk_inst] + 1'b1;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // ASSERTIONS
  a_purge_track :
  assert property (@(posedge clk) disable iff (idle) !track_bad)
  else $error("ob_purge_chk a_purge_track: way %0d looked up with a slot no write left", bad_way);

  a_purge_dead_hit :
  assert property (@(posedge clk) disable iff (idle) !hit_bad)
  else
    $error(
        "ob_purge_chk a_purge_dead_hit: way %0d holds an old slot of instrument %0d with its live incarnation %0d",
        bad_way,
        bad_inst,
        bad_inc
    );

  a_purge_live_kept :
  assert property (@(posedge clk) disable iff (idle) !kept_bad)
  else
    $error(
        "ob_purge_chk a_purge_live_kept: live slot of instrument %0d incarnation %0d at way %0d found dead",
        bad_inst,
        bad_inc,
        bad_way
    );

  a_purge_free_masked :
  assert property (@(posedge clk) disable iff (idle) !free_bad)
  else
    $error(
        "ob_purge_chk a_purge_free_masked: way %0d of instrument %0d incarnation %0d dead without a purge entry",
        bad_way,
        bad_inst,
        bad_inc
    );

  a_purge_old_span :
  assert property (@(posedge clk) disable iff (idle) !slot_span_bad)
  else
    $error(
        "ob_purge_chk a_purge_old_span: old slot of instrument %0d at way %0d holds incarnation %0d outside its dead span",
        bad_inst,
        bad_way,
        bad_inc
    );

  a_purge_span :
  assert property (@(posedge clk) disable iff (idle) !span_bad)
  else
    $error(
        "ob_purge_chk a_purge_span: incarnations of instrument %0d wrap past the base", bad_inst
    );

  a_purge_wrap :
  assert property (@(posedge clk) disable iff (idle) !wrap_bad)
  else $error("ob_purge_chk a_purge_wrap: CLEAR of instrument %0d made its base live", bad_inst);

  a_purge_retire :
  assert property (@(posedge clk) disable iff (idle) !retire_bad)
  else
    $error(
        "ob_purge_chk a_purge_retire: instrument %0d retired past incarnation %0d still at way %0d",
        bad_inst,
        bad_inc,
        bad_way
    );

  // COVERAGE
  c_purge_old_seen :
  cover property (@(posedge clk) disable iff (idle) old_seen);

  c_purge_old_dropped :
  cover property (@(posedge clk) disable iff (idle) old_dropped);

endmodule

bind ob_top ob_purge_chk u_purge_chk (
    .clk         (clk),
    .book_rst    (u_otab.book_rst),
    .t1_valid    (u_otab.t1_valid_reg),
    .t1_touch    (u_otab.t1_touch_reg),
    .t1_op       (u_otab.t1_op_reg),
    .t1_bucket   (u_otab.t1_bucket),
    .t1_dead     (u_otab.way_dead),
    .t1_clear    (u_otab.t2_commit_next),
    .purge_inst  (u_otab.purge_inst),
    .purge_mask  (u_otab.purge_mask),
    .t3_we       (u_otab.t3_we_reg),
    .t3_bank     (u_otab.t3_bank_reg),
    .t3_row      (u_otab.t3_row_reg),
    .t3_image    (u_otab.t3_image_reg),
    .chk_adv     (st_upd_adv_inc),
    .chk_inst    (st_upd_inst),
    .live        (u_rebuild.live_reg),
    .base        (u_rebuild.base_reg),
    .retire_go   (u_rebuild.retire_go),
    .retire_inst (u_rebuild.retire_inst),
    .retire_cover(u_rebuild.retire_base)
);
