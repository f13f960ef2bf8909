-- Migration of instruments between the cold path and the hot engines under
-- traffic, at the level of messages and operations.

-- SIZES
const
  NUM_INST : 2;
  NUM_ENGINES : 2;
  REPLAY_DEPTH : 2;   -- replay queue entries
  ISSUE_DEPTH : 2;    -- issue queue entries per instrument
  PATH_DEPTH : 2;     -- operations in flight per path
  NUM_MESSAGES : 4;   -- messages taken from the input per run
  NUM_INC : 4;        -- incarnation values
  NUM_RESETS : 1;
  NUM_FILLS : 1;      -- refill fills per run

  -- Purge rule. With true, a CLEAR makes its incarnation dead when it
  -- reaches the order table. With false, already at the check stage.
  PURGE_AT_TABLE : true;

  -- Hold rule. With true, a message of the migrating instrument waits at
  -- the check stage from the copy's book stage to the marked point. With
  -- false, it is parked until the replay queue empties by itself.
  DRAIN_HOLD : true;

  -- Start rule. With true, a migration of i does not start while the check
  -- stage holds a message of i. With false, it can start under a held
  -- message, which is then parked and changes its path while it waits.
  START_WAITS_CHECK : true;

  -- Copy rule. With true, the copy also waits for a fill of its instrument
  -- issued before the start and still on the old path. With false, only
  -- messages hold it back.
  COPY_WAITS_FILL : true;

type
  inst_t : 0..NUM_INST-1;
  engine_t : 0..NUM_ENGINES-1;
  path_t : 0..NUM_ENGINES;          -- 0 cold, e+1 engine e
  seq_t : 0..NUM_MESSAGES;
  inc_t : 0..NUM_INC-1;

  kind_t : enum { OP_ADD, OP_EXECUTE, OP_CLEAR, OP_COPY, OP_FLOOD, OP_FILL };

  op_t : record
    kind : kind_t;
    inst : inst_t;
    seq : seq_t;
    inc : inc_t;
    rejected : boolean;     -- DISABLED bubble
    expect_hit : boolean;   -- live order found, in stream order
    path : path_t;
    copy_engine : engine_t;
    copy_bind : boolean;
    flood_path : path_t;    -- path of an every-message operation, by its check
  end;

  msg_kind_t : enum { M_ADD, M_EXECUTE, M_CLEAR, M_EPOCH_HOT, M_EPOCH_ENABLE, M_FLOOD };

  msg_t : record
    kind : msg_kind_t;
    inst : inst_t;
    hot : array [inst_t] of boolean;   -- new hot requests of M_EPOCH_HOT
  end;

  book_t : record
    held : boolean;
    inst : inst_t;
    applied : seq_t;        -- operations applied, in order
  end;

  migr_phase_t : enum { MIGR_IDLE, MIGR_PARK, MIGR_REPLAY };

