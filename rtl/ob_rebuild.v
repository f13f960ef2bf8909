// Dead-incarnation state of every instrument, the purge table and the order-table walk.
`include "ob_defs.vh"

// Low bit of a field range from the shared definitions
`define OB_REBUILD_LOW(range) (0 ? range)

module ob_rebuild (
    input  wire                            clk,
    input  wire                            book_rst,
    input  wire                            dir_rd_valid,
    input  wire [          `OB_INST_W-1:0] dir_rd_inst,
    output wire [           `OB_INC_W-1:0] st_base,
    input  wire                            dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the type, kind, incarnation, instrument and bank of a decision matter here.
    input  wire [            `OB_OP_W-1:0] dec_op,
    input  wire [           `OB_DEC_W-1:0] dec_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`OB_PURGE*`OB_INST_W-1:0] purge_inst,
    output wire [    `OB_PURGE_MASK_W-1:0] purge_mask,
    output wire [                     1:0] walk_req_valid,
    output wire [      `OB_BANK_ROW_W-1:0] walk_req_row0,
    output wire [      `OB_BANK_ROW_W-1:0] walk_req_row1,
    input  wire [                     1:0] walk_req_ready,
    output wire [           `OB_PURGE_W:0] purge_used,
    // rescan walk
    input  wire [                     1:0] scan_walk,
    input  wire                            walk_hold
);

  // SIZES AND FIELDS
  localparam integer INST = `OB_INST;
  localparam integer INST_W = `OB_INST_W;
  localparam integer ENTRIES = `OB_PURGE;
  localparam integer INC_W = `OB_INC_W;
  localparam integer INC_VALS = `OB_INC_VALS;
  localparam integer ROW_W = `OB_BANK_ROW_W;
  localparam integer LAP_W = ROW_W + 1;  // top bit set once every row is seen
  localparam integer USED_W = `OB_PURGE_W + 1;
  localparam integer INST_LSB = `OB_REBUILD_LOW(`OB_OP_INST);
  localparam integer INC_LSB = `OB_REBUILD_LOW(`OB_OP_INC);

  // The pending set is searched one chunk of instruments per cycle. The
  // search moves on after every allocation, so instruments cleared again and
  // again in one chunk cannot keep the others out of the table.
  localparam integer CHUNK_W = (INST_W > 6) ? 6 : INST_W;
  localparam integer CHUNK = 1 << CHUNK_W;
  localparam integer CHUNKS = INST / CHUNK;
  localparam integer PTR_W = (INST_W > CHUNK_W) ? INST_W - CHUNK_W : 1;
  localparam integer CHUNK_LAST = CHUNKS - 1;
  localparam [PTR_W-1:0] PTR_LAST = CHUNK_LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;

  // A visit counts toward a lap only when its lookup saw the new entry, which
  // is visible one cycle after allocation and reaches T3 two cycles later.
  localparam [1:0] SETTLE_START = 2'b11;

  // DECISION DECODE
  wire [INST_W-1:0] dec_inst = dec_op[INST_LSB+:INST_W];
  wire [INC_W-1:0] dec_inc = dec_op[INC_LSB+:INC_W];
  wire               dec_clear = (dec_op[`OB_OP_TYPE] == `OB_T_CLEAR) ||
                                 (dec_op[`OB_OP_TYPE] == `OB_T_SNAP_BEGIN);
  wire               commit_valid = dec_valid && dec_op[`OB_OP_IS_MSG] && dec_clear &&
                                    (dec_info[`OB_DEC_REJ] == `OB_R_NONE);
  wire visit_valid = dec_valid && !dec_op[`OB_OP_IS_MSG] && (dec_op[`OB_OP_KIND] == `OB_K_WALK);
  wire visit_bank = dec_op[`OB_OP_BANK];

  // PER-INSTRUMENT STATE
  // live: incarnation committed at the table. base: oldest incarnation that
  // may still have slots. pend: dead incarnations not covered by an entry.
  // Incarnations are held as bit planes, bit b of instrument i at b*INST+i.
  reg [INC_W*INST-1:0] live_reg;
  reg [INC_W*INST-1:0] base_reg;
  reg [INST-1:0] pend_reg;
  reg [INC_W*INST-1:0] live_next;
  reg [INC_W*INST-1:0] base_next;
  wire [INST-1:0] pend_next;

  // PURGE TABLE
  reg [ENTRIES-1:0] valid_reg;
  reg [INST_W-1:0] inst_reg[0:ENTRIES-1];
  reg [INC_W-1:0] cover_reg[0:ENTRIES-1];  // live incarnation at allocation
  reg [INC_W-1:0] newer_reg[0:ENTRIES-1];  // commits since allocation
  reg [LAP_W-1:0] lap0_reg[0:ENTRIES-1];
  reg [LAP_W-1:0] lap1_reg[0:ENTRIES-1];
  reg [1:0] settle_reg[0:ENTRIES-1];
  reg [ENTRIES*INC_VALS-1:0] mask_reg;

  // WALK AND STATUS
  reg [ROW_W-1:0] cursor0_reg;
  reg [ROW_W-1:0] cursor1_reg;
  reg [1:0] walk_valid_reg;
  reg [USED_W-1:0] used_reg;
  reg [PTR_W-1:0] ptr_reg;

  // ENTRY MATCH OF A COMMIT
  reg [ENTRIES-1:0] entry_commit;
  integer match_entry;

  always @* begin
    for (match_entry = 0; match_entry < ENTRIES; match_entry = match_entry + 1) begin
      entry_commit[match_entry] = commit_valid && valid_reg[match_entry] &&
          (inst_reg[match_entry] == dec_inst);
    end
  end

  wire commit_in_table = |entry_commit;

  // ALLOCATION STAGE
  // The search registers its instrument and free entry, and the entry is
  // written one cycle later, so the search and the read of the live
  // incarnation lie in different cycles. The staged pick stays pending until
  // the write and is kept out of the search meanwhile.
  reg stage_valid_reg;
  reg [INST_W-1:0] stage_inst_reg;
  reg [ENTRIES-1:0] stage_entry_reg;
  reg [PTR_W-1:0] stage_ptr_reg;
  reg [CHUNK-1:0] stage_grant_reg;  // pending bit of the staged instrument

  // PENDING SEARCH
  wire stage_in_chunk = stage_valid_reg && (stage_ptr_reg == ptr_reg);
  wire [CHUNK-1:0] chunk_pend = pend_reg[ptr_reg*CHUNK+:CHUNK] &
      ~(stage_grant_reg & {CHUNK{stage_in_chunk}});
  wire [ENTRIES-1:0] entry_free = ~valid_reg & ~(stage_entry_reg &{ENTRIES{stage_valid_reg}});
  wire [CHUNK-1:0] chunk_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // The allocation uses the grant of the entry.
  wire [`OB_PURGE_W-1:0] free_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHUNK_W-1:0] chunk_index;
  wire chunk_any;
  wire [ENTRIES-1:0] free_grant;
  wire free_any;

  ob_daisy #(
      .WIDTH  (CHUNK),
      .INDEX_W(CHUNK_W)
  ) u_pend (
      .req  (chunk_pend),
      .grant(chunk_grant),
      .index(chunk_index),
      .any  (chunk_any)
  );

  ob_daisy #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`OB_PURGE_W)
  ) u_free (
      .req  (entry_free),
      .grant(free_grant),
      .index(free_index),
      .any  (free_any)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // In the formal configuration one chunk holds every instrument.
  wire [PTR_W+CHUNK_W-1:0] pick_wide = {ptr_reg, chunk_index};
  /* verilator lint_on UNUSEDSIGNAL */
  wire pick_go = chunk_any && free_any;

  always @(posedge clk) begin
    if (book_rst) begin
      stage_valid_reg <= 1'b0;
      stage_inst_reg  <= {INST_W{1'b0}};
      stage_entry_reg <= {ENTRIES{1'b0}};
      stage_ptr_reg   <= {PTR_W{1'b0}};
      stage_grant_reg <= {CHUNK{1'b0}};
    end else begin
      stage_valid_reg <= pick_go;
      stage_inst_reg  <= pick_wide[INST_W-1:0];
      stage_entry_reg <= free_grant;
      stage_ptr_reg   <= ptr_reg;
      stage_grant_reg <= chunk_grant;
    end
  end

  wire [INST_W-1:0] alloc_inst = stage_inst_reg;
  wire alloc_go = stage_valid_reg;
  wire [ENTRIES-1:0] alloc = stage_entry_reg & {ENTRIES{alloc_go}};

  // A commit of the instrument in the allocation cycle is covered by the new
  // entry, so the entry starts from the incarnation after it.
  wire alloc_commit = commit_valid && (dec_inst == alloc_inst);
  wire [INC_W-1:0] alloc_live;

  ob_plane_pick #(
      .ENTRIES(INST),
      .INDEX_W(INST_W),
      .WIDTH  (INC_W)
  ) u_alloc_live (
      .planes(live_reg),
      .index (alloc_inst),
      .value (alloc_live)
  );

  wire [INC_W-1:0] alloc_cover = alloc_commit ? dec_inc : alloc_live;

  // LAPS AND RETIREMENT
  reg [ENTRIES-1:0] lap_done;
  reg [ENTRIES-1:0] need0;
  reg [ENTRIES-1:0] need1;
  reg [INC_W-1:0] newer_after[0:ENTRIES-1];
  integer rule_entry;

  always @* begin
    for (rule_entry = 0; rule_entry < ENTRIES; rule_entry = rule_entry + 1) begin
      lap_done[rule_entry] = valid_reg[rule_entry] && lap0_reg[rule_entry][LAP_W-1] &&
          lap1_reg[rule_entry][LAP_W-1];
      need0[rule_entry] = valid_reg[rule_entry] && !lap0_reg[rule_entry][LAP_W-1];
      need1[rule_entry] = valid_reg[rule_entry] && !lap1_reg[rule_entry][LAP_W-1];
      newer_after[rule_entry] = newer_reg[rule_entry] +
          {{(INC_W - 1) {1'b0}}, entry_commit[rule_entry]};
    end
  end

  // One entry retires per cycle, which is one base update per cycle.
  wire [ENTRIES-1:0] retire;
  wire retire_go;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`OB_PURGE_W-1:0] retire_index;
  /* verilator lint_on UNUSEDSIGNAL */

  ob_daisy #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`OB_PURGE_W)
  ) u_retire (
      .req  (lap_done),
      .grant(retire),
      .index(retire_index),
      .any  (retire_go)
  );

  reg [INST_W-1:0] retire_inst;
  reg [INC_W-1:0] retire_base;
  reg retire_rearm;  // commits during the lap left dead incarnations
  integer pick_entry;

  always @* begin
    retire_inst  = {INST_W{1'b0}};
    retire_base  = {INC_W{1'b0}};
    retire_rearm = 1'b0;
    for (pick_entry = 0; pick_entry < ENTRIES; pick_entry = pick_entry + 1) begin
      if (retire[pick_entry]) begin
        retire_inst  = retire_inst | inst_reg[pick_entry];
        retire_base  = retire_base | cover_reg[pick_entry];
        retire_rearm = retire_rearm | (newer_after[pick_entry] != {INC_W{1'b0}});
      end
    end
  end

  // INSTRUMENT UPDATE
  wire [INST-1:0] commit_one = {{(INST - 1) {1'b0}}, commit_valid} << dec_inst;
  wire [INST-1:0] alloc_one = {{(INST - 1) {1'b0}}, alloc_go} << alloc_inst;
  wire [INST-1:0] retire_one = {{(INST - 1) {1'b0}}, retire_go} << retire_inst;
  integer plane;

  always @* begin
    for (plane = 0; plane < INC_W; plane = plane + 1) begin
      live_next[plane*INST+:INST] = (live_reg[plane*INST+:INST] & ~commit_one) |
                                    (commit_one & {INST{dec_inc[plane]}});
      base_next[plane*INST+:INST] = (base_reg[plane*INST+:INST] & ~retire_one) |
                                    (retire_one & {INST{retire_base[plane]}});
    end
  end

  assign pend_next = ~alloc_one & (pend_reg | (commit_one & {INST{!commit_in_table}}) |
                                   (retire_one & {INST{retire_rearm}}));

  always @(posedge clk) begin
    if (book_rst) begin
      live_reg <= {(INC_W * INST) {1'b0}};
      base_reg <= {(INC_W * INST) {1'b0}};
      pend_reg <= {INST{1'b0}};
    end else begin
      live_reg <= live_next;
      base_reg <= base_next;
      pend_reg <= pend_next;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      ptr_reg <= {PTR_W{1'b0}};
    end else if (!chunk_any || pick_go) begin
      ptr_reg <= (ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : ptr_reg + PTR_ONE;
    end
  end

  // ENTRY UPDATE
  integer entry;

  always @(posedge clk) begin
    if (book_rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        inst_reg[entry]   <= {INST_W{1'b0}};
        cover_reg[entry]  <= {INC_W{1'b0}};
        newer_reg[entry]  <= {INC_W{1'b0}};
        lap0_reg[entry]   <= {LAP_W{1'b0}};
        lap1_reg[entry]   <= {LAP_W{1'b0}};
        settle_reg[entry] <= 2'b00;
      end
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (alloc[entry]) begin
          valid_reg[entry]  <= 1'b1;
          inst_reg[entry]   <= alloc_inst;
          cover_reg[entry]  <= alloc_cover;
          newer_reg[entry]  <= {INC_W{1'b0}};
          lap0_reg[entry]   <= {LAP_W{1'b0}};
          lap1_reg[entry]   <= {LAP_W{1'b0}};
          settle_reg[entry] <= SETTLE_START;
        end else begin
          if (retire[entry]) begin
            valid_reg[entry] <= 1'b0;
          end
          newer_reg[entry]  <= newer_after[entry];
          settle_reg[entry] <= settle_reg[entry] >> 1;
          if (visit_valid && (settle_reg[entry] == 2'b00)) begin
            if (!visit_bank && !lap0_reg[entry][LAP_W-1]) begin
              lap0_reg[entry] <= lap0_reg[entry] + 1'b1;
            end
            if (visit_bank && !lap1_reg[entry][LAP_W-1]) begin
              lap1_reg[entry] <= lap1_reg[entry] + 1'b1;
            end
          end
        end
      end
    end
  end

  // DEAD MASKS
  // An entry kills every incarnation of its instrument outside the span from
  // its cover to the latest commit. The wrap wait at the check stage keeps
  // every slot of the instrument within eight values of that span's end, so
  // the rest of the circle holds only incarnations dead before allocation.
  reg [ENTRIES*INC_VALS-1:0] mask_next;
  reg [INC_W-1:0] mask_cover;
  reg [INC_W-1:0] mask_newer;
  reg [INC_W-1:0] mask_offset;
  reg mask_valid;
  integer mask_entry;
  integer value;

  always @* begin
    for (mask_entry = 0; mask_entry < ENTRIES; mask_entry = mask_entry + 1) begin
      mask_valid = alloc[mask_entry] || (valid_reg[mask_entry] && !retire[mask_entry]);
      mask_cover = alloc[mask_entry] ? alloc_cover : cover_reg[mask_entry];
      mask_newer = alloc[mask_entry] ? {INC_W{1'b0}} : newer_after[mask_entry];
      for (value = 0; value < INC_VALS; value = value + 1) begin
        mask_offset = value[INC_W-1:0] - mask_cover;
        mask_next[mask_entry*INC_VALS+value] = mask_valid && (mask_offset > mask_newer);
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      mask_reg <= {(ENTRIES * INC_VALS) {1'b0}};
    end else begin
      mask_reg <= mask_next;
    end
  end

  // CHECK-STAGE READ
  // Registered with the read of the check stage. A CLEAR that waits in C1
  // holds the read, so a retirement of its instrument is applied here.
  reg  [ INC_W-1:0] st_base_reg;
  reg  [INST_W-1:0] st_inst_reg;
  wire [ INC_W-1:0] rd_base;

  ob_plane_pick #(
      .ENTRIES(INST),
      .INDEX_W(INST_W),
      .WIDTH  (INC_W)
  ) u_rd_base (
      .planes(base_reg),
      .index (dir_rd_inst),
      .value (rd_base)
  );

  always @(posedge clk) begin
    if (book_rst) begin
      st_base_reg <= {INC_W{1'b0}};
      st_inst_reg <= {INST_W{1'b0}};
    end else if (dir_rd_valid) begin
      st_inst_reg <= dir_rd_inst;
      st_base_reg <= (retire_go && (retire_inst == dir_rd_inst)) ? retire_base : rd_base;
    end else if (retire_go && (retire_inst == st_inst_reg)) begin
      st_base_reg <= retire_base;
    end
  end

  assign st_base = st_base_reg;

  // WALK CURSORS
  always @(posedge clk) begin
    if (book_rst) begin
      cursor0_reg    <= {ROW_W{1'b0}};
      cursor1_reg    <= {ROW_W{1'b0}};
      walk_valid_reg <= 2'b00;
    end else begin
      if (walk_req_ready[0]) begin
        cursor0_reg <= cursor0_reg + 1'b1;
      end
      if (walk_req_ready[1]) begin
        cursor1_reg <= cursor1_reg + 1'b1;
      end
      walk_valid_reg <= {|need1, |need0} | scan_walk;
    end
  end

  // RESCAN WALK
  // A rescan lap runs the walk on a bank too, and holds every visit while
  // its collect buffer has no room for one more.
  assign walk_req_valid = walk_valid_reg & ~{2{walk_hold}};
  assign walk_req_row0  = cursor0_reg;
  assign walk_req_row1  = cursor1_reg;

  // OCCUPANCY
  reg [USED_W-1:0] used_sum;
  integer used_entry;

  always @* begin
    used_sum = {USED_W{1'b0}};
    for (used_entry = 0; used_entry < ENTRIES; used_entry = used_entry + 1) begin
      used_sum = used_sum + {{(USED_W - 1) {1'b0}}, valid_reg[used_entry]};
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      used_reg <= {USED_W{1'b0}};
    end else begin
      used_reg <= used_sum;
    end
  end

  assign purge_used = used_reg;

  // TABLE OUTPUTS
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_out
      assign purge_inst[slot*INST_W+:INST_W] = inst_reg[slot];
    end
  endgenerate

  assign purge_mask = mask_reg;

endmodule

`undef OB_REBUILD_LOW
