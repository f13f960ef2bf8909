// Issue stage with its queue, issue frames, walk interleave, copies and output credits.
`include "ob_defs.vh"

// Low bit of a field range from the shared definitions
`define OB_HZD_LOW(range) (0 ? range)

module ob_hzd (
    input  wire                      clk,
    input  wire                      book_rst,
    input  wire                      chk_valid,
    input  wire [      `OB_OP_W-1:0] chk_op,
    input  wire                      chk_park,
    output wire                      chk_ready,
    input  wire                      chk_next_valid,
    input  wire [              15:0] chk_next_inst,
    input  wire                      chk_next_hot,
    input  wire                      chk_next_bank,
    input  wire [               1:0] walk_req_valid,
    input  wire [`OB_BANK_ROW_W-1:0] walk_req_row0,
    input  wire [`OB_BANK_ROW_W-1:0] walk_req_row1,
    output wire [               1:0] walk_req_ready,
    input  wire                      copy_req_valid,
    input  wire [      `OB_OP_W-1:0] copy_req_op,
    output wire                      copy_req_ready,
    input  wire                      park_release,
    input  wire                      park_hold,
    output wire                      replay_idle,
    output wire                      park_stall,
    output wire                      credit_ok,
    input  wire                      fill_req_valid,
    input  wire [      `OB_OP_W-1:0] fill_req_op,
    output wire                      fill_req_ready,
    input  wire [               1:0] credit_depth_ret,
    input  wire [               1:0] credit_bbo_ret,
    output wire                      iss_valid,
    output wire [      `OB_OP_W-1:0] iss_op,
    output wire                      iss_next_valid,
    output wire [      `OB_OP_W-1:0] iss_next_op,
    output wire                      phase,
    output wire [               7:0] inflight
);

  function integer bits_for;
    input integer value;
    integer remaining;
    begin
      bits_for = 1;
      for (remaining = value; remaining > 1; remaining = remaining / 2) begin
        bits_for = bits_for + 1;
      end
    end
  endfunction

  // SIZES AND FIELDS
  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_W = 3;
  localparam integer CAND_W = 4;  // index of the nine candidates
  localparam integer COUNT_W = QUEUE_W + 1;
  localparam integer CREDIT_W = `OB_OUTQ_W + 1;
  localparam integer TRACK_LAST = 7;  // F+7 (B0+3), the last cycle counted in flight
  localparam integer INFLIGHT_W = 8;
  localparam integer INST_LSB = `OB_HZD_LOW(`OB_OP_INST);
  localparam integer INST_HIGH_W = 16 - `OB_INST_W;
  localparam integer BUCKET_W = `OB_BUCKET_W;
  localparam integer BUCKET_LSB = `OB_HZD_LOW(`OB_OP_BUCKET);

  localparam [COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[COUNT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_INIT = `OB_OUTQ;
  localparam [1:0] GUARD_LIMIT = 2'd2;
  localparam [3:0] DRAIN_LIMIT = 4'd8;  // holds of the later replays of one migration
  localparam integer AGE_W = 5;
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam integer FILL_WAIT_W = 7;
  localparam [FILL_WAIT_W-1:0] FILL_LIMIT = 7'd64;  // wait from which a fill may move a message
  localparam [AGE_W-1:0] OLD_LIMIT = 5'd15;  // wait from which entry 0 goes first
  localparam [AGE_W-1:0] HARD_LIMIT = 5'd25;  // wait from which entry 0 goes ahead of prompt work
  localparam integer LOST_W = AGE_W + 1;
  localparam [LOST_W-1:0] COLD_DUE = 6'd8;  // loss from which a prompt cold message goes first
  localparam [LOST_W-1:0] COLD_LAST = 6'd11;  // last loss at the offer of a prompt cold message
  localparam [1:0] COLD_GUARD = 2'd2;  // budget frames prompt cold messages may take per migration
  localparam [AGE_W-1:0] AGE_MAX = 5'd31;
  localparam integer TAKEN_AGE = 29;  // a queued message is taken by this age
  localparam integer YIELD_FRAMES = 6;  // prompt messages ahead of an old entry 0
  localparam integer PREEMPT_FRAMES = 2;
  // Ages are read one cycle before the pick that uses them, so each later
  // entry may be one cycle older, and an entry pushed meanwhile one cycle
  // old and one place further from the entries ahead of it.
  localparam integer PAIR_LIMIT = TAKEN_AGE - YIELD_FRAMES - PREEMPT_FRAMES - 2;
  localparam integer PUSH_LIMIT = PAIR_LIMIT - 2 * QUEUE_DEPTH;

  localparam integer REPLAY_DEPTH = `OB_REPLAY;
  localparam integer REPLAY_W = bits_for(REPLAY_DEPTH - 1);
  localparam integer REPLAY_COUNT_W = REPLAY_W + 1;
  localparam [REPLAY_COUNT_W-1:0] REPLAY_FULL = REPLAY_DEPTH[REPLAY_COUNT_W-1:0];
  localparam [REPLAY_COUNT_W-1:0] REPLAY_ONE = 1;
  localparam [REPLAY_W-1:0] REPLAY_STEP = 1;
  localparam [REPLAY_W-1:0] REPLAY_LAST = REPLAY_DEPTH[REPLAY_W-1:0] - REPLAY_STEP;

  // STATE
  reg phase_reg;
  reg [`OB_OP_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [COUNT_W-1:0] count_reg;
  reg iss_valid_reg;
  reg iss_late_reg;  // the operation on the bus reads in F+1
  reg [`OB_OP_W-1:0] iss_op_reg;
  reg [CREDIT_W-1:0] credit_depth_reg;
  reg [CREDIT_W-1:0] credit_bbo_reg;
  reg [TRACK_LAST:1] track_valid_reg;
  reg [TRACK_LAST:1] track_owned_reg;  // the operation belongs to an instrument
  reg prev_owner_reg;  // the operation of frame F-2 belonged to an instrument
  reg [`OB_INST_W-1:0] track_inst_reg[1:TRACK_LAST];
  reg [TRACK_LAST:1] track_copy_reg;
  reg iss_replay_reg;  // the operation on the bus is a replay
  reg [AGE_W-1:0] age_reg[0:QUEUE_DEPTH-1];  // cycles since the push
  reg [QUEUE_DEPTH-1:0] backlog_reg;  // the entry came out of a backlog
  reg [FILL_WAIT_W-1:0] wait_fill_reg;
  reg prev_row_reg;  // the operation of frame F-2 used a row
  reg due_reg;  // the last entry is an engine message that has lost one frame
  reg protect_last_reg;  // an engine message was protected in the last cycle
  reg replay_first_reg;  // no replay taken since the release
  reg [1:0] guard_run_reg;  // holds of the copy or the first replay since one went
  reg [3:0] drain_run_reg;  // holds of the later replays since the release
  reg [1:0] cold_run_reg;  // budget frames taken by prompt cold messages in this migration
  reg copy_req_last_reg;
  reg old_seen_reg;  // entry 0 was old in the last cycle and stayed
  reg slack_reg;  // every queued entry can wait two more frames

  // CANDIDATES
  // Entry 0 is the oldest queued operation and the incoming one is the
  // youngest candidate, so C2 can be followed by F without a queue cycle.
  localparam integer CANDIDATES = QUEUE_DEPTH + 1;

  // The last entry is kept for an engine message, whose margin is one cycle,
  // so a queue full of cold backlog never holds one in C2.
  wire queue_full = (count_reg == QUEUE_FULL);
  wire queue_last = (count_reg == QUEUE_FULL - 1'b1);
  wire chk_engine = chk_op[`OB_OP_IS_MSG] && (chk_op[`OB_OP_PATH] != `OB_PATH_COLD);
  wire queue_shut = queue_full || (queue_last && !chk_engine);

  // REPLAY QUEUE
  // Operations of the migrating instrument leave C2 into the replay queue
  // until the copy has been written. C2 waits while the queue is full, and
  // from the copy write to the marked point it holds them so the queue drains.
  reg [`OB_OP_W-1:0] replay_reg[0:REPLAY_DEPTH-1];
  reg [REPLAY_W-1:0] replay_head_reg;
  reg [REPLAY_W-1:0] replay_tail_reg;
  reg [REPLAY_COUNT_W-1:0] replay_count_reg;

  wire replay_full = (replay_count_reg == REPLAY_FULL);
  wire replay_any = (replay_count_reg != {REPLAY_COUNT_W{1'b0}});
  wire [`OB_OP_W-1:0] replay_op = replay_reg[replay_head_reg];
  wire park_wait = replay_full || park_hold;
  wire park_push = chk_valid && chk_park && !park_wait;

  assign chk_ready   = chk_park ? !park_wait : !queue_shut;
  assign replay_idle = !replay_any && !park_push;
  assign park_stall  = chk_valid && chk_park && park_wait;

  reg     [CANDIDATES-1:0] cand_valid;
  reg     [  `OB_OP_W-1:0] cand_op    [0:CANDIDATES-1];
  integer                  fill;

  always @* begin
    for (fill = 0; fill < QUEUE_DEPTH; fill = fill + 1) begin
      cand_valid[fill] = (fill < count_reg);
      cand_op[fill]    = queue_reg[fill];
    end
    cand_valid[QUEUE_DEPTH] = chk_valid && !chk_park && !queue_shut;
    cand_op[QUEUE_DEPTH]    = chk_op;
  end

  // Operations that belong to an instrument, one call per statement
  reg     [ CANDIDATES-1:0] cand_owned;
  integer                   own_index;

  always @* begin
    for (own_index = 0; own_index < CANDIDATES; own_index = own_index + 1) begin
      cand_owned[own_index] = owned(cand_op[own_index]);
    end
  end

  // Queued messages of the incoming message's instrument
  reg     [QUEUE_DEPTH-1:0] joined;  // the incoming message follows the entry
  integer                   follow;

  always @* begin
    for (follow = 0; follow < QUEUE_DEPTH; follow = follow + 1) begin
      joined[follow] = cand_valid[follow] && cand_owned[follow] && cand_owned[QUEUE_DEPTH] &&
          (cand_op[follow][INST_LSB+:`OB_INST_W] == chk_op[INST_LSB+:`OB_INST_W]);
    end
  end

  // PROMPT MESSAGES
  // Every message carries the cycles it lost between the FIFO write and its
  // offer here (OB_OP_WAIT), and a queued one has lost its age as well. A
  // message offered within its latency margin is prompt. One offered later,
  // or behind a queued backlog message of its own instrument, comes out of a
  // backlog and has no limit left to keep, so it is served by age alone.
  wire [`OB_WAIT_W-1:0] incoming_wait = chk_op[`OB_OP_WAIT];
  wire incoming_fresh = (incoming_wait == {`OB_WAIT_W{1'b0}});

  // An engine message that reaches C2 promptly has one cycle of margin on
  // its latency limit. If it loses its first frame it lands last in the
  // queue with due_reg set and goes first in the next frame. Its first frame
  // goes to nothing else that reads late while its own read would fall in
  // the cycle that late read takes. Only every other cycle protects a
  // message, so engine messages back to back cannot take every frame.
  wire incoming_engine = cand_valid[QUEUE_DEPTH] && chk_engine && incoming_fresh;
  wire protect_now = incoming_engine && !protect_last_reg;

  // Engine messages of one bank two cycles apart take every read of that
  // bank, so a replay of the bank could wait for as long as they last. The
  // guard therefore lapses for the copy and the first replay once it has
  // held them back twice, until one of them goes. The later replays only
  // lengthen the drain, so they lapse after DRAIN_LIMIT holds in one
  // migration.
  wire copy_spent = (guard_run_reg == GUARD_LIMIT);
  wire drain_spent = (drain_run_reg == DRAIN_LIMIT);

  // Prompt cold messages near their limit go ahead of the budget work of a
  // migration at most COLD_GUARD times, because messages of one row bank two
  // cycles apart could otherwise keep it off for as long as they last. The
  // count of the last migration does not hold in the cycle the copy request
  // rises, which counts for the new one.
  wire budget_window = copy_req_valid || (park_release && replay_first_reg);
  wire copy_req_rise = copy_req_valid && !copy_req_last_reg;
  wire cold_spent = budget_window && !copy_req_rise && (cold_run_reg == COLD_GUARD);

  // OPERATION ON THE BUS (FRAME F-1)
  // The choice made now is presented in the next cycle, frame F, so every
  // phase test uses the phase that cycle will have.
  wire issue_phase = ~phase_reg;
  wire slot_held = iss_valid_reg && iss_late_reg;
  wire last_row_busy = iss_valid_reg && iss_op_reg[`OB_OP_USE_ROW];
  wire last_row_bank = iss_op_reg[INST_LSB];
  wire iss_copy = !iss_op_reg[`OB_OP_IS_MSG] && (iss_op_reg[`OB_OP_KIND] == `OB_K_COPY);
  wire last_owned = iss_valid_reg && owned(iss_op_reg);
  wire [`OB_INST_W-1:0] last_inst = iss_op_reg[INST_LSB+:`OB_INST_W];
  wire credit_any = (credit_depth_reg != {CREDIT_W{1'b0}}) && (credit_bbo_reg != {CREDIT_W{1'b0}});
  assign credit_ok = credit_any;

  // COPY IN FLIGHT
  // One copy is in flight at a time. Its instrument issues nothing else
  // until the copy has written the row or the engine, because the row
  // forwarding carries one side and a copy writes both.
  reg [`OB_INST_W-1:0] copy_inst;
  wire copy_busy = (iss_valid_reg && iss_copy) || (|track_copy_reg);
  integer copy_stage;

  always @* begin
    copy_inst = (iss_valid_reg && iss_copy) ? last_inst : {`OB_INST_W{1'b0}};
    for (copy_stage = 1; copy_stage <= TRACK_LAST; copy_stage = copy_stage + 1) begin
      if (track_copy_reg[copy_stage]) begin
        copy_inst = copy_inst | track_inst_reg[copy_stage];
      end
    end
  end

  // REPLAY RESERVE
  // During the drain hold the frame after a replay takes nothing that would
  // make the next replay slip, so the queue drains at two cycles per entry.
  // A late table read would hold the replay's read in its frame, and a user
  // of the same row bank would be the row user of the frame before it.
  wire replay_reserve = park_hold && iss_valid_reg && iss_replay_reg && replay_any;

  // FRAME RULES
  // The rules read a few fields of whole operations and the frame state
  // below. The state goes in as an argument, because a function call in
  // always @* or in an assignment is only sensitive to its arguments.
  localparam integer FS_RESERVE = 0;
  localparam integer FS_REPLAY_OTAB = 1;  // replay reads the table in its phase
  localparam integer FS_REPLAY_ROW = 2;
  localparam integer FS_REPLAY_BANK = 3;
  localparam integer FS_PHASE = 4;
  localparam integer FS_HELD = 5;
  localparam integer FS_ROW_BUSY = 6;
  localparam integer FS_ROW_BANK = 7;
  localparam integer FS_OWNER = 8;
  localparam integer FS_COPY_BUSY = 9;
  localparam integer FS_CREDIT = 10;
  localparam integer FS_HEAD_NEXT = 11;  // entry 0 reads the table in F+1
  localparam integer FS_HEAD_ROW = 12;
  localparam integer FS_HEAD_BANK = 13;
  localparam integer FS_LAST_INST = 14;
  localparam integer FS_COPY_INST = FS_LAST_INST + `OB_INST_W;
  localparam integer FRAME_W = FS_COPY_INST + `OB_INST_W;

  // Entry 0 is a message, so without output credit it cannot go, and no
  // other work waits for it then.
  wire head_valid = (count_reg != {COUNT_W{1'b0}});
  wire head_live = head_valid && credit_any;
  wire head_reads_next = head_live && queue_reg[0][`OB_OP_USE_OTAB] &&
      (queue_reg[0][`OB_OP_BANK] == phase_reg);
  wire head_row = head_live && queue_reg[0][`OB_OP_USE_ROW];

  wire [FRAME_W-1:0] frame_state = {
    copy_inst,
    last_inst,
    queue_reg[0][INST_LSB],
    head_row,
    head_reads_next,
    credit_any,
    copy_busy,
    last_owned,
    last_row_bank,
    last_row_busy,
    slot_held,
    issue_phase,
    replay_op[INST_LSB],
    replay_op[`OB_OP_USE_ROW],
    replay_op[`OB_OP_USE_OTAB] && (replay_op[`OB_OP_BANK] == phase_reg),
    replay_reserve
  };

  // A queued operation has lost a frame already, so it ignores the replay
  // reserve, and the next replay slips a frame instead. Nothing of the
  // draining instrument is queued while it has replays left.
  wire [FRAME_W-1:0] frame_unreserved = {frame_state[FRAME_W-1:FS_RESERVE+1], 1'b0};

  /* verilator lint_off UNUSEDSIGNAL */

  // A message belongs to the instrument it names unless it is an EPOCH or
  // names one at or above OB_INST. A field from INST_COUNT up never names an
  // instrument that moves, so the bits above OB_INST_W are enough here.
  // Copies and fills belong to their instrument, walk visits to none.
  function owned;
    input [`OB_OP_W-1:0] op;
    begin
      owned = op[`OB_OP_IS_MSG] ? ((op[`OB_OP_TYPE] != `OB_T_EPOCH) &&
                                   (op[INST_LSB+`OB_INST_W+:INST_HIGH_W] == {INST_HIGH_W{1'b0}})) :
          (op[`OB_OP_KIND] != `OB_K_WALK);
    end
  endfunction

  function frame_late;
    input [`OB_OP_W-1:0] op;
    input [FRAME_W-1:0] frame;
    begin
      frame_late = op[`OB_OP_USE_OTAB] ? (op[`OB_OP_BANK] != frame[FS_PHASE]) : frame[FS_HELD];
    end
  endfunction

  // The first term repeats frame_late, because frame_late also has a
  // clocked caller, and Yosys gives a function shared by a clocked and a
  // combinational caller two drivers.
  function replay_blocked;
    input [`OB_OP_W-1:0] op;
    input [FRAME_W-1:0] frame;
    begin
      replay_blocked = ((op[`OB_OP_USE_OTAB] ? (op[`OB_OP_BANK] != frame[FS_PHASE]) : frame[FS_HELD]) &&
                        frame[FS_REPLAY_OTAB]) ||
          (op[`OB_OP_USE_ROW] && frame[FS_REPLAY_ROW] && (op[INST_LSB] == frame[FS_REPLAY_BANK]));
    end
  endfunction

  // A table operation whose bank is the phase of F reads in F, which the
  // late operation of frame F-1 may already hold. Every other operation has
  // a free read cycle in F or F+1. One instrument issues at most every other
  // frame, and one row bank never in two frames in a row.
  function frame_ok;
    input [`OB_OP_W-1:0] op;
    input [FRAME_W-1:0] frame;
    begin
      frame_ok = !(frame[FS_RESERVE] && replay_blocked(op, frame)) &&
          !(op[`OB_OP_USE_OTAB] && (op[`OB_OP_BANK] == frame[FS_PHASE]) && frame[FS_HELD]) &&
          !(op[`OB_OP_USE_ROW] && frame[FS_ROW_BUSY] && (op[INST_LSB] == frame[FS_ROW_BANK])) &&
          !(frame[FS_OWNER] && owned(op) &&
            (op[INST_LSB+:`OB_INST_W] == frame[FS_LAST_INST+:`OB_INST_W])) &&
          !(frame[FS_COPY_BUSY] && owned(op) &&
            (op[INST_LSB+:`OB_INST_W] == frame[FS_COPY_INST+:`OB_INST_W])) &&
          ((!op[`OB_OP_IS_MSG] && (op[`OB_OP_KIND] != `OB_K_FILL)) || frame[FS_CREDIT]);
    end
  endfunction

  // An operation taken in a frame that entry 0 cannot use must not hold
  // entry 0 back in the next one, by a late read when entry 0 reads early
  // there or by a row of its row bank.
  function head_blocked;
    input [`OB_OP_W-1:0] op;
    input [FRAME_W-1:0] frame;
    begin
      head_blocked = (frame[FS_HEAD_NEXT] && (op[`OB_OP_USE_OTAB] ?
                      (op[`OB_OP_BANK] != frame[FS_PHASE]) : frame[FS_HELD])) ||
          (frame[FS_HEAD_ROW] && op[`OB_OP_USE_ROW] && (op[INST_LSB] == frame[FS_HEAD_BANK]));
    end
  endfunction

  // An operation may pass an older one of another instrument. It never passes
  // one of its own instrument, one on its bucket or an older epoch marker, so
  // each instrument, each bucket and the markers keep stream order. Two
  // operations have one instrument when both or neither belong to one and
  // their fields match. Only the low OB_INST_W bits are compared, which is
  // exact when both belong to one and keeps more order than needed when
  // neither does, and only the BUCKET_W bits that a bucket uses, because
  // these compares with the C2 operation are on the path to the issue bus.
  function conflict;
    input [`OB_OP_W-1:0] older;
    input [`OB_OP_W-1:0] younger;
    input older_owned;
    input younger_owned;
    begin
      conflict = ((older[INST_LSB+:`OB_INST_W] == younger[INST_LSB+:`OB_INST_W]) &&
                  (older_owned == younger_owned)) ||
          (older[`OB_OP_USE_OTAB] && younger[`OB_OP_USE_OTAB] &&
           (older[BUCKET_LSB+:BUCKET_W] == younger[BUCKET_LSB+:BUCKET_W])) ||
          (older[`OB_OP_IS_MSG] && younger[`OB_OP_IS_MSG] &&
           (older[`OB_OP_TYPE] == `OB_T_EPOCH) && (younger[`OB_OP_TYPE] == `OB_T_EPOCH));
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // CANDIDATE RULES
  reg     [CANDIDATES-1:0] cand_fits;  // meets the frame rules
  reg     [CANDIDATES-1:0] cand_clear;  // no older candidate it must follow
  reg     [CANDIDATES-1:0] cand_engine;
  reg     [CANDIDATES-1:0] cand_late;  // would take the lookup of F+1
  reg     [CANDIDATES-1:0] cand_blocks;  // would hold entry 0 back in the next frame
  integer                  young;
  integer                  old;

  always @* begin
    for (young = 0; young < CANDIDATES; young = young + 1) begin
      cand_fits[young] = cand_valid[young] &&
          frame_ok(cand_op[young], (young < QUEUE_DEPTH) ? frame_unreserved : frame_state);
      cand_engine[young] = cand_op[young][`OB_OP_IS_MSG] &&
          (cand_op[young][`OB_OP_PATH] != `OB_PATH_COLD);
      cand_late[young] = cand_op[young][`OB_OP_USE_OTAB] ?
          (cand_op[young][`OB_OP_BANK] == phase_reg) : slot_held;
      cand_blocks[young] = (young != 0) && head_blocked(cand_op[young], frame_state);
      cand_clear[young] = 1'b1;
      for (old = 0; old < young; old = old + 1) begin
        if (cand_valid[old] && conflict(
                cand_op[old], cand_op[young], cand_owned[old], cand_owned[young]
            )) begin
          cand_clear[young] = 1'b0;
        end
      end
    end
  end

  // OLD ENTRY 0
  // Entry 0 that has waited OLD_LIMIT cycles goes first, apart from prompt
  // messages. While it cannot go, nothing that would hold it back in the
  // next frame is taken, so it goes within two frames of its last yield.
  wire head_old = head_live && (age_reg[0] >= OLD_LIMIT);
  wire head_stuck = head_old && !cand_fits[0];

  // The due message is the last entry, pushed in the cycle before.
  reg [QUEUE_DEPTH-1:0] due_entry;
  integer last;

  always @* begin
    for (last = 0; last < QUEUE_DEPTH; last = last + 1) begin
      due_entry[last] = ({{(32 - COUNT_W) {1'b0}}, count_reg} == last + 1);
    end
  end

  wire    [    CAND_W-1:0] due_index = count_reg - {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // Prompt engine messages: the protected incoming one and the due one
  wire    [CANDIDATES-1:0] cand_prompt = {protect_now, {QUEUE_DEPTH{due_reg}} & due_entry};

  // A message that arrives past its margin comes out of a backlog.
  wire incoming_late = chk_engine ? !incoming_fresh :
      ({{(LOST_W - `OB_WAIT_W) {1'b0}}, incoming_wait} > COLD_LAST);

  // Prompt cold messages, and those near their limit. A cold message that
  // reaches the queue within its margin stays prompt until it issues, so one
  // that other prompt messages have made late still goes by its loss ahead
  // of the backlog.
  reg     [CANDIDATES-1:0] cand_cold;
  reg     [CANDIDATES-1:0] cand_cold_due;
  reg     [    LOST_W-1:0] cand_lost;  // cycles lost by the next frame
  integer                  cold;

  always @* begin
    for (cold = 0; cold < CANDIDATES; cold = cold + 1) begin
      cand_lost = {{(LOST_W - `OB_WAIT_W) {1'b0}}, cand_op[cold][`OB_OP_WAIT]} +
          ((cold < QUEUE_DEPTH) ? {{(LOST_W - AGE_W) {1'b0}}, age_reg[cold%QUEUE_DEPTH]} :
                                  {LOST_W{1'b0}});
      cand_cold[cold] = !cand_engine[cold] &&
          ((cold < QUEUE_DEPTH) ? !backlog_reg[cold%QUEUE_DEPTH] : !incoming_late);
      cand_cold_due[cold] = cand_cold[cold] && (cand_lost >= COLD_DUE);
    end
  end

  // ENGINE READ RESERVE
  // A prompt engine message that would read in F+1 keeps that lookup from
  // every operation that is not a prompt engine message, so a backlog of
  // one bank never pushes it into the read cycle after.
  wire engine_read_wanted = protect_now && credit_any && chk_op[`OB_OP_USE_OTAB] &&
      (chk_op[`OB_OP_BANK] == phase_reg);
  wire engine_hold = engine_read_wanted && !copy_spent;
  wire replay_hold = engine_read_wanted && (replay_first_reg ? !copy_spent : !drain_spent);

  // An entry 0 that has waited HARD_LIMIT cycles goes ahead of prompt work.
  wire head_hard = head_old && (age_reg[0] >= HARD_LIMIT);

  // A younger operation that would hold entry 0 back waits while entry 0
  // does, unless it is a prompt message, whose limit comes before that of
  // entry 0 until entry 0 reaches its hard limit. Every other message gives
  // way to the engine reserve, but for one of the protected message's own
  // instrument, which that message must follow.
  reg [CANDIDATES-1:0] cand_ok;
  integer entry;

  always @* begin
    for (entry = 0; entry < CANDIDATES; entry = entry + 1) begin
      cand_ok[entry] = cand_fits[entry] && cand_clear[entry] &&
          !(cand_blocks[entry] && ((head_stuck && head_hard) ||
                                   !(cand_prompt[entry] || cand_cold[entry]))) &&
          !(engine_read_wanted && !cand_prompt[entry] && cand_late[entry] &&
            !((entry == 0) && head_hard) && !((entry < QUEUE_DEPTH) && joined[entry%QUEUE_DEPTH]));
    end
  end

  // The protected incoming engine message, then the oldest prompt cold
  // message, then the oldest issuable candidate
  wire [CANDIDATES-1:0] engine_grant = {1'b1, {QUEUE_DEPTH{1'b0}}};
  wire                  engine_ok = cand_ok[QUEUE_DEPTH] && protect_now;
  wire [CANDIDATES-1:0] cold_grant;
  wire [    CAND_W-1:0] cold_index;
  wire                  cold_ok;
  wire [CANDIDATES-1:0] oldest_grant;
  wire [    CAND_W-1:0] oldest_index;
  wire                  head_ok;

  ob_daisy #(
      .WIDTH  (CANDIDATES),
      .INDEX_W(CAND_W)
  ) u_pick_cold (
      .req  (cand_ok & cand_cold),
      .grant(cold_grant),
      .index(cold_index),
      .any  (cold_ok)
  );

  ob_daisy #(
      .WIDTH  (CANDIDATES),
      .INDEX_W(CAND_W)
  ) u_pick (
      .req  (cand_ok),
      .grant(oldest_grant),
      .index(oldest_index),
      .any  (head_ok)
  );

  // The oldest prompt cold message is the nearest to its limit.
  wire cold_due = (cand_ok & cand_cold_due) != {CANDIDATES{1'b0}};
  wire head_due = due_reg && ((cand_ok[QUEUE_DEPTH-1:0] & due_entry) != {QUEUE_DEPTH{1'b0}});

  // WALK CANDIDATES
  // A visit of either bank can go in any frame, the one of the phase bank
  // reading in F and the other in F+1.
  reg [`OB_OP_W-1:0] walk_op0;
  reg [`OB_OP_W-1:0] walk_op1;
  always @* begin
    walk_op0 = {`OB_OP_W{1'b0}};
    walk_op0[`OB_OP_IS_MSG] = 1'b0;
    walk_op0[`OB_OP_KIND] = `OB_K_WALK;
    walk_op0[`OB_OP_USE_OTAB] = 1'b1;
    walk_op0[`OB_OP_USE_ROW] = 1'b0;
    walk_op1 = walk_op0;
    walk_op0 = walk_op0 | ({{(`OB_OP_W - BUCKET_W) {1'b0}}, walk_req_row0, 1'b0} << `OB_OP_BANK);
    walk_op1 = walk_op1 | ({{(`OB_OP_W - BUCKET_W) {1'b0}}, walk_req_row1, 1'b1} << `OB_OP_BANK);
  end

  wire walk_able0 = walk_req_valid[0] && !((issue_phase == 1'b0) && slot_held);
  wire walk_able1 = walk_req_valid[1] && !((issue_phase == 1'b1) && slot_held);
  wire walk_ok0 = walk_able0 && !replay_reserve;
  wire walk_ok1 = walk_able1 && !replay_reserve;
  wire walk_any = walk_ok0 || walk_ok1;

  // The visit that reads in F, then the other one
  wire walk_bank = (walk_ok0 && walk_ok1) ? issue_phase : !walk_ok0;
  wire [`OB_OP_W-1:0] walk_op = walk_bank ? walk_op1 : walk_op0;

  // SPARE WORK
  // Walk visits and fills take only frames that no operation can use, and
  // never hold one back in the next frame. A late visit or fill holds the
  // lookup of F+1, so it is left for later while a waiting table operation,
  // the next replay or the message in C1 would read in F+1, and a fill on a
  // row bank is left for later while one of them would use that bank in
  // F+1 (a C1 message not known to be on an engine counts as a row user).
  // Messages need output credit, so without it they keep nothing.
  reg next_read_wanted;
  reg [1:0] next_row_wanted;
  integer want;

  always @* begin
    next_read_wanted = chk_next_valid && (chk_next_bank == phase_reg);
    next_row_wanted  = {2{chk_next_valid && !chk_next_hot}} & {chk_next_inst[0], !chk_next_inst[0]};
    for (want = 0; want < CANDIDATES; want = want + 1) begin
      if (cand_valid[want] && cand_op[want][`OB_OP_USE_OTAB] &&
          (cand_op[want][`OB_OP_BANK] == phase_reg)) begin
        next_read_wanted = 1'b1;
      end
      if (cand_valid[want] && cand_op[want][`OB_OP_USE_ROW]) begin
        next_row_wanted[cand_op[want][INST_LSB]] = 1'b1;
      end
    end
    if (park_release && replay_any && replay_op[`OB_OP_USE_OTAB] &&
        (replay_op[`OB_OP_BANK] == phase_reg)) begin
      next_read_wanted = 1'b1;
    end
    if (park_release && replay_any && replay_op[`OB_OP_USE_ROW]) begin
      next_row_wanted[replay_op[INST_LSB]] = 1'b1;
    end
    next_read_wanted = next_read_wanted && credit_any;
    next_row_wanted  = next_row_wanted & {2{credit_any}};
  end

  wire walk_late = (walk_bank != issue_phase);
  wire walk_fill = walk_any && !(walk_late && next_read_wanted);

  // COPY CANDIDATE
  // A copy waits until no operation of its instrument is queued, arriving,
  // on the bus or in flight down to the end of its path.
  wire [`OB_INST_W-1:0] copy_req_inst = copy_req_op[INST_LSB+:`OB_INST_W];
  reg [TRACK_LAST:0] copy_inst_busy;
  reg [CANDIDATES-1:0] copy_inst_queued;
  integer busy_stage;
  integer queued;

  always @* begin
    copy_inst_busy[0] = last_owned && (last_inst == copy_req_inst);
    for (busy_stage = 1; busy_stage <= TRACK_LAST; busy_stage = busy_stage + 1) begin
      copy_inst_busy[busy_stage] = track_owned_reg[busy_stage] &&
          (track_inst_reg[busy_stage] == copy_req_inst);
    end
    for (queued = 0; queued < CANDIDATES; queued = queued + 1) begin
      copy_inst_queued[queued] = cand_valid[queued] && cand_owned[queued] &&
          (cand_op[queued][INST_LSB+:`OB_INST_W] == copy_req_inst);
    end
  end

  // Copies and fills read no table, so they read late behind a late read.
  wire copy_fits = copy_req_valid && !copy_busy && (copy_inst_busy == {(TRACK_LAST + 1) {1'b0}}) &&
      (copy_inst_queued == {CANDIDATES{1'b0}}) && frame_ok(
      copy_req_op, frame_state
  );
  wire copy_ok = copy_fits && !(engine_hold && slot_held) &&
      !(head_old && !slack_reg && head_blocked(
      copy_req_op, frame_state
  ));

  // MOVING INSTRUMENT
  // Until the copy, the queued messages of the migrating instrument go ahead
  // of the other queue candidates, so they issue two cycles apart whatever
  // the backlog around them. Only the oldest of them can have no older
  // operation to follow, and it is found from the queue alone, so that its
  // operation is selected before the pick decides. It keeps the engine
  // reserve like the copy, and never holds back an old entry 0.
  reg [CANDIDATES-1:0] moving_queued;
  integer mover;

  always @* begin
    for (mover = 0; mover < CANDIDATES; mover = mover + 1) begin
      moving_queued[mover] = (mover < QUEUE_DEPTH) && copy_req_valid && cand_valid[mover] &&
          cand_owned[mover] && (cand_op[mover][INST_LSB+:`OB_INST_W] == copy_req_inst);
    end
  end

  wire [CANDIDATES-1:0] moving_grant;
  wire [    CAND_W-1:0] moving_index;
  wire                  moving_any;

  ob_daisy #(
      .WIDTH  (CANDIDATES),
      .INDEX_W(CAND_W)
  ) u_pick_moving (
      .req  (moving_queued),
      .grant(moving_grant),
      .index(moving_index),
      .any  (moving_any)
  );

  wire [CANDIDATES-1:0] moving_fit_vec = moving_grant & cand_fits & cand_clear &
      ~({CANDIDATES{head_old && !slack_reg}} & cand_blocks);
  wire moving_fits = moving_any && (moving_fit_vec != {CANDIDATES{1'b0}});
  wire moving_ok = (moving_fit_vec & ~({CANDIDATES{engine_hold}} & ~cand_prompt & cand_late)) !=
      {CANDIDATES{1'b0}};
  wire moving_held = moving_fits && !moving_ok;

  // REPLAY CANDIDATE
  // Parked operations go in order once the binding has switched. The frame
  // rules also hold them back until the copy has passed F+7.
  wire replay_late = replay_op[`OB_OP_USE_OTAB] ? (replay_op[`OB_OP_BANK] != issue_phase) : slot_held;
  wire replay_fits = park_release && replay_any && frame_ok(replay_op, frame_state);
  wire first_ok = replay_first_reg && replay_fits && !(replay_hold && replay_late) &&
      !(head_old && !slack_reg && head_blocked(
      replay_op, frame_state
  ));
  wire later_ok = !replay_first_reg && replay_fits && !(replay_hold && replay_late) &&
      !head_blocked(
      replay_op, frame_state
  );

  // FILL CANDIDATE
  // A rescan fill needs both output credits like a message. It waits while
  // an operation of its instrument is queued, parked, leaving C2 or in C1,
  // so it never holds a message of its instrument back, and the epoch in
  // force at C0 is then the one of its place in the instrument's order.
  wire [15:0] fill_inst = fill_req_op[`OB_OP_INST];
  reg fill_behind;
  integer own;

  always @* begin
    fill_behind = (chk_next_valid && (chk_next_inst == fill_inst)) ||
        (chk_valid && cand_owned[QUEUE_DEPTH] && (chk_op[`OB_OP_INST] == fill_inst)) ||
        (replay_any && (replay_op[`OB_OP_INST] == fill_inst));
    for (own = 0; own < QUEUE_DEPTH; own = own + 1) begin
      if (cand_valid[own] && cand_owned[own] && (cand_op[own][`OB_OP_INST] == fill_inst)) begin
        fill_behind = 1'b1;
      end
    end
  end

  wire fill_fits = fill_req_valid && !fill_behind && frame_ok(fill_req_op, frame_state);
  wire fill_spare = fill_fits && !(next_read_wanted && slot_held) &&
      !(fill_req_op[`OB_OP_USE_ROW] && next_row_wanted[fill_req_op[INST_LSB]]);

  // A fill that has waited FILL_LIMIT cycles may also take the frame of
  // every candidate that can go, when each of them can go in the next frame
  // instead at no cost to the message behind it: it is not due, reads the
  // table in F+1 anyway or not at all, and is not two frames behind an
  // operation of its instrument or its row bank, which would make it one of
  // a run that then slips for good.
  reg [CANDIDATES-1:0] cand_movable;
  integer movable;

  always @* begin
    for (movable = 0; movable < CANDIDATES; movable = movable + 1) begin
      cand_movable[movable] = !((movable < QUEUE_DEPTH) && cand_prompt[movable]) &&
          !(cand_op[movable][`OB_OP_USE_OTAB] && (cand_op[movable][`OB_OP_BANK] == issue_phase)) &&
          !(cand_op[movable][`OB_OP_USE_ROW] && prev_row_reg &&
            (cand_op[movable][INST_LSB] == track_inst_reg[1][0])) &&
          !(prev_owner_reg && cand_owned[movable] &&
            (cand_op[movable][INST_LSB+:`OB_INST_W] == track_inst_reg[1]));
    end
  end

  wire fill_due = (wait_fill_reg == FILL_LIMIT);
  wire fill_urgent = fill_spare && fill_due && ((cand_ok & ~cand_movable) == {CANDIDATES{1'b0}});

  // SELECTION
  // A due engine message, an entry 0 at its hard limit, a prompt cold
  // message near its limit and an old entry 0, then the work that the
  // migration budget counts (a queued message of the moving instrument, the
  // copy or the first replay), a later replay, a fill that has waited its
  // limit, then the queue with the protected engine message and the prompt
  // cold messages first, and a fill or walk visit when nothing else can go.
  // An old entry 0 gives its first frame to the budget work, which keeps it
  // within its two frames because that work never holds it back. With the
  // slack of every queued entry the work also takes its second frame or
  // holds it back. An old entry 0 below its hard limit leaves the frame to
  // a protected engine message.
  wire budget_ok = moving_ok || copy_ok || first_ok;

  // The rules ahead of the budget work read the queue alone, and the old
  // entry 0 rule is written out for the two outcomes of the budget work, so
  // the late budget terms meet each take in one or two gates.
  wire hard_ok = head_hard && cand_ok[0];
  wire old_ok = head_old && cand_ok[0];
  wire over_budget = head_due || hard_ok || (cold_due && !cold_spent);
  wire old_keeps = old_ok && !engine_ok && old_seen_reg && !slack_reg;
  wire due_first = head_due;
  wire hard_first = !head_due && hard_ok;
  wire cold_first = !head_due && !hard_ok && cold_due && !cold_spent;
  wire old_first = !over_budget && old_ok && !engine_ok &&
      !((!old_seen_reg || slack_reg) && budget_ok);
  wire head_first = over_budget || old_first;
  wire budget_first = !book_rst && !over_budget && budget_ok && !old_keeps;
  wire pick_open = !book_rst && !over_budget && !budget_ok && !(old_ok && !engine_ok);
  wire take_copy = budget_first && copy_ok;
  wire take_moving = budget_first && !copy_ok && moving_ok;
  wire take_first = budget_first && !copy_ok && !moving_ok;
  wire take_replay = take_first || (pick_open && later_ok);
  wire fill_first = pick_open && !later_ok && fill_urgent;
  wire spare = pick_open && !later_ok && !head_ok;
  wire take_fill = fill_first || (spare && fill_spare);
  wire take_walk = spare && !fill_spare && walk_fill;
  wire take_rest = pick_open && !later_ok && !fill_urgent && head_ok;
  wire take_head = !book_rst && (take_moving || head_first || take_rest);
  wire entry0_first = hard_first || old_first;

  wire [CANDIDATES-1:0] pick_grant = entry0_first ? {{(CANDIDATES - 1) {1'b0}}, 1'b1} :
      due_first ? {1'b0, due_entry} : cold_first ? cold_grant : take_moving ? moving_grant :
      engine_ok ? engine_grant : cold_ok ? cold_grant : oldest_grant;

  assign walk_req_ready[0] = take_walk && !walk_bank;
  assign walk_req_ready[1] = take_walk && walk_bank;
  assign copy_req_ready = take_copy;
  assign fill_req_ready = take_fill;

  // The queue choice arrives last, so each queue candidate is selected
  // before it by its own index and the taken operation is one AND-OR of
  // exclusive choices.
  wire take_engine = take_rest && engine_ok;
  wire take_cold = cold_first || (take_rest && !engine_ok && cold_ok);
  wire take_oldest = take_rest && !engine_ok && !cold_ok;
  wire [`OB_OP_W-1:0] oldest_op = cand_op[oldest_index];
  wire [`OB_OP_W-1:0] due_op = cand_op[due_index];
  wire [`OB_OP_W-1:0] cold_op = cand_op[cold_index];
  wire [`OB_OP_W-1:0] moving_op = cand_op[moving_index];
  wire [`OB_OP_W-1:0] take_op = ({`OB_OP_W{take_copy}} & copy_req_op) |
      ({`OB_OP_W{take_replay}} & replay_op) | ({`OB_OP_W{take_fill}} & fill_req_op) |
      ({`OB_OP_W{take_walk}} & walk_op) | ({`OB_OP_W{entry0_first}} & cand_op[0]) |
      ({`OB_OP_W{due_first}} & due_op) | ({`OB_OP_W{take_cold}} & cold_op) |
      ({`OB_OP_W{take_moving}} & moving_op) | ({`OB_OP_W{take_engine}} & chk_op) |
      ({`OB_OP_W{take_oldest}} & oldest_op);
  wire take_msg = (take_head && take_op[`OB_OP_IS_MSG]) || take_replay;
  wire take_credit = take_msg || take_fill;

  // Taken queue entry, and whether the incoming operation is taken directly
  wire [QUEUE_DEPTH-1:0] take_entry = take_head ? pick_grant[QUEUE_DEPTH-1:0] : {QUEUE_DEPTH{1'b0}};
  wire take_incoming = take_head && pick_grant[QUEUE_DEPTH];
  wire push = chk_valid && !chk_park && !queue_shut && !take_incoming;

  // BACKLOG
  // A message that joins a queued message of its own instrument from a
  // backlog comes out of that backlog too, and is served by age, because it
  // cannot go before that message. An entry taken in this cycle no longer
  // counts.
  wire incoming_backlog = incoming_late ||
      ((joined & backlog_reg & ~take_entry) != {QUEUE_DEPTH{1'b0}});
  wire pop = |take_entry;

  // OLD ENTRY SLACK
  // An entry reaches the age of 15 at the latest 15 cycles on, and from then
  // on it and each entry behind it go within two frames of the one ahead, so
  // the pairs below bound the age at which every entry is taken, with room
  // for prompt messages and two frames of budget work ahead of it.
  reg [AGE_W-1:0] short_wait[0:QUEUE_DEPTH-1];  // cycles until the entry is old
  reg slack_ok;
  integer later;
  integer earlier;

  always @* begin
    for (earlier = 0; earlier < QUEUE_DEPTH; earlier = earlier + 1) begin
      short_wait[earlier] = (age_reg[earlier] < OLD_LIMIT) ? OLD_LIMIT - age_reg[earlier] :
          {AGE_W{1'b0}};
    end
    slack_ok = 1'b1;
    for (later = 0; later < QUEUE_DEPTH; later = later + 1) begin
      for (earlier = 0; earlier <= later; earlier = earlier + 1) begin
        if ((later < count_reg) && ({{(32 - AGE_W) {1'b0}}, age_reg[later]} +
            {{(32 - AGE_W) {1'b0}}, short_wait[earlier]} + 2 * (later - earlier) > PAIR_LIMIT)) begin
          slack_ok = 1'b0;
        end
      end
      if ((later < count_reg) &&
          ({{(32 - AGE_W) {1'b0}}, short_wait[later]} > PUSH_LIMIT + 2 * later)) begin
        slack_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      slack_reg <= 1'b0;
    end else begin
      slack_reg <= slack_ok;
    end
  end

  // PHASE
  always @(posedge clk) begin
    if (book_rst) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= ~phase_reg;
    end
  end

  // ISSUE QUEUE
  // Entries behind the taken one move up by one, and a new operation lands
  // behind the last one left.
  reg     [    COUNT_W-1:0] count_left;
  reg     [QUEUE_DEPTH-1:0] behind_taken;
  integer                   slot;

  always @* begin
    count_left = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};
    behind_taken[0] = take_entry[0];
    for (slot = 1; slot < QUEUE_DEPTH; slot = slot + 1) begin
      behind_taken[slot] = behind_taken[slot-1] | take_entry[slot];
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (push && (slot == {{(32 - COUNT_W) {1'b0}}, count_left})) begin
        queue_reg[slot] <= chk_op;
      end else if (behind_taken[slot] && (slot + 1 < QUEUE_DEPTH)) begin
        queue_reg[slot] <= queue_reg[(slot+1)%QUEUE_DEPTH];
      end
    end
  end

  // Entry ages follow the same moves, and a pushed entry starts at one.
  function [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    begin
      age_step = (age == AGE_MAX) ? AGE_MAX : age + AGE_ONE;
    end
  endfunction

  integer age_slot;

  always @(posedge clk) begin
    for (age_slot = 0; age_slot < QUEUE_DEPTH; age_slot = age_slot + 1) begin
      if (book_rst) begin
        age_reg[age_slot] <= {AGE_W{1'b0}};
      end else if (push && (age_slot == {{(32 - COUNT_W) {1'b0}}, count_left})) begin
        age_reg[age_slot] <= AGE_ONE;
      end else if (behind_taken[age_slot] && (age_slot + 1 < QUEUE_DEPTH)) begin
        age_reg[age_slot] <= age_step(age_reg[(age_slot+1)%QUEUE_DEPTH]);
      end else begin
        age_reg[age_slot] <= age_step(age_reg[age_slot]);
      end
    end
  end

  // Backlog marks follow the same moves
  integer backlog_slot;

  always @(posedge clk) begin
    for (backlog_slot = 0; backlog_slot < QUEUE_DEPTH; backlog_slot = backlog_slot + 1) begin
      if (book_rst) begin
        backlog_reg[backlog_slot] <= 1'b0;
      end else if (push && (backlog_slot == {{(32 - COUNT_W) {1'b0}}, count_left})) begin
        backlog_reg[backlog_slot] <= incoming_backlog;
      end else if (behind_taken[backlog_slot] && (backlog_slot + 1 < QUEUE_DEPTH)) begin
        backlog_reg[backlog_slot] <= backlog_reg[(backlog_slot+1)%QUEUE_DEPTH];
      end
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_left + {{(COUNT_W - 1) {1'b0}}, push};
    end
  end

  // GUARD COUNTS
  // A hold is a frame in which the work fits but the engine reserve keeps it
  // off.
  wire copy_held = !copy_spent && engine_read_wanted &&
      ((copy_fits && slot_held) || (replay_fits && replay_late && replay_first_reg) ||
       moving_held);
  wire drain_held = !drain_spent && engine_read_wanted && replay_fits && replay_late &&
      !replay_first_reg;

  always @(posedge clk) begin
    if (book_rst || take_copy || take_replay) begin
      guard_run_reg <= 2'd0;
    end else if (copy_held) begin
      guard_run_reg <= guard_run_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      cold_run_reg <= 2'd0;
    end else if (copy_req_rise) begin
      cold_run_reg <= {1'b0, cold_first && budget_ok};
    end else if (cold_first && budget_ok) begin
      cold_run_reg <= cold_run_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      copy_req_last_reg <= 1'b0;
    end else begin
      copy_req_last_reg <= copy_req_valid;
    end
  end

  always @(posedge clk) begin
    if (book_rst || !park_release) begin
      drain_run_reg <= 4'd0;
    end else if (drain_held) begin
      drain_run_reg <= drain_run_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (book_rst || !fill_req_valid || fill_req_ready) begin
      wait_fill_reg <= {FILL_WAIT_W{1'b0}};
    end else if (wait_fill_reg != FILL_LIMIT) begin
      wait_fill_reg <= wait_fill_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      prev_row_reg <= 1'b0;
    end else begin
      prev_row_reg <= last_row_busy;
    end
  end

  // ENGINE PROTECTION
  always @(posedge clk) begin
    if (book_rst) begin
      due_reg          <= 1'b0;
      protect_last_reg <= 1'b0;
    end else begin
      due_reg          <= push && protect_now;
      protect_last_reg <= protect_now;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      old_seen_reg <= 1'b0;
    end else begin
      old_seen_reg <= head_old && !take_entry[0];
    end
  end

  always @(posedge clk) begin
    if (book_rst || !park_release) begin
      replay_first_reg <= 1'b1;
    end else if (take_replay) begin
      replay_first_reg <= 1'b0;
    end
  end

  // REPLAY QUEUE POINTERS
  // Parked operations are never reset, because the count guards them.
  always @(posedge clk) begin
    if (park_push) begin
      replay_reg[replay_tail_reg] <= chk_op;
    end
  end

  always @(posedge clk) begin
    if (book_rst) begin
      replay_head_reg  <= {REPLAY_W{1'b0}};
      replay_tail_reg  <= {REPLAY_W{1'b0}};
      replay_count_reg <= {REPLAY_COUNT_W{1'b0}};
    end else begin
      if (park_push) begin
        replay_tail_reg <= (replay_tail_reg == REPLAY_LAST) ? {REPLAY_W{1'b0}} :
            replay_tail_reg + REPLAY_STEP;
      end
      if (take_replay) begin
        replay_head_reg <= (replay_head_reg == REPLAY_LAST) ? {REPLAY_W{1'b0}} :
            replay_head_reg + REPLAY_STEP;
      end
      replay_count_reg <= replay_count_reg + (park_push ? REPLAY_ONE : {REPLAY_COUNT_W{1'b0}}) -
          (take_replay ? REPLAY_ONE : {REPLAY_COUNT_W{1'b0}});
    end
  end

  // ISSUE REGISTER
  // Something is taken exactly when one of these can go, which is shallower
  // than the takes themselves.
  wire take_any = !book_rst && (head_ok || budget_ok || later_ok || fill_spare || walk_fill);

  always @(posedge clk) begin
    if (book_rst) begin
      iss_valid_reg <= 1'b0;
      iss_late_reg  <= 1'b0;
      iss_op_reg    <= {`OB_OP_W{1'b0}};
    end else begin
      iss_valid_reg <= take_any;
      iss_late_reg  <= take_any && frame_late(take_op, frame_state);
      if (take_any) begin
        iss_op_reg <= take_op;
      end
    end
  end

  assign iss_valid = iss_valid_reg;
  assign iss_op = iss_op_reg;

  // Inputs of the issue register, for the RAM port registers of ob_otab
  assign iss_next_valid = !book_rst && take_any;
  assign iss_next_op = take_op;
  assign phase = phase_reg;

  always @(posedge clk) begin
    if (book_rst) begin
      iss_replay_reg <= 1'b0;
    end else begin
      iss_replay_reg <= take_replay;
    end
  end

  // OUTPUT CREDITS
  always @(posedge clk) begin
    if (book_rst) begin
      credit_depth_reg <= CREDIT_INIT;
      credit_bbo_reg   <= CREDIT_INIT;
    end else begin
      credit_depth_reg <= credit_depth_reg - {{(CREDIT_W - 1) {1'b0}}, take_credit} +
          {{(CREDIT_W - 2) {1'b0}}, credit_depth_ret};
      credit_bbo_reg <= credit_bbo_reg - {{(CREDIT_W - 1) {1'b0}}, take_credit} +
          {{(CREDIT_W - 2) {1'b0}}, credit_bbo_ret};
    end
  end

  // IN-FLIGHT SCOREBOARD
  // Stage 0 is the issue register itself, stages 1 to 7 follow it down to
  // F+7. The owner bit marks operations that belong to an instrument.
  integer shift_stage;
  integer count_stage;

  always @(posedge clk) begin
    if (book_rst) begin
      track_valid_reg <= {TRACK_LAST{1'b0}};
      prev_owner_reg  <= 1'b0;
      track_owned_reg <= {TRACK_LAST{1'b0}};
      track_copy_reg  <= {TRACK_LAST{1'b0}};
    end else begin
      track_valid_reg <= {track_valid_reg[TRACK_LAST-1:1], iss_valid_reg};
      prev_owner_reg  <= last_owned;
      track_owned_reg <= {track_owned_reg[TRACK_LAST-1:1], last_owned};
      track_copy_reg  <= {track_copy_reg[TRACK_LAST-1:1], iss_valid_reg && iss_copy};
    end
  end

  always @(posedge clk) begin
    track_inst_reg[1] <= last_inst;
    for (shift_stage = 2; shift_stage <= TRACK_LAST; shift_stage = shift_stage + 1) begin
      track_inst_reg[shift_stage] <= track_inst_reg[shift_stage-1];
    end
  end

  // IN-FLIGHT COUNT
  reg [INFLIGHT_W-1:0] inflight_sum;

  always @* begin
    inflight_sum = {{(INFLIGHT_W - 1) {1'b0}}, iss_valid_reg};
    for (count_stage = 1; count_stage <= TRACK_LAST; count_stage = count_stage + 1) begin
      inflight_sum = inflight_sum + {{(INFLIGHT_W - 1) {1'b0}}, track_valid_reg[count_stage]};
    end
  end

  assign inflight = inflight_sum;

endmodule

`undef OB_HZD_LOW