var
  -- input and check stage
  messages_left : 0..NUM_MESSAGES;
  resets_left : 0..NUM_RESETS;
  fills_left : 0..NUM_FILLS;
  head_valid : boolean;
  head : msg_t;
  head_noted : boolean;     -- the check stage has held the head
  head_noted_path : path_t; -- the path it showed then

  -- directory (active copy) and stream-order state
  hot : array [inst_t] of boolean;
  enabled : array [inst_t] of boolean;
  next_seq : array [inst_t] of seq_t;
  incarnation : array [inst_t] of inc_t;
  order_live : array [inst_t] of boolean;   -- stream-order view of one order ID

  -- issue stage
  issue_q : array [inst_t] of array [0..ISSUE_DEPTH-1] of op_t;
  issue_count : array [inst_t] of 0..ISSUE_DEPTH;
  replay_q : array [0..REPLAY_DEPTH-1] of op_t;
  replay_count : 0..REPLAY_DEPTH;
  scoreboard : array [inst_t] of 0..ISSUE_DEPTH + 2*PATH_DEPTH + REPLAY_DEPTH;

  -- paths after issue
  pipe : array [path_t] of array [0..PATH_DEPTH-1] of op_t;
  pipe_count : array [path_t] of 0..PATH_DEPTH;

  -- order table, one order ID per instrument
  slot_valid : array [inst_t] of boolean;
  slot_inc : array [inst_t] of inc_t;
  dead : array [inst_t] of array [inc_t] of boolean;

  -- books and binding
  cold_row : array [inst_t] of book_t;
  engine : array [engine_t] of book_t;
  engine_busy : array [engine_t] of boolean;  -- bound, reserved or being unloaded
  binding : array [inst_t] of path_t;

  -- migration unit
  migr_phase : migr_phase_t;
  migr_inst : inst_t;
  migr_to : path_t;
  copy_passed : boolean;                   -- copy has passed its book stage
  older : array [inst_t] of array [inst_t] of boolean;  -- move of i owed from an earlier marker than that of j
  aged_start : boolean;                    -- running bind went ahead of a later unbind

  -- record checks
  published : array [inst_t] of seq_t;
  mark : array [inst_t] of seq_t;          -- first operation of the new path
  mark_old : array [inst_t] of path_t;
  mark_new : array [inst_t] of path_t;

  -- Every-message case. While flood is set, the migrating instrument takes
  -- every message: each tick is one message time, in which a new message
  -- of it arrives and it may issue one operation. Its operations carry no
  -- stream position, and the model checks their place and their drain.
  flood : boolean;
  flood_used : boolean;
  flood_done : boolean;                    -- its migration reached the marked point
  flood_inst : inst_t;
  flood_slot : boolean;                    -- the issue slot of this tick is unused
  flood_markers : 0..1;                    -- second marker still to come in the stream
  flood_backlog : boolean;                 -- the run began with a backlog in the issue queue

-- HELPERS
-- Operations of the instrument park from the start point to the marked point.
function migrating(i : inst_t) : boolean;
begin
  return (migr_phase = MIGR_PARK | migr_phase = MIGR_REPLAY) & migr_inst = i;
end;

-- A message of an instrument takes the running migration's path when it is
-- parked and the binding otherwise.
function shown_path(i : inst_t) : path_t;
begin
  return migrating(i) ? migr_to : binding[i];
end;

function owned(k : msg_kind_t) : boolean;
begin
  return k = M_ADD | k = M_EXECUTE | k = M_CLEAR | k = M_FLOOD;
end;

function wants_unbind(i : inst_t) : boolean;
begin
  return binding[i] != 0 & !hot[i];
end;

function wants_bind(i : inst_t) : boolean;
begin
  return binding[i] = 0 & hot[i];
end;

-- A move is owed while the binding that the running migration leaves
-- differs from the hot request.
function owes(i : inst_t) : boolean;
begin
  if migrating(i) then return (migr_to != 0) != hot[i]; endif;
  return (binding[i] != 0) != hot[i];
end;

function free_engine() : 0..NUM_ENGINES;
begin
  for e : engine_t do
    if !engine_busy[e] then return e; endif;
  endfor;
  return NUM_ENGINES;
end;

-- The flooded instrument issues at most one operation per tick.
function slot_free(i : inst_t) : boolean;
begin
  return !flood | flood_inst != i | flood_slot;
end;

procedure slot_take(i : inst_t);
begin
  if flood & flood_inst = i then flood_slot := false; endif;
end;

function in_flight_on(i : inst_t; p : path_t) : boolean;
begin
  for n : 0..PATH_DEPTH-1 do
    if n < pipe_count[p] & pipe[p][n].kind != OP_COPY & pipe[p][n].inst = i then return true; endif;
  endfor;
  return false;
end;

function copy_in_flight() : boolean;
begin
  for p : path_t do
    for n : 0..PATH_DEPTH-1 do
      if n < pipe_count[p] & pipe[p][n].kind = OP_COPY then return true; endif;
    endfor;
  endfor;
  return false;
end;

