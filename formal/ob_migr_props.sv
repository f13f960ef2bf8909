// Proof wrapper of a migration at the issue side: ob_migr and ob_hzd with a model of C2.
`include "ob_defs.vh"

module ob_migr_props (
    input logic                      clk,
    input logic                      book_rst,
    input logic [   `OB_ENGINES-1:0] hot_valid,
    input logic [   `OB_ENGINES-1:0] hot_inst,
    input logic                      hot_apply,
    input logic                      new_valid,
    input logic                      new_epoch,
    input logic [               1:0] new_inst,
    input logic                      new_range,
    input logic [  `OB_BUCKET_W-1:0] new_bucket,
    input logic                      new_otab,
    input logic                      new_row,
    input logic [               1:0] new_tag,
    input logic                      chk_next_valid,
    input logic [               1:0] chk_next_inst,
    input logic                      chk_next_hot,
    input logic                      chk_next_bank,
    input logic [               1:0] walk_req_valid,
    input logic [`OB_BANK_ROW_W-1:0] walk_req_row0,
    input logic [`OB_BANK_ROW_W-1:0] walk_req_row1,
    input logic                      fill_req_valid,
    input logic [    `OB_INST_W-1:0] fill_inst,
    input logic [  `OB_BUCKET_W-1:0] fill_bucket,
    input logic                      fill_otab,
    input logic                      fill_row,
    input logic [               3:0] fill_path,
    input logic [               1:0] credit_depth_ret,
    input logic [               1:0] credit_bbo_ret
);

  // Bits 80 to 82 are the low bits of the channel sequence, which neither
  // ob_hzd nor ob_migr reads. They carry the two tracked messages and the
  // mark of a message that belongs to an instrument.
  localparam int TagA = 80;
  localparam int TagB = 81;
  localparam int OwnBit = 82;
  localparam int InstLsb = 16;  // low bit of the instrument field
  localparam int Engines = `OB_ENGINES;
  localparam int Insts = `OB_INST;
  localparam int Gap = 8;  // bus cycles between a copy and its instrument
  localparam int QueueDepth = 8;
  localparam int ReplayDepth = `OB_REPLAY;

  // RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) book_rst == !started);
  assume property (@(posedge clk) !chk_next_hot || chk_next_valid);

  // DESIGN
  logic [           Engines-1:0] bind_valid;
  logic [Engines*`OB_INST_W-1:0] bind_inst;
  logic                          copy_req_valid;
  logic [          `OB_OP_W-1:0] copy_req_op;
  logic                          copy_req_ready;
  logic                          park_valid;
  logic [        `OB_INST_W-1:0] park_inst;
  logic [                   3:0] park_path;
  logic                          park_release;
  logic                          park_hold;
  logic                          replay_idle;
  logic                          park_stall;
  logic                          credit_ok;
  logic                          chk_valid;
  logic [          `OB_OP_W-1:0] chk_op;
  logic                          chk_park;
  logic                          chk_ready;
  logic                          chk_wait_valid;
  logic [        `OB_INST_W-1:0] chk_wait_inst;
  logic [                   1:0] walk_req_ready;
  logic [          `OB_OP_W-1:0] fill_req_op;
  logic                          fill_req_ready;
  logic                          iss_valid;
  logic [          `OB_OP_W-1:0] iss_op;

  ob_migr u_migr (
      .clk           (clk),
      .book_rst      (book_rst),
      .hot_valid     (hot_valid),
      .hot_inst      (hot_inst),
      .hot_apply     (hot_apply),
      .bind_valid    (bind_valid),
      .bind_inst     (bind_inst),
      .bind_busy     (),
      .copy_req_valid(copy_req_valid),
      .copy_req_op   (copy_req_op),
      .copy_req_ready(copy_req_ready),
      .park_valid    (park_valid),
      .park_inst     (park_inst),
      .park_path     (park_path),
      .park_release  (park_release),
      .park_hold     (park_hold),
      .replay_idle   (replay_idle),
      .park_stall    (park_stall),
      .chk_wait_valid(chk_wait_valid),
      .chk_wait_inst (chk_wait_inst),
      .iss_valid     (iss_valid),
      .iss_op        (iss_op),
      .credit_ok     (credit_ok),
      .migr_busy     (),
      .migr_inst     (),
      .migr_pending  (),
      .migr_done     (),
      .migr_length   (),
      .migr_stall    ()
  );

  ob_hzd u_hzd (
      .clk             (clk),
      .book_rst        (book_rst),
      .chk_valid       (chk_valid),
      .chk_op          (chk_op),
      .chk_park        (chk_park),
      .chk_ready       (chk_ready),
      .chk_next_valid  (chk_next_valid),
      .chk_next_inst   ({14'd0, chk_next_inst}),
      .chk_next_hot    (chk_next_hot),
      .chk_next_bank   (chk_next_bank),
      .walk_req_valid  (walk_req_valid),
      .walk_req_row0   (walk_req_row0),
      .walk_req_row1   (walk_req_row1),
      .walk_req_ready  (walk_req_ready),
      .copy_req_valid  (copy_req_valid),
      .copy_req_op     (copy_req_op),
      .copy_req_ready  (copy_req_ready),
      .park_release    (park_release),
      .park_hold       (park_hold),
      .replay_idle     (replay_idle),
      .park_stall      (park_stall),
      .credit_ok       (credit_ok),
      .fill_req_valid  (fill_req_valid),
      .fill_req_op     (fill_req_op),
      .fill_req_ready  (fill_req_ready),
      .credit_depth_ret(credit_depth_ret),
      .credit_bbo_ret  (credit_bbo_ret),
      .iss_valid       (iss_valid),
      .iss_op          (iss_op),
      .iss_next_valid  (),
      .iss_next_op     (),
      .phase           (),
      .inflight        ()
  );

  // CHECK STAGE C2
  // C2 holds a message until ob_hzd takes it and forms its parking and path
  // in every cycle from the binding of that cycle, as ob_check does
  // (a_chk_hold, a_chk_park, a_chk_path and a_hot_no_row of ob_ingress_chk).
  // A message past the configured instruments or an EPOCH belongs to no
  // instrument. The tracked messages are chosen freely among the messages
  // that belong to one, B after A and of the same instrument.
  logic c2_valid;
  logic c2_epoch;
  logic [1:0] c2_inst;
  logic c2_range;
  logic [`OB_BUCKET_W-1:0] c2_bucket;
  logic c2_otab;
  logic c2_row;
  logic c2_tag_a;
  logic c2_tag_b;
  logic tag_a_seen;
  logic tag_b_seen;
  logic [`OB_INST_W-1:0] tag_inst;

  wire c2_load = !c2_valid || chk_ready;
  wire new_owned = !new_range && !new_epoch && new_inst < Insts;
  wire new_tag_a = new_valid && new_owned && new_tag[0] && !tag_a_seen;
  wire new_tag_b = new_valid && new_owned && new_tag[1] && !new_tag[0] && tag_a_seen &&
      !tag_b_seen && new_inst[`OB_INST_W-1:0] == tag_inst;

  always @(posedge clk) begin
    if (book_rst) begin
      c2_valid   <= 1'b0;
      c2_tag_a   <= 1'b0;
      c2_tag_b   <= 1'b0;
      tag_a_seen <= 1'b0;
      tag_b_seen <= 1'b0;
      tag_inst   <= '0;
    end else if (c2_load) begin
      c2_valid <= new_valid;
      c2_tag_a <= new_tag_a;
      c2_tag_b <= new_tag_b;
      if (new_tag_a) begin
        tag_a_seen <= 1'b1;
        tag_inst   <= new_inst[`OB_INST_W-1:0];
      end
      if (new_tag_b) tag_b_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (c2_load) begin
      c2_epoch  <= new_epoch;
      c2_inst   <= new_inst;
      c2_range  <= new_range || new_inst >= Insts;
      c2_bucket <= new_bucket;
      c2_otab   <= new_otab;
      c2_row    <= new_row;
    end
  end

  wire c2_owned = !c2_range && !c2_epoch;
  wire [`OB_INST_W-1:0] c2_inst_low = c2_inst[`OB_INST_W-1:0];
  assign chk_park = park_valid && c2_owned && c2_inst_low == park_inst;

  logic [3:0] c2_path;
  always_comb begin
    c2_path = `OB_PATH_COLD;
    for (int engine = Engines - 1; engine >= 0; engine--) begin
      if (bind_valid[engine] && bind_inst[engine*`OB_INST_W+:`OB_INST_W] == c2_inst_low)
        c2_path = 4'(engine + 1);
    end
    if (chk_park) c2_path = park_path;
    if (!c2_owned) c2_path = `OB_PATH_COLD;
  end

  always_comb begin
    chk_op = '0;
    chk_op[`OB_OP_TYPE] = c2_epoch ? `OB_T_EPOCH : `OB_T_ADD;
    chk_op[`OB_OP_IS_MSG] = 1'b1;
    chk_op[`OB_OP_INST] = {14'd0, c2_inst};
    chk_op[`OB_OP_BUCKET] = {{(16 - `OB_BUCKET_W) {1'b0}}, c2_bucket};
    chk_op[`OB_OP_PATH] = c2_path;
    chk_op[`OB_OP_USE_OTAB] = c2_otab;
    chk_op[`OB_OP_USE_ROW] = c2_row && c2_path == `OB_PATH_COLD;
    chk_op[TagA] = c2_tag_a;
    chk_op[TagB] = c2_tag_b;
    chk_op[OwnBit] = c2_owned;
  end

  assign chk_valid = c2_valid;
  assign chk_wait_valid = c2_valid && c2_owned && !chk_ready;
  assign chk_wait_inst = c2_inst_low;

  // FILLS
  // Only the fields ob_hzd reads are driven. A fill is never tracked.
  always_comb begin
    fill_req_op = '0;
    fill_req_op[`OB_OP_KIND] = `OB_K_FILL;
    fill_req_op[`OB_OP_INST] = {{(16 - `OB_INST_W) {1'b0}}, fill_inst};
    fill_req_op[`OB_OP_BUCKET] = {{(16 - `OB_BUCKET_W) {1'b0}}, fill_bucket};
    fill_req_op[`OB_OP_PATH] = fill_path;
    fill_req_op[`OB_OP_USE_OTAB] = fill_otab;
    fill_req_op[`OB_OP_USE_ROW] = fill_row;
  end

  // BOOK LOCATION
  // The book of an instrument moves only with its copy on the issue bus: a
  // bind copy moves it from the cold rows to the engine it names and an
  // unbind copy back. Every issued operation that belongs to an instrument
  // and each copy are recorded for the spacing checks.
  wire iss_msg = iss_valid && iss_op[`OB_OP_IS_MSG];
  wire iss_copy = iss_valid && !iss_op[`OB_OP_IS_MSG] && iss_op[`OB_OP_KIND] == `OB_K_COPY;
  wire iss_owner = iss_valid && (iss_op[`OB_OP_IS_MSG] ? iss_op[OwnBit] :
                                 iss_op[`OB_OP_KIND] != `OB_K_WALK);
  wire [`OB_INST_W-1:0] iss_inst = iss_op[InstLsb+:`OB_INST_W];
  wire [3:0] iss_path = iss_op[`OB_OP_PATH];
  wire copy_bind = iss_op[`OB_OP_TYPE] == `OB_COPY_BIND;

  logic [Insts-1:0][3:0] location;
  logic [Insts-1:0][Gap-1:0] owner_seen;  // bus cycles before this one with an operation of the instrument
  logic [Insts-1:0][Gap-1:0] copy_seen;

  always @(posedge clk) begin
    for (int inst = 0; inst < Insts; inst++) begin
      if (book_rst) begin
        location[inst]   <= `OB_PATH_COLD;
        owner_seen[inst] <= '0;
        copy_seen[inst]  <= '0;
      end else begin
        if (iss_copy && iss_inst == inst) location[inst] <= copy_bind ? iss_path : `OB_PATH_COLD;
        owner_seen[inst] <= {owner_seen[inst][Gap-2:0], iss_owner && !iss_copy && iss_inst == inst};
        copy_seen[inst] <= {copy_seen[inst][Gap-2:0], iss_copy && iss_inst == inst};
      end
    end
  end

  // TRACKED MESSAGES
  logic a_sent;
  logic a_issued;
  logic b_sent;
  logic b_issued;

  wire  take = chk_valid && chk_ready;
  wire  a_on_bus = iss_valid && iss_op[TagA];
  wire  b_on_bus = iss_valid && iss_op[TagB];

  always @(posedge clk) begin
    if (book_rst) begin
      a_sent   <= 1'b0;
      a_issued <= 1'b0;
      b_sent   <= 1'b0;
      b_issued <= 1'b0;
    end else begin
      if (take && chk_op[TagA]) a_sent <= 1'b1;
      if (take && chk_op[TagB]) b_sent <= 1'b1;
      if (a_on_bus) a_issued <= 1'b1;
      if (b_on_bus) b_issued <= 1'b1;
    end
  end

  // Copies of a tracked message held in the issue queue and the replay
  // queue of ob_hzd
  logic [3:0] a_held;
  logic [3:0] b_held;
  always_comb begin
    a_held = '0;
    b_held = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (entry < u_hzd.count_reg) begin
        a_held = a_held + 4'(u_hzd.queue_reg[entry][TagA]);
        b_held = b_held + 4'(u_hzd.queue_reg[entry][TagB]);
      end
    end
    for (int entry = 0; entry < ReplayDepth; entry++) begin
      if (entry < u_hzd.replay_count_reg) begin
        a_held = a_held + 4'(u_hzd.replay_reg[(u_hzd.replay_head_reg+entry)%ReplayDepth][TagA]);
        b_held = b_held + 4'(u_hzd.replay_reg[(u_hzd.replay_head_reg+entry)%ReplayDepth][TagB]);
      end
    end
  end

  wire a_pending = a_sent && !a_issued;
  wire b_pending = b_sent && !b_issued;

  // PROPERTIES
  // A tracked message that has left C2 is held exactly once, in the issue
  // queue, in the replay queue or on the issue bus, until it issues, and
  // nothing holds it before or after. It issues once, and B never ahead of A.
  p_a_held :
  assert property (@(posedge clk) book_rst || (a_held + 4'(a_on_bus)) == 4'(a_pending));

  p_b_held :
  assert property (@(posedge clk) book_rst || (b_held + 4'(b_on_bus)) == 4'(b_pending));

  p_order :
  assert property (@(posedge clk) book_rst || !b_on_bus || a_issued);

  // Every message of an instrument issues on the path that holds its book.
  p_path :
  assert property (@(posedge clk) book_rst || !(iss_msg && iss_op[OwnBit]) ||
      iss_path == location[iss_inst]);

  logic engine_free;
  always_comb begin
    engine_free = 1'b1;
    for (int inst = 0; inst < Insts; inst++) begin
      if (location[inst] == iss_path) engine_free = 1'b0;
    end
  end

  // A bind copy takes a cold book to a free engine, and an unbind copy takes
  // the book from the engine that holds it.
  p_copy_source :
  assert property (@(posedge clk) book_rst || !iss_copy ||
      (iss_path != `OB_PATH_COLD && iss_path <= Engines &&
       (copy_bind ? (location[iss_inst] == `OB_PATH_COLD && engine_free) :
                    location[iss_inst] == iss_path)));

  // The old path has drained the instrument when its copy issues, and the
  // new path sees nothing of it until the copy has written.
  p_copy_drained :
  assert property (@(posedge clk) book_rst || !iss_copy || owner_seen[iss_inst] == '0);

  p_copy_clear :
  assert property (@(posedge clk) book_rst || !(iss_owner && !iss_copy) ||
      copy_seen[iss_inst] == '0);

  // REACHED STATES
  // A cover run by hand (mode cover) shows that the tracked messages meet
  // migrations: a bind copy, A issued on an engine, and B on an engine
  // after A.
  c_copy :
  cover property (@(posedge clk) !book_rst && iss_copy && copy_bind);

  c_a_engine :
  cover property (@(posedge clk) !book_rst && a_on_bus && iss_path != `OB_PATH_COLD);

  c_b_engine :
  cover property (@(posedge clk) !book_rst && b_on_bus && iss_path != `OB_PATH_COLD && a_issued);

  // INDUCTION LEMMAS
  // Invariants over the state of ob_migr and ob_hzd under which the
  // properties above are inductive. They are proved with them.
  localparam logic [1:0] StDrain = 2'd1;
  localparam logic [1:0] StReplay = 2'd2;
  localparam logic [3:0] CopyFresh = 4'd8;  // written count of a copy on the issue bus

  wire [1:0] migr_state = u_migr.state_reg;
  wire migr_bind = u_migr.copy_bind_reg;
  wire [`OB_ENGINE_W-1:0] migr_engine = u_migr.copy_engine_reg;
  wire [`OB_INST_W-1:0] migr_inst = u_migr.copy_inst_reg;
  wire [3:0] migr_written = u_migr.written_reg;

  function automatic logic op_owned(input logic [`OB_OP_W-1:0] op);
    op_owned = op[OwnBit] && (op[`OB_OP_INST] >> `OB_INST_W) == '0 &&
        op[`OB_OP_TYPE] != `OB_T_EPOCH;
  endfunction

  // Binding table against the book location
  logic [Insts-1:0][3:0] table_path;
  logic [Insts-1:0][3:0] location_after;  // with the copy on the bus applied
  logic bound_twice;
  always_comb begin
    bound_twice = 1'b0;
    for (int inst = 0; inst < Insts; inst++) begin
      table_path[inst] = `OB_PATH_COLD;
      for (int engine = Engines - 1; engine >= 0; engine--) begin
        if (bind_valid[engine] && bind_inst[engine*`OB_INST_W+:`OB_INST_W] == inst)
          table_path[inst] = 4'(engine + 1);
      end
      location_after[inst] = (iss_copy && iss_inst == inst) ?
          (copy_bind ? iss_path : `OB_PATH_COLD) : location[inst];
    end
    for (int engine = 0; engine < Engines; engine++) begin
      for (int other = engine + 1; other < Engines; other++) begin
        if (bind_valid[engine] && bind_valid[other] &&
            bind_inst[engine*`OB_INST_W+:`OB_INST_W] == bind_inst[other*`OB_INST_W+:`OB_INST_W])
          bound_twice = 1'b1;
      end
    end
  end

  wire migr_bound = bind_valid[migr_engine] &&
      bind_inst[migr_engine*`OB_INST_W+:`OB_INST_W] == migr_inst;

  h_table :
  assert property (@(posedge clk) book_rst || (!bound_twice && table_path == location_after));

  h_state :
  assert property (@(posedge clk) book_rst || migr_state != 2'd3);

  h_drain :
  assert property (@(posedge clk) book_rst || migr_state != StDrain ||
      (migr_bind ? (!bind_valid[migr_engine] && table_path[migr_inst] == `OB_PATH_COLD) :
                   migr_bound));

  h_replay_table :
  assert property (@(posedge clk) book_rst || migr_state != StReplay ||
      (migr_bind ? migr_bound : (!bind_valid[migr_engine] && table_path[migr_inst] == `OB_PATH_COLD)));

  // The copy in flight, from the issue bus to F+7, follows the written count.
  logic [Gap-1:0] copy_stage;
  logic [Gap-1:0] stage_match;
  logic [Gap-1:0][`OB_INST_W-1:0] track_inst;
  always_comb begin
    track_inst[0] = iss_inst;
    copy_stage[0] = iss_copy;
    stage_match[0] = iss_inst == migr_inst && iss_path == 4'(migr_engine) + 4'd1 &&
        copy_bind == migr_bind;
    for (int stage = 1; stage < Gap; stage++) begin
      track_inst[stage]  = u_hzd.track_inst_reg[stage];
      copy_stage[stage]  = u_hzd.track_copy_reg[stage];
      stage_match[stage] = track_inst[stage] == migr_inst;
    end
  end

  h_written :
  assert property (@(posedge clk) book_rst ||
      (migr_written <= CopyFresh && (migr_state == StReplay || migr_written == '0)));

  generate
    for (genvar stage = 0; stage < Gap; stage++) begin : g_copy_stage
      h_copy_stage :
      assert property (@(posedge clk) book_rst ||
          copy_stage[stage] == (migr_state == StReplay && migr_written == CopyFresh - 4'(stage)));
      h_copy_match :
      assert property (@(posedge clk) book_rst || !copy_stage[stage] || stage_match[stage]);
    end
  endgenerate

  // Bus history against the scoreboard of ob_hzd
  generate
    for (genvar inst = 0; inst < Insts; inst++) begin : g_seen
      for (genvar stage = 1; stage < Gap; stage++) begin : g_stage
        h_owner_seen :
        assert property (@(posedge clk) book_rst || !owner_seen[inst][stage-1] ||
            (u_hzd.track_owned_reg[stage] && track_inst[stage] == inst));
        h_copy_seen :
        assert property (@(posedge clk) book_rst || copy_seen[inst][stage-1] ==
            (u_hzd.track_copy_reg[stage] && track_inst[stage] == inst));
      end
    end
  endgenerate

  // Issue queue: messages only, those of an instrument on the path of its
  // book, and none of the migrating instrument once its copy is taken.
  logic queue_ok;
  logic [QueueDepth-1:0] queue_a;
  logic [QueueDepth-1:0] queue_b;
  always_comb begin
    queue_ok = u_hzd.count_reg <= QueueDepth;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      automatic logic [`OB_OP_W-1:0] op = u_hzd.queue_reg[entry];
      automatic logic [`OB_INST_W-1:0] inst = op[InstLsb+:`OB_INST_W];
      automatic logic valid = entry < u_hzd.count_reg;
      queue_a[entry] = valid && op[TagA];
      queue_b[entry] = valid && op[TagB];
      if (valid) begin
        if (!op[`OB_OP_IS_MSG] || op[`OB_OP_KIND] != 2'd0) queue_ok = 1'b0;
        if (op[OwnBit] && !op_owned(op)) queue_ok = 1'b0;
        if (op_owned(
                op
            ) && (op[`OB_OP_PATH] != location[inst] ||
                  (migr_state == StReplay && inst == migr_inst)))
          queue_ok = 1'b0;
        if ((op[TagA] || op[TagB]) && !(op_owned(op) && inst == tag_inst)) queue_ok = 1'b0;
        if (op[TagA] && op[TagB]) queue_ok = 1'b0;
      end
    end
  end

  h_queue :
  assert property (@(posedge clk) book_rst || queue_ok);

  // Replay queue: messages of the migrating instrument only, in order from
  // the head, each on the path the migration gives it.
  logic replay_ok;
  logic [ReplayDepth-1:0] replay_a;
  logic [ReplayDepth-1:0] replay_b;
  always_comb begin
    replay_ok = u_hzd.replay_count_reg <= ReplayDepth &&
        u_hzd.replay_tail_reg == (u_hzd.replay_head_reg + u_hzd.replay_count_reg) % ReplayDepth &&
        (u_hzd.replay_count_reg == '0 || migr_state != 2'd0);
    for (int place = 0; place < ReplayDepth; place++) begin
      automatic
      logic [`OB_OP_W-1:0]
      op = u_hzd.replay_reg[(u_hzd.replay_head_reg+place)%ReplayDepth];
      automatic logic valid = place < u_hzd.replay_count_reg;
      replay_a[place] = valid && op[TagA];
      replay_b[place] = valid && op[TagB];
      if (valid) begin
        if (!op[`OB_OP_IS_MSG] || op[`OB_OP_KIND] != 2'd0 || !op_owned(op)) replay_ok = 1'b0;
        if (op[InstLsb+:`OB_INST_W] != migr_inst || op[`OB_OP_PATH] != park_path) replay_ok = 1'b0;
        if ((op[TagA] || op[TagB]) && op[InstLsb+:`OB_INST_W] != tag_inst) replay_ok = 1'b0;
        if (op[TagA] && op[TagB]) replay_ok = 1'b0;
      end
    end
  end

  h_replay :
  assert property (@(posedge clk) book_rst || replay_ok);

  // Tracked messages: chosen once, B after A, and B never ahead of A.
  logic order_ok;
  always_comb begin
    order_ok = 1'b1;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      for (int later = entry + 1; later < QueueDepth; later++) begin
        if (queue_b[entry] && queue_a[later]) order_ok = 1'b0;
      end
    end
    for (int place = 0; place < ReplayDepth; place++) begin
      for (int later = place + 1; later < ReplayDepth; later++) begin
        if (replay_b[place] && replay_a[later]) order_ok = 1'b0;
      end
    end
    if (replay_a != '0 && queue_b != '0) order_ok = 1'b0;
    if (queue_a != '0 && replay_b != '0 && migr_state != StDrain) order_ok = 1'b0;
  end

  h_order :
  assert property (@(posedge clk) book_rst || order_ok);

  h_tags :
  assert property (@(posedge clk) book_rst ||
      ((!c2_tag_a || (c2_valid && !a_sent)) && (!c2_tag_b || (c2_valid && a_sent && !b_sent)) &&
       !(c2_tag_a && c2_tag_b) && tag_a_seen == (a_sent || c2_tag_a) &&
       tag_b_seen == (b_sent || c2_tag_b) && (!b_sent || a_sent) && (!a_issued || a_sent) &&
       (!b_issued || b_sent) && (!c2_tag_a && !c2_tag_b || (c2_owned && c2_inst_low == tag_inst))));

  h_c2 :
  assert property (@(posedge clk) book_rst || !c2_valid || c2_inst < Insts || c2_range);

  h_bus :
  assert property (@(posedge clk) book_rst || !iss_valid || !iss_op[`OB_OP_IS_MSG] ||
      ((!iss_op[OwnBit] || op_owned(
      iss_op
  )) && iss_op[`OB_OP_KIND] == 2'd0 && (!(iss_op[TagA] || iss_op[TagB]) || (op_owned(
      iss_op
  ) && iss_inst == tag_inst)) && !(iss_op[TagA] && iss_op[TagB])));

endmodule
