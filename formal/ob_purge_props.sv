// Proof wrapper of the purge state and the walk: ob_rebuild with one tracked slot of the table.
`include "ob_defs.vh"

module ob_purge_props (
    input logic                      clk,
    input logic                      book_rst,
    input logic                      new_valid,
    input logic [    `OB_INST_W-1:0] new_inst,
    input logic                      new_clear,
    input logic                      c2_ready,
    input logic [               1:0] walk_req_ready,
    input logic [               1:0] scan_walk,
    input logic                      walk_hold,
    input logic [               2:0] t1_pick,
    input logic [    `OB_INST_W-1:0] t1_inst,
    input logic                      t1_add,
    input logic                      t1_way,
    input logic                      t1_other,
    input logic                      t1_key,
    input logic                      t1_remove,
    input logic                      cfg_bank,
    input logic [`OB_BANK_ROW_W-1:0] cfg_row
);

  localparam int Insts = `OB_INST;
  localparam int InstW = `OB_INST_W;
  localparam int IncW = `OB_INC_W;
  localparam int IncVals = `OB_INC_VALS;
  localparam int Entries = `OB_PURGE;
  localparam int RowW = `OB_BANK_ROW_W;
  localparam int RowLsb = `OB_OP_BANK + 1;

  // Operations entering the lookup (T1)
  localparam logic [2:0] PickVisit0 = 3'd1;
  localparam logic [2:0] PickVisit1 = 3'd2;
  localparam logic [2:0] PickClear = 3'd3;
  localparam logic [2:0] PickTable = 3'd4;

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || book_rst);

  // TRACKED SLOT LOCATION
  logic            slot_bank;
  logic [RowW-1:0] slot_row;
  always @(posedge clk) begin
    if (!started) begin
      slot_bank <= cfg_bank;
      slot_row  <= cfg_row;
    end
  end

  // DESIGN
  logic                        dir_rd_valid;
  logic [           InstW-1:0] dir_rd_inst;
  logic [            IncW-1:0] st_base;
  logic                        dec_valid;
  logic [        `OB_OP_W-1:0] dec_op;
  logic [       `OB_DEC_W-1:0] dec_info;
  logic [   Entries*InstW-1:0] purge_inst;
  logic [`OB_PURGE_MASK_W-1:0] purge_mask;
  logic [                 1:0] walk_req_valid;
  logic [            RowW-1:0] walk_req_row0;
  logic [            RowW-1:0] walk_req_row1;

  ob_rebuild u_rebuild (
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
      .purge_used    (),
      .scan_walk     (scan_walk),
      .walk_hold     (walk_hold)
  );

  // Incarnations of the design, held as bit planes
  function automatic logic [IncW-1:0] plane_of(input logic [IncW*Insts-1:0] planes,
                                               input logic [InstW-1:0] i);
    for (int b = 0; b < IncW; b++) plane_of[b] = planes[b*Insts+i];
  endfunction

  logic [Insts-1:0][IncW-1:0] live;
  logic [Insts-1:0][IncW-1:0] base;
  for (genvar i = 0; i < Insts; i++) begin : g_inst
    assign live[i] = plane_of(u_rebuild.live_reg, InstW'(i));
    assign base[i] = plane_of(u_rebuild.base_reg, InstW'(i));
  end

  // CHECK STAGE C1
  // C0 reads the base with the directory when the message moves into C1,
  // and only then (dir_rd_valid of ob_check). A CLEAR or SNAP_BEGIN leaves
  // C1 only when its new incarnation is not the base (a_wrap_leave of
  // ob_ingress_chk), and advances the check-stage incarnation as it leaves.
  logic                       c1_valid;
  logic [InstW-1:0]           c1_inst;
  logic                       c1_clear;
  logic [Insts-1:0][IncW-1:0] chk_inc;  // incarnation after C1

  wire                        c1_wrap_wait = c1_clear && (chk_inc[c1_inst] + 1'b1) == st_base;
  wire                        c1_leave = c1_valid && c2_ready && !c1_wrap_wait;
  wire                        c1_free = !c1_valid || c1_leave;

  assign dir_rd_valid = new_valid && c1_free;
  assign dir_rd_inst  = new_inst;

  always @(posedge clk) begin
    if (book_rst) begin
      c1_valid <= 1'b0;
      for (int i = 0; i < Insts; i++) chk_inc[i] <= '0;
    end else begin
      if (dir_rd_valid) c1_valid <= 1'b1;
      else if (c1_leave) c1_valid <= 1'b0;
      if (c1_leave && c1_clear) chk_inc[c1_inst] <= chk_inc[c1_inst] + 1'b1;
    end
    if (dir_rd_valid) begin
      c1_inst  <= new_inst;
      c1_clear <= new_clear;
    end
  end

  // WALK GRANTS
  // A granted visit is on the issue bus in the next cycle (a_walk_issue of
  // ob_hzd_chk) and in T1 one or two cycles after that (a_late_rule of
  // ob_otab_chk), in grant order. The wrapper lets it take any later T1,
  // still in order, with at most three grants of a bank ahead of T1.
  logic [1:0][1:0] granted;
  wire [1:0] t1_visit = {t1_pick == PickVisit1, t1_pick == PickVisit0};

  assume property (@(posedge clk) (walk_req_ready & ~walk_req_valid) == 2'b00);
  assume property (@(posedge clk) walk_req_ready != 2'b11);
  assume property (@(posedge clk) !(walk_req_ready[0] && granted[0] == 2'd3));
  assume property (@(posedge clk) !(walk_req_ready[1] && granted[1] == 2'd3));
  assume property (@(posedge clk) !(t1_visit[0] && granted[0] == 2'd0));
  assume property (@(posedge clk) !(t1_visit[1] && granted[1] == 2'd0));

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (book_rst) granted[b] <= '0;
      else granted[b] <= granted[b] + 2'(walk_req_ready[b]) - 2'(t1_visit[b]);
    end
  end

  wire [RowW-1:0] visit_row0 = walk_req_row0 - RowW'(granted[0]);
  wire [RowW-1:0] visit_row1 = walk_req_row1 - RowW'(granted[1]);

  // INCARNATIONS IN THE PIPELINE
  // pipe_inc is the incarnation after every CLEAR that has reached T1. A
  // message of the instrument in T1 carries it, because the message decides
  // with the live incarnation of its instrument (a_level_inc of
  // ob_level_chk) two cycles later (a_latency, a_op_kept of ob_otab_chk).
  // Every CLEAR that left C1 reaches T1 in stream order and commits there
  // (a_commit_step of ob_rebuild_chk).
  logic [Insts-1:0][IncW-1:0] pipe_inc;
  wire t1_clear = t1_pick == PickClear;
  wire t1_table = t1_pick == PickTable;
  wire [IncW-1:0] t1_inc = pipe_inc[t1_inst];
  wire [IncW-1:0] clear_inc = pipe_inc[t1_inst] + 1'b1;

  assume property (@(posedge clk) !t1_clear || pipe_inc[t1_inst] != chk_inc[t1_inst]);
  assume property (@(posedge clk) t1_pick <= PickTable);

  always @(posedge clk) begin
    if (book_rst) begin
      for (int i = 0; i < Insts; i++) pipe_inc[i] <= '0;
    end else if (t1_clear) begin
      pipe_inc[t1_inst] <= clear_inc;
    end
  end

  // TRACKED SLOT
  // One way of one bucket. A visit of the bucket writes it back without its
  // dead slots, and a message on the bucket fills the way, changes or
  // removes its order, writes another way of the bucket, or writes nothing.
  // The slot images in T2 and T3 are those the bucket write will carry.
  // The ghost bit old marks a slot whose instrument has sent a CLEAR into
  // T1 since the slot was written, which every later lookup must treat as
  // gone.
  typedef struct packed {
    logic             valid;
    logic [InstW-1:0] inst;
    logic [IncW-1:0]  inc;
    logic             old;
  } slot_t;

  slot_t slot_ram;
  slot_t t2_image;
  slot_t t3_image;
  logic t2_write;
  logic t3_write;
  logic t2_at_slot;
  logic t3_at_slot;

  wire t1_bank = t1_visit[1] ? 1'b1 : t1_visit[0] ? 1'b0 : slot_bank;
  wire [RowW-1:0] t1_row = t1_visit[1] ? visit_row1 : t1_visit[0] ? visit_row0 : slot_row;
  wire t1_at_slot = (|t1_visit || t1_table) && t1_bank == slot_bank && t1_row == slot_row;
  wire t1_read_bank = (|t1_visit || t1_table) && t1_bank == slot_bank;
  logic read_bank_last;

  // Reads of one bank are an even number of cycles apart (a_read_phase and
  // a_bank_spacing of ob_otab_chk).
  assume property (@(posedge clk) !(t1_read_bank && read_bank_last));

  always @(posedge clk) read_bank_last <= !book_rst && t1_read_bank;

  // The lookup sees the image that T3 writes in the same cycle.
  slot_t view;
  assign view = (t3_write && t3_at_slot) ? t3_image : slot_ram;

  // DEAD TEST OF THE LOOKUP
  // The rules of ob_otab: a way of the message's own instrument with another
  // incarnation, or a way whose instrument the purge table holds with its
  // incarnation in the entry's mask.
  logic masked;
  always_comb begin
    masked = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (purge_inst[entry*InstW+:InstW] == view.inst && purge_mask[entry*IncVals+view.inc])
        masked = 1'b1;
    end
  end

  wire   own_dead = t1_table && view.inst == t1_inst && view.inc != t1_inc;
  wire   dead = view.valid && (own_dead || masked);
  wire   free = !view.valid || dead;
  wire   live_match = view.valid && view.inst == t1_inst && view.inc == t1_inc;

  // T1 RESULT FOR THE TRACKED WAY
  slot_t dropped;
  slot_t filled;
  slot_t changed;
  slot_t image_next;
  logic  write_next;

  always_comb begin
    dropped = view;
    if (dead) dropped.valid = 1'b0;
    filled  = '{valid: 1'b1, inst: t1_inst, inc: t1_inc, old: 1'b0};
    changed = view;
    if (t1_remove) changed.valid = 1'b0;
    image_next = dropped;
    write_next = 1'b0;
    if (|t1_visit) begin
      write_next = 1'b1;
    end else if (t1_table && t1_add) begin
      if (live_match && t1_key) begin
        write_next = 1'b0;
      end else if (t1_way && free) begin
        write_next = 1'b1;
        image_next = filled;
      end else begin
        write_next = t1_other;
      end
    end else if (t1_table) begin
      if (live_match && t1_way) begin
        write_next = 1'b1;
        image_next = changed;
      end else begin
        write_next = t1_other;
      end
    end
  end

  // A CLEAR entering T1 makes every image of its instrument old but one of
  // the incarnation it makes live, which only a message behind it can write.
  function automatic slot_t age(input slot_t image);
    age = image;
    if (t1_clear && image.valid && image.inst == t1_inst && image.inc != clear_inc) age.old = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (book_rst) begin
      slot_ram <= '0;
      t2_write <= 1'b0;
      t3_write <= 1'b0;
    end else begin
      t2_write <= write_next;
      t3_write <= t2_write;
      slot_ram <= age((t3_write && t3_at_slot) ? t3_image : slot_ram);
    end
    t2_at_slot <= t1_at_slot;
    t3_at_slot <= t2_at_slot;
    t2_image   <= age(image_next);
    t3_image   <= age(t2_image);
  end

  // T2 AND DECISION BUS
  logic             t2_valid;
  logic [      2:0] t2_pick;
  logic [InstW-1:0] t2_inst;
  logic [ IncW-1:0] t2_inc;
  logic             t2_bank;
  logic [ RowW-1:0] t2_row;
  logic             t3_valid;
  logic [      2:0] t3_pick;
  logic [InstW-1:0] t3_inst;
  logic [ IncW-1:0] t3_inc;
  logic             t3_bank;
  logic [ RowW-1:0] t3_row;

  always @(posedge clk) begin
    if (book_rst) begin
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
    end else begin
      t2_valid <= t1_pick != 3'd0;
      t3_valid <= t2_valid;
    end
    t2_pick <= t1_pick;
    t2_inst <= t1_inst;
    t2_inc  <= t1_clear ? clear_inc : t1_inc;
    t2_bank <= t1_bank;
    t2_row  <= t1_row;
    t3_pick <= t2_pick;
    t3_inst <= t2_inst;
    t3_inc  <= t2_inc;
    t3_bank <= t2_bank;
    t3_row  <= t2_row;
  end

  always_comb begin
    dec_op = '0;
    dec_op[`OB_OP_IS_MSG] = t3_pick == PickClear || t3_pick == PickTable;
    dec_op[`OB_OP_KIND] = `OB_K_WALK;
    dec_op[`OB_OP_TYPE] = t3_pick == PickClear ? `OB_T_CLEAR : `OB_T_ADD;
    dec_op[`OB_OP_INC] = t3_inc;
    dec_op[`OB_OP_INST] = 16'(t3_inst);
    dec_op[`OB_OP_BANK] = t3_bank;
    dec_op[RowLsb+:RowW] = t3_row;
    dec_op[`OB_OP_USE_OTAB] = t3_pick != PickClear;
    dec_info = '0;
  end

  assign dec_valid = t3_valid;

  // PROPERTIES
  // Offsets of incarnations from the base of their instrument
  function automatic logic [IncW-1:0] offset(input logic [IncW-1:0] value,
                                             input logic [InstW-1:0] i);
    offset = value - base[i];
  endfunction

  // The span from the base to the check stage's incarnation never wraps:
  // committed, then in the pipeline, then checked.
  logic span_ok;
  always_comb begin
    span_ok = 1'b1;
    for (int i = 0; i < Insts; i++) begin
      if (offset(
              live[i], InstW'(i)
          ) > offset(
              pipe_inc[i], InstW'(i)
          ) || offset(
              pipe_inc[i], InstW'(i)
          ) > offset(
              chk_inc[i], InstW'(i)
          ))
        span_ok = 1'b0;
    end
  end

  p_span :
  assert property (@(posedge clk) book_rst || span_ok);

  // An old slot holds an incarnation from the base up to, not including,
  // the one its instrument's messages now carry in T1, so it never becomes
  // live again.
  function automatic logic dead_in_span(input slot_t image);
    dead_in_span = !image.valid || !image.old ||
        offset(image.inc, image.inst) < offset(pipe_inc[image.inst], image.inst);
  endfunction

  p_old_ram :
  assert property (@(posedge clk) book_rst || dead_in_span(slot_ram));
  p_old_t2 :
  assert property (@(posedge clk) book_rst || !(t2_write && t2_at_slot) || dead_in_span(t2_image));
  p_old_t3 :
  assert property (@(posedge clk) book_rst || !(t3_write && t3_at_slot) || dead_in_span(t3_image));

  // No message finds an old slot of its own instrument with its incarnation.
  p_no_dead_hit :
  assert property (@(posedge clk) book_rst || !(t1_table && t1_at_slot && view.valid && view.old &&
                                                  view.inst == t1_inst && view.inc == t1_inc));

  // A slot that is not old is never dead for a lookup, so it is never free
  // for an ADD and never dropped by a write.
  p_live_kept :
  assert property (@(posedge clk) book_rst || !(t1_at_slot && view.valid && !view.old && dead));

  // A retirement moves the base of its instrument to the entry's cover only
  // when no old slot of an incarnation from the base to the cover is left.
  wire             retire_go = u_rebuild.retire_go;
  wire [InstW-1:0] retire_inst = u_rebuild.retire_inst;
  wire [ IncW-1:0] retire_cover = u_rebuild.retire_base;

  function automatic logic clean_at_retire(input slot_t image);
    clean_at_retire = !image.valid || !image.old || image.inst != retire_inst ||
        offset(image.inc, retire_inst) >= offset(retire_cover, retire_inst);
  endfunction

  p_retire_ram :
  assert property (@(posedge clk) book_rst || !retire_go || clean_at_retire(slot_ram));
  p_retire_t2 :
  assert property (@(posedge clk) book_rst || !retire_go || !(t2_write && t2_at_slot) ||
                   clean_at_retire(
      t2_image
  ));
  p_retire_t3 :
  assert property (@(posedge clk) book_rst || !retire_go || !(t3_write && t3_at_slot) ||
                   clean_at_retire(
      t3_image
  ));

  // LEMMAS
  // Helper invariants for the induction, over the state of ob_rebuild and
  // of this wrapper. They read the unit through hierarchical references.
  localparam int LapTop = `OB_BANK_ROW_W;

  wire [Entries-1:0] entry_valid = u_rebuild.valid_reg;
  wire [Entries-1:0] entry_alloc = u_rebuild.alloc;
  logic [Entries-1:0] seen;  // a counted visit of the tracked bucket since allocation

  // Visits of each bank in T2 and T3, and the row the next one decides
  wire [1:0] t2_visit = {2{t2_valid}} & {t2_pick == PickVisit1, t2_pick == PickVisit0};
  wire [1:0] t3_visit = {2{t3_valid}} & {t3_pick == PickVisit1, t3_pick == PickVisit0};
  wire [RowW-1:0] queue_row[2];
  assign queue_row[0] = visit_row0;
  assign queue_row[1] = visit_row1;

  function automatic logic [RowW-1:0] next_row(input int b);
    next_row = t3_visit[b] ? t3_row : t2_visit[b] ? t2_row : queue_row[b];
  endfunction

  always @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (book_rst || entry_alloc[entry]) seen[entry] <= 1'b0;
      else if (dec_valid && !dec_op[`OB_OP_IS_MSG] && t3_at_slot && entry_valid[entry] &&
               u_rebuild.settle_reg[entry] == 2'b00)
        seen[entry] <= 1'b1;
    end
  end

  // Clears of each instrument in T2 and T3
  function automatic logic [IncW-1:0] clears_after(input int i, input int stage);
    clears_after = '0;
    if (stage <= 3 && t3_valid && t3_pick == PickClear && t3_inst == InstW'(i)) clears_after++;
    if (stage <= 2 && t2_valid && t2_pick == PickClear && t2_inst == InstW'(i)) clears_after++;
  endfunction

  // An image of the tracked slot that an entry must have removed
  function automatic logic dirty(input slot_t image, input int entry);
    dirty = image.valid && image.old && image.inst == u_rebuild.inst_reg[entry] &&
        offset(image.inc, image.inst) < offset(u_rebuild.cover_reg[entry], image.inst);
  endfunction

  // An image that is not old carries the incarnation its instrument's
  // messages carry
  function automatic logic fresh_ok(input slot_t image, input logic [IncW-1:0] expect_inc);
    fresh_ok = !image.valid || image.old || image.inc == expect_inc;
  endfunction

  logic [46:0] lemma_bad;
  logic [IncVals-1:0] mask_expect;
  logic [IncW-1:0] mask_offset;
  always_comb begin
    lemma_bad = '0;

    // check stage read and pipeline incarnations
    if (u_rebuild.st_base_reg != base[u_rebuild.st_inst_reg]) lemma_bad[0] = 1'b1;
    if (c1_valid && u_rebuild.st_inst_reg != c1_inst) lemma_bad[1] = 1'b1;
    for (int i = 0; i < Insts; i++) begin
      if (pipe_inc[i] != live[i] + clears_after(i, 2)) lemma_bad[2] = 1'b1;
    end
    if (t3_valid && t3_pick == PickClear && t3_inc != live[t3_inst] + 1'b1) lemma_bad[3] = 1'b1;
    if (t2_valid && t2_pick == PickClear && t2_inc != live[t2_inst] + clears_after(
            int'(t2_inst), 3
        ) + 1'b1)
      lemma_bad[4] = 1'b1;
    if (t2_valid && t2_pick == PickTable && t2_inc != live[t2_inst] + clears_after(
            int'(t2_inst), 3
        ))
      lemma_bad[5] = 1'b1;
    if (t3_valid && t3_pick == PickTable && t3_inc != live[t3_inst]) lemma_bad[6] = 1'b1;

    // stage registers of the tracked bucket
    if (read_bank_last != (t2_valid && t2_pick != PickClear && t2_bank == slot_bank))
      lemma_bad[7] = 1'b1;
    if (t2_valid && t2_at_slot != (t2_pick != PickClear && t2_bank == slot_bank && t2_row == slot_row))
      lemma_bad[8] = 1'b1;
    if (t3_valid && t3_at_slot != (t3_pick != PickClear && t3_bank == slot_bank && t3_row == slot_row))
      lemma_bad[9] = 1'b1;
    if (t2_write && !t2_valid) lemma_bad[10] = 1'b1;
    if (t3_write && !t3_valid) lemma_bad[11] = 1'b1;
    if (t2_valid && t2_pick == PickTable && (t2_bank != slot_bank || t2_row != slot_row))
      lemma_bad[12] = 1'b1;
    if (t3_valid && t3_pick == PickTable && (t3_bank != slot_bank || t3_row != slot_row))
      lemma_bad[13] = 1'b1;
    if (t2_valid && t2_pick > PickTable) lemma_bad[14] = 1'b1;
    if (t3_valid && t3_pick > PickTable) lemma_bad[15] = 1'b1;

    // visits decide in grant order, one row after another
    for (int b = 0; b < 2; b++) begin
      if (t3_visit[b] && t2_visit[b] && t2_row != t3_row + 1'b1) lemma_bad[16] = 1'b1;
      if (t2_visit[b] && queue_row[b] != t2_row + 1'b1) lemma_bad[17] = 1'b1;
      if (t3_visit[b] && !t2_visit[b] && queue_row[b] != t3_row + 1'b1) lemma_bad[18] = 1'b1;
      if (t3_visit[b] && t3_bank != b[0]) lemma_bad[19] = 1'b1;
      if (t2_visit[b] && t2_bank != b[0]) lemma_bad[20] = 1'b1;
    end

    // images that are not old
    if (!fresh_ok(slot_ram, live[slot_ram.inst])) lemma_bad[21] = 1'b1;
    if (!fresh_ok(slot_ram, pipe_inc[slot_ram.inst])) lemma_bad[22] = 1'b1;
    if (t3_valid && t3_at_slot && t3_write && !fresh_ok(t3_image, live[t3_image.inst]))
      lemma_bad[23] = 1'b1;
    if (t3_valid && t3_at_slot && t3_write && !fresh_ok(t3_image, pipe_inc[t3_image.inst]))
      lemma_bad[24] = 1'b1;
    if (t2_valid && t2_at_slot && t2_write && !fresh_ok(t2_image, pipe_inc[t2_image.inst]))
      lemma_bad[25] = 1'b1;

    // purge entries
    for (int entry = 0; entry < Entries; entry++) begin
      for (int value = 0; value < IncVals; value++) begin
        mask_offset = IncW'(value) - u_rebuild.cover_reg[entry];
        mask_expect[value] = entry_valid[entry] && mask_offset > u_rebuild.newer_reg[entry];
      end
      if (u_rebuild.mask_reg[entry*IncVals+:IncVals] != mask_expect) lemma_bad[26] = 1'b1;
      if (u_rebuild.settle_reg[entry] == 2'b10) lemma_bad[27] = 1'b1;
      if (u_rebuild.lap0_reg[entry] > 2'd2 || u_rebuild.lap1_reg[entry] > 2'd2)
        lemma_bad[28] = 1'b1;
      if (entry_valid[entry]) begin
        if (u_rebuild.cover_reg[entry] + u_rebuild.newer_reg[entry] !=
            live[u_rebuild.inst_reg[entry]])
          lemma_bad[29] = 1'b1;
        if (offset(
                u_rebuild.cover_reg[entry], u_rebuild.inst_reg[entry]
            ) > offset(
                live[u_rebuild.inst_reg[entry]], u_rebuild.inst_reg[entry]
            ))
          lemma_bad[30] = 1'b1;
        if (u_rebuild.pend_reg[u_rebuild.inst_reg[entry]]) lemma_bad[31] = 1'b1;
        if (u_rebuild.stage_valid_reg && u_rebuild.stage_inst_reg == u_rebuild.inst_reg[entry])
          lemma_bad[32] = 1'b1;
        if (u_rebuild.stage_valid_reg && u_rebuild.stage_entry_reg[entry]) lemma_bad[33] = 1'b1;
        if (u_rebuild.settle_reg[entry] != 2'b00 &&
            (u_rebuild.lap0_reg[entry] != '0 || u_rebuild.lap1_reg[entry] != '0 || seen[entry]))
          lemma_bad[34] = 1'b1;
        for (int other = 0; other < entry; other++) begin
          if (entry_valid[other] && u_rebuild.inst_reg[other] == u_rebuild.inst_reg[entry])
            lemma_bad[35] = 1'b1;
        end

        // the walk of the tracked bank against the entry
        if (!seen[entry]) begin
          if ((slot_bank ? u_rebuild.lap1_reg[entry][LapTop] : u_rebuild.lap0_reg[entry][LapTop]))
            lemma_bad[36] = 1'b1;
          if ((slot_bank ? u_rebuild.lap1_reg[entry] : u_rebuild.lap0_reg[entry]) == 2'd1 &&
              next_row(
                  int'(slot_bank)
              ) != slot_row)
            lemma_bad[37] = 1'b1;
        end

        // a visit that saw the entry, and what it left
        if (t3_valid && t3_at_slot && |t3_visit && u_rebuild.settle_reg[entry] == 2'b00 && dirty(
                t3_image, entry
            ))
          lemma_bad[38] = 1'b1;
        if (t2_valid && t2_at_slot && |t2_visit && u_rebuild.settle_reg[entry] != 2'b11 && dirty(
                t2_image, entry
            ))
          lemma_bad[39] = 1'b1;
        if (seen[entry]) begin
          if (dirty(slot_ram, entry)) lemma_bad[40] = 1'b1;
          if (t2_valid && t2_at_slot && t2_write && dirty(t2_image, entry)) lemma_bad[41] = 1'b1;
          if (t3_valid && t3_at_slot && t3_write && dirty(t3_image, entry)) lemma_bad[42] = 1'b1;
        end
      end
    end
    if (u_rebuild.ptr_reg != '0 || u_rebuild.stage_ptr_reg != '0) lemma_bad[45] = 1'b1;
    if (u_rebuild.stage_valid_reg) begin
      if (u_rebuild.stage_grant_reg != Insts'(1) << u_rebuild.stage_inst_reg) lemma_bad[46] = 1'b1;
      if (!u_rebuild.pend_reg[u_rebuild.stage_inst_reg]) lemma_bad[43] = 1'b1;
      if (u_rebuild.stage_entry_reg == '0 ||
          (u_rebuild.stage_entry_reg & (u_rebuild.stage_entry_reg - 1'b1)) != '0)
        lemma_bad[44] = 1'b1;
    end
  end

  h_lemmas :
  assert property (@(posedge clk) book_rst || lemma_bad == '0);

  // REACHED STATES
  logic visit_counted;
  always_comb begin
    visit_counted = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (dec_valid && !dec_op[`OB_OP_IS_MSG] && u_rebuild.valid_reg[entry] &&
          u_rebuild.settle_reg[entry] == 2'b00)
        visit_counted = 1'b1;
    end
  end

  wire  dropping = t3_write && t3_at_slot && slot_ram.valid && slot_ram.old && !t3_image.valid;
  logic dropped_once;  // an old slot of the retiring instrument was removed
  always @(posedge clk) begin
    if (book_rst) dropped_once <= 1'b0;
    else if (dropping) dropped_once <= 1'b1;
  end

  c_commit :
  cover property (@(posedge clk) !book_rst && dec_valid && t3_pick == PickClear);
  c_alloc :
  cover property (@(posedge clk) !book_rst && u_rebuild.alloc_go);
  c_visit_counted :
  cover property (@(posedge clk) !book_rst && visit_counted);
  c_drop :
  cover property (@(posedge clk) !book_rst && dropping);
  c_retire :
  cover property (@(posedge clk) !book_rst && retire_go && dropped_once &&
                  retire_inst == slot_ram.inst);
  c_wrap_wait :
  cover property (@(posedge clk) !book_rst && c1_valid && c1_wrap_wait);

endmodule