procedure pipe_push(p : path_t; op : op_t);
begin
  assert pipe_count[p] < PATH_DEPTH "path overflow";
  pipe[p][pipe_count[p]] := op;
  pipe[p][pipe_count[p]].path := p;
  pipe_count[p] := pipe_count[p] + 1;
end;

procedure pipe_pop(p : path_t);
begin
  for n : 0..PATH_DEPTH-2 do
    if n + 1 < pipe_count[p] then pipe[p][n] := pipe[p][n+1]; endif;
  endfor;
  pipe_count[p] := pipe_count[p] - 1;
  undefine pipe[p][pipe_count[p]];
end;

-- ORDER TABLE
-- Acts in issue order, which is stream order for each instrument.
procedure order_table(op : op_t);
var i : inst_t;
var hit : boolean;
begin
  i := op.inst;
  if op.rejected | op.kind = OP_FLOOD | op.kind = OP_FILL then return; endif;

  if op.kind = OP_CLEAR then
    if PURGE_AT_TABLE then dead[i][op.inc] := true; endif;
    return;
  endif;

  hit := slot_valid[i] & slot_inc[i] = op.inc;
  assert hit = op.expect_hit "order table outcome differs from stream order";

  if op.kind = OP_ADD & !hit then
    assert !slot_valid[i] | dead[i][slot_inc[i]] "slot held by an order of a live incarnation";
    slot_valid[i] := true;
    slot_inc[i] := op.inc;
  endif;
  if op.kind = OP_EXECUTE & hit then
    slot_valid[i] := false;
    undefine slot_inc[i];
  endif;
end;

-- BOOK STAGE
procedure apply_at(var book : book_t; op : op_t);
begin
  if !book.held | book.inst != op.inst then
    error "operation reached a path that does not hold its book";
  endif;
  if op.kind != OP_FLOOD & op.kind != OP_FILL then
    assert book.applied = op.seq "book update lost, duplicated or reordered";
    book.applied := op.seq + 1;
  endif;
end;

procedure retire(op : op_t);
var expected_path : path_t;
begin
  if op.kind = OP_FILL then
    if !COPY_WAITS_FILL then return; endif;
  elsif op.kind = OP_FLOOD then
    assert op.path = op.flood_path "record from the wrong side of the marked point";
  else
    if op.seq < mark[op.inst] then
      expected_path := mark_old[op.inst];
    else
      expected_path := mark_new[op.inst];
    endif;
    assert op.path = expected_path "record from the wrong side of the marked point";
    assert published[op.inst] = op.seq "record lost, duplicated or reordered";
    published[op.inst] := op.seq + 1;
  endif;
  assert scoreboard[op.inst] > 0 "scoreboard underflow";
  scoreboard[op.inst] := scoreboard[op.inst] - 1;
end;

procedure do_copy(op : op_t);
var i : inst_t;
var e : engine_t;
begin
  i := op.inst;
  e := op.copy_engine;
  if op.copy_bind then
    if !cold_row[i].held | engine[e].held | !engine_busy[e] then
      error "bind copy met an unexpected book state";
    endif;
    engine[e] := cold_row[i];
    cold_row[i].held := false;
    undefine cold_row[i].applied;
  else
    if !engine[e].held | engine[e].inst != i | cold_row[i].held then
      error "unbind copy met an unexpected book state";
    endif;
    cold_row[i] := engine[e];
    engine[e].held := false;
    undefine engine[e].inst;
    undefine engine[e].applied;
    engine_busy[e] := false;
  endif;
end;

