// Hot-engine binding table and the migrations that follow the hot requests under traffic.
`include "ob_defs.vh"

module ob_migr (
    input wire clk,
    input wire book_rst,

    input wire [           `OB_ENGINES-1:0] hot_valid,
    input wire [`OB_ENGINES*`OB_INST_W-1:0] hot_inst,
    input wire                              hot_apply,

    output wire [           `OB_ENGINES-1:0] bind_valid,
    output wire [`OB_ENGINES*`OB_INST_W-1:0] bind_inst,
    output wire                              bind_busy,

    output wire                copy_req_valid,
    output wire [`OB_OP_W-1:0] copy_req_op,
    input  wire                copy_req_ready,

    output wire                  park_valid,
    output wire [`OB_INST_W-1:0] park_inst,
    output wire [           3:0] park_path,
    output wire                  park_release,
    output wire                  park_hold,
    input  wire                  replay_idle,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bound checker reads the check-stage stall, and the issue bus
    // is read for its instrument and message bit.
    input  wire                  park_stall,
    input  wire                  chk_wait_valid,
    input  wire [`OB_INST_W-1:0] chk_wait_inst,
    input  wire                  iss_valid,
    input  wire [  `OB_OP_W-1:0] iss_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  credit_ok,

    output wire        migr_busy,
    output wire [15:0] migr_inst,
    output wire        migr_pending,
    output wire        migr_done,
    output wire [15:0] migr_length,
    output wire [15:0] migr_stall
);

  localparam integer ENGINES = `OB_ENGINES;
  localparam integer ENGINE_W = `OB_ENGINE_W;
  localparam integer INST_W = `OB_INST_W;
  localparam integer OP_W = `OB_OP_W;

  // A copy writes its rows in B0+3, which is F+7, eight cycles after the
  // cycle it is taken. The marked point waits for that write.
  localparam integer WRITTEN_W = 4;
  localparam [WRITTEN_W-1:0] COPY_WRITTEN = 4'd9;
  localparam [WRITTEN_W-1:0] WRITTEN_ONE = 1;

  localparam integer SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 2'd2;
  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;

  localparam integer COUNT_W = 16;
  localparam integer KEY_W = COUNT_W + ENGINE_W;
  localparam integer NODES = 2 * ENGINES - 1;
  localparam [ENGINE_W-1:0] RANK_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;  // parking, copy presented
  localparam [1:0] ST_REPLAY = 2'd2;  // binding switched, replays released

  // STATE
  reg [1:0] state_reg;
  reg [ENGINES-1:0] bind_valid_reg;
  reg [INST_W-1:0] bind_inst_reg[0:ENGINES-1];
  reg [ENGINES-1:0] hot_valid_reg;
  reg [INST_W-1:0] hot_inst_reg[0:ENGINES-1];
  reg [SETTLE_W-1:0] settle_reg;
  reg [ENGINES-1:0] unbind_mask_reg;  // bound engines whose instrument is not requested
  reg [ENGINES-1:0] need_mask_reg;  // requested slots without an engine
  reg [ENGINE_W-1:0] rank_reg[0:ENGINES-1];  // per hot slot, slots of lower instruments
  reg apply_busy_reg;

  reg copy_bind_reg;
  reg [ENGINE_W-1:0] copy_engine_reg;
  reg [INST_W-1:0] copy_inst_reg;
  reg [WRITTEN_W-1:0] written_reg;
  reg [COUNT_W-1:0] unbind_age_reg[0:ENGINES-1];  // per engine, cycles its unbind is owed
  reg [COUNT_W-1:0] bind_age_reg[0:ENGINES-1];  // per hot slot, cycles its bind is owed
  reg [COUNT_W-1:0] migr_age_reg;
  reg [COUNT_W-1:0] stall_reg;  // cycles lost to the instrument, start to first new-path issue
  reg budget_open_reg;
  reg inst_issue_reg;
  reg oldest_unbind_valid_reg;
  reg [COUNT_W-1:0] oldest_unbind_age_reg;
  reg [ENGINE_W-1:0] oldest_unbind_engine_reg;
  reg oldest_bind_valid_reg;
  reg [COUNT_W-1:0] oldest_bind_age_reg;
  reg [ENGINE_W-1:0] oldest_bind_slot_reg;

  integer engine;
  integer slot;
  integer other;

  // HOT LIST CHANGE
  // The hot list changes at a flip. Decisions wait until the match below has
  // been formed from the new list.
  reg hot_change;

  always @* begin
    hot_change = hot_apply;
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      if ((hot_valid[slot] != hot_valid_reg[slot]) ||
          (hot_valid[slot] && (hot_inst[slot*INST_W+:INST_W] != hot_inst_reg[slot]))) begin
        hot_change = 1'b1;
      end
    end
  end

  // HOT LIST AGAINST THE TABLE
  reg [ENGINES-1:0] listed;  // engine serves an instrument of the hot list
  reg [ENGINES-1:0] has_engine;  // hot slot already served by an engine
  reg [ENGINES*ENGINES-1:0] before_next;

  always @* begin
    listed = {ENGINES{1'b0}};
    has_engine = {ENGINES{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      for (slot = 0; slot < ENGINES; slot = slot + 1) begin
        if (bind_valid_reg[engine] && hot_valid_reg[slot] &&
            (bind_inst_reg[engine] == hot_inst_reg[slot])) begin
          listed[engine]   = 1'b1;
          has_engine[slot] = 1'b1;
        end
      end
    end
  end

  // Equal instruments are ordered by slot, so the order is total and every
  // slot has its own rank.
  reg [ENGINE_W-1:0] rank_next[0:ENGINES-1];

  always @* begin
    before_next = {(ENGINES * ENGINES) {1'b0}};
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      for (other = 0; other < ENGINES; other = other + 1) begin
        if (other != slot) begin
          before_next[slot*ENGINES+other] = (hot_inst_reg[other] < hot_inst_reg[slot]) ||
              ((hot_inst_reg[other] == hot_inst_reg[slot]) && (other < slot));
        end
      end
    end
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      rank_next[slot] = {ENGINE_W{1'b0}};
      for (other = 0; other < ENGINES; other = other + 1) begin
        if (before_next[slot*ENGINES+other]) begin
          rank_next[slot] = rank_next[slot] + RANK_ONE;
        end
      end
    end
  end

  // OLDEST UNBIND AND OLDEST BIND
  // Each tree keeps the largest key, the age of a move above its tie break.
  // Unbinds break ties by the lower engine and binds by the lower
  // instrument, so keys are unique and the leaf order does not matter.
  // Owed ages count up together, so their order holds from one cycle to the
  // next. The picks are registered, and the masks settle two cycles after a
  // list change or a copy, so a decision never reads a stale pick.
  reg                    unbind_node_valid[0:NODES-1];
  reg     [   KEY_W-1:0] unbind_node_key  [0:NODES-1];
  reg     [ENGINE_W-1:0] unbind_node_index[0:NODES-1];
  reg                    bind_node_valid  [0:NODES-1];
  reg     [   KEY_W-1:0] bind_node_key    [0:NODES-1];
  reg     [ENGINE_W-1:0] bind_node_index  [0:NODES-1];
  integer                node;

  always @* begin
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      unbind_node_valid[ENGINES-1+engine] = unbind_mask_reg[engine];
      unbind_node_key[ENGINES-1+engine]   = {unbind_age_reg[engine], ~engine[ENGINE_W-1:0]};
      unbind_node_index[ENGINES-1+engine] = engine[ENGINE_W-1:0];
    end
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      bind_node_valid[ENGINES-1+slot] = need_mask_reg[slot];
      bind_node_key[ENGINES-1+slot]   = {bind_age_reg[slot], ~rank_reg[slot]};
      bind_node_index[ENGINES-1+slot] = slot[ENGINE_W-1:0];
    end
    for (node = ENGINES - 2; node >= 0; node = node - 1) begin
      if (unbind_node_valid[2*node+2] && (!unbind_node_valid[2*node+1] ||
          (unbind_node_key[2*node+2] > unbind_node_key[2*node+1]))) begin
        unbind_node_valid[node] = 1'b1;
        unbind_node_key[node]   = unbind_node_key[2*node+2];
        unbind_node_index[node] = unbind_node_index[2*node+2];
      end else begin
        unbind_node_valid[node] = unbind_node_valid[2*node+1];
        unbind_node_key[node]   = unbind_node_key[2*node+1];
        unbind_node_index[node] = unbind_node_index[2*node+1];
      end
      if (bind_node_valid[2*node+2] && (!bind_node_valid[2*node+1] ||
          (bind_node_key[2*node+2] > bind_node_key[2*node+1]))) begin
        bind_node_valid[node] = 1'b1;
        bind_node_key[node]   = bind_node_key[2*node+2];
        bind_node_index[node] = bind_node_index[2*node+2];
      end else begin
        bind_node_valid[node] = bind_node_valid[2*node+1];
        bind_node_key[node]   = bind_node_key[2*node+1];
        bind_node_index[node] = bind_node_index[2*node+1];
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      oldest_unbind_valid_reg <= 1'b0;
      oldest_bind_valid_reg   <= 1'b0;
    end else begin
      oldest_unbind_valid_reg <= unbind_node_valid[0];
      oldest_bind_valid_reg   <= bind_node_valid[0];
    end
  end

  always @(posedge clk) begin
    oldest_unbind_age_reg    <= unbind_node_key[0][KEY_W-1-:COUNT_W];
    oldest_unbind_engine_reg <= unbind_node_index[0];
    oldest_bind_age_reg      <= bind_node_key[0][KEY_W-1-:COUNT_W];
    oldest_bind_slot_reg     <= bind_node_index[0];
  end

  // LOWEST FREE ENGINE
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the index is used.
  wire [ ENGINES-1:0] free_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                free_any;
  wire [ENGINE_W-1:0] free_engine;

  ob_daisy #(
      .WIDTH  (ENGINES),
      .INDEX_W(ENGINE_W)
  ) u_free_pick (
      .req  (~bind_valid_reg),
      .grant(free_grant),
      .index(free_engine),
      .any  (free_any)
  );

  // MIGRATION SEQUENCE
  // The masks are registered from the table and the list of the cycle
  // before, and the table changes only when a copy is taken, so a decision
  // at the marked point already sees the switch of the migration ending.
  wire unbind_any = (unbind_mask_reg != {ENGINES{1'b0}});
  wire bind_any = (need_mask_reg != {ENGINES{1'b0}});
  wire work = unbind_any || bind_any;
  wire settled = (settle_reg == {SETTLE_W{1'b0}}) && !hot_change;
  wire copy_fire = (state_reg == ST_DRAIN) && copy_req_ready;
  wire copy_written = (written_reg == {WRITTEN_W{1'b0}});
  wire mark_point = (state_reg == ST_REPLAY) && copy_written && replay_idle;

  // From the copy write to the marked point C2 holds the instrument and the
  // stream behind it. Its replays leave no faster than its messages come, so
  // without the hold a busy instrument never reaches the marked point.
  wire drain_hold = (state_reg == ST_REPLAY) && copy_written;
  wire may_start = (state_reg == ST_IDLE) || mark_point;

  // The older move goes first, and an unbind before a bind of the same
  // age. A bind with no free engine lets the oldest unbind go instead.
  wire take_unbind = oldest_unbind_valid_reg && (!oldest_bind_valid_reg || !free_any ||
      (oldest_unbind_age_reg >= oldest_bind_age_reg));
  wire [INST_W-1:0] unbind_inst = bind_inst_reg[oldest_unbind_engine_reg];
  wire [INST_W-1:0] bind_inst_next = hot_inst_reg[oldest_bind_slot_reg];
  wire [INST_W-1:0] next_inst = take_unbind ? unbind_inst : bind_inst_next;

  // A migration does not start while C2 holds an operation of its
  // instrument. Parking would change the path that operation shows, and at
  // a marked point it would send the held operation after a second copy.
  wire next_waits = chk_wait_valid && (chk_wait_inst == next_inst);
  wire start = may_start && settled && work && !next_waits;
  wire start_unbind = start && take_unbind;
  wire start_bind = start && !take_unbind;

  always @(posedge clk) begin
    if (book_rst) begin
      state_reg   <= ST_IDLE;
      written_reg <= {WRITTEN_W{1'b0}};
    end else begin
      if (start) begin
        state_reg <= ST_DRAIN;
      end else if (mark_point) begin
        state_reg <= ST_IDLE;
      end else if (copy_fire) begin
        state_reg <= ST_REPLAY;
      end
      if (copy_fire) begin
        written_reg <= COPY_WRITTEN - WRITTEN_ONE;
      end else if (!copy_written) begin
        written_reg <= written_reg - WRITTEN_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      hot_valid_reg <= {ENGINES{1'b0}};
      settle_reg <= {SETTLE_W{1'b0}};
      unbind_mask_reg <= {ENGINES{1'b0}};
      need_mask_reg <= {ENGINES{1'b0}};
      for (slot = 0; slot < ENGINES; slot = slot + 1) begin
        hot_inst_reg[slot] <= {INST_W{1'b0}};
        rank_reg[slot] <= {ENGINE_W{1'b0}};
      end
    end else begin
      hot_valid_reg <= hot_valid;
      for (slot = 0; slot < ENGINES; slot = slot + 1) begin
        hot_inst_reg[slot] <= hot_inst[slot*INST_W+:INST_W];
        rank_reg[slot] <= rank_next[slot];
      end
      if (hot_change) begin
        settle_reg <= SETTLE_CYCLES;
      end else if (settle_reg != {SETTLE_W{1'b0}}) begin
        settle_reg <= settle_reg - SETTLE_ONE;
      end
      unbind_mask_reg <= bind_valid_reg & ~listed;
      need_mask_reg   <= hot_valid_reg & ~has_engine;
    end
  end

  // Copy fields are loaded at the start and read only while a migration runs.
  always @(posedge clk) begin
    if (start_unbind) begin
      copy_bind_reg   <= 1'b0;
      copy_engine_reg <= oldest_unbind_engine_reg;
      copy_inst_reg   <= unbind_inst;
    end else if (start_bind) begin
      copy_bind_reg   <= 1'b1;
      copy_engine_reg <= free_engine;
      copy_inst_reg   <= bind_inst_next;
    end
  end

  // BINDING TABLE
  // An entry changes in the cycle its copy is taken, one cycle before the
  // copy is on the issue bus.
  always @(posedge clk) begin
    if (book_rst) begin
      bind_valid_reg <= {ENGINES{1'b0}};
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        bind_inst_reg[engine] <= {INST_W{1'b0}};
      end
    end else if (copy_fire) begin
      bind_valid_reg[copy_engine_reg] <= copy_bind_reg;
      bind_inst_reg[copy_engine_reg]  <= copy_bind_reg ? copy_inst_reg : {INST_W{1'b0}};
    end
  end

  // APPLY BUSY
  // Held from an APPLY until the binding follows the hot list it made active.
  always @(posedge clk) begin
    if (book_rst) begin
      apply_busy_reg <= 1'b0;
    end else if (hot_apply) begin
      apply_busy_reg <= 1'b1;
    end else if ((state_reg == ST_IDLE) && settled && !work) begin
      apply_busy_reg <= 1'b0;
    end
  end

  // OWED MOVES
  // An unbind is owed while its engine serves, or is being given, an
  // instrument off the hot list. A bind is owed while a listed instrument has
  // no engine or is being moved off one.
  wire migrating = (state_reg != ST_IDLE);
  reg [ENGINES-1:0] copy_match;  // hot slot holds the migrating instrument
  reg [ENGINES-1:0] unbind_owed;
  reg [ENGINES-1:0] bind_owed;

  always @* begin
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      copy_match[slot] = hot_valid_reg[slot] && (hot_inst_reg[slot] == copy_inst_reg);
    end
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      unbind_owed[engine] = (bind_valid_reg[engine] && !listed[engine]) ||
          (migrating && copy_bind_reg && (copy_engine_reg == engine[ENGINE_W-1:0]) &&
           (copy_match == {ENGINES{1'b0}}));
    end
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      bind_owed[slot] = (hot_valid_reg[slot] && !has_engine[slot]) ||
          (migrating && !copy_bind_reg && copy_match[slot]);
    end
  end

  // OWED AGES
  // An age counts the cycles since the list change that made its move owed,
  // and it is 1 in the cycle after a change, before the move is known. A
  // listed instrument that a change puts in another slot keeps its age.
  reg [COUNT_W-1:0] unbind_age_up[0:ENGINES-1];
  reg [COUNT_W-1:0] bind_age_up[0:ENGINES-1];
  reg [COUNT_W-1:0] bind_age_moved[0:ENGINES-1];

  always @* begin
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      unbind_age_up[engine] = (unbind_age_reg[engine] == COUNT_MAX) ? COUNT_MAX :
          unbind_age_reg[engine] + COUNT_ONE;
    end
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      bind_age_up[slot] = (bind_age_reg[slot] == COUNT_MAX) ? COUNT_MAX :
          bind_age_reg[slot] + COUNT_ONE;
    end
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      bind_age_moved[slot] = {COUNT_W{1'b0}};
      for (other = 0; other < ENGINES; other = other + 1) begin
        if (hot_valid[slot] && bind_owed[other] &&
            (hot_inst[slot*INST_W+:INST_W] == hot_inst_reg[other])) begin
          bind_age_moved[slot] = bind_age_moved[slot] | bind_age_up[other];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (book_rst) begin
        unbind_age_reg[engine] <= {COUNT_W{1'b0}};
      end else if (unbind_owed[engine]) begin
        unbind_age_reg[engine] <= unbind_age_up[engine];
      end else begin
        unbind_age_reg[engine] <= hot_change ? COUNT_ONE : {COUNT_W{1'b0}};
      end
    end
    for (slot = 0; slot < ENGINES; slot = slot + 1) begin
      if (book_rst) begin
        bind_age_reg[slot] <= {COUNT_W{1'b0}};
      end else if (hot_change) begin
        bind_age_reg[slot] <= (bind_age_moved[slot] != {COUNT_W{1'b0}}) ? bind_age_moved[slot] :
            COUNT_ONE;
      end else if (bind_owed[slot]) begin
        bind_age_reg[slot] <= bind_age_up[slot];
      end else begin
        bind_age_reg[slot] <= {COUNT_W{1'b0}};
      end
    end
  end

  // ISSUE BUDGET
  // The figure is the cycles from the start to the first message of the
  // instrument on the new path (or the marked point) in which the instrument
  // could have issued by its spacing and did not. A cycle with no output
  // credit is not counted, because the instrument would wait there anyway.
  // The port bound rests on this count, not on the check-stage hold, which a
  // backlog at the marker can lengthen without costing the instrument a slot.
  wire [15:0] iss_inst = iss_op[`OB_OP_INST];
  // An EPOCH keeps the instrument field of its beat but belongs to no
  // instrument, so it never counts as an issue of the moving one.
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG] && (iss_op[`OB_OP_TYPE] != `OB_T_EPOCH);
  wire inst_issue = iss_msg && (iss_inst == {{(16 - INST_W) {1'b0}}, copy_inst_reg});
  wire next_issue = iss_msg && (iss_inst == {{(16 - INST_W) {1'b0}}, next_inst});
  wire lost = budget_open_reg && !inst_issue && !inst_issue_reg && credit_ok;

  // MIGRATION FIGURES
  // A migration takes the age of its move at the start, so the wait behind
  // earlier migrations of the same marker is counted and older markers are
  // not.
  wire age_run = hot_change || (settle_reg != {SETTLE_W{1'b0}}) || work || migrating;

  always @(posedge clk) begin
    if (book_rst) begin
      migr_age_reg <= {COUNT_W{1'b0}};
      stall_reg <= {COUNT_W{1'b0}};
    end else begin
      if (start_unbind) begin
        migr_age_reg <= unbind_age_up[oldest_unbind_engine_reg];
      end else if (start_bind) begin
        migr_age_reg <= bind_age_up[oldest_bind_slot_reg];
      end else if (migrating && (migr_age_reg != COUNT_MAX)) begin
        migr_age_reg <= migr_age_reg + COUNT_ONE;
      end
      if (start) begin
        stall_reg <= {COUNT_W{1'b0}};
      end else if (lost && (stall_reg != COUNT_MAX)) begin
        stall_reg <= stall_reg + COUNT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      budget_open_reg <= 1'b0;
      inst_issue_reg  <= 1'b0;
    end else begin
      if (start) begin
        budget_open_reg <= 1'b1;
      end else if (mark_point || ((state_reg == ST_REPLAY) && inst_issue)) begin
        budget_open_reg <= 1'b0;
      end
      inst_issue_reg <= start ? next_issue : inst_issue;
    end
  end

  // OUTPUTS
  reg [OP_W-1:0] copy_op;
  always @* begin
    copy_op = {OP_W{1'b0}};
    copy_op[`OB_OP_TYPE] = copy_bind_reg ? `OB_COPY_BIND : `OB_COPY_UNBIND;
    copy_op[`OB_OP_IS_MSG] = 1'b0;
    copy_op[`OB_OP_KIND] = `OB_K_COPY;
    copy_op[`OB_OP_INST] = {{(16 - INST_W) {1'b0}}, copy_inst_reg};
    copy_op[`OB_OP_PATH] = {{(4 - ENGINE_W) {1'b0}}, copy_engine_reg} + 4'd1;
    copy_op[`OB_OP_USE_OTAB] = 1'b0;
    copy_op[`OB_OP_USE_ROW] = 1'b1;
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENGINES; entry = entry + 1) begin : g_bind_out
      assign bind_inst[entry*INST_W+:INST_W] = bind_inst_reg[entry];
    end
  endgenerate


  assign bind_valid = bind_valid_reg;
  assign bind_busy = apply_busy_reg || hot_apply;
  assign copy_req_valid = (state_reg == ST_DRAIN);
  assign copy_req_op = copy_op;
  assign park_valid = migrating;
  assign park_inst = copy_inst_reg;
  assign park_path = copy_bind_reg ? copy_op[`OB_OP_PATH] : `OB_PATH_COLD;
  assign park_release = (state_reg == ST_REPLAY);
  assign park_hold = drain_hold;
  assign migr_busy = migrating;
  assign migr_inst = {{(16 - INST_W) {1'b0}}, copy_inst_reg};
  assign migr_pending = age_run;
  assign migr_done = mark_point;
  assign migr_length = (migr_age_reg == COUNT_MAX) ? COUNT_MAX : migr_age_reg + COUNT_ONE;
  // The cycle of the marked point is counted when it is lost.
  assign migr_stall = (lost && (stall_reg != COUNT_MAX)) ? stall_reg + COUNT_ONE : stall_reg;

endmodule