-- RESET
procedure book_reset();
begin
  head_valid := false;
  undefine head;
  head_noted := false;
  undefine head_noted_path;
  for i : inst_t do
    hot[i] := false;
    enabled[i] := true;
    next_seq[i] := 0;
    incarnation[i] := 0;
    order_live[i] := false;
    undefine issue_q[i];
    issue_count[i] := 0;
    scoreboard[i] := 0;
    slot_valid[i] := false;
    undefine slot_inc[i];
    for x : inc_t do dead[i][x] := false; endfor;
    cold_row[i].held := true;
    cold_row[i].inst := i;
    cold_row[i].applied := 0;
    binding[i] := 0;
    published[i] := 0;
    mark[i] := 0;
    mark_old[i] := 0;
    mark_new[i] := 0;
  endfor;
  undefine replay_q;
  replay_count := 0;
  for p : path_t do
    undefine pipe[p];
    pipe_count[p] := 0;
  endfor;
  for e : engine_t do
    engine[e].held := false;
    undefine engine[e].inst;
    undefine engine[e].applied;
    engine_busy[e] := false;
  endfor;
  migr_phase := MIGR_IDLE;
  undefine migr_inst;
  undefine migr_to;
  copy_passed := false;
  for i : inst_t do
    for j : inst_t do older[i][j] := false; endfor;
  endfor;
  aged_start := false;
  flood := false;
  flood_used := false;
  flood_done := false;
  undefine flood_inst;
  flood_slot := false;
  flood_markers := 0;
  flood_backlog := false;
end;

-- START
-- The initial load binds the hot instruments with intake off, so each start
-- state is a binding in rising instrument order. In the every-message runs
-- instrument 0 takes every message from an EPOCH that moves it, until its
-- marked point, and no other message or book reset comes.
ruleset h0 : boolean; h1 : boolean; every : boolean; backlog : boolean do
  startstate "initial load"
  var e : 0..NUM_ENGINES;
  var op : op_t;
  begin
    book_reset();
    messages_left := NUM_MESSAGES;
    resets_left := NUM_RESETS;
    fills_left := NUM_FILLS;
    hot[0] := h0;
    hot[1] := h1;
    if every then
      messages_left := 0;
      resets_left := 0;
      fills_left := 0;
      head_valid := true;
      head.kind := M_EPOCH_HOT;
      head.inst := 0;
      head.hot[0] := !h0;
      head.hot[1] := h1;
      flood := true;
      flood_used := true;
      flood_inst := 0;
      flood_markers := 1;
    endif;
    for i : inst_t do
      if hot[i] then
        e := free_engine();
        engine_busy[e] := true;
        engine[e] := cold_row[i];
        cold_row[i].held := false;
        undefine cold_row[i].applied;
        binding[i] := e + 1;
        mark_old[i] := e + 1;
        mark_new[i] := e + 1;
      endif;
    endfor;
    -- A backlog of the moving instrument checked before the marker fills its
    -- issue queue, as a FIFO backlog does at the rated input.
    if every & backlog then
      flood_backlog := true;
      for n : 0..ISSUE_DEPTH-1 do
        op.kind := OP_FLOOD;
        op.inst := 0;
        undefine op.seq;
        op.inc := incarnation[0];
        op.rejected := false;
        op.expect_hit := false;
        op.path := binding[0];
        undefine op.copy_engine;
        op.copy_bind := false;
        op.flood_path := binding[0];
        issue_q[0][n] := op;
      endfor;
      issue_count[0] := ISSUE_DEPTH;
      scoreboard[0] := ISSUE_DEPTH;
    endif;
  end;
end;

-- INPUT
-- The next message becomes the FIFO head. An EPOCH either sets new hot
-- requests or flips the enable bit of instrument i.
ruleset k : msg_kind_t; i : inst_t; h0 : boolean; h1 : boolean do
  rule "message arrives"
    messages_left > 0 & !head_valid & !flood & k != M_FLOOD &
    (k = M_EPOCH_HOT ? i = 0 : !h0 & !h1)
  ==>
  begin
    head_valid := true;
    head.kind := k;
    head.inst := i;
    head.hot[0] := h0;
    head.hot[1] := h1;
    messages_left := messages_left - 1;
  end;
end;

-- CHECK STAGE
-- Takes the FIFO head in stream order. An operation of the migrating
-- instrument is parked, and the input stalls while the replay queue is full
-- and, with the hold, from the copy's book stage to the marked point.
function head_held() : boolean;
begin
  return owned(head.kind) &
    (migrating(head.inst) & replay_count = REPLAY_DEPTH |
     migrating(head.inst) & DRAIN_HOLD & copy_passed |
     !migrating(head.inst) & issue_count[head.inst] = ISSUE_DEPTH |
     head.kind = M_CLEAR & dead[head.inst][(incarnation[head.inst] + 1) % NUM_INC]);
end;

procedure check_head();
var op : op_t;
var i : inst_t;
var was_owed : array [inst_t] of boolean;
begin
  i := head.inst;
  if head_noted then
    assert shown_path(i) = head_noted_path "held message changed its path";
  endif;
  if head.kind = M_EPOCH_HOT then
    for j : inst_t do was_owed[j] := owes(j); endfor;
    for j : inst_t do hot[j] := head.hot[j]; endfor;
    for j : inst_t do
      for k : inst_t do
        older[j][k] := owes(j) & owes(k) & was_owed[j] & (!was_owed[k] | older[j][k]);
      endfor;
    endfor;
  elsif head.kind = M_EPOCH_ENABLE then
    enabled[i] := !enabled[i];
  else
    op.inst := i;
    op.inc := incarnation[i];
    op.rejected := !enabled[i];
    op.path := binding[i];
    undefine op.copy_engine;
    op.copy_bind := false;
    op.expect_hit := false;
    undefine op.flood_path;
    if head.kind = M_FLOOD then
      op.kind := OP_FLOOD;
      undefine op.seq;
      op.flood_path := migrating(i) ? migr_to : binding[i];
    else
      op.seq := next_seq[i];
      next_seq[i] := next_seq[i] + 1;
    endif;
    if head.kind = M_ADD then
      op.kind := OP_ADD;
      op.expect_hit := order_live[i];
      if enabled[i] then order_live[i] := true; endif;
    elsif head.kind = M_EXECUTE then
      op.kind := OP_EXECUTE;
      op.expect_hit := order_live[i];
      if enabled[i] then order_live[i] := false; endif;
    elsif head.kind = M_CLEAR then
      -- CLEAR and SNAP_BEGIN: the incarnation advances here, before parking
      op.kind := OP_CLEAR;
      if enabled[i] then
        order_live[i] := false;
        incarnation[i] := (incarnation[i] + 1) % NUM_INC;
        if !PURGE_AT_TABLE then dead[i][op.inc] := true; endif;
      endif;
    endif;

    if migrating(i) then
      replay_q[replay_count] := op;
      replay_count := replay_count + 1;
    else
      issue_q[i][issue_count[i]] := op;
      issue_count[i] := issue_count[i] + 1;
      scoreboard[i] := scoreboard[i] + 1;
    endif;
  endif;
  head_valid := false;
  undefine head;
  head_noted := false;
  undefine head_noted_path;
end;

rule "check stage"
  head_valid & !flood & !head_held()
==>
begin
  check_head();
end;

rule "check stage holds the head"
  head_valid & !head_noted & head_held()
==>
begin
  head_noted := true;
  head_noted_path := shown_path(head.inst);
end;

-- EVERY MESSAGE
-- One message time: the instrument gets one issue slot, the check stage
-- takes the head unless it is held, and the next message arrives behind it.
-- The next message may instead be a second marker that moves the instrument
-- back, at any tick, so markers can follow each other back to back.
ruleset marker : boolean do
  rule "every message tick"
    flood & (!marker | flood_markers > 0)
  ==>
  begin
    flood_slot := true;
    if head_valid & !head_held() then check_head(); endif;
    if !head_valid then
      head_valid := true;
      head.inst := flood_inst;
      if marker then
        head.kind := M_EPOCH_HOT;
        for j : inst_t do head.hot[j] := (j = flood_inst) ? !hot[j] : hot[j]; endfor;
        flood_markers := 0;
      else
        head.kind := M_FLOOD;
        for j : inst_t do head.hot[j] := false; endfor;
      endif;
    endif;
  end;
end;

-- Two markers that cancel each other before a migration starts leave no
-- marked point to end the flood, so it ends once nothing is owed.
rule "every-message run ends with no move owed"
  flood & flood_markers = 0 & migr_phase = MIGR_IDLE & !owes(flood_inst) &
  !(head_valid & head.kind = M_EPOCH_HOT)
==>
begin
  flood := false;
end;

-- ISSUE STAGE
ruleset i : inst_t do
  rule "issue queued operation"
    issue_count[i] > 0 & pipe_count[issue_q[i][0].path] < PATH_DEPTH & slot_free(i)
  ==>
  var op : op_t;
  begin
    op := issue_q[i][0];
    for n : 0..ISSUE_DEPTH-2 do
      if n + 1 < issue_count[i] then issue_q[i][n] := issue_q[i][n+1]; endif;
    endfor;
    issue_count[i] := issue_count[i] - 1;
    undefine issue_q[i][issue_count[i]];
    slot_take(i);
    order_table(op);
    pipe_push(op.path, op);
  end;
end;

-- FILL
-- A refill fill of instrument 0 takes its path from the binding. It never
-- goes ahead of a message of its instrument and never issues during its
-- migration. It is offered only while a move of the instrument is owed, so
-- that it meets the start, which keeps the run within its time.
rule "issue fill"
  fills_left > 0 & !migrating(0) & (wants_bind(0) | wants_unbind(0)) & issue_count[0] = 0 &
  !(head_valid & owned(head.kind) & head.inst = 0) &
  pipe_count[binding[0]] < PATH_DEPTH
==>
var op : op_t;
var i : inst_t;
begin
  i := 0;
  op.kind := OP_FILL;
  op.inst := i;
  undefine op.seq;
  op.inc := incarnation[i];
  op.rejected := false;
  op.expect_hit := false;
  undefine op.copy_engine;
  op.copy_bind := false;
  undefine op.flood_path;
  if COPY_WAITS_FILL then scoreboard[i] := scoreboard[i] + 1; endif;
  pipe_push(binding[i], op);
  fills_left := fills_left - 1;
end;

-- MIGRATION UNIT
-- One migration at a time. A move owed from an earlier marker goes first.
-- Among the moves of one marker, unbinds go first, lowest engine first, then
-- binds in rising instrument order, each bind taking the lowest engine that
-- is free. A bind with no free engine lets the first unbind go instead.
function oldest(i : inst_t) : boolean;
begin
  return owes(i) & !exists j : inst_t do older[j][i] endexists;
end;

function first_by_age(i : inst_t) : boolean;
begin
  return oldest(i) &
    (wants_unbind(i) &
     !exists j : inst_t do oldest(j) & wants_unbind(j) & binding[j] < binding[i] endexists |
     wants_bind(i) &
     !exists j : inst_t do oldest(j) & (wants_unbind(j) | j < i & wants_bind(j)) endexists);
end;

function first_unbind(i : inst_t) : boolean;
begin
  return wants_unbind(i) &
    !exists j : inst_t do
      wants_unbind(j) & (older[j][i] | !older[i][j] & binding[j] < binding[i])
    endexists;
end;

function chosen(i : inst_t) : boolean;
begin
  return first_by_age(i) & (wants_unbind(i) | free_engine() < NUM_ENGINES) |
    first_unbind(i) & free_engine() = NUM_ENGINES &
    exists j : inst_t do first_by_age(j) & wants_bind(j) endexists;
end;

ruleset i : inst_t do
  rule "start migration"
    migr_phase = MIGR_IDLE &
    !(START_WAITS_CHECK & head_valid & owned(head.kind) & head.inst = i &
      (head_noted | head_held())) &
    chosen(i)
  ==>
  var e : engine_t;
  begin
    aged_start := wants_bind(i) & exists j : inst_t do wants_unbind(j) endexists;
    migr_phase := MIGR_PARK;
    migr_inst := i;
    if wants_bind(i) then
      e := free_engine();
      engine_busy[e] := true;
      migr_to := e + 1;
    else
      migr_to := 0;
    endif;
    for j : inst_t do
      older[i][j] := false;
      older[j][i] := false;
    endfor;
    mark[i] := next_seq[i];
    mark_old[i] := binding[i];
    mark_new[i] := migr_to;
  end;
end;

rule "issue copy"
  migr_phase = MIGR_PARK & scoreboard[migr_inst] = 0 & pipe_count[migr_to] < PATH_DEPTH
==>
var op : op_t;
var i : inst_t;
begin
  i := migr_inst;
  assert issue_count[i] = 0 & !in_flight_on(i, binding[i]) "copy issued before the old path drained";
  op.kind := OP_COPY;
  op.inst := i;
  undefine op.seq;
  undefine op.inc;
  op.rejected := false;
  op.expect_hit := false;
  op.copy_bind := migr_to != 0;
  if migr_to != 0 then op.copy_engine := migr_to - 1; else op.copy_engine := binding[i] - 1; endif;
  pipe_push(migr_to, op);
  binding[i] := migr_to;
  migr_phase := MIGR_REPLAY;
end;

-- The instrument issues nothing until its copy has written the rows or the
-- engine, so replays wait for the copy's book stage.
rule "replay"
  migr_phase = MIGR_REPLAY & copy_passed & replay_count > 0 & pipe_count[migr_to] < PATH_DEPTH &
  slot_free(migr_inst)
==>
var op : op_t;
begin
  op := replay_q[0];
  for n : 0..REPLAY_DEPTH-2 do
    if n + 1 < replay_count then replay_q[n] := replay_q[n+1]; endif;
  endfor;
  replay_count := replay_count - 1;
  undefine replay_q[replay_count];
  if op.inst != migr_inst then error "replay queue holds another instrument"; endif;
  slot_take(op.inst);
  scoreboard[op.inst] := scoreboard[op.inst] + 1;
  order_table(op);
  pipe_push(migr_to, op);
end;

-- The marked point needs the copy written and the replay queue empty. The
-- next migration can start only after it, so a second copy of the same
-- instrument never overtakes the first.
rule "marked point"
  migr_phase = MIGR_REPLAY & copy_passed & replay_count = 0
==>
begin
  -- The flood ends at the marked point that leaves no move owed after the
  -- last marker of the run.
  if flood & flood_inst = migr_inst & flood_markers = 0 &
     (hot[migr_inst] = (migr_to != 0)) & !(head_valid & head.kind = M_EPOCH_HOT) then
    flood := false;
    flood_done := true;
  endif;
  migr_phase := MIGR_IDLE;
  undefine migr_inst;
  undefine migr_to;
  copy_passed := false;
  aged_start := false;
end;

-- BOOK STAGE OF EACH PATH
ruleset p : path_t do
  rule "book stage"
    pipe_count[p] > 0
  ==>
  var op : op_t;
  begin
    op := pipe[p][0];
    pipe_pop(p);
    if op.kind = OP_COPY then
      do_copy(op);
      copy_passed := true;
    else
      if p = 0 then
        apply_at(cold_row[op.inst], op);
      else
        apply_at(engine[p-1], op);
      endif;
      retire(op);
    endif;
  end;
end;

-- ORDER-TABLE WALK
ruleset i : inst_t do
  rule "walk frees a dead slot"
    slot_valid[i] & dead[i][slot_inc[i]]
  ==>
  begin
    slot_valid[i] := false;
    undefine slot_inc[i];
  end;

  ruleset x : inc_t do
    rule "purge entry retires after a lap"
      dead[i][x] & !(slot_valid[i] & slot_inc[i] = x) &
      !(exists n : 0..REPLAY_DEPTH-1 do n < replay_count & replay_q[n].inc = x & replay_q[n].inst = i endexists) &
      !(exists n : 0..ISSUE_DEPTH-1 do n < issue_count[i] & issue_q[i][n].inc = x endexists) &
      !(exists p : path_t do exists n : 0..PATH_DEPTH-1 do
          n < pipe_count[p] & pipe[p][n].kind != OP_COPY & pipe[p][n].inst = i & pipe[p][n].inc = x
        endexists endexists)
    ==>
    begin
      dead[i][x] := false;
    end;
  end;
end;

-- BOOK RESET
rule "book reset"
  resets_left > 0
==>
begin
  book_reset();
  resets_left := resets_left - 1;
end;

-- INVARIANTS
invariant "each book held in exactly one place"
  forall i : inst_t do
    (cold_row[i].held ? 1 : 0) +
    (exists e : engine_t do engine[e].held & engine[e].inst = i endexists ? 1 : 0) = 1
  endforall;

invariant "binding names an engine that is busy"
  forall i : inst_t do binding[i] = 0 | engine_busy[binding[i] - 1] endforall;

invariant "no engine bound twice"
  forall i : inst_t do forall j : inst_t do
    i != j & binding[i] != 0 -> binding[i] != binding[j]
  endforall endforall;

invariant "an age order only between owed moves"
  forall i : inst_t do forall j : inst_t do
    older[i][j] -> owes(i) & owes(j) & !older[j][i]
  endforall endforall;

invariant "replay queue holds only the migrating instrument"
  forall n : 0..REPLAY_DEPTH-1 do n < replay_count -> migrating(replay_q[n].inst) endforall;

-- PROGRESS
liveness "every operation retires and every requested binding is made"
  !head_valid & migr_phase = MIGR_IDLE & replay_count = 0 &
  (forall i : inst_t do issue_count[i] = 0 & !wants_bind(i) & !wants_unbind(i) endforall) &
  (forall p : path_t do pipe_count[p] = 0 endforall);

-- SCENARIOS THAT MUST BE REACHED
cover "every-message migration reached its marked point"
  flood_done;

cover "every-message run with a backlog at the marker reached its last marked point"
  flood_done & flood_backlog;

cover "second marker of an every-message run while its first migration runs"
  flood & flood_markers = 0 & migr_phase != MIGR_IDLE & (migr_to != 0) != hot[migr_inst];

cover "every message held at the check stage for the drain"
  flood & head_valid & migrating(head.inst) & copy_passed & replay_count > 0;

cover "input stalled on a full replay queue"
  head_valid & head.kind != M_EPOCH_HOT & head.kind != M_EPOCH_ENABLE &
  migrating(head.inst) & replay_count = REPLAY_DEPTH;

cover "bind waits for an engine that an unbind is freeing"
  migr_phase != MIGR_IDLE & migr_to = 0 & copy_in_flight() &
  (exists i : inst_t do wants_bind(i) endexists) & free_engine() = NUM_ENGINES;

cover "copy waits for a fill on the old path"
  migr_phase = MIGR_PARK &
  exists p : path_t do exists n : 0..PATH_DEPTH-1 do
    n < pipe_count[p] & pipe[p][n].kind = OP_FILL & pipe[p][n].inst = migr_inst
  endexists endexists;

cover "migration waits for a held message of its instrument"
  migr_phase = MIGR_IDLE & head_valid & head_noted & owned(head.kind) &
  (wants_bind(head.inst) | wants_unbind(head.inst));

cover "marker for an instrument whose migration is still running"
  migr_phase != MIGR_IDLE & (migr_to != 0) != hot[migr_inst];

cover "parked EXECUTE older than a parked CLEAR"
  replay_count = 2 & replay_q[0].kind = OP_EXECUTE & replay_q[0].expect_hit & replay_q[1].kind = OP_CLEAR;

cover "disabled instrument migrating"
  migr_phase != MIGR_IDLE & !enabled[migr_inst] & replay_count > 0;

cover "unbind of the lower engine ahead of the lower instrument"
  migr_phase != MIGR_IDLE & migr_to = 0 &
  (exists j : inst_t do j < migr_inst & wants_unbind(j) & binding[j] > binding[migr_inst] endexists);

cover "bind owed from an earlier marker ahead of a later unbind"
  migr_phase != MIGR_IDLE & aged_start;
